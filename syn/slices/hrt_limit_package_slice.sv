// Layout slice, not product RTL: the PL1 and PL2 package loops of hrt_limit_controller.
module hrt_limit_package_slice
  import hrt_pkg::*;
#(
    localparam int unsigned Loops = 2  // PL1, PL2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic                               abort_i,
    input  logic signed [Loops-1:0][POWER_W:0] error_i,
    input  gain_t       [Loops-1:0]            kp_i,
    input  gain_t       [Loops-1:0]            ki_i,
    input  logic        [Loops-1:0]            up_en_i,
    input  power_t      [Loops-1:0]            base_i,
    input  power_t      [Loops-1:0]            trim_max_i,
    input  power_t      [Loops-1:0]            ceiling_i,
    output power_t      [Loops-1:0]            out_o,
    output logic        [Loops-1:0]            busy_o
);

  for (genvar l = 0; l < Loops; l++) begin : g_loop
    hrt_pi_loop #(
        .ErrorWidth (POWER_W + 1),
        .OutWidth   (POWER_W),
        .ResetOut   (POWER_MAX),
        .Feedforward(1'b1)
    ) u_loop (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .start_i   (start_i),
        .abort_i   (abort_i),
        .error_i   (error_i[l]),
        .kp_i      (kp_i[l]),
        .ki_i      (ki_i[l]),
        .up_en_i   (up_en_i[l]),
        .out_max_i (POWER_MAX),
        .base_i    (base_i[l]),
        .trim_max_i(trim_max_i[l]),
        .ceiling_i (ceiling_i[l]),
        .out_o     (out_o[l]),
        .busy_o    (busy_o[l])
    );
  end

endmodule
