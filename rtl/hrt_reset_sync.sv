// Reset synchronizer: asynchronous assertion, synchronous release.
module hrt_reset_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  // The last stage is the reset of the whole block, so Verilator sees it both
  // flopped here and used as an asynchronous reset downstream.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] chain_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[Stages-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $fatal(1, "hrt_reset_sync needs at least two stages");
  end
`endif

endmodule
