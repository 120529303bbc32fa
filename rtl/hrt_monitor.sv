// Monitor: event log, residency and energy counters, interrupts.
module hrt_monitor
  import hrt_pkg::*;
#(
  parameter type cfg_t = hrt_cfg_t,
  parameter type win_t = hrt_win_t
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  cfg_t                                    cfg_i,
  input  win_t                                    win_i,
  input  hrt_seq_t                                seq_i,
  input  hrt_regbus_req_t                         reg_req_i,
  output hrt_regbus_rsp_t                         reg_rsp_o,
  input  hrt_mon_events_t                         events_i,
  input  level_t        [NUM_CORES-1:0]           throttle_i,
  input  logic          [NUM_CORES-1:0]           stretch_i,
  input  hrt_core_est_t [NUM_CORES-1:0]           est_i,
  input  logic                                    charge_valid_i,
  input  logic          [PART_IDX_W-1:0]          charge_part_i,
  input  logic          [NUM_CORES-1:0][PART_IDX_W-1:0] blamed_part_i,
  output logic                                    irq_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o       <= '0;
      reg_rsp_o.ready <= reg_req_i.valid && !reg_rsp_o.ready;
      reg_rsp_o.error <= reg_req_i.valid && !reg_rsp_o.ready;
    end
  end

  assign irq_o = 1'b0;

endmodule
