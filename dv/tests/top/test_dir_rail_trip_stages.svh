// Rail trips placed in each stage window of the interval sequence and in the
// idle tail after stage R. Every core runs light work at a fixed issue rate,
// and one rail at a time switches to the power-virus mix for one frame of the
// rail guard, so the predicted peak crosses the limit while the regulator
// current stays far below it. The trip pulses in phase 0 of the frame after
// the one that evaluates the stepped load. An interval of 517 cycles moves the
// boundary against the 32-cycle frame by 5 cycles an interval, so every offset
// from the boundary comes round within 32 intervals.
localparam int unsigned TripWindows = NUM_STAGES + 1;
localparam int unsigned TripIdleTail = NUM_STAGES;
localparam int unsigned TripInterval = 517;
localparam int unsigned TripPlanOffset = 400;  // after the last stage R of any case
localparam int unsigned TripPrepCycles = 48;  // budget and status reads before the step
localparam int unsigned TripStepLead = 62;  // step in phase 2, two frames before the trip
localparam int unsigned TripEdge = 2;  // cycles kept clear of each end of a window
localparam int unsigned TripWatch = 40;
localparam int unsigned TripLogWait = 180;
localparam int unsigned TripPlanLimit = 60;
localparam int unsigned TripTriesMax = 3;
localparam int unsigned TripLimitAmps = 38;
localparam int unsigned TripKeepLevel = 15;
localparam real TripRate = 0.8;
localparam logic [31:0] TripIrqMask = (32'd1 << IRQ_RAIL_TRIP) | (32'd1 << IRQ_WATCHDOG)
    | (32'd1 << IRQ_GUARD_BREAK);

// Narrow windows are taken first, while their phase lasts
localparam int TripOrder[TripWindows] = '{2, 1, 4, 0, 3, 5, 6};

typedef struct {
  longint start[NUM_STAGES];
  longint done[NUM_STAGES];
} trip_sequence_t;

function automatic string trip_window_name(input int window);
  case (window)
    0: return "estimate";
    1: return "calibrate";
    2: return "limits";
    3: return "allocate";
    4: return "actuate";
    5: return "ramp";
    6: return "idle_tail";
    default: return "handoff";
  endcase
endfunction

function automatic int unsigned trip_worst_case(input int stage);
  case (stage)
    0: return WC_ESTIMATE;
    1: return WC_CALIBRATE;
    2: return WC_LIMITS;
    3: return WC_ALLOCATE;
    4: return WC_ACTUATE;
    default: return WC_RAMP;
  endcase
endfunction

// Start and end cycles of each stage after a boundary. Stage E starts in
// T + 1 and every later stage one cycle after the previous one ends.
function automatic trip_sequence_t trip_sequence(input longint boundary,
                                                 input int unsigned figures[NUM_STAGES]);
  trip_sequence_t stages;
  longint         start;
  start = boundary + 1;
  for (int s = 0; s < NUM_STAGES; s++) begin
    stages.start[s] = start;
    stages.done[s]  = start + longint'(figures[s]);
    start           = stages.done[s] + 1;
  end
  return stages;
endfunction

// A stage runs from the cycle after its start pulse up to its end, and the
// idle tail runs from the end of stage R to the cycle before the next boundary.
function automatic void trip_window_range(input trip_sequence_t stages, input int window,
                                          input longint boundary, output longint low,
                                          output longint high);
  if (window < NUM_STAGES) begin
    low  = stages.start[window] + 1;
    high = stages.done[window];
  end else begin
    low  = stages.done[NUM_STAGES-1] + 1;
    high = boundary + longint'(TripInterval) - 1;
  end
endfunction

function automatic int trip_classify(input trip_sequence_t stages, input longint boundary,
                                     input longint at);
  for (int window = 0; window < TripWindows; window++) begin
    longint low;
    longint high;
    trip_window_range(stages, window, boundary, low, high);
    if (at >= low && at <= high) return window;
  end
  return -1;
endfunction

// Phase-0 cycle of the rail guard nearest the middle of a window, or -1
function automatic longint trip_candidate(input longint low, input longint high);
  longint frame;
  longint first;
  longint middle;
  longint best;
  frame = longint'(RailFrameCycles);
  low += longint'(TripEdge);
  high -= longint'(TripEdge);
  if (high < low) return -1;
  first = low + (frame - (low - cycle0) % frame) % frame;
  middle = (low + high) / 2;
  best = -1;
  for (longint at = first; at <= high; at += frame) begin
    if (best < 0 || (at > middle ? at - middle : middle - at)
        < (best > middle ? best - middle : middle - best)) begin
      best = at;
    end
  end
  return best;
endfunction

function automatic string trip_figures_text(input int unsigned figures[NUM_STAGES]);
  string text;
  text = "";
  for (int s = 0; s < NUM_STAGES; s++) text = {text, $sformatf(" %0d", figures[s])};
  return text;
endfunction

function automatic void trip_set_rail(input int rail, input int kind);
  for (int i = 0; i < CORES_PER_RAIL; i++) core_workload[rail*CORES_PER_RAIL+i] = kind;
endfunction

task automatic trip_read_figures(output int unsigned figures[NUM_STAGES]);
  logic [31:0] data;
  for (int s = 0; s < NUM_STAGES; s++) begin
    reg_read(REG_STAGE_CYCLES + 16'(4 * s), data);
    figures[s] = data[8:0];
  end
endtask

task automatic trip_read_budgets(input int rail, output logic [31:0] budget[CORES_PER_RAIL]);
  for (int i = 0; i < CORES_PER_RAIL; i++) begin
    reg_read(REG_CORE_BUDGET + 16'(4 * (rail * CORES_PER_RAIL + i)), budget[i]);
  end
endtask

// Pops the whole log and counts the entries a trip attempt cares about
task automatic trip_drain_log(input int rail, input longint fired, output int unsigned trips,
                              output int unsigned stamped, output int unsigned others,
                              output int unsigned guards, output int unsigned aborts);
  logic [31:0] status;
  logic [31:0] low;
  logic [31:0] high;
  trips = 0;
  stamped = 0;
  others = 0;
  guards = 0;
  aborts = 0;
  reg_read(REG_LOG_STATUS, status);
  repeat (status[7:0]) begin
    ref_log_entry_t entry;
    ref_log_event_t expected;
    reg_read(REG_LOG_DATA_LO, low);
    reg_read(REG_LOG_DATA_HI, high);
    reg_write(REG_LOG_POP, 32'h1);
    entry = ref_log_unpack({high, low});
    expected = '{EV_RAIL_TRIP, rail, 0, fired, 0};
    if (entry.code == EV_RAIL_TRIP && int'(entry.source) == rail) begin
      trips++;
      if (ref_log_stamp_ok(expected, entry.stamp)) stamped++;
      else $display("TRIP %s %s", test_name, ref_log_text(entry));
    end
    if (entry.code == EV_RAIL_TRIP && int'(entry.source) != rail) others++;
    if (entry.code == EV_RAIL_GUARD) guards++;
    if (entry.code == EV_WATCHDOG) aborts++;
  end
endtask

task automatic trip_clear_status();
  logic [31:0] data;
  reg_write(REG_IRQ_STATUS, TripIrqMask);
  reg_read(REG_IRQ_STATUS, data);
  test_check((data & TripIrqMask) == 0, $sformatf("IRQ_STATUS 0x%08h after clearing", data));
endtask

task automatic test_dir_rail_trip_stages();
  bit             reached    [TripWindows];
  int unsigned    tries      [TripWindows];
  int unsigned    figures    [ NUM_STAGES];
  logic    [31:0] budget_old [CORES_PER_RAIL];
  logic    [31:0] budget_new [CORES_PER_RAIL];
  logic    [31:0] data;
  int unsigned    left;
  int unsigned    plans;
  int unsigned    attempts;
  int unsigned    worst;

  set_watchdog(80_000);
  dir_force_codes(DirCodeHigh);
  set_workloads(0, NUM_CORES - 1, WorkLight);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = TripRate;

  // SETUP
  write_plant_model(TripInterval);
  write_rail_guard(4.0, 24.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), TripLimitAmps * 64);
  end
  wait_boundary();
  commit_or_fail();
  test_check(check_active.interval == TripInterval, "interval of 517 not active after the commit");
  repeat (6) wait_boundary();
  begin
    int unsigned trips, stamped, others, guards, aborts;
    trip_drain_log(0, 0, trips, stamped, others, guards, aborts);
    test_check(trips + others == 0, $sformatf(
               "%0d rail trips on light work before any step", trips + others));
  end
  trip_clear_status();
  clear_rail_overruns();
  foreach (reached[w]) begin
    reached[w] = 1'b0;
    tries[w]   = 0;
  end

  // RUN
  left = TripWindows;
  plans = 0;
  attempts = 0;
  while (left > 0) begin
    trip_sequence_t plan;
    trip_sequence_t ran;
    longint         base;
    longint         boundary;
    longint         trip;
    longint         step;
    longint         seen;
    int             window;
    int             rail;
    int             rise;
    int             raised;
    int             landed;
    int             raised_count;
    int unsigned    trips, stamped, others, guards, aborts;
    string          missing;

    plans++;
    if (plans > TripPlanLimit) begin
      missing = "";
      foreach (reached[w]) if (!reached[w]) missing = {missing, " ", trip_window_name(w)};
      test_fail($sformatf("windows not reached in %0d intervals:%s", TripPlanLimit, missing));
    end
    if (cycle > boundary_cycle + longint'(TripPlanOffset)) wait_boundary();
    wait_until_cycle(boundary_cycle + longint'(TripPlanOffset));

    // Windows of the next sequence from the figures of this one
    base = boundary_cycle;
    boundary = base + longint'(TripInterval);
    trip_read_figures(figures);
    plan = trip_sequence(base, figures);
    test_check(plan.done[NUM_STAGES-1] < base + longint'(TripPlanOffset), $sformatf(
               "stage figures%s end the sequence at offset %0d, after the read",
               trip_figures_text(figures),
               plan.done[NUM_STAGES-1] - base));
    plan = trip_sequence(boundary, figures);
    window = -1;
    trip = -1;
    for (int k = 0; k < TripWindows; k++) begin
      longint low;
      longint high;
      longint at;
      if (reached[TripOrder[k]] || window >= 0) continue;
      trip_window_range(plan, TripOrder[k], boundary, low, high);
      at = trip_candidate(low, high);
      if (at >= 0 && at - longint'(TripStepLead) > cycle + longint'(TripPrepCycles)) begin
        window = TripOrder[k];
        trip = at;
      end
    end
    if (window < 0) continue;

    // Budgets of the allocation a trip before the end of stage A uses
    rail = int'(attempts % NUM_RAILS);
    attempts++;
    tries[window]++;
    step = trip - longint'(TripStepLead);
    trip_read_budgets(rail, budget_old);
    reg_read(REG_IRQ_STATUS, data);
    test_check((data & TripIrqMask) == 0, $sformatf(
               "IRQ_STATUS 0x%08h before the step of rail %0d", data, rail));
    test_check(cycle + 2 < step, "planning reads ran past the load step");

    // One frame of the virus mix at the same issue rate
    dir_record_start();
    wait_until_cycle(step);
    trip_set_rail(rail, WorkVirus);
    wait_until_cycle(step + longint'(RailFrameCycles));
    trip_set_rail(rail, WorkLight);
    wait_until_cycle(trip + longint'(TripWatch));
    dir_record_stop();

    // First level rise on the rail
    rise = -1;
    raised = -1;
    for (int k = 1; k < dir_rec_cycle.size() && rise < 0; k++) begin
      for (int i = 0; i < CORES_PER_RAIL && rise < 0; i++) begin
        int c;
        c = rail * CORES_PER_RAIL + i;
        if (dir_rec_throttle[k][c] > dir_rec_throttle[k-1][c]) begin
          rise = k;
          raised = c;
        end
      end
    end
    test_check(rise >= 0, $sformatf(
               "%s window: no core of rail %0d rose after the step in cycle %0d, trip planned in cycle %0d",
               trip_window_name(window), rail, step - cycle0, trip - cycle0));

    // The trip level changes in phase 0 and the actuator takes it one cycle later
    seen = dir_rec_cycle[rise] - 1;
    $display("TRIP %s rail %0d aimed at %s cycle %0d offset %0d, core %0d rose to %0d in cycle %0d",
             test_name, rail, trip_window_name(window), trip - cycle0, trip - boundary, raised,
             dir_rec_throttle[rise][raised], seen + 1 - cycle0);
    test_check(seen == trip, $sformatf(
               "rail %0d: core %0d rose in cycle %0d, the trip planned in phase 0 cycle %0d raises it in %0d",
               rail, raised, seen + 1 - cycle0, trip - cycle0, trip + 1 - cycle0));
    test_check(dir_rec_throttle[rise][raised] == LEVEL_W'(TripKeepLevel), $sformatf(
               "rail %0d: core %0d raised to %0d, its keep level is %0d", rail, raised,
               dir_rec_throttle[rise][raised], TripKeepLevel));
    reg_read(REG_IRQ_STATUS, data);
    test_check(data[IRQ_RAIL_TRIP], $sformatf(
               "IRQ_STATUS 0x%08h without RAIL_TRIP after the trip of rail %0d", data, rail));

    // The sequence of the trip, read before the next stage E ends
    wait_until_cycle(boundary + longint'(TripInterval) + 4);
    test_check(boundary_cycle == boundary + longint'(TripInterval), "boundary not where predicted");
    trip_read_figures(figures);
    trip_read_budgets(rail, budget_new);
    reg_read(REG_IRQ_STATUS, data);
    ran = trip_sequence(boundary, figures);
    for (int s = 0; s < NUM_STAGES; s++) begin
      test_check(figures[s] <= trip_worst_case(s), $sformatf(
                 "%s trip: stage %0d took %0d cycles, worst case %0d", trip_window_name(window), s,
                 figures[s], trip_worst_case(s)));
    end
    test_check(ran.done[NUM_STAGES-1] < boundary + longint'(TripInterval), $sformatf(
               "sequence of the %s trip ended at offset %0d", trip_window_name(window),
               ran.done[NUM_STAGES-1] - boundary));
    test_check(!data[IRQ_WATCHDOG] && !data[IRQ_GUARD_BREAK], $sformatf(
               "IRQ_STATUS 0x%08h after the sequence of the %s trip", data, trip_window_name(window)));
    landed = trip_classify(ran, boundary, seen);

    // Every core of the rail that rose with the trip went to its keep level.
    // The revised rule raises as many candidates as the predicted excess
    // needs, ranked by live load, so the set is not predicted here.
    raised_count = 0;
    for (int i = 0; i < CORES_PER_RAIL; i++) begin
      int c;
      c = rail * CORES_PER_RAIL + i;
      if (dir_rec_throttle[rise][c] > dir_rec_throttle[rise-1][c]) begin
        raised_count++;
        test_check(dir_rec_throttle[rise][c] == LEVEL_W'(TripKeepLevel), $sformatf(
                   "rail %0d: core %0d raised with the trip to %0d, its keep level is %0d", rail, c,
                   dir_rec_throttle[rise][c], TripKeepLevel));
      end
    end

    $display("TRIP %s rail %0d raised %0d cores with the trip, budgets before %p after %p",
             test_name, rail, raised_count, budget_old, budget_new);

    // Log entry, stamped within the arbitration wait
    wait_until_cycle(seen + longint'(TripLogWait));
    trip_drain_log(rail, seen - cycle0, trips, stamped, others, guards, aborts);
    test_check(trips == 1 && stamped == 1, $sformatf(
               "rail %0d trip in cycle %0d: %0d EV_RAIL_TRIP entries, %0d stamped in the bound",
               rail, seen - cycle0, trips, stamped));
    test_check(others == 0 && guards == 0 && aborts == 0, $sformatf(
               "%0d trips of other rails, %0d guard breaks and %0d aborts logged", others, guards,
               aborts));
    trip_clear_status();
    for (int r = 0; r < NUM_RAILS; r++) begin
      test_check(rail_over_run_max[r] <= 2, $sformatf(
                 "rail %0d over its current limit for %0d samples by the %s trip", r,
                 rail_over_run_max[r], trip_window_name(window)));
    end

    $display("TRIP %s aimed at %s, fell in %s at offset %0d, stage figures%s", test_name,
             trip_window_name(window), trip_window_name(landed), seen - boundary,
             trip_figures_text(figures));
    if (landed == window) begin
      reached[window] = 1'b1;
      left--;
      measure($sformatf("%s_trip_cycle", trip_window_name(window)), real'(seen - cycle0),
              "cycles");
      measure($sformatf("%s_trip_offset", trip_window_name(window)), real'(seen - boundary),
              "cycles");
      measure($sformatf("%s_trip_stage", trip_window_name(window)), real'(landed),
              trip_window_name(landed));
    end else begin
      test_check(tries[window] < TripTriesMax, $sformatf(
                 "%s window not reached in %0d tries", trip_window_name(window), tries[window]));
    end
  end

  worst = report_rail_runs();
  measure("trip_attempts", real'(attempts), "trips");
  measure("plan_intervals", real'(plans), "intervals");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
endtask
