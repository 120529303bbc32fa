// Layout slice, not product RTL: the active and window copies of hrt_config.
module hrt_config_active_slice
  import hrt_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     apply_i,
    input  logic     t0_i,
    input  hrt_cfg_t shadow_i,
    output hrt_cfg_t active_o,
    output hrt_win_t window_o
);

  hrt_config_active #(
      .cfg_t(hrt_cfg_t),
      .win_t(hrt_win_t),
      .Reset(hrt_config_pkg::reset_config())
  ) u_active (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .apply_i (apply_i),
      .t0_i    (t0_i),
      .shadow_i(shadow_i),
      .active_o(active_o),
      .window_o(window_o)
  );

endmodule
