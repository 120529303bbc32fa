// Throttle actuator: level combination, grant application and P-state requests.
module hrt_actuator
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_cfg_t
) (
    input  logic                            clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the actuator, partition and P-state fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                            cfg_i,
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

  typedef logic [CORE_IDX_W-1:0] core_idx_t;
  typedef logic [7:0] stagger_t;
  typedef logic [$clog2(AVAIL_UNIT+1)-1:0] slots_t;

  localparam level_t LevelMax = level_t'(LEVEL_MAX);
  localparam core_idx_t LastCore = core_idx_t'(NUM_CORES - 1);

  function automatic level_t max_level(level_t a, level_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic slots_t slots_of(level_t level, pstate_t pstate);
    return (slots_t'(CAP_FULL) - slots_t'(level)) * (slots_t'(PSTATE_STEPS) - slots_t'(pstate));
  endfunction

  // Lowest level whose slots at P-state to are at most those of level at from
  function automatic level_t level_at(level_t level, pstate_t from, pstate_t to);
    level_t result;
    result = LevelMax;
    for (int candidate = LEVEL_MAX; candidate >= 0; candidate--) begin
      if (slots_of(level_t'(candidate), to) <= slots_of(level, from)) begin
        result = level_t'(candidate);
      end
    end
    return result;
  endfunction

  // Whole levels of a grant at a P-state, rounded down and held at 15
  function automatic level_t grant_levels(grant_t grant, pstate_t pstate);
    level_t result;
    result = '0;
    for (int levels = 1; levels <= LEVEL_MAX; levels++) begin
      if ((GRANT_W + 1)'(levels) * (GRANT_W + 1)'(PSTATE_STEPS - 32'(pstate))
          <= (GRANT_W + 1)'(grant)) begin
        result = level_t'(levels);
      end
    end
    return result;
  endfunction

  // EMERGENCY
  logic emergency_sync;
  logic emergency_active;

  hrt_sync #(
      .ResetValue(1'b0)
  ) u_emergency_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (emergency_i),
      .q_o   (emergency_sync)
  );

  assign emergency_active = emergency_sync || critical_i;
  assign emergency_o      = emergency_sync;

  // FAST SOURCES
  level_t [NUM_CORES-1:0] source_level;
  level_t [NUM_CORES-1:0] limit_level_d;
  level_t [NUM_CORES-1:0] limit_level_q;
  level_t [NUM_CORES-1:0] nonbudget_level_d;
  level_t                 emergency_level;

  assign emergency_level = emergency_active ? cfg_i.emergency_level : '0;

  // The demand cap takes the rail and hotspot levels only down to one level
  // below the guard level, where the core still draws more than its
  // guaranteed portion. Stage X still sees them in full.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      level_t droop_level;
      level_t fault_level;
      level_t park_level;
      level_t shared_level;
      level_t shared_floor;
      level_t own_level;
      droop_level = droop_i[c].throttle ? cfg_i.droop_level : '0;
      fault_level = droop_i[c].fault ? cfg_i.fault_level : '0;
      park_level = cfg_i.part_enable[cfg_i.core_part[c]] ? '0 : LevelMax;

      source_level[c] = max_level(droop_level, fault_level);
      source_level[c] = max_level(source_level[c], trip_level_i[c]);
      source_level[c] = max_level(source_level[c], emergency_level);

      shared_level = max_level(thermal_level_i[c], trip_level_i[c]);
      shared_floor = (guard_level_o[c] == '0) ? '0 : guard_level_o[c] - level_t'(1);
      own_level = max_level(emergency_level, fault_level);
      own_level = max_level(own_level, park_level);

      limit_level_d[c] = max_level(shared_level, own_level);
      nonbudget_level_d[c] = max_level((shared_level < shared_floor) ? shared_level : shared_floor,
                                       own_level);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_level_q     <= {NUM_CORES{LevelMax}};
      nonbudget_level_o <= {NUM_CORES{LevelMax}};
    end else begin
      limit_level_q     <= limit_level_d;
      nonbudget_level_o <= nonbudget_level_d;
    end
  end

  // GRANT APPLICATION
  // Grants latched before a t0 are applied from that t0, core c at
  // t0 + c * stagger. Whatever is left at the following t0 is dropped.
  grant_t    [NUM_CORES-1:0] pending_q;
  logic                      pending_valid_q;
  grant_t    [NUM_CORES-1:0] applying_q;
  logic                      apply_active_q;
  core_idx_t                 apply_core_q;
  stagger_t                  apply_wait_q;
  stagger_t                  stagger;
  logic                      apply_now;
  core_idx_t                 apply_core;
  grant_t                    apply_amount;

  assign stagger = (cfg_i.stagger == '0) ? stagger_t'(1) : cfg_i.stagger;

  always_comb begin
    apply_now    = 1'b0;
    apply_core   = apply_core_q;
    apply_amount = applying_q[apply_core_q];
    if (seq_i.t0) begin
      apply_now    = pending_valid_q;
      apply_core   = '0;
      apply_amount = pending_q[0];
    end else if (apply_active_q && apply_wait_q == '0) begin
      apply_now = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      pending_valid_q <= 1'b0;
      applying_q      <= '0;
      apply_active_q  <= 1'b0;
      apply_core_q    <= '0;
      apply_wait_q    <= '0;
    end else begin
      if (seq_i.t0) begin
        pending_valid_q <= grant_valid_i;
        applying_q      <= pending_q;
        apply_active_q  <= pending_valid_q;
        apply_core_q    <= core_idx_t'(1);
        apply_wait_q    <= stagger - stagger_t'(1);
      end else begin
        if (grant_valid_i) begin
          pending_valid_q <= 1'b1;
        end
        if (apply_active_q) begin
          if (apply_wait_q != '0) begin
            apply_wait_q <= apply_wait_q - stagger_t'(1);
          end else begin
            apply_active_q <= apply_core_q != LastCore;
            apply_core_q   <= apply_core_q + core_idx_t'(1);
            apply_wait_q   <= stagger - stagger_t'(1);
          end
        end
      end
      if (grant_valid_i) begin
        pending_q <= grant_i;
      end
    end
  end

  // SLOW AND OUTPUT LEVEL
  // Any source above the slow level lifts the slow level with it, so the two
  // are one register and only a grant brings it down. A step up raises the
  // level as it is issued, so the core gains slots only by grants.
  level_t  [NUM_CORES-1:0] level_q;
  level_t  [NUM_CORES-1:0] level_d;
  logic    [NUM_CORES-1:0] granted;
  logic    [NUM_CORES-1:0] step_up;
  pstate_t [NUM_CORES-1:0] target_pstate;
  pstate_t [NUM_CORES-1:0] convert_pstate;
  level_t  [NUM_CORES-1:0] base_level;
  level_t                  grant_floor;
  level_t                  grant_drop;

  // Grants convert at the slot P-state, or at the new target in the issue cycle
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      convert_pstate[c] = step_up[c] ? pstate_current_o[c] - pstate_t'(1) : slot_pstate_o[c];
    end
  end

  // Only the core being granted needs its floor and drop
  assign grant_floor = level_at(target_level_o[apply_core], target_pstate[apply_core],
                                convert_pstate[apply_core]);
  assign grant_drop  = grant_levels(apply_amount, convert_pstate[apply_core]);

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      level_t after_grant;
      level_t after_raise;
      base_level[c] = step_up[c]
                    ? level_at(level_q[c], pstate_current_o[c], pstate_current_o[c] - pstate_t'(1))
                    : level_q[c];
      after_grant = base_level[c];
      granted[c]  = apply_now && (apply_core == core_idx_t'(c)) && (base_level[c] > grant_floor);
      if (granted[c]) begin
        after_grant = (base_level[c] > grant_drop) ? base_level[c] - grant_drop : '0;
        after_grant = max_level(after_grant, grant_floor);
      end
      after_raise = raise_valid_i ? max_level(after_grant, raise_level_i[c]) : after_grant;
      level_d[c]  = max_level(after_raise, source_level[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= {NUM_CORES{LevelMax}};
    end else begin
      level_q <= level_d;
    end
  end

  assign throttle_o   = level_q;
  assign slow_level_o = level_q;

  // AVAILABLE SLOTS
  // The product is registered first, so a t0 capture adds the last cycle of
  // the old window while the t0 cycle's own slots start the new one.
  slots_t [NUM_CORES-1:0] slots_q;
  avail_t [NUM_CORES-1:0] window_q;
  avail_t [NUM_CORES-1:0] avail_q;
  logic                   t0_q;

  function automatic avail_t add_saturated(avail_t sum, slots_t slots);
    logic [AVAIL_W:0] total;
    total = {1'b0, sum} + (AVAIL_W + 1)'(slots);
    return total[AVAIL_W] ? '1 : total[AVAIL_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q  <= '0;
      window_q <= '0;
      avail_q  <= '0;
      t0_q     <= 1'b0;
    end else begin
      t0_q <= seq_i.t0;
      for (int c = 0; c < NUM_CORES; c++) begin
        slots_q[c] <= slots_of(level_q[c], pstate_current_o[c]);
        if (t0_q) begin
          window_q[c] <= avail_t'(slots_q[c]);
        end else begin
          window_q[c] <= add_saturated(window_q[c], slots_q[c]);
        end
        if (seq_i.t0) begin
          avail_q[c] <= add_saturated(window_q[c], slots_q[c]);
        end
      end
    end
  end

  assign avail_o = avail_q;

  // P-STATE
  logic [NUM_CORES-1:0] level_full;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      level_full[c] = level_q[c] == LevelMax;
    end
  end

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
      .nonbudget_level_i(limit_level_q),
      .target_level_o   (target_level_o),
      .guard_level_o    (guard_level_o),
      .target_pstate_o  (target_pstate),
      .done_o           (done_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Last cycle's values, kept here so the properties read plainly
  level_t [NUM_CORES-1:0] level_before_q;
  logic   [NUM_CORES-1:0] granted_before_q;
  level_t                 drop_before_q;
  grant_t                 amount_before_q;
  pstate_t                convert_before_q;
  slots_t                 target_slots_before_q;
  level_t                 emergency_before_q;
  logic                   emergency_active_q;
  logic   [NUM_CORES-1:0] own_before_q;  // emergency, fault or park level set
  level_t [NUM_CORES-1:0] guard_before_q;
  slots_t [NUM_CORES-1:0] slots_before_q;  // at the slot P-state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_before_q        <= {NUM_CORES{LevelMax}};
      granted_before_q      <= '0;
      drop_before_q         <= '0;
      amount_before_q       <= '0;
      convert_before_q      <= '0;
      target_slots_before_q <= '0;
      emergency_before_q    <= '0;
      emergency_active_q    <= 1'b0;
      own_before_q          <= '1;
      guard_before_q        <= '0;
      slots_before_q        <= {NUM_CORES{slots_of(LevelMax, '0)}};
    end else begin
      level_before_q        <= level_q;
      granted_before_q      <= granted;
      drop_before_q         <= grant_drop;
      amount_before_q       <= apply_amount;
      convert_before_q      <= convert_pstate[apply_core];
      target_slots_before_q <= slots_of(target_level_o[apply_core], target_pstate[apply_core]);
      emergency_before_q    <= cfg_i.emergency_level;
      emergency_active_q    <= emergency_active;
      for (int c = 0; c < NUM_CORES; c++) begin
        own_before_q[c] <= emergency_active || droop_i[c].fault
                        || !cfg_i.part_enable[cfg_i.core_part[c]];
      end
      guard_before_q <= guard_level_o;
      for (int c = 0; c < NUM_CORES; c++) begin
        slots_before_q[c] <= slots_of(level_q[c], slot_pstate_o[c]);
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_level_checks
    // One cycle is the design figure; the stated bound is four
    emergency_reach_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      emergency_active_q |-> throttle_o[c] >= emergency_before_q)
    else $error("core %0d missed the emergency level", c);

    demand_cap_below_guard_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !own_before_q[c] && guard_before_q[c] != '0 |-> nonbudget_level_o[c] < guard_before_q[c])
    else $error("shared-resource demand cap of core %0d at or past its guard level", c);

    slots_rise_by_grant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(slots_of(level_q[c], slot_pstate_o[c])) <=
        int'(slots_before_q[c]) + (granted_before_q[c] ? int'(amount_before_q) : 0))
    else $error("slots of core %0d rose past its grant", c);

    grant_within_target_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      granted_before_q[c] |-> slots_of(level_q[c], convert_before_q) <= target_slots_before_q)
    else $error("grant took core %0d past the slots of its target", c);

    level_falls_by_grant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_q[c] < level_before_q[c] |->
        granted_before_q[c] && (level_before_q[c] - level_q[c] <= drop_before_q))
    else $error("slow level of core %0d fell without a grant", c);
  end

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

  actuate_within_worst_case_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_busy_q && !done_o |-> stage_age_q <= 8'(WC_ACTUATE))
  else $error("stage X took more than %0d cycles", WC_ACTUATE);
`endif

endmodule
