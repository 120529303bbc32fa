// Typed ports around the synthesized netlist, so that the top-level testbench binds to it unchanged.
module hrt_pmc
  import hrt_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  hrt_apb_req_t                         apb_req_i,
  output hrt_apb_rsp_t                         apb_rsp_o,
  input  hrt_core_req_t     [NUM_CORES-1:0]    core_req_i,
  output hrt_core_rsp_t     [NUM_CORES-1:0]    core_rsp_o,
  input  hrt_vr_sample_t    [NUM_RAILS-1:0]    vr_i,
  input  hrt_therm_sample_t                    therm_i,
  input  logic                                 emergency_i,
  output logic                                 irq_o
);

  hrt_pmc_netlist u_netlist (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .apb_req_i  (apb_req_i),
    .apb_rsp_o  (apb_rsp_o),
    .core_req_i (core_req_i),
    .core_rsp_o (core_rsp_o),
    .vr_i       (vr_i),
    .therm_i    (therm_i),
    .emergency_i(emergency_i),
    .irq_o      (irq_o)
  );

endmodule
