// Unit testbench for the ramp limiter against a model written from the specification.
module tb_hrt_ramp_limiter;
  import hrt_pkg::*;

  localparam int Window = 192;  // cycles per test window
  localparam int RampStart = 3;  // window cycle of start[STAGE_RAMP]
  localparam int PreLead = PRE_T0_LEAD;
  localparam int WatchdogCycles = 2_000_000;
  localparam int Sixteenths = CAP_FULL;
  localparam int Pairs = NUM_CORES / 2;

  logic                                            clk;
  // Reset is asynchronous in the design and also gates the testbench checks
  /* verilator lint_off SYNCASYNCNET */
  logic                                            rst_n;
  /* verilator lint_on SYNCASYNCNET */

  hrt_cfg_t                                        cfg;
  hrt_win_t                                        win;
  hrt_seq_t                                        seq;
  hrt_core_est_t  [ NUM_CORES-1:0]                 est;
  count_t         [ NUM_CORES-1:0]                 issue_live;
  logic           [ NUM_CORES-1:0][ACTIVITY_W-1:0] activity;
  hrt_droop_rsp_t [ NUM_CORES-1:0]                 droop;
  level_t         [ NUM_CORES-1:0]                 slow_level;
  level_t         [ NUM_CORES-1:0]                 target_level;
  pstate_t        [ NUM_CORES-1:0]                 pstate;
  level_t         [ NUM_CORES-1:0]                 trip_level;
  logic                                            raise_valid;
  level_t         [ NUM_CORES-1:0]                 raise_level;
  logic                                            grant_valid;
  grant_t         [ NUM_CORES-1:0]                 grant;
  logic                                            withheld;
  logic           [ NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count;
  logic           [ NUM_CORES-1:0][PART_IDX_W-1:0] blamed_part;
  logic           [ NUM_PARTS-1:0]                 penalized;
  logic           [ NUM_PARTS-1:0]                 penalty;
  logic                                            done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_ramp_limiter #(
      .cfg_t(hrt_ramp_cfg_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg.ramp),
      .core_part_i     (cfg.partition.core_part),
      .part_enable_i   (cfg.partition.part_enable),
      .cap_tol_shift_i (cfg.estimator.cap_tol_shift),
      .win_rate_scale_i(win.rate_scale),
      .seq_i           (seq),
      .est_i           (est),
      .issue_live_i    (issue_live),
      .activity_i      (activity),
      .droop_i         (droop),
      .slow_level_i    (slow_level),
      .target_level_i  (target_level),
      .pstate_i        (pstate),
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
      .done_o          (done)
  );

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", WatchdogCycles);
  end

  // RANDOM NUMBERS
  // A fixed xorshift keeps every run identical whatever the simulator seed.
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  // CASE BOOKKEEPING
  string case_name;
  int    case_errors;
  int    total_failed;
  int    case_checks;

  task automatic start_case(string name);
    case_name   = name;
    case_errors = 0;
    case_checks = 0;
  endtask

  task automatic fail(string text);
    if (case_errors < 10) $display("  %s: %s (time %0t)", case_name, text, $time);
    case_errors++;
  endtask

  task automatic check_int(string what, int got, int want);
    case_checks++;
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
  endtask

  task automatic end_case(int min_checks = 1);
    if (case_checks < min_checks) begin
      fail($sformatf("only %0d checks ran, expected at least %0d", case_checks, min_checks));
    end
    if (case_errors == 0) begin
      $display("RESULT %s PASS %0d checks", case_name, case_checks);
    end else begin
      $display("RESULT %s FAIL %0d mismatches in %0d checks", case_name, case_errors, case_checks);
      total_failed++;
    end
  endtask

  // REFERENCE MODEL
  // Usage is ceil(count * scale / 2^20) sixteenths, at most 16. The rounding
  // excess ceil(usage) - usage is charged in 1/16 steps rounded up, and the
  // charge sum is rounded up to whole sixteenths before it is taken from the step.
  int model_pointer[NUM_PARTS];
  int model_rotate;  // first pair of pass 2 and the trim

  typedef struct {
    int level[NUM_CORES];    // slow level after the decreases
    int grant[NUM_CORES];    // grants after the trim
    int prefix[NUM_CORES];   // grants of the cores before, in pass 2 order
    int budget;
    bit withheld;
    int pointer[NUM_PARTS];
    int rotate;              // start of the next stage R
  } ramp_result_t;

  function automatic longint product_of(int count, int scale);
    return longint'(count) * longint'(scale);
  endfunction

  function automatic int usage_model(int count, int scale);
    longint product = product_of(count, scale);
    longint whole = (product + (64'd1 << RATE_SCALE_FRAC) - 1) >> RATE_SCALE_FRAC;
    return (whole > Sixteenths) ? Sixteenths : int'(whole);
  endfunction

  // Excess in 1/256 of a core: ceil(16 * (ceil(u) - u))
  function automatic int excess_model(int count, int scale);
    longint product = product_of(count, scale);
    longint unit_frac = 64'd1 << RATE_SCALE_FRAC;
    longint rest;
    if (product % unit_frac == 0 || product >= longint'(Sixteenths) * unit_frac) return 0;
    rest = unit_frac - (product % unit_frac);
    return int'((rest * 16 + unit_frac - 1) / unit_frac);
  endfunction

  function automatic int budget_model(int step, int charge_sum);
    int whole = (charge_sum + 15) / 16;
    return (step > whole) ? step - whole : 0;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Band reclaim level of stage R and the clamp: the largest level whose slots S
  // keep v = 8 x min(16, usage + headroom) below S - (S >> (shift + 1)), else 0
  function automatic int band_reclaim_model(int used, int headroom, int pstate, int shift);
    int v = 8 * min2(Sixteenths, used + headroom);
    int level = 0;
    for (int candidate = 0; candidate <= LEVEL_MAX; candidate++) begin
      int slots = (Sixteenths - candidate) * (8 - pstate);
      if (v < slots - (slots >> (shift + 1))) level = candidate;
    end
    return level;
  endfunction

  // Band of a window as the estimator reads it, from the issued count and the
  // available slots, both summed over the window
  function automatic band_e band_model(longint issued, longint avail, int shift);
    longint x = 3 * avail;
    longint under_limit = x - 2 * (x >> shift);
    if (avail == 0) return BAND_HELD;
    if (128 * issued >= x - (x >> (shift + 1))) return BAND_FILLED;
    if (under_limit > 0 && 128 * issued < under_limit) return BAND_UNDER;
    return BAND_HELD;
  endfunction

  // Band of a window at one level and P-state for a core that issues the
  // given count, with every cycle at that level
  function automatic band_e band_at_level(int level, int pstate, longint issued, int shift);
    return band_model(issued, longint'(Window) * (Sixteenths - level) * (8 - pstate), shift);
  endfunction

  // B of commit check code 8
  function automatic int band_share(int shift);
    return (shift < 3) ? (1 << (3 - shift)) : 1;
  endfunction

  // Charge in 1/16 of a sixteenth: slots above usage count twice, plus the excess
  function automatic int charge_model(int level, int pstate, int used, int excess);
    return 2 * max2(0, (Sixteenths - level) * (8 - pstate) - 8 * used) + excess;
  endfunction

  function automatic ramp_result_t ramp_model(int slow[NUM_CORES], int target[NUM_CORES],
                                              int issued[NUM_CORES], band_e band[NUM_CORES],
                                              int pstate_of[NUM_CORES], hrt_cfg_t c, int scale,
                                              bit pen[NUM_PARTS]);
    ramp_result_t r;
    int room[NUM_CORES];
    int left[NUM_PARTS];
    int charges = 0;
    int pool = 0;
    int budget_left;
    int total = 0;
    int first_cut;
    for (int core = 0; core < NUM_CORES; core++) begin
      int cap = Sixteenths - slow[core];
      int target_cap = Sixteenths - target[core];
      int used = usage_model(issued[core], scale);
      int new_cap = min2(cap, target_cap);
      if (band[core] == BAND_UNDER)
        new_cap = min2(new_cap, Sixteenths - band_reclaim_model(
                       used, c.ramp.ramp_headroom, pstate_of[core], c.estimator.cap_tol_shift));
      r.level[core] = Sixteenths - new_cap;
      charges += charge_model(r.level[core], pstate_of[core], used,
                              excess_model(issued[core], scale));
      room[core] = (band[core] == BAND_FILLED && new_cap < target_cap) ?
          min2(c.ramp.core_rate_limit, target_cap - new_cap) : 0;
      r.grant[core] = 0;
    end
    r.budget = budget_model(c.ramp.ramp_step, charges);

    // Pass 1, round robin inside every partition
    for (int part = 0; part < NUM_PARTS; part++) begin
      left[part] = pen[part] ? (c.ramp.part_allowance[part] >> c.ramp.penalty_shift) : c.ramp.part_allowance[part];
      r.pointer[part] = model_pointer[part];
      for (int step = 0; step < NUM_CORES; step++) begin
        int core = (model_pointer[part] + step) % NUM_CORES;
        if (c.partition.core_part[core] == part && room[core] > 0 && left[part] > 0) begin
          int given = min2(room[core], left[part]);
          r.grant[core] = given;
          room[core] -= given;
          left[part] -= given;
          r.pointer[part] = (core + 1) % NUM_CORES;
        end
      end
      if (c.partition.part_enable[part]) pool += left[part];
    end

    // Pass 2 and the budget, pair by pair from the rotating start
    budget_left = r.budget;
    r.withheld  = 1'b0;
    first_cut   = -1;
    for (int position = 0; position < NUM_CORES; position++) begin
      int core = (2 * model_rotate + position) % NUM_CORES;
      int part = c.partition.core_part[core];
      int wanted = r.grant[core];
      if (!pen[part] && c.partition.part_enable[part]) begin
        int extra = min2(room[core], pool);
        pool -= extra;
        wanted += extra;
      end
      r.grant[core] = min2(wanted, budget_left);
      if (r.grant[core] < wanted && !r.withheld) first_cut = core / 2;
      if (r.grant[core] < wanted) r.withheld = 1'b1;
      budget_left -= r.grant[core];
      r.prefix[core] = total;
      total += r.grant[core];
    end

    // Next start: the first pair cut, unless that is the start pair
    if (r.withheld && first_cut != model_rotate) r.rotate = first_cut;
    else r.rotate = (model_rotate + 1) % Pairs;
    return r;
  endfunction

  // Clamp at the boundary: levels, budget and the trimmed grants
  typedef struct {
    int level[NUM_CORES];
    int budget;
    int grant[NUM_CORES];
    bit cut;
  } clamp_result_t;

  function automatic clamp_result_t clamp_model(int slow[NUM_CORES], int live[NUM_CORES],
                                                int pstate_of[NUM_CORES], bit tripped[NUM_CORES],
                                                hrt_cfg_t c, bit use_grants,
                                                ramp_result_t pending);
    clamp_result_t r;
    int charges = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      int used = usage_model(live[core], c.ramp.rate_scale);
      r.level[core] = max2(slow[core], band_reclaim_model(used, c.ramp.ramp_headroom,
                                                          pstate_of[core],
                                                          c.estimator.cap_tol_shift));
      charges += charge_model(r.level[core], pstate_of[core], used,
                              excess_model(live[core], c.ramp.rate_scale));
    end
    r.budget = budget_model(c.ramp.ramp_step, charges);
    r.cut = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!use_grants || tripped[core]) begin
        r.grant[core] = 0;
      end else begin
        r.grant[core] = min2(pending.grant[core], max2(0, r.budget - pending.prefix[core]));
        if (r.grant[core] < pending.grant[core]) r.cut = 1'b1;
      end
    end
    return r;
  endfunction

  // DRIVER STATE
  // The testbench plays the actuator and the cores. A raise seen in cycle k
  // takes effect in cycle k + 1, and grants latched at grant_valid are applied
  // all at once at the next t0, never below the target level.
  int slow_model[NUM_CORES];
  int target_model[NUM_CORES];
  int latched_grant[NUM_CORES];
  bit raise_due;
  int raise_due_level[NUM_CORES];

  // Core model: load in sixteenths of peak, issue = min(load, cap) * 3 / 16 a cycle
  bit closed_loop;
  int load[NUM_CORES];
  int issue_acc[NUM_CORES];  // sixteenths of an instruction
  int window_issue[NUM_CORES];  // completed window
  int avail_acc[NUM_CORES];  // slots, (16 - level) x (8 - P-state) a cycle
  band_e window_band[NUM_CORES];

  // Directed inputs when the core model is off
  int plan_issued[NUM_CORES];
  band_e plan_band[NUM_CORES];
  int plan_live[NUM_CORES];
  int plan_target[NUM_CORES];
  int plan_pstate[NUM_CORES];
  int late_pstate[NUM_CORES];  // the plan from t0 - 3 on when late_pstate_on
  bit late_pstate_on;
  int plan_trip[NUM_CORES];  // trip level held through the window

  // Window results seen at the ports
  int seen_ramp_raise[NUM_CORES];
  bit seen_ramp_raise_valid;
  int seen_done_cycle;
  int seen_clamp_raise[NUM_CORES];
  int seen_clamp_cycle;
  int seen_grant[NUM_CORES];  // levels
  int seen_grant_slots[NUM_CORES];
  int seen_grant_cycle;
  int seen_grant_count;
  int seen_raise_count;
  bit seen_withheld;

  // Checks of the step invariant
  int invariant_windows;
  int invariant_fails;
  longint closest_margin;  // least bound less issue seen
  longint previous_issue_total;
  bit previous_valid;
  bit check_invariant;

  task automatic push_levels();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_level[core]   = level_t'(slow_model[core]);
      target_level[core] = level_t'(target_model[core]);
      pstate[core]       = pstate_t'(plan_pstate[core]);
      trip_level[core]   = level_t'(plan_trip[core]);
    end
  endtask

  // One clock cycle: settle, let the actuator model act on the last outputs,
  // advance the core model and drive the new inputs.
  task automatic tick();
    @(negedge clk);
    #1;
    if (raise_due) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        slow_model[core] = max2(slow_model[core], raise_due_level[core]);
      end
      raise_due = 1'b0;
    end
    if (raise_valid) begin
      raise_due = 1'b1;
      for (int core = 0; core < NUM_CORES; core++) raise_due_level[core] = int'(raise_level[core]);
    end
    if (closed_loop) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        int cap = Sixteenths - slow_model[core];
        issue_acc[core] += 3 * min2(load[core], cap);
        avail_acc[core] += cap * (8 - plan_pstate[core]);
        issue_live[core] = count_t'(issue_acc[core] / Sixteenths);
      end
    end
    push_levels();
  endtask

  task automatic pulse_clear();
    seq.t0     = 1'b0;
    seq.pre_t0 = 1'b0;
    seq.start  = '0;
    seq.abort  = 1'b0;
  endtask

  function automatic hrt_cfg_t default_cfg();
    hrt_cfg_t c;
    c                   = '0;
    c.sequencer.interval          = interval_t'(Window);
    c.estimator.cap_tol_shift     = 3'd3;
    c.ramp.rate_scale        = 16'((64'd16 << RATE_SCALE_FRAC) / (3 * Window));
    c.ramp.ramp_step         = 10'd64;
    c.ramp.ramp_headroom     = 4'd1;
    c.ramp.core_rate_limit   = 4'd4;
    c.actuator.stagger           = 8'd1;
    c.ramp.blame_count       = 4'd4;
    c.ramp.blame_intervals   = 4'd8;
    c.ramp.penalty_shift     = 2'd1;
    c.ramp.penalty_intervals = 8'd4;
    for (int part = 0; part < NUM_PARTS; part++) begin
      c.ramp.part_allowance[part] = 8'd128;
      c.partition.part_enable[part]    = 1'b1;
    end
    for (int core = 0; core < NUM_CORES; core++) c.partition.core_part[core] = '0;
    return c;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    pulse_clear();
    est         = '0;
    issue_live  = '0;
    activity    = '0;
    droop       = '0;
    closed_loop = 1'b0;
    raise_due   = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]    = LEVEL_MAX;
      target_model[core]  = 0;
      latched_grant[core] = 0;
      issue_acc[core]     = 0;
      avail_acc[core]     = 0;
      load[core]          = 0;
      plan_issued[core]   = 0;
      plan_band[core]     = BAND_UNDER;
      plan_live[core]     = 0;
      plan_target[core]   = 0;
      plan_pstate[core]   = 0;
      late_pstate[core]   = 0;
      plan_trip[core]     = 0;
    end
    late_pstate_on = 1'b0;
    for (int part = 0; part < NUM_PARTS; part++) model_pointer[part] = 0;
    model_rotate = 0;
    push_levels();
    win            = '0;
    win.interval   = cfg.sequencer.interval;
    win.rate_scale = cfg.ramp.rate_scale;
    win.core_part  = cfg.partition.core_part;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();
  endtask

  // ONE WINDOW
  // Cycle 0 is t0. Grants of the last boundary are applied at t0, the ended
  // window's estimate is presented in cycle 1, stage R starts in cycle 3 and
  // may be aborted abort_after cycles later. The clamp runs from pre_t0.
  task automatic run_window(input bit do_ramp, input int abort_after = -1,
                            input bit use_penalty = 1'b1, input int ramp_at = RampStart);
    int                  slow_at_ramp         [NUM_CORES];
    int                  slow_at_clamp        [NUM_CORES];
    int                  issued_now           [NUM_CORES];
    band_e               band_ended           [NUM_CORES];
    int                  live_at_pre          [NUM_CORES];
    int                  pstate_at_clamp      [NUM_CORES];
    int                  pstate_at_deliver    [NUM_CORES];
    bit                  tripped              [NUM_CORES];
    bit                  pen                  [NUM_PARTS];
    ramp_result_t        expected_ramp;
    clamp_result_t       expected_clamp;
    bit                  ramp_ok;
    bit                  use_grants;
    static ramp_result_t pending_ramp;
    static bit           pending_valid = 1'b0;

    seen_ramp_raise_valid = 1'b0;
    seen_done_cycle       = -1;
    seen_clamp_cycle      = -1;
    seen_grant_cycle      = -1;
    seen_grant_count      = 0;
    seen_raise_count      = 0;
    ramp_ok               = 1'b0;

    for (int cycle = 0; cycle < Window; cycle++) begin
      pulse_clear();

      // Boundary: apply grants, capture the window, present the new window set
      if (cycle == 0) begin
        seq.t0 = 1'b1;
        for (int core = 0; core < NUM_CORES; core++) begin
          slow_model[core] = max2(target_model[core], slow_model[core] - latched_grant[core]);
          latched_grant[core] = 0;
        end
        if (closed_loop) begin
          longint total = 0;
          for (int core = 0; core < NUM_CORES; core++) begin
            window_issue[core] = issue_acc[core] / Sixteenths;
            window_band[core]  = band_model(window_issue[core], avail_acc[core],
                                            cfg.estimator.cap_tol_shift);
            total += window_issue[core];
            issue_acc[core] = 0;
            avail_acc[core] = 0;
          end
          if (check_invariant && previous_valid) begin
            longint bound = previous_issue_total + (longint'(cfg.ramp.ramp_step) * 3 * Window) / 16;
            case_checks++;
            invariant_windows++;
            if (bound - total < closest_margin) closest_margin = bound - total;
            if (total > bound) begin
              invariant_fails++;
              fail($sformatf(
                   "window issue %0d above previous %0d plus the step (bound %0d)",
                   total,
                   previous_issue_total,
                   bound
                   ));
            end
          end
          previous_issue_total = total;
          previous_valid = 1'b1;
        end
        push_levels();
      end

      if (cycle == 1) begin
        win.interval   = cfg.sequencer.interval;
        win.rate_scale = cfg.ramp.rate_scale;
        win.core_part  = cfg.partition.core_part;
        for (int core = 0; core < NUM_CORES; core++) begin
          issued_now[core] = closed_loop ? window_issue[core] : plan_issued[core];
          band_ended[core] = closed_loop ? window_band[core] : plan_band[core];
          est[core].issued = count_t'(issued_now[core]);
          est[core].band   = band_ended[core];
          if (!closed_loop) target_model[core] = plan_target[core];
        end
        push_levels();
      end

      if (do_ramp && cycle == ramp_at) begin
        seq.start[STAGE_RAMP] = 1'b1;
        for (int core = 0; core < NUM_CORES; core++) slow_at_ramp[core] = slow_model[core];
        for (int part = 0; part < NUM_PARTS; part++) pen[part] = use_penalty && penalized[part];
        expected_ramp = ramp_model(slow_at_ramp, target_model, issued_now, band_ended,
                                   plan_pstate, cfg, int'(win.rate_scale), pen);
      end
      if (do_ramp && abort_after >= 0 && cycle == ramp_at + abort_after) begin
        seq.abort = 1'b1;
      end

      if (!closed_loop && cycle == Window - PreLead - 1) begin
        for (int core = 0; core < NUM_CORES; core++) issue_live[core] = count_t'(plan_live[core]);
      end

      if (cycle == Window - PreLead) begin
        seq.pre_t0 = 1'b1;
        for (int core = 0; core < NUM_CORES; core++) begin
          slow_at_clamp[core]   = slow_model[core];
          live_at_pre[core]     = int'(issue_live[core]);
          pstate_at_clamp[core] = int'(pstate[core]);
        end
        use_grants = pending_valid;
      end

      // A P-state change after the clamp read, seen by the delivery only
      if (late_pstate_on && cycle == Window - 3) begin
        for (int core = 0; core < NUM_CORES; core++) plan_pstate[core] = late_pstate[core];
        push_levels();
      end
      if (cycle == Window - 2) begin
        for (int core = 0; core < NUM_CORES; core++) pstate_at_deliver[core] = int'(pstate[core]);
      end

      tick();

      // Outputs now seen belong to the next cycle
      if (raise_valid) begin
        seen_raise_count++;
        if (cycle + 1 < Window - PreLead) begin
          seen_ramp_raise_valid = 1'b1;
          for (int core = 0; core < NUM_CORES; core++)
          seen_ramp_raise[core] = int'(raise_level[core]);
        end else begin
          seen_clamp_cycle = cycle + 1;
          for (int core = 0; core < NUM_CORES; core++)
          seen_clamp_raise[core] = int'(raise_level[core]);
        end
      end
      if (done) begin
        seen_done_cycle = cycle + 1;
        seen_withheld   = withheld;
        ramp_ok         = 1'b1;
        pending_ramp    = expected_ramp;
        pending_valid   = 1'b1;
        for (int part = 0; part < NUM_PARTS; part++)
        model_pointer[part] = expected_ramp.pointer[part];
        model_rotate = expected_ramp.rotate;
      end
      if (grant_valid) begin
        seen_grant_count++;
        seen_grant_cycle = cycle + 1;
        // Grants come in slots at the P-state of their delivery cycle
        for (int core = 0; core < NUM_CORES; core++) begin
          seen_grant_slots[core] = int'(grant[core]);
          seen_grant[core]       = int'(grant[core]) / (8 - pstate_at_deliver[core]);
          latched_grant[core]    = seen_grant[core];
        end
      end
    end

    // Checks of stage R
    if (do_ramp && abort_after < 0) begin
      check_int("R done seen", int'(seen_done_cycle >= 0), 1);
      if (seen_done_cycle - ramp_at > WC_RAMP) begin
        fail($sformatf("R took %0d cycles", seen_done_cycle - ramp_at));
      end
      check_int("R raise seen", int'(seen_ramp_raise_valid), 1);
      for (int core = 0; core < NUM_CORES; core++) begin
        check_int($sformatf("R level of core %0d", core), seen_ramp_raise[core], max2(
                  expected_ramp.level[core], 0));
      end
      check_int("withheld after R", int'(seen_withheld), int'(expected_ramp.withheld));
    end else if (do_ramp) begin
      check_int("done after abort", int'(seen_done_cycle >= 0), 0);
    end

    // Checks of the clamp and the delivery
    for (int core = 0; core < NUM_CORES; core++) tripped[core] = plan_trip[core] != 0;
    expected_clamp = clamp_model(slow_at_clamp, live_at_pre, pstate_at_clamp, tripped, cfg,
                                 use_grants, pending_ramp);
    check_int("clamp raise cycle", seen_clamp_cycle, Window - 3);
    for (int core = 0; core < NUM_CORES; core++) begin
      check_int($sformatf("clamp level of core %0d", core), seen_clamp_raise[core],
                expected_clamp.level[core]);
    end
    check_int("grant_valid count", seen_grant_count, 1);
    check_int("grant_valid cycle", seen_grant_cycle, Window - 1);
    begin
      int sum = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        check_int($sformatf("grant slots of core %0d", core), seen_grant_slots[core],
                  expected_clamp.grant[core] * (8 - pstate_at_deliver[core]));
        if (seen_grant[core] > cfg.ramp.core_rate_limit)
          fail($sformatf("grant of core %0d above rate", core));
        sum += seen_grant[core];
      end
      if (sum > expected_clamp.budget)
        fail($sformatf("grant sum %0d above step less slack %0d", sum, expected_clamp.budget));
    end
    if (use_grants && expected_clamp.cut) check_int("withheld after a trim", int'(withheld), 1);
    pending_valid = 1'b0;
  endtask

  // CASES
  task automatic case_decrease_to_target();
    start_case("decrease_to_target");
    cfg = default_cfg();
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 0;
      plan_target[core]  = core % 16;
      plan_band[core] = BAND_FILLED;
      plan_issued[core]  = 3 * Window;
      plan_live[core]    = 3 * (Window - PreLead);
    end
    run_window(1'b0);
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      check_int($sformatf("slow level of core %0d after R", core), seen_ramp_raise[core],
                core % 16);
    end
    end_case(64);
  endtask

  task automatic case_reclaim();
    start_case("reclaim_to_usage");
    cfg               = default_cfg();
    cfg.ramp.ramp_headroom = 4'd2;
    cfg.ramp.ramp_step     = 10'd96;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      plan_target[core] = 0;
      plan_band[core]   = BAND_UNDER;
      // Usage from 0 to 15 sixteenths, with a partial count on odd cores
      plan_issued[core] = ((core % 16) * 3 * Window) / 16 + (core % 2);
      plan_live[core]   = plan_issued[core];
    end
    run_window(1'b0);
    // The clamp of that window has already lowered the caps, so stage R
    // starts again from caps of 16 and 4
    for (int core = 0; core < NUM_CORES; core++) slow_model[core] = (core < 16) ? 0 : 12;
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      int used = (core % 16) + (core % 2);
      int level = max2((core < 16) ? 0 : 12, band_reclaim_model(used, 2, 0, 3));
      check_int($sformatf("reclaimed level of core %0d", core), seen_ramp_raise[core], level);
    end
    // Headroom 0 keeps an idle core at one sixteenth
    cfg.ramp.ramp_headroom = 4'd0;
    for (int core = 0; core < NUM_CORES; core++) begin
      plan_issued[core] = 0;
      plan_live[core]   = 0;
    end
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      check_int($sformatf("idle level of core %0d", core), seen_ramp_raise[core], 15);
    end
    end_case(100);
  endtask

  // Under cores at tolerances 1/4, 1/8 and 1/16 with one sixteenth of
  // headroom. Cores 0 to 15 run at P-state 0 and cores 16 to 31 at P-state 3,
  // core c with a usage of c mod 16 sixteenths. A core that issues its usage
  // plus headroom at the reclaimed level must not read filled there, unless
  // that level is 0, and must read filled one level further down.
  task automatic case_band_reclaim();
    // Usage 6 worked by hand for shifts 2, 3 and 4, at P-states 0 and 3
    int usage_six_level[3][2] = '{'{7, 3}, '{8, 4}, '{8, 4}};
    start_case("band_reclaim");
    cfg = default_cfg();
    cfg.ramp.ramp_headroom = 4'd1;
    cfg.ramp.ramp_step     = 10'd400;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      plan_target[core] = 0;
      plan_band[core]   = BAND_UNDER;
      plan_pstate[core] = (core < 16) ? 0 : 3;
      plan_issued[core] = ((core % 16) * 3 * Window) / 16;
      plan_live[core]   = plan_issued[core];
    end
    run_window(1'b0);
    for (int shift = 2; shift <= 4; shift++) begin
      cfg.estimator.cap_tol_shift = 3'(shift);
      for (int core = 0; core < NUM_CORES; core++) slow_model[core] = 0;
      run_window(1'b1);
      for (int core = 0; core < NUM_CORES; core++) begin
        int     pstate = plan_pstate[core];
        int     level = seen_ramp_raise[core];
        longint demand = longint'(min2(Sixteenths, core % 16 + 1)) * 3 * Window / 16;
        check_int($sformatf("shift %0d band level of core %0d", shift, core), level,
                  band_reclaim_model(core % 16, 1, pstate, shift));
        if (level != 0) begin
          check_int($sformatf("shift %0d core %0d filled at its level", shift, core),
                    int'(band_at_level(level, pstate, demand, shift) == BAND_FILLED), 0);
        end
        if (level != LEVEL_MAX) begin
          check_int($sformatf("shift %0d core %0d filled one level down", shift, core),
                    int'(band_at_level(level + 1, pstate, demand, shift) == BAND_FILLED), 1);
        end
      end
      check_int($sformatf("shift %0d level of core 6", shift), seen_ramp_raise[6],
                usage_six_level[shift-2][0]);
      check_int($sformatf("shift %0d level of core 22", shift), seen_ramp_raise[22],
                usage_six_level[shift-2][1]);
    end
    end_case(250);
  endtask

  // Cores 3n are held, 3n + 1 filled and 3n + 2 under, all at level 8 with
  // target 0. Held and under cores used 2 sixteenths, filled cores their cap.
  // The held core keeps its level and gets no grant, the filled core gets the
  // rate limit and the under core is reclaimed to level 12 with no grant.
  task automatic case_band_held_filled();
    start_case("band_held_filled");
    cfg = default_cfg();
    cfg.ramp.ramp_step = 10'd400;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      plan_target[core] = 0;
      plan_band[core]   = (core % 3 == 0) ? BAND_HELD : (core % 3 == 1) ? BAND_FILLED : BAND_UNDER;
      plan_issued[core] = (((core % 3 == 1) ? 8 : 2) * 3 * Window) / 16;
      plan_live[core]   = (((core % 3 == 1) ? 8 : 2) * 3 * (Window - PreLead)) / 16;
    end
    run_window(1'b0);
    for (int core = 0; core < NUM_CORES; core++) slow_model[core] = 8;
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      int want_level = (core % 3 == 2) ? 12 : 8;
      int want_grant = (core % 3 == 1) ? 4 : 0;
      check_int($sformatf("R level of core %0d", core), seen_ramp_raise[core], want_level);
      check_int($sformatf("grant of core %0d", core), seen_grant[core], want_grant);
    end
    end_case(64);
  endtask

  // A core that issues one instruction a cycle has a usage of 6 sixteenths.
  // At headroom 0 and tolerance 1/8 it is reclaimed to level 9, a cap of 7.
  // A cap of 6 would leave it filled.
  task automatic case_one_slot();
    longint usage_count = 6 * 3 * Window / 16;
    start_case("band_one_slot");
    cfg = default_cfg();
    cfg.ramp.ramp_headroom = 4'd0;
    cfg.ramp.ramp_step     = 10'd400;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      plan_target[core] = 0;
      plan_band[core]   = BAND_UNDER;
      plan_issued[core] = Window;
      plan_live[core]   = Window - PreLead;
    end
    run_window(1'b0);
    for (int core = 0; core < NUM_CORES; core++) slow_model[core] = 0;
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      check_int($sformatf("level of core %0d", core), seen_ramp_raise[core], 9);
    end
    check_int("issue of one a cycle filled at level 9",
              int'(band_at_level(9, 0, Window, 3) == BAND_FILLED), 0);
    check_int("usage of 6 filled at level 9",
              int'(band_at_level(9, 0, usage_count, 3) == BAND_FILLED), 0);
    check_int("usage of 6 filled at level 10",
              int'(band_at_level(10, 0, usage_count, 3) == BAND_FILLED), 1);
    end_case(35);
  endtask

  // Core c runs at P-state c mod 8 and level 4. Even cores use every slot and
  // read as filled, so neither stage R nor the clamp may raise them. Odd
  // cores are idle and under. The clamp of the first window lowers them to the
  // band level of one sixteenth of headroom at their own P-state, and stage R
  // keeps them there.
  task automatic case_clamp_pstate();
    // Idle levels worked by hand at shift 3 for P-states 1, 3, 5 and 7
    int idle_level[4] = '{14, 14, 13, 7};
    start_case("clamp_at_pstate");
    cfg = default_cfg();
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      int slots = 12 * (8 - core % 8);
      slow_model[core]   = 4;
      plan_pstate[core]  = core % 8;
      plan_target[core]  = 4;
      plan_band[core]    = (core % 2 == 0) ? BAND_FILLED : BAND_UNDER;
      plan_issued[core]  = (core % 2 == 0) ? (3 * Window * slots) / 128 : 0;
      plan_live[core]    = (core % 2 == 0) ? (3 * (Window - PreLead) * slots) / 128 : 0;
    end
    run_window(1'b0);
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      int want = (core % 2 == 0) ? 4 : idle_level[(core % 8) / 2];
      check_int($sformatf("R level of core %0d", core), seen_ramp_raise[core], want);
      check_int($sformatf("clamp level of core %0d", core), seen_clamp_raise[core], want);
    end
    end_case(64);
  endtask

  // Every core issues 5.4 sixteenths a cycle, so its usage so far at pre_t0
  // is 6. At headroom 0 the clamp lowers it to its band level, where a window
  // at the same rate must not read filled, and where a usage of 6 reads
  // filled one level further down. Cores 0 to 15 run at P-state 0 and cores
  // 16 to 31 at P-state 3.
  task automatic case_clamp_band();
    // Levels worked by hand for shifts 3 and 4, at P-states 0 and 3
    int     band_level_of[2][2] = '{'{9, 5}, '{9, 6}};
    longint rate_count = 54 * 3 * Window / 160;
    longint usage_count = 6 * 3 * Window / 16;
    start_case("clamp_band");
    cfg = default_cfg();
    cfg.ramp.ramp_headroom = 4'd0;
    cfg.ramp.ramp_step     = 10'd400;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      plan_target[core] = 0;
      plan_band[core]   = BAND_HELD;
      plan_pstate[core] = (core < 16) ? 0 : 3;
      plan_issued[core] = int'(rate_count);
      plan_live[core]   = 54 * 3 * (Window - PreLead) / 160;
    end
    check_int("usage so far", usage_model(plan_live[0], int'(cfg.ramp.rate_scale)), 6);
    for (int shift = 3; shift <= 4; shift++) begin
      cfg.estimator.cap_tol_shift = 3'(shift);
      for (int core = 0; core < NUM_CORES; core++) slow_model[core] = 0;
      run_window(1'b0);
      for (int core = 0; core < NUM_CORES; core++) begin
        int pstate = plan_pstate[core];
        int level = seen_clamp_raise[core];
        check_int($sformatf("shift %0d clamped level of core %0d", shift, core), level,
                  band_level_of[shift-3][(core < 16) ? 0 : 1]);
        check_int($sformatf("shift %0d core %0d filled at its rate", shift, core),
                  int'(band_at_level(level, pstate, rate_count, shift) == BAND_FILLED), 0);
        check_int($sformatf("shift %0d core %0d filled at its usage", shift, core),
                  int'(band_at_level(level, pstate, usage_count, shift) == BAND_FILLED), 0);
        check_int($sformatf("shift %0d core %0d filled one level down", shift, core),
                  int'(band_at_level(level + 1, pstate, usage_count, shift) == BAND_FILLED), 1);
      end
    end
    end_case(250);
  endtask

  // Grants leave in slots at the P-state of the delivery cycle. Odd cores step
  // down after the clamp has read them, so their grants carry fewer slots.
  task automatic case_grant_slots();
    int granted_odd;
    start_case("grant_slots");
    cfg = default_cfg();
    cfg.ramp.ramp_step = 10'd400;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      int slots = 8 * (8 - core % 8);
      slow_model[core]   = 8;
      plan_pstate[core]  = core % 8;
      late_pstate[core]  = (core % 2 == 1 && core % 8 != 7) ? core % 8 + 1 : core % 8;
      plan_target[core]  = 0;
      plan_band[core] = BAND_FILLED;
      plan_issued[core]  = (3 * Window * slots) / 128;
      plan_live[core]    = (3 * (Window - PreLead) * slots) / 128;
    end
    run_window(1'b0);
    late_pstate_on = 1'b1;
    run_window(1'b1);
    late_pstate_on = 1'b0;
    granted_odd = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core % 2 == 1 && seen_grant[core] != 0) granted_odd++;
      // Each granted level carries 8 - p slots, p read in cycle t0 - 2
      check_int($sformatf("slots of core %0d", core), seen_grant_slots[core],
                seen_grant[core] * (8 - late_pstate[core]));
    end
    if (granted_odd == 0) fail("no odd core was granted");
    run_window(1'b1);
    end_case(64);
  endtask

  // Every core cap-limited at one level, its target and usage in sixteenths
  task automatic plan_every_core(int level, int target, int used);
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = level;
      plan_target[core]  = target;
      plan_band[core] = BAND_FILLED;
      plan_issued[core]  = (used * 3 * Window) / 16;
      plan_live[core]    = (used * 3 * (Window - PreLead)) / 16;
    end
  endtask

  // Cores 0 to 7 carry a rail trip level through the window, so they get no
  // grant at its end, and the cores after them keep the grants of stage R.
  task automatic case_trip_hold();
    start_case("trip_hold");
    cfg = default_cfg();
    cfg.ramp.ramp_step = 10'd200;
    reset_dut();
    plan_every_core(8, 0, 8);
    for (int core = 0; core < 8; core++) plan_trip[core] = 15;
    run_window(1'b0);
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      check_int($sformatf("grant of core %0d", core), seen_grant[core], (core < 8) ? 0 : 4);
    end
    end_case(32);
  endtask

  // Partition 1 holds cores 8 to 11, all cap-limited with room, allowance 4
  task automatic case_round_robin();
    int winner[3];
    start_case("round_robin_partition");
    cfg = default_cfg();
    for (int part = 0; part < NUM_PARTS; part++) cfg.ramp.part_allowance[part] = 8'd0;
    cfg.ramp.part_allowance[1] = 8'd4;
    for (int core = 8; core < 12; core++) cfg.partition.core_part[core] = 3'd1;
    cfg.ramp.ramp_step = 10'd96;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 8;
      plan_target[core]  = 0;
      plan_band[core]    = (core >= 8 && core < 12) ? BAND_FILLED : BAND_UNDER;
      plan_issued[core]  = (core >= 8 && core < 12) ? Window : 0;
      plan_live[core]    = (core >= 8 && core < 12) ? (Window - PreLead) : 0;
    end
    run_window(1'b0);
    for (int interval = 0; interval < 3; interval++) begin
      run_window(1'b1);
      winner[interval] = -1;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (seen_grant[core] != 0) begin
          if (winner[interval] != -1)
            fail($sformatf("two cores granted in interval %0d", interval));
          winner[interval] = core;
          check_int("grant size", seen_grant[core], 4);
        end
      end
    end
    check_int("first winner", winner[0], 8);
    check_int("second winner", winner[1], 9);
    check_int("third winner", winner[2], 10);
    end_case(100);
  endtask

  // Partition 0 has no allowance of its own, partition 1 has 10 and no
  // eligible core, partition 2 is disabled with 100 that must not be pooled.
  task automatic case_second_pass();
    start_case("allowance_second_pass");
    cfg = default_cfg();
    for (int part = 0; part < NUM_PARTS; part++) cfg.ramp.part_allowance[part] = 8'd0;
    cfg.ramp.part_allowance[1] = 8'd10;
    cfg.ramp.part_allowance[2] = 8'd100;
    cfg.partition.part_enable[2]    = 1'b0;
    cfg.ramp.core_rate_limit   = 4'd3;
    for (int core = 16; core < 24; core++) cfg.partition.core_part[core] = 3'd1;
    cfg.partition.core_part[31] = 3'd2;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 10;
      plan_target[core]  = 0;
      plan_band[core]    = (core < 8) ? BAND_FILLED : BAND_UNDER;
      plan_issued[core]  = (core < 8) ? (6 * 3 * Window) / 16 : 0;
      plan_live[core]    = (core < 8) ? (6 * 3 * (Window - PreLead)) / 16 + 1 : 0;
    end
    run_window(1'b0);
    run_window(1'b1);
    // Pool of 10 at 3 a core in core order: 3, 3, 3, 1
    for (int core = 0; core < NUM_CORES; core++) begin
      int want = (core < 3) ? 3 : (core == 3) ? 1 : 0;
      check_int($sformatf("pass 2 grant of core %0d", core), seen_grant[core], want);
    end
    end_case(100);
  endtask

  task automatic case_rate_limit();
    start_case("core_rate_limit");
    cfg                 = default_cfg();
    cfg.ramp.core_rate_limit = 4'd3;
    cfg.ramp.ramp_step       = 10'd200;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 12;
      plan_target[core]  = (core == 5) ? 10 : 0;
      plan_band[core] = BAND_FILLED;
      plan_issued[core]  = (4 * 3 * Window) / 16;
      plan_live[core]    = plan_issued[core];
    end
    run_window(1'b0);
    run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      int want = (core == 5) ? 2 : 3;
      check_int($sformatf("rate-limited grant of core %0d", core), seen_grant[core], want);
    end
    end_case(64);
  endtask

  // Every core has slack, so the step less the slack cuts the grants from
  // the highest core index down.
  task automatic case_withheld();
    start_case("withheld_by_step");
    cfg               = default_cfg();
    cfg.ramp.ramp_step     = 10'd64;
    cfg.ramp.ramp_headroom = 4'd1;
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 8;
      plan_target[core]  = 0;
      plan_band[core] = BAND_FILLED;
      // Cores 0 to 15 used 6 of a cap of 8, the rest ran at the cap
      plan_issued[core]  = (((core < 16) ? 6 : 8) * 3 * Window) / 16;
      plan_live[core]    = (8 * 3 * (Window - PreLead)) / 16;
    end
    run_window(1'b0);
    run_window(1'b1);
    check_int("withheld", int'(withheld), 1);
    check_int("grant of core 0", seen_grant[0], 4);
    check_int("grant of core 31", seen_grant[31], 0);
    end_case(64);
  endtask

  // Every core is held at level 15 with room 4 at full usage, and the step of
  // 120 less the rounding excess leaves room for about 29 of them. Expected
  // grants follow the rotation rule: from the start pair, every core gets 4
  // until the budget runs short. The next start is the pair of the first core
  // cut, or one pair on when nothing was cut or the start pair was cut.
  // Intervals 8 and 9 run with a step of 0, where the start still moves on.
  task automatic case_rotation();
    int start = 0;
    bit cut_before[NUM_CORES];
    start_case("trim_rotation");
    cfg = default_cfg();
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      plan_target[core]  = 0;
      plan_band[core] = BAND_FILLED;
      plan_issued[core]  = 3 * Window;
      plan_live[core]    = 3 * Window;
      cut_before[core]   = 1'b0;
    end
    run_window(1'b0);
    for (int interval = 0; interval < 20; interval++) begin
      bit zero_step = interval == 8 || interval == 9;
      int left;
      int granted = 0;
      int first_cut = -1;
      cfg.ramp.ramp_step = zero_step ? 10'd0 : 10'd120;
      left = budget_model(cfg.ramp.ramp_step, NUM_CORES * excess_model(3 * Window, cfg.ramp.rate_scale));
      for (int core = 0; core < NUM_CORES; core++) slow_model[core] = 15;
      run_window(1'b1);
      for (int position = 0; position < NUM_CORES; position++) begin
        int core = (2 * start + position) % NUM_CORES;
        int want = min2(cfg.ramp.core_rate_limit, left);
        check_int($sformatf("interval %0d grant of core %0d", interval, core), seen_grant[core],
                  want);
        if (want < cfg.ramp.core_rate_limit && first_cut < 0) first_cut = core / 2;
        if (!zero_step && interval != 10 && seen_grant[core] < cfg.ramp.core_rate_limit) begin
          check_int($sformatf("interval %0d core %0d cut twice in a row", interval, core),
                    int'(cut_before[core]), 0);
        end
        cut_before[core] = seen_grant[core] < cfg.ramp.core_rate_limit;
        left -= want;
        granted += want;
      end
      if (first_cut >= 0 && first_cut != start) start = first_cut;
      else start = (start + 1) % Pairs;
    end
    end_case(20 * NUM_CORES);
  endtask

  task automatic case_abort();
    start_case("abort_no_grants");
    cfg = default_cfg();
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 8;
      plan_target[core]  = 0;
      plan_band[core] = BAND_FILLED;
      plan_issued[core]  = (8 * 3 * Window) / 16;
      plan_live[core]    = (8 * 3 * (Window - PreLead)) / 16;
    end
    run_window(1'b0);
    run_window(1'b1, 20);
    for (int core = 0; core < NUM_CORES; core++) begin
      check_int($sformatf("grant of core %0d after abort", core), seen_grant[core], 0);
    end
    // The next full sequence grants again
    run_window(1'b1);
    begin
      int sum = 0;
      for (int core = 0; core < NUM_CORES; core++) sum += seen_grant[core];
      check_int("grants after a full sequence", int'(sum > 0), 1);
    end
    end_case(64);
  endtask

  // Stage R ends 59 cycles after its start. Started 67 cycles before t0 it
  // ends before pre_t0 and its grants are delivered; one cycle later it ends
  // in the pre_t0 cycle and the boundary carries zero grants.
  task automatic case_late_ramp();
    int sum;
    start_case("late_ramp_boundary");
    cfg = default_cfg();
    reset_dut();
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 8;
      plan_target[core]  = 0;
      plan_band[core] = BAND_FILLED;
      plan_issued[core]  = (8 * 3 * Window) / 16;
      plan_live[core]    = (8 * 3 * (Window - PreLead)) / 16;
    end
    run_window(1'b0);
    run_window(1'b1, -1, 1'b1, Window - 67);
    sum = 0;
    for (int core = 0; core < NUM_CORES; core++) sum += seen_grant[core];
    check_int("grants of an R ending before pre_t0", int'(sum > 0), 1);
    run_window(1'b1, -1, 1'b1, Window - 66);
    sum = 0;
    for (int core = 0; core < NUM_CORES; core++) sum += seen_grant[core];
    check_int("grants of an R ending at pre_t0", sum, 0);
    end_case(64);
  endtask

  task automatic case_random_stage(int windows);
    start_case("random_stage_r");
    cfg = default_cfg();
    reset_dut();
    for (int window = 0; window < windows; window++) begin
      // New policy now and then, always legal for the commit check
      if (window % 8 == 0) begin
        cfg.ramp.ramp_headroom   = 4'(rand_range(0, 3));
        cfg.estimator.cap_tol_shift = 3'(rand_range(0, 7));
        cfg.ramp.ramp_step       = 10'(rand_range(
            32 * (cfg.ramp.ramp_headroom + 1 + band_share(cfg.estimator.cap_tol_shift)), 400));
        cfg.ramp.core_rate_limit = 4'(rand_range(1, 15));
        for (int part = 0; part < NUM_PARTS; part++) begin
          cfg.ramp.part_allowance[part] = 8'(rand_range(0, 40));
          cfg.partition.part_enable[part]    = (part == 0) || (rand_range(0, 3) != 0);
        end
        for (int core = 0; core < NUM_CORES; core++) cfg.partition.core_part[core] = 3'(rand_range(0, 7));
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        plan_target[core]  = (rand_range(0, 3) == 0) ? rand_range(0, 15) : rand_range(0, 3);
        plan_band[core]    = band_e'(rand_range(0, 2));
        plan_pstate[core]  = (rand_range(0, 3) == 0) ? rand_range(0, 7) : 0;
        plan_issued[core]  = rand_range(0, 3 * Window);
        plan_live[core]    = rand_range(0, 3 * (Window - PreLead));
        if (rand_range(0, 7) == 0) slow_model[core] = rand_range(0, 15);
      end
      run_window(1'b1, (rand_range(0, 15) == 0) ? rand_range(1, 40) : -1);
    end
    end_case(windows * 64);
  endtask

  // All 32 cores run flat out, then idle for one window, then wake together.
  // The clamp before the boundary that follows the idle window must hold the
  // total cap within the step.
  task automatic case_short_idle();
    int cap_sum;
    start_case("clamp_short_idle");
    cfg               = default_cfg();
    cfg.ramp.ramp_step     = 10'd64;
    cfg.ramp.ramp_headroom = 4'd1;
    reset_dut();
    closed_loop = 1'b1;
    check_invariant = 1'b0;
    previous_valid = 1'b0;
    invariant_windows = 0;
    invariant_fails = 0;
    closest_margin = 64'h7fff_ffff;
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 0;
      target_model[core] = 0;
      load[core]         = 16;
    end
    repeat (3) run_window(1'b1);
    for (int core = 0; core < NUM_CORES; core++) load[core] = 0;
    run_window(1'b1);
    // Clamped to two sixteenths each, the band level of an idle core at one
    // sixteenth of headroom, so the caps of the next window sum to 64 plus
    // the grants
    cap_sum = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      check_int($sformatf("clamped level of core %0d", core), seen_clamp_raise[core], 14);
      cap_sum += 2 + seen_grant[core];
    end
    if (cap_sum > int'(cfg.ramp.ramp_step)) fail($sformatf("cap sum %0d above the step", cap_sum));
    for (int core = 0; core < NUM_CORES; core++) load[core] = 16;
    check_invariant = 1'b1;
    repeat (6) run_window(1'b1);
    $display("  %s: %0d windows checked, %0d over the step, least margin %0d issued", case_name,
             invariant_windows, invariant_fails, closest_margin);
    end_case(20);
  endtask

  // Random loads in closed loop with the step invariant on issued counts
  task automatic case_closed_loop(int windows);
    start_case("closed_loop_invariant");
    cfg               = default_cfg();
    cfg.ramp.ramp_step     = 10'd96;
    cfg.ramp.ramp_headroom = 4'd2;
    for (int core = 0; core < NUM_CORES; core++) cfg.partition.core_part[core] = 3'(core / 4);
    for (int part = 0; part < NUM_PARTS; part++) cfg.ramp.part_allowance[part] = 8'(rand_range(4, 24));
    reset_dut();
    closed_loop = 1'b1;
    check_invariant = 1'b1;
    previous_valid = 1'b0;
    invariant_windows = 0;
    invariant_fails = 0;
    closest_margin = 64'h7fff_ffff;
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core] = LEVEL_MAX;
      load[core] = 16;
    end
    for (int window = 0; window < windows; window++) begin
      if (rand_range(0, 3) == 0) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          int choice = rand_range(0, 3);
          load[core] = (choice == 0) ? 0 : (choice == 1) ? 16 : rand_range(1, 15);
        end
      end
      run_window(1'b1, (rand_range(0, 19) == 0) ? rand_range(1, 40) : -1);
    end
    $display("  %s: %0d windows checked, %0d over the step, least margin %0d issued", case_name,
             invariant_windows, invariant_fails, closest_margin);
    end_case(windows);
  endtask

  // DROOP BLAME
  // Span sums are aligned to reset release, so the tests place activity and
  // droops by the span clock kept here.
  int span_clock;

  task automatic blame_tick();
    tick();
    span_clock++;
  endtask

  task automatic wait_span_start(int offset);
    while ((span_clock % 64) != offset) blame_tick();
  endtask

  // Run one span with the given activity per core of one rail, others zero
  task automatic run_span(int rail, int level[CORES_PER_RAIL]);
    for (int cycle = 0; cycle < 64; cycle++) begin
      activity = '0;
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        activity[rail*CORES_PER_RAIL+lane] = ACTIVITY_W'(level[lane]);
      end
      blame_tick();
    end
  endtask

  int charge_cycles;  // cycles with a charge in the last expect_charges

  task automatic expect_charges(int parts[$], string what);
    int seen[$];
    charge_cycles = 0;
    for (int cycle = 0; cycle < 40; cycle++) begin
      blame_tick();
      if (charge_count != '0) charge_cycles++;
      for (int part = 0; part < NUM_PARTS; part++) begin
        for (int n = 0; n < int'(charge_count[part]); n++) seen.push_back(part);
      end
    end
    check_int({what, " charge count"}, seen.size(), parts.size());
    parts.sort();
    seen.sort();
    for (int i = 0; i < parts.size() && i < seen.size(); i++) begin
      check_int($sformatf("%s charge %0d", what, i), seen[i], parts[i]);
    end
  endtask

  task automatic blame_reset(hrt_cfg_t c);
    cfg = c;
    reset_dut();
    // One rising edge has passed since reset release
    span_clock = 1;
  endtask

  task automatic case_blame_rail();
    int earlier[CORES_PER_RAIL];
    int after[CORES_PER_RAIL];
    hrt_cfg_t c;
    start_case("blame_rail_rise");
    c = default_cfg();
    c.ramp.penalty_intervals = 8'd0;  // no cuts in this case
    for (int core = 0; core < NUM_CORES; core++) c.partition.core_part[core] = 3'(core % 8);
    // Rail 1: aggressor core 9 in cluster 2 is partition 1, victim core 13 in cluster 3 is partition 5
    blame_reset(c);
    wait_span_start(0);
    earlier = '{default: 50};
    after = '{default: 50};
    after[1] = 400;  // core 9 ramps
    after[6] = 60;  // core 14 rises a little
    run_span(1, earlier);
    run_span(1, after);
    activity = '0;
    repeat (6) blame_tick();
    droop[13].droop_event = 1'b1;
    blame_tick();
    droop[13].droop_event = 1'b0;
    expect_charges('{1}, "aggressor");
    check_int("blamed partition of core 13", int'(blamed_part[13]), 1);

    // No rise on the rail: the droop is charged to the core's own partition
    wait_span_start(0);
    earlier = '{default: 200};
    run_span(1, earlier);
    run_span(1, earlier);
    repeat (6) blame_tick();
    droop[13].droop_event = 1'b1;
    blame_tick();
    droop[13].droop_event = 1'b0;
    expect_charges('{5}, "no rise");

    // Equal rises on cores 10 and 12: the lower index (partition 2) is charged
    wait_span_start(0);
    earlier = '{default: 10};
    after = '{default: 10};
    after[2] = 300;
    after[4] = 300;
    run_span(1, earlier);
    run_span(1, after);
    activity = '0;
    repeat (6) blame_tick();
    droop[15].droop_event = 1'b1;
    blame_tick();
    droop[15].droop_event = 1'b0;
    expect_charges('{2}, "tie");

    // Another rail is not blamed: rail 0 is quiet, so core 3 charges itself
    droop[3].droop_event = 1'b1;
    blame_tick();
    droop[3].droop_event = 1'b0;
    expect_charges('{3}, "other rail");

    // Three droops in one cycle are all charged in one cycle
    droop[0].droop_event  = 1'b1;
    droop[4].droop_event  = 1'b1;
    droop[21].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    expect_charges('{0, 4, 5}, "same cycle");
    check_int("cycles with a charge", charge_cycles, 1);
    end_case(11);
  endtask

  // Partition 2 collects blame_count droops within the window and loses
  // half its allowance for penalty_intervals boundaries.
  task automatic case_penalty();
    hrt_cfg_t c;
    int cut_seen;
    start_case("penalty_and_expiry");
    c                   = default_cfg();
    c.ramp.blame_count       = 4'd3;
    c.ramp.blame_intervals   = 4'd2;
    c.ramp.penalty_shift     = 2'd1;
    c.ramp.penalty_intervals = 8'd3;
    for (int core = 0; core < NUM_CORES; core++) c.partition.core_part[core] = 3'(core / 4);
    blame_reset(c);
    cut_seen = 0;

    // Two droops in one interval, one in the next: the third starts the cut
    for (int n = 0; n < 2; n++) begin
      droop[8].droop_event = 1'b1;
      blame_tick();
      droop = '0;
      repeat (10) blame_tick();
    end
    check_int("penalized before the third droop", int'(penalized[2]), 0);
    seq.t0 = 1'b1;
    blame_tick();
    seq.t0 = 1'b0;
    droop[9].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    for (int cycle = 0; cycle < 10; cycle++) begin
      blame_tick();
      if (penalty[2]) cut_seen++;
      if (penalty & ~8'b0000_0100) fail("penalty on another partition");
    end
    check_int("penalty pulses", cut_seen, 1);
    check_int("penalized after the third droop", int'(penalized[2]), 1);
    check_int("other partitions penalized", int'(penalized & ~8'b0000_0100), 0);

    // Expiry after three boundaries
    for (int n = 0; n < 3; n++) begin
      check_int($sformatf("penalized before boundary %0d", n), int'(penalized[2]), 1);
      seq.t0 = 1'b1;
      blame_tick();
      seq.t0 = 1'b0;
      blame_tick();
    end
    check_int("penalized after expiry", int'(penalized[2]), 0);

    // Droops spread wider than the window never start a cut
    for (int n = 0; n < 6; n++) begin
      droop[8].droop_event = 1'b1;
      blame_tick();
      droop = '0;
      repeat (10) blame_tick();
      seq.t0 = 1'b1;
      blame_tick();
      seq.t0 = 1'b0;
      blame_tick();
      seq.t0 = 1'b1;
      blame_tick();
      seq.t0 = 1'b0;
    end
    check_int("penalized with sparse droops", int'(penalized[2]), 0);
    end_case(8);
  endtask

  // Four droops of partition 2 in one cycle after two in the interval before.
  // The count of four starts the cut and is dropped with the history, so a
  // droop in the next interval finds an empty window and the cut ends two
  // boundaries after it started. A count due in the cycle after t0 comes two
  // cycles later.
  task automatic case_penalty_burst();
    hrt_cfg_t c;
    int cut_seen;
    start_case("penalty_burst_and_boundary");
    c                   = default_cfg();
    c.ramp.blame_count       = 4'd3;
    c.ramp.blame_intervals   = 4'd2;
    c.ramp.penalty_shift     = 2'd1;
    c.ramp.penalty_intervals = 8'd2;
    for (int core = 0; core < NUM_CORES; core++) c.partition.core_part[core] = 3'(core / 4);
    blame_reset(c);

    // A count due in the cycle after t0 waits two cycles
    droop[8].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    blame_tick();
    seq.t0 = 1'b1;
    blame_tick();
    seq.t0 = 1'b0;
    check_int("charges in the cycle after t0", int'(charge_count != '0), 0);
    blame_tick();
    check_int("charges two cycles after t0", int'(charge_count != '0), 0);
    blame_tick();
    for (int part = 0; part < NUM_PARTS; part++) begin
      check_int($sformatf("count of partition %0d three cycles after t0", part),
                int'(charge_count[part]), (part == 2) ? 1 : 0);
    end
    repeat (10) blame_tick();

    droop[8].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    repeat (10) blame_tick();
    seq.t0 = 1'b1;
    blame_tick();
    seq.t0 = 1'b0;
    blame_tick();

    // Burst of four charges against a window of two
    cut_seen = 0;
    for (int core = 8; core < 12; core++) droop[core].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    for (int cycle = 0; cycle < 12; cycle++) begin
      blame_tick();
      if (penalty[2]) cut_seen++;
    end
    check_int("penalty pulses of the burst", cut_seen, 1);
    check_int("penalized after the burst", int'(penalized[2]), 1);

    seq.t0 = 1'b1;
    blame_tick();
    seq.t0 = 1'b0;
    blame_tick();
    check_int("penalized after one boundary", int'(penalized[2]), 1);
    droop[8].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    repeat (10) blame_tick();
    seq.t0 = 1'b1;
    blame_tick();
    seq.t0 = 1'b0;
    blame_tick();
    check_int("penalized after two boundaries", int'(penalized[2]), 0);
    end_case(8);
  endtask

  // The allowance cut reaches stage R: partition 2 has cores 8 to 11, an
  // allowance of 8 and a shift of 1, so it grants 4 while penalized and
  // gets nothing from the pool.
  task automatic case_penalty_grants();
    hrt_cfg_t c;
    int sum;
    start_case("penalty_cuts_allowance");
    c                   = default_cfg();
    c.ramp.blame_count       = 4'd1;
    c.ramp.blame_intervals   = 4'd1;
    c.ramp.penalty_shift     = 2'd1;
    c.ramp.penalty_intervals = 8'd8;
    c.ramp.core_rate_limit   = 4'd2;
    c.ramp.ramp_step         = 10'd200;
    for (int part = 0; part < NUM_PARTS; part++) c.ramp.part_allowance[part] = 8'd0;
    c.ramp.part_allowance[2] = 8'd8;
    c.ramp.part_allowance[0] = 8'd20;  // leftover for the pool
    for (int core = 0; core < NUM_CORES; core++)
      c.partition.core_part[core] = (core >= 8 && core < 12) ? 3'd2 : 3'd0;
    blame_reset(c);
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_model[core]   = 10;
      plan_target[core]  = 0;
      plan_band[core]    = (core >= 8 && core < 12) ? BAND_FILLED : BAND_UNDER;
      plan_issued[core]  = (core >= 8 && core < 12) ? (6 * 3 * Window) / 16 : 0;
      plan_live[core]    = (core >= 8 && core < 12) ? (6 * 3 * (Window - PreLead)) / 16 + 1 : 0;
    end
    droop[10].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    repeat (10) blame_tick();
    check_int("penalized", int'(penalized[2]), 1);
    run_window(1'b0);
    run_window(1'b1);
    sum = 0;
    for (int core = 8; core < 12; core++) sum += seen_grant[core];
    check_int("grants of the penalized partition", sum, 4);
    end_case(60);
  endtask

  // DROOP RATE
  // Charges of one partition that come out in the present cycle
  function automatic int charges_out(int part);
    return int'(charge_count[part]);
  endfunction

  // Charge counts of a droop pattern against a cycle model. A droop of cycle
  // n comes out in cycle n + 3 unless that cycle is one or two cycles after
  // a t0, in which case it waits for the next cycle that is not.
  task automatic run_droop_model(bit pattern[$][NUM_CORES], bit t0_at[$], string what);
    int due[$][NUM_PARTS];
    int held[NUM_PARTS];
    int total_in[NUM_PARTS];
    int total_out[NUM_PARTS];
    int cycles = pattern.size() + 8;
    int largest;
    due = {};
    largest = 0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      held[part]      = 0;
      total_in[part]  = 0;
      total_out[part] = 0;
    end

    for (int cycle = 0; cycle < cycles; cycle++) begin
      int arrive[NUM_PARTS];
      bit blocked;
      for (int part = 0; part < NUM_PARTS; part++) arrive[part] = 0;
      droop   = '0;
      seq.t0  = 1'b0;
      if (cycle < pattern.size()) begin
        seq.t0 = t0_at[cycle];
        for (int core = 0; core < NUM_CORES; core++) begin
          droop[core].droop_event = pattern[cycle][core];
          if (pattern[cycle][core]) arrive[int'(cfg.partition.core_part[core])]++;
        end
      end
      due.push_back(arrive);
      blame_tick();

      // Outputs seen now belong to cycle + 1
      if (cycle >= 2) begin
        bit t0_one = (cycle < pattern.size()) && t0_at[cycle];
        bit t0_two = (cycle >= 1) && (cycle - 1 < pattern.size()) && t0_at[cycle-1];
        blocked = t0_one || t0_two;
        for (int part = 0; part < NUM_PARTS; part++) begin
          int want;
          held[part] += due[cycle-2][part];
          want = blocked ? 0 : held[part];
          if (!blocked) held[part] = 0;
          largest = max2(largest, want);
          total_in[part] += due[cycle-2][part];
          total_out[part] += charges_out(part);
          check_int($sformatf("%s count of partition %0d in cycle %0d", what, part, cycle + 1),
                    charges_out(part), want);
        end
      end
    end
    seq.t0 = 1'b0;
    droop  = '0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      check_int($sformatf("%s total of partition %0d", what, part), total_out[part], total_in[part]);
    end
    $display("  %s: largest count %0d", what, largest);
  endtask

  // Every core droops every second cycle for 16 cycles, 256 charges of
  // partition 0 at 16 a cycle. All must be counted.
  task automatic case_droop_rate();
    hrt_cfg_t c;
    int total;
    start_case("droop_rate_overrun");
    c = default_cfg();
    c.ramp.penalty_intervals = 8'd0;
    blame_reset(c);
    repeat (4) blame_tick();
    total = 0;
    for (int cycle = 0; cycle < 300; cycle++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        droop[core].droop_event = (cycle < 16) && (cycle % 2 == 0);
      end
      blame_tick();
      total += charges_out(0);
      for (int part = 1; part < NUM_PARTS; part++) begin
        if (charges_out(part) != 0) fail($sformatf("charge of partition %0d", part));
      end
    end
    droop = '0;
    check_int("charges of partition 0", total, 256);
    end_case(1);
  endtask

  // Droops at the full rate of every core around a boundary, all of them on
  // partition 0 and then spread over the partitions at random
  task automatic case_droop_burst();
    hrt_cfg_t c;
    bit pattern[$][NUM_CORES];
    bit t0_at[$];
    bit row[NUM_CORES];
    start_case("droop_burst_at_t0");
    c = default_cfg();
    c.ramp.penalty_intervals = 8'd0;
    blame_reset(c);
    repeat (4) blame_tick();

    // Three cycles of 32 droops end on the t0 cycle, so one count of 96
    for (int cycle = 0; cycle < 12; cycle++) begin
      for (int core = 0; core < NUM_CORES; core++) row[core] = (cycle >= 3 && cycle <= 8);
      pattern.push_back(row);
      t0_at.push_back(cycle == 8);
    end
    run_droop_model(pattern, t0_at, "one partition");

    // Random droops with boundaries 3 to 9 cycles apart
    for (int core = 0; core < NUM_CORES; core++) c.partition.core_part[core] = 3'(rand32());
    cfg = c;
    pattern = {};
    t0_at   = {};
    for (int cycle = 0, gap = 3; cycle < 400; cycle++, gap--) begin
      for (int core = 0; core < NUM_CORES; core++) row[core] = rand_range(0, 2) != 0;
      pattern.push_back(row);
      t0_at.push_back(gap == 0);
      if (gap == 0) gap = rand_range(3, 9);
    end
    run_droop_model(pattern, t0_at, "random");
    end_case(3000);
  endtask

  // Every partition reaches a BLAME_COUNT of 15 with 4 charges a cycle in the
  // same cycle, so all are cut together. The crossing count is not kept, so
  // 14 droops in the next interval leave the cut to expire, and one more
  // starts a new cut.
  task automatic case_penalty_together();
    hrt_cfg_t c;
    logic [NUM_PARTS-1:0] pulses[$];
    start_case("penalty_all_partitions");
    c = default_cfg();
    c.ramp.blame_count       = 4'd15;
    c.ramp.blame_intervals   = 4'd4;
    c.ramp.penalty_intervals = 8'd2;
    for (int core = 0; core < NUM_CORES; core++) c.partition.core_part[core] = 3'(core % 8);
    blame_reset(c);
    repeat (4) blame_tick();

    for (int cycle = 0; cycle < 12; cycle++) begin
      for (int core = 0; core < NUM_CORES; core++) droop[core].droop_event = cycle < 4;
      blame_tick();
      if (penalty != '0) pulses.push_back(penalty);
    end
    droop = '0;
    check_int("cycles with a penalty pulse", pulses.size(), 1);
    if (pulses.size() > 0) check_int("partitions cut together", int'(pulses[0]), 8'hff);
    check_int("penalized after the burst", int'(penalized), 8'hff);

    seq.t0 = 1'b1;
    blame_tick();
    seq.t0 = 1'b0;
    repeat (2) blame_tick();
    for (int n = 0; n < 14; n++) begin
      droop[0].droop_event = 1'b1;
      blame_tick();
      droop = '0;
      blame_tick();
    end
    repeat (6) blame_tick();
    check_int("penalty pulses after 14 droops", int'(penalty), 0);
    check_int("partition 0 penalized after 14 droops", int'(penalized[0]), 1);
    seq.t0 = 1'b1;
    blame_tick();
    seq.t0 = 1'b0;
    repeat (2) blame_tick();
    check_int("partition 0 penalized after two boundaries", int'(penalized[0]), 0);

    pulses = {};
    droop[0].droop_event = 1'b1;
    blame_tick();
    droop = '0;
    for (int cycle = 0; cycle < 6; cycle++) begin
      blame_tick();
      if (penalty != '0) pulses.push_back(penalty);
    end
    check_int("pulses of the fifteenth droop", pulses.size(), 1);
    if (pulses.size() > 0) check_int("partition of the new cut", int'(pulses[0]), 1);
    end_case(7);
  endtask

  // BOUNDARY CHARGES
  // Runs droops of the listed cores in the listed cycles with t0 in the
  // listed cycles, and keeps the cycles in which partition 3 shows a charge
  // count or a penalty pulse. Cycle 0 is the first cycle after the call.
  int boundary_charge_at[$];
  int boundary_pulse_at[$];

  task automatic run_boundary(int droop_core[$], int droop_at[$], int t0_at[$], int cycles);
    boundary_charge_at = {};
    boundary_pulse_at  = {};
    for (int cycle = 0; cycle < cycles; cycle++) begin
      droop  = '0;
      seq.t0 = 1'b0;
      foreach (droop_at[n]) if (droop_at[n] == cycle) droop[droop_core[n]].droop_event = 1'b1;
      foreach (t0_at[n]) if (t0_at[n] == cycle) seq.t0 = 1'b1;
      blame_tick();

      // Outputs seen now belong to cycle + 1
      for (int n = 0; n < int'(charge_count[3]); n++) boundary_charge_at.push_back(cycle + 1);
      if (penalty[3]) boundary_pulse_at.push_back(cycle + 1);
      if (penalty & ~8'b0000_1000) fail("penalty on another partition");
    end
    droop  = '0;
    seq.t0 = 1'b0;
  endtask

  task automatic check_cycles(string what, int got[$], int want[$]);
    check_int({what, " count"}, got.size(), want.size());
    for (int n = 0; n < got.size() && n < want.size(); n++) begin
      check_int($sformatf("%s %0d cycle", what, n), got[n], want[n]);
    end
  endtask

  // A count in a t0 cycle T belongs to the new interval. It is judged against
  // the new window, which holds it and the BLAME_INTERVALS - 1 intervals
  // before it, and it stays in the new interval's history. Every core is in
  // partition 3 and T is cycle 40.
  task automatic case_boundary_charge();
    localparam int T = 40;
    hrt_cfg_t c;
    int pulses[$];
    start_case("charge_at_boundary");
    c = default_cfg();
    c.ramp.blame_count       = 4'd2;
    c.ramp.blame_intervals   = 4'd1;
    c.ramp.penalty_intervals = 8'd1;
    for (int core = 0; core < NUM_CORES; core++) c.partition.core_part[core] = 3'd3;

    // Window of one interval. The first charge is counted in T - 27, the
    // second in T - 1, T or T + 3, and a third in T + 23.
    for (int offset = 4; offset >= 2; offset--) begin
      blame_reset(c);
      repeat (4) blame_tick();
      run_boundary('{5, 9, 12}, '{T - 30, T - offset, T + 20}, '{T}, T + 40);
      check_cycles($sformatf("droop in T - %0d: charges", offset), boundary_charge_at,
                   '{T - 27, (offset == 2) ? T + 3 : T + 3 - offset, T + 23});
      if (offset == 4) pulses = '{T};
      else pulses = '{T + 24};
      check_cycles($sformatf("droop in T - %0d: pulses", offset), boundary_pulse_at, pulses);
    end

    // BLAME_INTERVALS of 0 acts as 1
    c.ramp.blame_intervals = 4'd0;
    blame_reset(c);
    repeat (4) blame_tick();
    run_boundary('{5, 9, 12}, '{T - 30, T - 3, T + 20}, '{T}, T + 40);
    check_cycles("window of 0: pulses", boundary_pulse_at, '{T + 24});

    // Window of two intervals with boundaries in T and T + 40. One charge in
    // each interval before T + 40 and one counted in it leave the new window
    // at two, and a further charge cuts.
    c.ramp.blame_count     = 4'd3;
    c.ramp.blame_intervals = 4'd2;
    blame_reset(c);
    repeat (4) blame_tick();
    run_boundary('{5, 6, 9, 12}, '{T - 30, T + 10, T + 37, T + 60}, '{T, T + 40}, T + 80);
    check_cycles("window of 2: charges", boundary_charge_at, '{T - 27, T + 13, T + 40, T + 63});
    check_cycles("window of 2: pulses", boundary_pulse_at, '{T + 64});

    // The interval ending at T + 40 is in the new window
    c.ramp.blame_count = 4'd2;
    blame_reset(c);
    repeat (4) blame_tick();
    run_boundary('{6, 9}, '{T + 10, T + 37}, '{T, T + 40}, T + 60);
    check_cycles("window of 2 with two charges: pulses", boundary_pulse_at, '{T + 41});

    // A cut judged in T is a new cut when the last interval of the cut
    // before it ended at T. With one interval the cut of T - 27 is over in
    // T and the count of T starts another with a pulse. With two it is
    // restarted without one.
    c.ramp.blame_count     = 4'd1;
    c.ramp.blame_intervals = 4'd1;
    for (int length = 1; length <= 2; length++) begin
      c.ramp.penalty_intervals = 8'(length);
      blame_reset(c);
      repeat (4) blame_tick();
      run_boundary('{5, 9}, '{T - 30, T - 3}, '{T}, T + 20);
      if (length == 1) pulses = '{T - 26, T + 1};
      else pulses = '{T - 26};
      check_cycles($sformatf("%0d penalty intervals, cut in T: pulses", length),
                   boundary_pulse_at, pulses);
      check_int($sformatf("%0d penalty intervals, penalized after T", length),
                int'(penalized[3]), 1);
    end

    // A restart in T - 1 ends with the interval
    c.ramp.penalty_intervals = 8'd1;
    blame_reset(c);
    repeat (4) blame_tick();
    run_boundary('{5, 9}, '{T - 30, T - 4}, '{T}, T + 20);
    check_cycles("cut in T - 1: pulses", boundary_pulse_at, '{T - 26});
    check_int("cut in T - 1: penalized after T", int'(penalized[3]), 0);
    end_case(39);
  endtask

  initial begin
    rst_n        = 1'b0;
    cfg          = default_cfg();
    total_failed = 0;
    pulse_clear();

    case_decrease_to_target();
    case_reclaim();
    case_band_reclaim();
    case_band_held_filled();
    case_one_slot();
    case_round_robin();
    case_second_pass();
    case_rate_limit();
    case_withheld();
    case_rotation();
    case_clamp_pstate();
    case_clamp_band();
    case_grant_slots();
    case_trip_hold();
    case_abort();
    case_late_ramp();
    case_short_idle();
    case_closed_loop(300);
    case_random_stage(400);
    case_blame_rail();
    case_penalty();
    case_penalty_burst();
    case_penalty_grants();
    case_penalty_together();
    case_boundary_charge();
    case_droop_burst();
    case_droop_rate();

    if (total_failed != 0) $fatal(1, "%0d ramp limiter cases failed", total_failed);
    $display("ramp limiter: all cases passed");
    $finish;
  end

endmodule
