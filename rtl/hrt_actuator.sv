// Throttle actuator: level combination, grant application and P-state requests.
module hrt_actuator
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_actuator_cfg_t
) (
    input  logic                            clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                            cfg_i,
    input  logic            [NUM_CORES-1:0][PART_IDX_W-1:0] core_part_i,
    input  logic            [NUM_PARTS-1:0] part_enable_i,
    // Only t0, the stage X start and the abort of the sequence are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                        seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            emergency_i,
    // Deep, shallow, changed and the event are for the siblings and the monitor
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_droop_rsp_t  [NUM_CORES-1:0] droop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  level_t          [NUM_CORES-1:0] trip_level_i,
    input  level_t          [NUM_CORES-1:0] thermal_level_i,
    input  logic                            critical_i,
    input  hrt_core_est_t   [NUM_CORES-1:0] est_i,
    input  hrt_core_alloc_t [NUM_CORES-1:0] core_alloc_i,
    input  logic                            raise_valid_i,
    input  level_t          [NUM_CORES-1:0] raise_level_i,
    input  logic                            grant_valid_i,
    input  grant_t          [NUM_CORES-1:0] grant_i,
    input  logic            [NUM_CORES-1:0] pstate_ack_i,
    output level_t          [NUM_CORES-1:0] throttle_o,
    output logic            [NUM_CORES-1:0] pstate_valid_o,
    output pstate_t         [NUM_CORES-1:0] pstate_target_o,
    output pstate_t         [NUM_CORES-1:0] pstate_current_o,
    output pstate_t         [NUM_CORES-1:0] slot_pstate_o,
    output level_t          [NUM_CORES-1:0] slow_level_o,
    output level_t          [NUM_CORES-1:0] target_level_o,
    output level_t          [NUM_CORES-1:0] nonbudget_level_o,
    output level_t          [NUM_CORES-1:0] guard_level_o,
    output avail_t          [NUM_CORES-1:0] avail_o,
    output logic                            emergency_o,
    output logic            [NUM_CORES-1:0] pstate_timeout_o,
    output logic                            done_o
);

  // LEVELS
  pstate_t [NUM_CORES-1:0]      target_pstate;
  level_t  [NUM_CORES-1:0]      limit_level;
  logic    [NUM_CORES-1:0]      droop_throttle;
  logic    [NUM_CORES-1:0]      droop_fault;
  logic    [NUM_CORES-1:0]      droop_stretch;
  logic    [NUM_CORES-1:0]      level_full;
  logic    [NUM_CORES-1:0][3:0] high_run;
  logic    [NUM_CORES-1:0][3:0] relief_run;
  // Read only by the assertions, since the levels block decides step ups itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NUM_CORES-1:0]      step_up;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      droop_throttle[c] = droop_i[c].throttle;
      droop_fault[c]    = droop_i[c].fault;
      droop_stretch[c]  = droop_i[c].stretch;
    end
  end

  hrt_actuator_levels u_levels (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .t0_i             (seq_i.t0),
      .emergency_i      (emergency_i),
      .critical_i       (critical_i),
      .emergency_level_i(cfg_i.emergency_level),
      .droop_level_i    (cfg_i.droop_level),
      .fault_level_i    (cfg_i.fault_level),
      .part_enable_i    (part_enable_i),
      .core_part_i      (core_part_i),
      .stagger_i        (cfg_i.stagger),
      .droop_throttle_i (droop_throttle),
      .droop_fault_i    (droop_fault),
      .trip_level_i     (trip_level_i),
      .thermal_level_i  (thermal_level_i),
      .raise_valid_i    (raise_valid_i),
      .raise_level_i    (raise_level_i),
      .grant_valid_i    (grant_valid_i),
      .grant_i          (grant_i),
      .pstate_current_i (pstate_current_o),
      .slot_pstate_i    (slot_pstate_o),
      .pstate_valid_i   (pstate_valid_o),
      .high_run_i       (high_run),
      .relief_run_i     (relief_run),
      .down_intervals_i (cfg_i.pstate_down_intervals),
      .up_intervals_i   (cfg_i.pstate_up_intervals),
      .firmware_target_i(cfg_i.pstate_target),
      .target_level_i   (target_level_o),
      .target_pstate_i  (target_pstate),
      .guard_level_i    (guard_level_o),
      .level_o          (slow_level_o),
      .limit_level_o    (limit_level),
      .nonbudget_level_o(nonbudget_level_o),
      .level_full_o     (level_full),
      .emergency_o      (emergency_o)
  );

  assign throttle_o = slow_level_o;

  // AVAILABLE SLOTS
  hrt_actuator_slots u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .t0_i            (seq_i.t0),
      .level_i         (slow_level_o),
      .pstate_current_i(pstate_current_o),
      .stretch_i       (droop_stretch),
      .avail_o         (avail_o)
  );

  // P-STATE
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_pstate
    hrt_actuator_pstate u_pstate (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .t0_i             (seq_i.t0),
        .level_i          (target_level_o[c]),
        .pstate_level_i   (cfg_i.pstate_level),
        .down_intervals_i (cfg_i.pstate_down_intervals),
        .up_intervals_i   (cfg_i.pstate_up_intervals),
        .timeout_i        (cfg_i.pstate_timeout),
        .firmware_target_i(cfg_i.pstate_target[c]),
        .ack_i            (pstate_ack_i[c]),
        .level_full_i     (level_full[c]),
        .valid_o          (pstate_valid_o[c]),
        .target_o         (pstate_target_o[c]),
        .current_o        (pstate_current_o[c]),
        .slot_o           (slot_pstate_o[c]),
        .step_up_o        (step_up[c]),
        .high_run_o       (high_run[c]),
        .relief_run_o     (relief_run[c]),
        .timeout_o        (pstate_timeout_o[c])
    );
  end

  // STAGE X
  hrt_actuator_search u_search (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (seq_i.start[STAGE_ACTUATE]),
      .abort_i          (seq_i.abort),
      .est_i            (est_i),
      .core_alloc_i     (core_alloc_i),
      .pstate_i         (pstate_current_o),
      .nonbudget_level_i(limit_level),
      .target_level_o   (target_level_o),
      .guard_level_o    (guard_level_o),
      .target_pstate_o  (target_pstate),
      .done_o           (done_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  step_up_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_levels.step_up == step_up)
  else $error("levels block and P-state blocks disagree on a step up");

  // Stage X worst case, counted from start to done
  logic [7:0] stage_age_q;
  logic       stage_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_busy_q <= 1'b0;
      stage_age_q  <= '0;
    end else if (seq_i.start[STAGE_ACTUATE]) begin
      stage_busy_q <= 1'b1;
      stage_age_q  <= 8'd1;
    end else if (done_o || seq_i.abort) begin
      stage_busy_q <= 1'b0;
    end else if (stage_busy_q && stage_age_q != '1) begin
      stage_age_q <= stage_age_q + 8'd1;
    end
  end

  // The search is a fixed pipeline, so an unaborted stage X ends at its worst case exactly
  actuate_at_worst_case_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> stage_busy_q && stage_age_q == 8'(WC_ACTUATE))
  else $error("stage X done after %0d cycles, not %0d", stage_age_q, WC_ACTUATE);

  actuate_within_worst_case_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_busy_q && !done_o |-> stage_age_q < 8'(WC_ACTUATE))
  else $error("stage X took more than %0d cycles", WC_ACTUATE);
`endif

endmodule
