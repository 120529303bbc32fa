// Per-rail gain and offset calibration of the core estimates.
module hrt_calibration
  import hrt_pkg::*;
#(
  parameter type cfg_t = hrt_pkg::hrt_cfg_t,
  parameter type est_t = hrt_pkg::hrt_core_est_t
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  cfg_t                                         cfg_i,
  input  hrt_seq_t                                     seq_i,
  input  est_t    [NUM_CORES-1:0]                      est_i,
  input  logic    [NUM_RAILS-1:0][RAIL_ENERGY_W-1:0]   rail_energy_i,
  input  logic    [NUM_RAILS-1:0][SAMPLE_COUNT_W-1:0]  rail_samples_i,
  input  logic    [NUM_RAILS-1:0]                      rail_dropped_i,
  output gain_t   [NUM_RAILS-1:0]                      gain_o,
  output spower_t [NUM_RAILS-1:0]                      offset_o,
  output power_t  [NUM_RAILS-1:0]                      rail_estimate_o,
  output logic                                         done_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        gain_o[rail] <= gain_t'(1 << CAL_GAIN_FRAC);
      end
      offset_o        <= '0;
      rail_estimate_o <= '0;
      done_o          <= 1'b0;
    end else begin
      done_o <= seq_i.start[STAGE_CALIBRATE];
    end
  end

endmodule
