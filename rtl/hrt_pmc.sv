// Hirta-PMC top level: droop response and power capping for the 32-core die.
module hrt_pmc
  import hrt_pkg::*;
#(
  parameter type apb_req_t   = hrt_apb_req_t,
  parameter type apb_rsp_t   = hrt_apb_rsp_t,
  parameter type core_req_t  = hrt_core_req_t,
  parameter type core_rsp_t  = hrt_core_rsp_t,
  parameter type vr_sample_t = hrt_vr_sample_t,
  parameter type therm_t     = hrt_therm_sample_t,
  parameter type cfg_t       = hrt_cfg_t,
  parameter type win_t       = hrt_win_t
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  input  apb_req_t                    apb_req_i,
  output apb_rsp_t                    apb_rsp_o,

  input  core_req_t [NUM_CORES-1:0]   core_req_i,
  output core_rsp_t [NUM_CORES-1:0]   core_rsp_o,

  input  vr_sample_t [NUM_RAILS-1:0]  vr_i,
  input  therm_t                      therm_i,
  input  logic                        emergency_i,
  output logic                        irq_o
);

  // RESET
  logic rst_n;

  hrt_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // SHARED STATE
  // Each unit takes the members of cfg it reads, with their types taken from
  // cfg_t. The active model member is read only by the window set copy inside
  // the configuration unit.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t            cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  win_t            win;
  hrt_seq_t        seq;
  hrt_status_t     status;
  hrt_mon_events_t mon_events;
  hrt_regbus_req_t mon_req;
  hrt_regbus_rsp_t mon_rsp;

  logic [NUM_STAGES-1:0] stage_done;
  logic                  thermal_done;

  // Per-core wiring
  logic [NUM_CORES-1:0][CODE_W-1:0]                  sensor_code;
  logic [NUM_CORES-1:0][NUM_EVENTS-1:0][EVENT_W-1:0] core_events;
  logic [NUM_CORES-1:0]                              pstate_ack;
  hrt_droop_rsp_t  [NUM_CORES-1:0]                   droop;
  hrt_core_est_t   [NUM_CORES-1:0]                   core_est;
  hrt_core_alloc_t [NUM_CORES-1:0]                   core_alloc;
  level_t          [NUM_CORES-1:0]                   throttle;
  logic            [NUM_CORES-1:0]                   stretch;
  logic            [NUM_CORES-1:0]                   pstate_valid;
  pstate_t         [NUM_CORES-1:0]                   pstate_target;
  pstate_t         [NUM_CORES-1:0]                   pstate_current;
  pstate_t         [NUM_CORES-1:0]                   slot_pstate;
  level_t          [NUM_CORES-1:0]                   slow_level;
  level_t          [NUM_CORES-1:0]                   target_level;
  level_t          [NUM_CORES-1:0]                   nonbudget_level;
  level_t          [NUM_CORES-1:0]                   trip_level;
  level_t          [NUM_CORES-1:0]                   thermal_level;
  level_t          [NUM_CORES-1:0]                   guard_level;
  logic            [NUM_CORES-1:0]                   live_above;
  avail_t          [NUM_CORES-1:0]                   avail;
  count_t          [NUM_CORES-1:0]                   issue_live;
  logic [NUM_CORES-1:0][ACTIVITY_W-1:0]              activity;
  logic [NUM_CORES-1:0][PART_IDX_W-1:0]              blamed_part;
  logic [NUM_CORES-1:0]                              pstate_timeout;

  // Ramp to actuator
  logic                    raise_valid;
  level_t [NUM_CORES-1:0]  raise_level;
  logic                    grant_valid;
  grant_t [NUM_CORES-1:0]  grant;
  logic                    withheld;

  // Blame charges to the monitor
  logic [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count;
  logic [NUM_PARTS-1:0]    penalized;
  logic [NUM_PARTS-1:0]    penalty;

  // Rails and package
  power_t [NUM_RAILS-1:0]                      rail_budget;
  power_t [NUM_RAILS-1:0]                      rail_power;
  power_t [NUM_RAILS-1:0]                      rail_estimate;
  logic   [NUM_RAILS-1:0][VOLTAGE_W-1:0]       rail_voltage;
  logic   [NUM_RAILS-1:0][RAIL_ENERGY_W-1:0]   rail_energy;
  logic   [NUM_RAILS-1:0][SAMPLE_COUNT_W-1:0]  rail_samples;
  logic   [NUM_RAILS-1:0]                      rail_dropped;
  logic   [NUM_RAILS-1:0]                      rail_limited;
  logic   [NUM_RAILS-1:0]                      dropout;
  logic   [NUM_RAILS-1:0]                      rail_trip;
  logic   [NUM_RAILS-1:0]                      rail_guard;
  logic   [NUM_HOTSPOTS-1:0]                   hotspot_guard;
  gain_t  [NUM_RAILS-1:0]                      cal_gain;
  spower_t [NUM_RAILS-1:0]                     cal_offset;
  spower_t [NUM_RAILS-1:0]                     cal_step;
  power_t                                      package_budget;
  power_t                                      pl1_budget;
  power_t                                      pl2_budget;
  power_t                                      pl1_power;
  power_t                                      pl2_power;
  logic [1:0]                                  binding;

  // Thermal
  temp_t [NUM_HOTSPOTS-1:0]                    hotspot_temp;
  logic  [NUM_HOTSPOTS-1:0]                    hotspot_invalid;
  logic  [NUM_HOTSPOTS-1:0]                    hotspot_over;
  logic                                        critical;

  // Allocation
  power_t [NUM_PARTS-1:0]                      share;
  logic                                        min_scaled;
  logic                                        min_scaled_flag;

  // Sequencer and configuration
  logic                                        watchdog;
  logic [2:0]                                  watchdog_stage;
  logic [NUM_STAGES-1:0][WD_LIMIT_W-1:0]       stage_cycles;
  logic [31:0]                                 interval_count;
  logic                                        commit_applied;
  logic                                        commit_reject;
  logic [3:0]                                  reject_code;
  logic                                        emergency_sync;

  // PORT UNPACKING
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_ports
    assign sensor_code[core] = core_req_i[core].code;
    assign core_events[core] = core_req_i[core].events;
    assign pstate_ack[core]  = core_req_i[core].pstate_ack;

    assign core_rsp_o[core].throttle      = throttle[core];
    assign core_rsp_o[core].stretch       = stretch[core];
    assign core_rsp_o[core].pstate_valid  = pstate_valid[core];
    assign core_rsp_o[core].pstate_target = pstate_target[core];
  end

  // DROOP AGENTS
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_droop
    localparam int unsigned Base = (core / CORES_PER_CLUSTER) * CORES_PER_CLUSTER;
    localparam int unsigned Lane = core % CORES_PER_CLUSTER;
    localparam int unsigned Sib0 = Base + ((Lane + 1) % CORES_PER_CLUSTER);
    localparam int unsigned Sib1 = Base + ((Lane + 2) % CORES_PER_CLUSTER);
    localparam int unsigned Sib2 = Base + ((Lane + 3) % CORES_PER_CLUSTER);

    hrt_droop_agent #(
      .cfg_t(type(cfg.droop))
    ) u_droop_agent (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg.droop),
      .code_i       (sensor_code[core]),
      .sib_deep_i   ({droop[Sib2].deep, droop[Sib1].deep, droop[Sib0].deep}),
      .sib_shallow_i({droop[Sib2].shallow, droop[Sib1].shallow, droop[Sib0].shallow}),
      .sib_changed_i({droop[Sib2].changed, droop[Sib1].changed, droop[Sib0].changed}),
      .rsp_o        (droop[core])
    );

    assign stretch[core] = droop[core].stretch;
  end

  // SEQUENCER
  hrt_sequencer #(
    .cfg_t(type(cfg.sequencer))
  ) u_sequencer (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg.sequencer),
    .done_i          (stage_done),
    .thermal_done_i  (thermal_done),
    .seq_o           (seq),
    .watchdog_o      (watchdog),
    .watchdog_stage_o(watchdog_stage),
    .stage_cycles_o  (stage_cycles),
    .interval_count_o(interval_count)
  );

  // CONFIGURATION
  hrt_config #(
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t),
    .cfg_t    (cfg_t),
    .win_t    (win_t)
  ) u_config (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .apb_req_i       (apb_req_i),
    .apb_rsp_o       (apb_rsp_o),
    .seq_i           (seq),
    .status_i        (status),
    .mon_req_o       (mon_req),
    .mon_rsp_i       (mon_rsp),
    .cfg_o           (cfg),
    .win_o           (win),
    .commit_applied_o(commit_applied),
    .commit_reject_o (commit_reject),
    .reject_code_o   (reject_code)
  );

  // ACTIVITY ESTIMATOR
  hrt_activity_estimator #(
    .cfg_t(type(cfg.estimator))
  ) u_activity_estimator (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg.estimator),
    .win_interval_i    (win.interval),
    .win_est_offset_i  (win.est_offset),
    .win_est_scale_i   (win.est_scale),
    .win_est_weight_i  (win.est_weight),
    .win_est_bias_i    (win.est_bias),
    .win_rate_scale_i  (win.rate_scale),
    .seq_i             (seq),
    .events_i          (core_events),
    .avail_i           (avail),
    .nonbudget_level_i (nonbudget_level),
    .pstate_i          (pstate_current),
    .pstate_target_i   (cfg.actuator.pstate_target),
    .slow_level_i      (slow_level),
    .grant_valid_i     (grant_valid),
    .grant_i           (grant),
    .core_rate_limit_i (cfg.ramp.core_rate_limit),
    .rail_voltage_i    (rail_voltage),
    .hotspot_temp_i    (hotspot_temp),
    .cal_gain_i        (cal_gain),
    .cal_offset_i      (cal_offset),
    .est_o             (core_est),
    .issue_live_o      (issue_live),
    .activity_o        (activity),
    .done_o            (stage_done[STAGE_ESTIMATE])
  );

  // CALIBRATION
  hrt_calibration #(
    .cfg_t(type(cfg.calibration))
  ) u_calibration (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (cfg.calibration),
    .seq_i          (seq),
    .est_i          (core_est),
    .rail_energy_i  (rail_energy),
    .rail_samples_i (rail_samples),
    .rail_dropped_i (rail_dropped),
    .gain_o         (cal_gain),
    .offset_o       (cal_offset),
    .step_o         (cal_step),
    .rail_estimate_o(rail_estimate),
    .done_o         (stage_done[STAGE_CALIBRATE])
  );

  // LIMIT CONTROLLER
  hrt_limit_controller #(
    .rail_cfg_t (type(cfg.rail)),
    .vr_sample_t(vr_sample_t)
  ) u_limit_controller (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .pl1_limit_i           (cfg.limit.pl1_limit),
    .pl2_limit_i           (cfg.limit.pl2_limit),
    .reserve_i             (cfg.limit.reserve),
    .pl1_shift_i           (cfg.limit.pl1_shift),
    .pl2_shift_i           (cfg.limit.pl2_shift),
    .pl1_kp_i              (cfg.limit.pl1_kp),
    .pl1_ki_i              (cfg.limit.pl1_ki),
    .pl2_kp_i              (cfg.limit.pl2_kp),
    .pl2_ki_i              (cfg.limit.pl2_ki),
    .rail_current_limit_i  (cfg.limit.rail_current_limit),
    .dropout_timeout_i     (cfg.limit.dropout_timeout),
    .rail_nominal_voltage_i(cfg.limit.rail_nominal_voltage),
    .rail_cfg_i            (cfg.rail),
    .seq_i                 (seq),
    .vr_i                  (vr_i),
    .rail_estimate_i       (rail_estimate),
    .cal_step_i            (cal_step),
    .withheld_i            (withheld),
    .rail_limited_i        (rail_limited),
    .core_alloc_i          (core_alloc),
    .guard_level_i         (guard_level),
    .slow_level_i          (slow_level),
    .activity_i            (activity),
    .trip_level_o          (trip_level),
    .live_above_o          (live_above),
    .package_budget_o      (package_budget),
    .pl1_budget_o          (pl1_budget),
    .pl2_budget_o          (pl2_budget),
    .rail_budget_o         (rail_budget),
    .pl1_power_o           (pl1_power),
    .pl2_power_o           (pl2_power),
    .rail_power_o          (rail_power),
    .rail_voltage_o        (rail_voltage),
    .rail_energy_o         (rail_energy),
    .rail_samples_o        (rail_samples),
    .rail_dropped_o        (rail_dropped),
    .dropout_o             (dropout),
    .rail_trip_o           (rail_trip),
    .rail_guard_o          (rail_guard),
    .binding_o             (binding),
    .done_o                (stage_done[STAGE_LIMITS])
  );

  // THERMAL LIMITER
  hrt_thermal_limiter #(
    .cfg_t  (type(cfg.thermal)),
    .therm_t(therm_t)
  ) u_thermal_limiter (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg.thermal),
    .seq_i            (seq),
    .therm_i          (therm_i),
    .core_alloc_i     (core_alloc),
    .guard_level_i    (guard_level),
    .live_above_i     (live_above),
    .thermal_level_o  (thermal_level),
    .critical_o       (critical),
    .hotspot_temp_o   (hotspot_temp),
    .hotspot_invalid_o(hotspot_invalid),
    .hotspot_over_o   (hotspot_over),
    .hotspot_guard_o  (hotspot_guard),
    .done_o           (thermal_done)
  );

  // ALLOCATOR
  hrt_allocator #(
    .cfg_t(type(cfg.partition))
  ) u_allocator (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg.partition),
    .seq_i           (seq),
    .est_i           (core_est),
    .package_budget_i(package_budget),
    .rail_budget_i   (rail_budget),
    .core_alloc_o    (core_alloc),
    .share_o         (share),
    .rail_limited_o  (rail_limited),
    .min_scaled_o    (min_scaled),
    .min_scaled_flag_o(min_scaled_flag),
    .done_o          (stage_done[STAGE_ALLOCATE])
  );

  // ACTUATOR
  hrt_actuator #(
    .cfg_t(type(cfg.actuator))
  ) u_actuator (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg.actuator),
    .core_part_i       (cfg.partition.core_part),
    .part_enable_i     (cfg.partition.part_enable),
    .seq_i             (seq),
    .emergency_i       (emergency_i),
    .droop_i           (droop),
    .trip_level_i      (trip_level),
    .thermal_level_i   (thermal_level),
    .critical_i        (critical),
    .est_i             (core_est),
    .core_alloc_i      (core_alloc),
    .raise_valid_i     (raise_valid),
    .raise_level_i     (raise_level),
    .grant_valid_i     (grant_valid),
    .grant_i           (grant),
    .pstate_ack_i      (pstate_ack),
    .throttle_o        (throttle),
    .pstate_valid_o    (pstate_valid),
    .pstate_target_o   (pstate_target),
    .pstate_current_o  (pstate_current),
    .slot_pstate_o     (slot_pstate),
    .slow_level_o      (slow_level),
    .target_level_o    (target_level),
    .nonbudget_level_o (nonbudget_level),
    .guard_level_o     (guard_level),
    .avail_o           (avail),
    .emergency_o       (emergency_sync),
    .pstate_timeout_o  (pstate_timeout),
    .done_o            (stage_done[STAGE_ACTUATE])
  );

  // RAMP LIMITER
  hrt_ramp_limiter #(
    .cfg_t(type(cfg.ramp))
  ) u_ramp_limiter (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg.ramp),
    .core_part_i     (cfg.partition.core_part),
    .part_enable_i   (cfg.partition.part_enable),
    .cap_tol_shift_i (cfg.estimator.cap_tol_shift),
    .win_rate_scale_i(win.rate_scale),
    .seq_i           (seq),
    .est_i           (core_est),
    .issue_live_i    (issue_live),
    .activity_i      (activity),
    .droop_i         (droop),
    .slow_level_i    (slow_level),
    .target_level_i  (target_level),
    .pstate_i        (slot_pstate),
    .trip_level_i    (trip_level),
    .raise_valid_o   (raise_valid),
    .raise_level_o   (raise_level),
    .grant_valid_o   (grant_valid),
    .grant_o         (grant),
    .withheld_o      (withheld),
    .charge_count_o  (charge_count),
    .blamed_part_o   (blamed_part),
    .penalized_o     (penalized),
    .penalty_o       (penalty),
    .done_o          (stage_done[STAGE_RAMP])
  );

  // MONITOR
  always_comb begin
    mon_events                = '0;
    mon_events.rail_trip      = rail_trip;
    mon_events.dropout        = dropout;
    mon_events.critical       = critical;
    mon_events.emergency      = emergency_sync;
    mon_events.hotspot_over   = hotspot_over;
    mon_events.hotspot_invalid = hotspot_invalid;
    mon_events.min_scaled     = min_scaled;
    mon_events.penalty        = penalty;
    mon_events.watchdog       = watchdog;
    mon_events.watchdog_stage = watchdog_stage;
    mon_events.commit_applied = commit_applied;
    mon_events.commit_reject  = commit_reject;
    mon_events.reject_code    = reject_code;
    mon_events.pstate_timeout = pstate_timeout;
    mon_events.binding        = binding;
    mon_events.rail_guard     = rail_guard;
    mon_events.hotspot_guard  = hotspot_guard;
    for (int core = 0; core < NUM_CORES; core++) begin
      mon_events.droop[core] = droop[core].droop_event;
      mon_events.fault[core] = droop[core].fault;
    end
  end

  hrt_monitor u_monitor (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .win_interval_i (win.interval),
    .win_core_part_i(win.core_part),
    .seq_i          (seq),
    .reg_req_i      (mon_req),
    .reg_rsp_o      (mon_rsp),
    .events_i       (mon_events),
    .throttle_i     (throttle),
    .stretch_i      (stretch),
    .est_i          (core_est),
    .charge_count_i (charge_count),
    .blamed_part_i  (blamed_part),
    .irq_o          (irq_o)
  );

  // STATUS
  always_comb begin
    status                 = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      status.level[core]        = throttle[core];
      status.slow_level[core]   = slow_level[core];
      status.target_level[core] = target_level[core];
      status.pstate[core]       = pstate_current[core];
      status.estimate[core]     = core_est[core].estimate;
      status.demand[core]       = core_est[core].demand;
      status.budget[core]       = core_alloc[core].budget;
      status.issued[core]       = core_est[core].issued;
      status.sensor_fault[core] = droop[core].fault;
    end
    status.share           = share;
    status.penalized       = penalized;
    status.package_budget  = package_budget;
    status.pl1_budget      = pl1_budget;
    status.pl2_budget      = pl2_budget;
    status.pl1_power       = pl1_power;
    status.pl2_power       = pl2_power;
    status.rail_power      = rail_power;
    status.rail_budget     = rail_budget;
    status.cal_gain        = cal_gain;
    status.cal_offset      = cal_offset;
    status.dropout         = dropout;
    status.hotspot_temp    = hotspot_temp;
    status.hotspot_invalid = hotspot_invalid;
    status.stage_cycles    = stage_cycles;
    status.interval_count  = interval_count;
    status.withheld        = withheld;
    status.min_scaled      = min_scaled_flag;
  end

endmodule
