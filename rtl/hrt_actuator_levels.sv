// Actuator levels: emergency, fast sources, grant application and the slow level.
module hrt_actuator_levels
  import hrt_pkg::*;
(
    input  logic                                    clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    t0_i,
    input  logic                                    emergency_i,
    input  logic                                    critical_i,
    input  level_t                                  emergency_level_i,
    input  level_t                                  droop_level_i,
    input  level_t                                  fault_level_i,
    input  logic    [NUM_PARTS-1:0]                 part_enable_i,
    input  logic    [NUM_CORES-1:0][PART_IDX_W-1:0] core_part_i,
    input  logic    [          7:0]                 stagger_i,
    input  logic    [NUM_CORES-1:0]                 droop_throttle_i,
    input  logic    [NUM_CORES-1:0]                 droop_fault_i,
    input  level_t  [NUM_CORES-1:0]                 trip_level_i,
    input  level_t  [NUM_CORES-1:0]                 thermal_level_i,
    input  logic                                    raise_valid_i,
    input  level_t  [NUM_CORES-1:0]                 raise_level_i,
    input  logic                                    grant_valid_i,
    input  grant_t  [NUM_CORES-1:0]                 grant_i,
    input  pstate_t [NUM_CORES-1:0]                 pstate_current_i,
    input  pstate_t [NUM_CORES-1:0]                 slot_pstate_i,
    input  logic    [NUM_CORES-1:0]                 pstate_valid_i,
    input  logic    [NUM_CORES-1:0][           3:0] high_run_i,
    input  logic    [NUM_CORES-1:0][           3:0] relief_run_i,
    input  logic    [          3:0]                 down_intervals_i,
    input  logic    [          3:0]                 up_intervals_i,
    input  pstate_t [NUM_CORES-1:0]                 firmware_target_i,
    input  level_t  [NUM_CORES-1:0]                 target_level_i,
    input  pstate_t [NUM_CORES-1:0]                 target_pstate_i,
    input  level_t  [NUM_CORES-1:0]                 guard_level_i,
    output level_t  [NUM_CORES-1:0]                 level_o,            // slow and output level
    output level_t  [NUM_CORES-1:0]                 limit_level_o,      // to the stage X search
    output level_t  [NUM_CORES-1:0]                 nonbudget_level_o,
    output logic    [NUM_CORES-1:0]                 level_full_o,
    output logic                                    emergency_o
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

  assign emergency_level = emergency_active ? emergency_level_i : '0;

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
      droop_level = droop_throttle_i[c] ? droop_level_i : '0;
      fault_level = droop_fault_i[c] ? fault_level_i : '0;
      park_level = part_enable_i[core_part_i[c]] ? '0 : LevelMax;

      source_level[c] = max_level(max_level(droop_level, fault_level),
                                  max_level(trip_level_i[c], emergency_level));

      shared_level = max_level(thermal_level_i[c], trip_level_i[c]);
      shared_floor = (guard_level_i[c] == '0) ? '0 : guard_level_i[c] - level_t'(1);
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

  assign limit_level_o = limit_level_q;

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

  assign stagger = (stagger_i == '0) ? stagger_t'(1) : stagger_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      pending_valid_q <= 1'b0;
      applying_q      <= '0;
      apply_active_q  <= 1'b0;
      apply_core_q    <= '0;
      apply_wait_q    <= '0;
    end else begin
      if (t0_i) begin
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
  level_t  [NUM_CORES-1:0] up_level;
  pstate_t                 first_up_pstate;

  // Compensating level of every core, used only when its step up is issued
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      up_level[c] = level_at(level_q[c], pstate_current_i[c], pstate_current_i[c] - pstate_t'(1));
    end
  end

  // STEP UP
  // The step-up decision is made again here from the P-state blocks' registered
  // state. Taking it from their step_up_o would run a path from the configuration
  // through both blocks into level_q, which neither block alone can time.
  logic [NUM_CORES-1:0] step_up;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_step
    // The down request and the target are the P-state block's own
    /* verilator lint_off UNUSEDSIGNAL */
    logic    request;
    pstate_t request_target;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    request_up;

    hrt_actuator_step u_step (
        .high_run_i       (high_run_i[c]),
        .relief_run_i     (relief_run_i[c]),
        .down_intervals_i (down_intervals_i),
        .up_intervals_i   (up_intervals_i),
        .firmware_target_i(firmware_target_i[c]),
        .current_i        (pstate_current_i[c]),
        .level_full_i     (level_full_o[c]),
        .request_o        (request),
        .request_up_o     (request_up),
        .request_target_o (request_target)
    );

    assign step_up[c] = t0_i && !pstate_valid_i[c] && request_up;
  end

  // GRANT CONVERSION
  // At t0 the grant goes to core 0, which may step up in the same cycle, and
  // later grants go to apply_core_q. All three cases are worked out from
  // registers, so t0 and the step-up decision, which arrive late from the
  // configuration, only select a result.
  logic                      later_apply;
  level_t [NUM_CORES-1:0]    grant_floor;
  grant_t                    later_grant;
  level_t [PSTATE_STEPS-1:0] later_drop_at;
  level_t [PSTATE_STEPS-1:0] first_drop_at;
  level_t [PSTATE_STEPS-1:0] first_up_level_at;
  level_t                    later_drop;
  level_t                    first_drop;
  level_t                    first_up_floor;
  level_t                    first_up_drop;

  assign later_apply     = apply_active_q && (apply_wait_q == '0);
  assign first_up_pstate = pstate_current_i[0] - pstate_t'(1);
  assign later_grant     = applying_q[apply_core_q];

  // Each core has its own floor, so no select of the target inputs sits
  // between the search registers and level_q
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      grant_floor[c] = level_at(target_level_i[c], target_pstate_i[c], slot_pstate_i[c]);
    end
  end

  // Grant sizes and the compensating level of core 0 are converted from
  // registers at every P-state, and the slot P-state, a late input, only picks
  // one. Converting after the P-state select put the whole conversion on the
  // path into level_q.
  always_comb begin
    for (int u = 0; u < PSTATE_STEPS; u++) begin
      later_drop_at[u]     = grant_levels(later_grant, pstate_t'(u));
      first_drop_at[u]     = grant_levels(pending_q[0], pstate_t'(u));
      first_up_level_at[u] = level_at(level_q[0], pstate_t'(u), pstate_t'(u) - pstate_t'(1));
    end
  end

  always_comb begin
    later_drop     = later_drop_at[slot_pstate_i[apply_core_q]];
    first_drop     = first_drop_at[slot_pstate_i[0]];
    first_up_drop  = first_drop_at[first_up_pstate];
    first_up_floor = level_at(target_level_i[0], target_pstate_i[0], first_up_pstate);
  end

  // LEVEL UPDATE
  // A granted result is the largest of the lowered level, the sources and the
  // floor. Each candidate is combined with the sources on its own and the
  // floor compare only selects, so the floor and the sources, both late, each
  // meet one compare. A core other than 0 is never granted at t0, so its
  // lowered level is taken from level_q and the late step-up decision stays
  // off that path.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      level_t lift;
      level_t base;
      level_t grant_base;
      level_t drop;
      level_t floor;
      logic   apply;
      level_t lowered;
      level_t lowered_lift;
      level_t floor_lift;
      level_t held;
      lift = max_level(source_level[c], raise_valid_i ? raise_level_i[c] : '0);

      if (!t0_i) begin
        apply = later_apply && (apply_core_q == core_idx_t'(c));
        base  = level_q[c];
        drop  = later_drop;
        floor = grant_floor[c];
      end else if (c == 0) begin
        apply = pending_valid_q;
        base  = step_up[0] ? first_up_level_at[pstate_current_i[0]] : level_q[0];
        drop  = step_up[0] ? first_up_drop : first_drop;
        floor = step_up[0] ? first_up_floor : grant_floor[0];
      end else begin
        apply = 1'b0;
        base  = step_up[c] ? up_level[c] : level_q[c];
        drop  = later_drop;
        floor = grant_floor[c];
      end
      grant_base = (c == 0) ? base : level_q[c];

      lowered      = (grant_base > drop) ? grant_base - drop : '0;
      lowered_lift = max_level(lowered, lift);
      floor_lift   = max_level(floor, lift);
      held         = max_level(base, lift);
      granted[c]   = apply && (grant_base > floor);
      if (!granted[c]) begin
        level_d[c] = held;
      end else begin
        level_d[c] = (floor > lowered) ? floor_lift : lowered_lift;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= {NUM_CORES{LevelMax}};
    end else begin
      level_q <= level_d;
    end
  end

  assign level_o = level_q;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      level_full_o[c] = level_q[c] == LevelMax;
    end
  end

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

  // The grant applied this cycle, if any, and where it converts
  core_idx_t check_core;
  grant_t    check_amount;
  pstate_t   check_pstate;
  level_t    check_drop;

  always_comb begin
    check_core   = apply_core_q;
    check_amount = applying_q[apply_core_q];
    check_pstate = slot_pstate_i[apply_core_q];
    check_drop   = later_drop;
    if (t0_i) begin
      check_core   = '0;
      check_amount = pending_q[0];
      check_pstate = step_up[0] ? first_up_pstate : slot_pstate_i[0];
      check_drop   = step_up[0] ? first_up_drop : first_drop;
    end
  end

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
      drop_before_q         <= check_drop;
      amount_before_q       <= check_amount;
      convert_before_q      <= check_pstate;
      target_slots_before_q <= slots_of(target_level_i[check_core], target_pstate_i[check_core]);
      emergency_before_q    <= emergency_level_i;
      emergency_active_q    <= emergency_active;
      for (int c = 0; c < NUM_CORES; c++) begin
        own_before_q[c] <= emergency_active || droop_fault_i[c] || !part_enable_i[core_part_i[c]];
      end
      guard_before_q <= guard_level_i;
      for (int c = 0; c < NUM_CORES; c++) begin
        slots_before_q[c] <= slots_of(level_q[c], slot_pstate_i[c]);
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_level_checks
    // One cycle is the design figure; the stated bound is four
    emergency_reach_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      emergency_active_q |-> level_o[c] >= emergency_before_q)
    else $error("core %0d missed the emergency level", c);

    demand_cap_below_guard_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !own_before_q[c] && guard_before_q[c] != '0 |-> nonbudget_level_o[c] < guard_before_q[c])
    else $error("shared-resource demand cap of core %0d at or past its guard level", c);

    slots_rise_by_grant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(slots_of(level_q[c], slot_pstate_i[c])) <=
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
`endif

endmodule
