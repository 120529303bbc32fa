// Layout slice, not product RTL: the eight hotspot loops of hrt_thermal_limiter with its parameters.
module hrt_thermal_hotspot_slice
  import hrt_pkg::*;
#(
    localparam int unsigned HeadroomWidth = LEVEL_W + 4  // sixteenths of a level
) (
    input  logic                                              clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [NUM_HOTSPOTS-1:0]                    start_i,
    input  logic                                              abort_i,
    input  logic signed [NUM_HOTSPOTS-1:0][         TEMP_W:0] error_i,
    input  gain_t                                             kp_i,
    input  gain_t                                             ki_i,
    output logic        [NUM_HOTSPOTS-1:0][HeadroomWidth-1:0] headroom_o,
    output logic        [NUM_HOTSPOTS-1:0]                    busy_o
);

  localparam logic [HeadroomWidth-1:0] HeadroomFull = HeadroomWidth'(LEVEL_MAX << 4);

  // Integration is always enabled and the clamp is the full headroom, as in the unit
  for (genvar h = 0; h < NUM_HOTSPOTS; h++) begin : g_hotspot
    hrt_pi_loop #(
        .ErrorWidth(TEMP_W + 1),
        .OutWidth  (HeadroomWidth),
        .ResetOut  (HeadroomFull)
    ) u_hotspot_loop (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i[h]),
        .abort_i  (abort_i),
        .error_i  (error_i[h]),
        .kp_i     (kp_i),
        .ki_i     (ki_i),
        .up_en_i  (1'b1),
        .out_max_i(HeadroomFull),
        .out_o    (headroom_o[h]),
        .busy_o   (busy_o[h])
    );
  end

endmodule
