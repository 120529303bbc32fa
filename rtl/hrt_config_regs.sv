// Shadow, active and window copies of the configuration.
module hrt_config_regs
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_cfg_t,
    parameter type win_t = hrt_win_t,
    parameter int unsigned ShadowWords = 354,
    parameter int unsigned IndexW = $clog2(ShadowWords)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   write_i,   // accepted shadow write
    input  logic [     IndexW-1:0]                 index_i,   // word index from 0x0100
    input  logic [ APB_DATA_W-1:0]                 wdata_i,
    input  logic [ APB_STRB_W-1:0]                 strb_i,
    input  logic                                   apply_i,   // copy shadow to active
    input  logic                                   t0_i,      // copy active to window
    output cfg_t                                   shadow_o,
    output cfg_t                                   active_o,
    output win_t                                   window_o,
    output logic [ShadowWords-1:0][APB_DATA_W-1:0] words_o
);

  // SHADOW SET
  hrt_config_shadow #(
      .cfg_t      (cfg_t),
      .Reset      (hrt_config_pkg::reset_config()),
      .ShadowWords(ShadowWords)
  ) u_shadow (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i),
      .index_i (index_i),
      .wdata_i (wdata_i),
      .strb_i  (strb_i),
      .shadow_o(shadow_o),
      .words_o (words_o)
  );

  // ACTIVE AND WINDOW COPIES
  hrt_config_active #(
      .cfg_t(cfg_t),
      .win_t(win_t),
      .Reset(hrt_config_pkg::reset_config())
  ) u_active (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .apply_i (apply_i),
      .t0_i    (t0_i),
      .shadow_i(shadow_o),
      .active_o(active_o),
      .window_o(window_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_shadow_frozen_on_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_i |-> !write_i);
`endif

endmodule
