// Layout slice, not product RTL: the shadow set of hrt_config.
module hrt_config_shadow_slice
  import hrt_pkg::*;
#(
    localparam int unsigned ShadowWords = ('h0688 - 'h0100) >> 2,
    localparam int unsigned IndexW      = $clog2(ShadowWords)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       write_i,
    input  logic     [     IndexW-1:0]                 index_i,
    input  logic     [ APB_DATA_W-1:0]                 wdata_i,
    input  logic     [ APB_STRB_W-1:0]                 strb_i,
    output hrt_cfg_t                                   shadow_o,
    output logic     [ShadowWords-1:0][APB_DATA_W-1:0] words_o
);

  hrt_config_shadow #(
      .cfg_t      (hrt_cfg_t),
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

endmodule
