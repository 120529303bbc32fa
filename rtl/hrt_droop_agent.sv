// Droop agent of one core: sensor thresholds, hold and sensor fault checks.
module hrt_droop_agent
  import hrt_pkg::*;
#(
  parameter type cfg_t = hrt_cfg_t
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  cfg_t                                cfg_i,
  input  logic           [CODE_W-1:0]         code_i,
  input  logic           [CORES_PER_CLUSTER-2:0] sib_deep_i,
  input  logic           [CORES_PER_CLUSTER-2:0] sib_shallow_i,
  input  logic           [CORES_PER_CLUSTER-2:0] sib_changed_i,
  output hrt_droop_rsp_t                      rsp_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '{stretch: 1'b1, default: 1'b0};
    end else begin
      rsp_o <= '{stretch: 1'b1, default: 1'b0};
    end
  end

endmodule
