// Formal harness that resets the configuration check in the first cycle.
module check_wrap
  import hrt_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,
    input  hrt_cfg_t   shadow_i,
    output logic       done_o,
    output logic [3:0] code_o
);

  // Both designs of the proof must start from their reset state
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  hrt_config_check u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni && !first_q),
      .start_i (start_i),
      .shadow_i(shadow_i),
      .done_o  (done_o),
      .code_o  (code_o)
  );

endmodule
