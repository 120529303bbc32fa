// Configuration unit: APB4 slave, shadow and active sets, commit and locks.
module hrt_config
  import hrt_pkg::*;
#(
    parameter type apb_req_t = hrt_apb_req_t,
    parameter type apb_rsp_t = hrt_apb_rsp_t,
    parameter type cfg_t     = hrt_cfg_t,
    parameter type win_t     = hrt_win_t
) (
    input  logic                  clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  apb_req_t              apb_req_i,
    output apb_rsp_t              apb_rsp_o,
    // Only the boundary pulse of the sequence is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t              seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hrt_status_t           status_i,
    output hrt_regbus_req_t       mon_req_o,
    input  hrt_regbus_rsp_t       mon_rsp_i,
    output cfg_t                  cfg_o,
    output win_t                  win_o,
    output logic                  commit_applied_o,
    output logic                  commit_reject_o,
    output logic            [3:0] reject_code_o
);

  localparam int unsigned ShadowWords = ('h0688 - 'h0100) >> 2;
  localparam int unsigned ShadowIndexW = $clog2(ShadowWords);

  // SHADOW, ACTIVE AND WINDOW SETS
  logic                                    shadow_write;
  logic [ShadowIndexW-1:0]                 shadow_index;
  logic                                    apply;
  cfg_t                                    shadow;
  logic [ ShadowWords-1:0][APB_DATA_W-1:0] shadow_words;

  hrt_config_regs #(
      .cfg_t      (cfg_t),
      .win_t      (win_t),
      .ShadowWords(ShadowWords)
  ) u_regs (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (shadow_write),
      .index_i (shadow_index),
      .wdata_i (apb_req_i.pwdata),
      .strb_i  (apb_req_i.pstrb),
      .apply_i (apply),
      .t0_i    (seq_i.t0),
      .shadow_o(shadow),
      .active_o(cfg_o),
      .window_o(win_o),
      .words_o (shadow_words)
  );

  // COMMIT CHECK
  logic       commit_request;
  logic       check_done;
  logic [3:0] check_code;

  hrt_config_check #(
      .sequencer_cfg_t(type(shadow.sequencer))
  ) u_check (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .start_i               (commit_request),
      .sequencer_cfg_i       (shadow.sequencer),
      .droop_th1_i           (shadow.droop.droop_th1),
      .droop_th2_i           (shadow.droop.droop_th2),
      .droop_hold_i          (shadow.droop.droop_hold),
      .code_valid_min_i      (shadow.droop.code_valid_min),
      .code_valid_max_i      (shadow.droop.code_valid_max),
      .fault_time_i          (shadow.droop.fault_time),
      .cal_gain_min_i        (shadow.calibration.cal_gain_min),
      .cal_gain_max_i        (shadow.calibration.cal_gain_max),
      .pl1_limit_i           (shadow.limit.pl1_limit),
      .pl2_limit_i           (shadow.limit.pl2_limit),
      .reserve_i             (shadow.limit.reserve),
      .rail_current_limit_i  (shadow.limit.rail_current_limit),
      .rail_nominal_voltage_i(shadow.limit.rail_nominal_voltage),
      .rail_margin_i         (shadow.rail.rail_margin),
      .temp_valid_min_i      (shadow.thermal.temp_valid_min),
      .temp_valid_max_i      (shadow.thermal.temp_valid_max),
      .core_part_i           (shadow.partition.core_part),
      .part_enable_i         (shadow.partition.part_enable),
      .part_min_i            (shadow.partition.part_min),
      .part_cap_i            (shadow.partition.part_cap),
      .ramp_step_i           (shadow.ramp.ramp_step),
      .ramp_headroom_i       (shadow.ramp.ramp_headroom),
      .cap_tol_shift_i       (shadow.estimator.cap_tol_shift),
      .done_o                (check_done),
      .code_o                (check_code)
  );

  // APB4 PORT
  logic pending;

  hrt_config_port #(
      .apb_req_t  (apb_req_t),
      .apb_rsp_t  (apb_rsp_t),
      .ShadowWords(ShadowWords)
  ) u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .t0_i            (seq_i.t0),
      .status_i        (status_i),
      .mon_req_o       (mon_req_o),
      .mon_rsp_i       (mon_rsp_i),
      .shadow_words_i  (shadow_words),
      .shadow_write_o  (shadow_write),
      .shadow_index_o  (shadow_index),
      .apply_o         (apply),
      .commit_request_o(commit_request),
      .check_done_i    (check_done),
      .check_code_i    (check_code),
      .pending_o       (pending),
      .commit_applied_o(commit_applied_o),
      .commit_reject_o (commit_reject_o),
      .reject_code_o   (reject_code_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_shadow_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending |=> $stable(shadow));

  a_active_only_at_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_i.t0 |=> $stable(cfg_o));

  a_window_only_at_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_i.t0 |=> $stable(win_o));
`endif

endmodule
