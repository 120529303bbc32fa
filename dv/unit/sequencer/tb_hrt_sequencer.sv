module tb_hrt_sequencer;
  import hrt_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int CyclesMax = 511;  // stage_cycles_o saturates here
  localparam int Never = -1;  // plan entry: no done for the stage
  localparam int BeforeBoundary = -2;  // plan entry: done in the cycle before the boundary

  logic                                        clk;
  // Reset is asynchronous in the design and also gates the testbench checks
  /* verilator lint_off SYNCASYNCNET */
  logic                                        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hrt_cfg_t                                    cfg;
  logic     [NUM_STAGES-1:0]                   done;
  logic                                        thermal_done;
  hrt_seq_t                                    seq;
  logic                                        watchdog;
  logic     [           2:0]                   watchdog_stage;
  logic     [NUM_STAGES-1:0][WD_LIMIT_W-1:0]   stage_cycles;
  logic     [          31:0]                   interval_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_sequencer #(
      .cfg_t(hrt_sequencer_cfg_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg.sequencer),
      .done_i          (done),
      .thermal_done_i  (thermal_done),
      .seq_o           (seq),
      .watchdog_o      (watchdog),
      .watchdog_stage_o(watchdog_stage),
      .stage_cycles_o  (stage_cycles),
      .interval_count_o(interval_count)
  );

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", WatchdogCycles);
  end

  `include "hrt_unit_bench.svh"

  // REFERENCE MODEL
  // Cycle 0 is the cycle in which rst_n rises. The model takes the inputs of
  // cycle t and gives the outputs expected in cycle t + 1.
  longint   cycle;
  longint   boundary_last;  // -1 before the first boundary
  longint   boundary_next;
  bit       running;
  int       stage;
  longint   stage_begin;
  bit       estimate_seen;
  bit       thermal_seen;
  hrt_seq_t want_seq;
  bit       want_watchdog;
  int       want_stage;
  int       want_cycles   [NUM_STAGES];
  longint   want_count;
  int       seen_timeouts;  // model events since reset, which the cases check they reached
  int       seen_boundary_aborts;
  int       seen_handoff_aborts;
  int       seen_saturated;

  function automatic void model_reset();
    cycle         = 0;
    boundary_last = -1;
    boundary_next = INTERVAL_MIN;
    running       = 1'b0;
    stage         = STAGE_ESTIMATE;
    stage_begin   = 0;
    estimate_seen = 1'b0;
    thermal_seen  = 1'b0;
    want_seq      = '0;
    want_watchdog = 1'b0;
    want_stage    = 0;
    want_count    = 0;
    for (int s = 0; s < NUM_STAGES; s++) want_cycles[s] = 0;
    seen_timeouts        = 0;
    seen_boundary_aborts = 0;
    seen_handoff_aborts  = 0;
    seen_saturated       = 0;
  endfunction

  function automatic int saturate(longint cycles);
    return (cycles > CyclesMax) ? CyclesMax : int'(cycles);
  endfunction

  function automatic void abort_next(int blamed);
    running        = 1'b0;
    want_seq.abort = 1'b1;
    want_watchdog  = 1'b1;
    want_stage     = blamed;
  endfunction

  function automatic void model_step(logic [NUM_STAGES-1:0] done_now, logic thermal_now);
    longint t = cycle;
    bit ended;
    int limit;

    want_seq.start = '0;
    want_seq.abort = 1'b0;
    want_watchdog  = 1'b0;

    // Interval timer
    if (boundary_last >= 0 && t == boundary_last + 1) begin
      boundary_next = boundary_last + longint'(cfg.sequencer.interval);
    end

    if (t == boundary_next) begin
      boundary_last = t;
      want_count++;
      running = 1'b1;
      stage = STAGE_ESTIMATE;
      stage_begin = t + 1;
      estimate_seen = 1'b0;
      thermal_seen = 1'b0;
      want_seq.start[STAGE_ESTIMATE] = 1'b1;
    end else if (running && t >= stage_begin) begin
      if (stage == STAGE_ESTIMATE) begin
        estimate_seen = estimate_seen || done_now[STAGE_ESTIMATE];
        thermal_seen  = thermal_seen || thermal_now;
        ended         = estimate_seen && thermal_seen;
      end else begin
        ended = done_now[stage];
      end
      limit = int'(cfg.sequencer.wd_limit[stage]);

      if (t == boundary_next - 1 && !(ended && stage == STAGE_RAMP)) begin
        if (ended) begin
          want_cycles[stage] = int'(t - stage_begin);
          abort_next(stage + 1);
          seen_handoff_aborts++;
        end else begin
          want_cycles[stage] = saturate(t + 1 - stage_begin);
          abort_next(stage);
          seen_boundary_aborts++;
        end
      end else if (!ended && t == stage_begin + longint'(limit)) begin
        want_cycles[stage] = saturate(longint'(limit) + 1);
        if (limit + 1 > CyclesMax) seen_saturated++;
        abort_next(stage);
        seen_timeouts++;
      end else if (ended) begin
        want_cycles[stage] = int'(t - stage_begin);
        if (stage == STAGE_RAMP) begin
          running = 1'b0;
        end else begin
          stage++;
          stage_begin = t + 1;
          want_seq.start[stage] = 1'b1;
        end
      end
    end

    want_seq.t0     = (t + 1 == boundary_next);
    want_seq.pre_t0 = (t + 1 == boundary_next - PRE_T0_LEAD);
  endfunction

  task automatic compare();
    check("t0", seq.t0, want_seq.t0);
    check("pre_t0", seq.pre_t0, want_seq.pre_t0);
    check("start", seq.start, want_seq.start);
    check("abort", seq.abort, want_seq.abort);
    check("watchdog", watchdog, want_watchdog);
    check("watchdog stage", watchdog_stage, want_stage);
    check("interval count", interval_count, want_count);
    for (int s = 0; s < NUM_STAGES; s++) begin
      check($sformatf("cycles of stage %0d", s), stage_cycles[s], want_cycles[s]);
    end
  endtask

  // DRIVER
  // A plan gives each stage's done as cycles after its start, Never or
  // BeforeBoundary. The plan and the configuration queued for a window are
  // applied in the cycle after its boundary, when the active set changes.
  typedef struct {
    int done_after[NUM_STAGES];
    int thermal_after;
  } plan_t;

  plan_t  plan;
  plan_t  queued_plan;
  bit     queued;
  int     queued_interval;
  int     queued_limit [NUM_STAGES];
  longint done_at      [NUM_STAGES];
  longint thermal_at;
  int     stray_percent;

  // The model learns the next boundary only in the cycle after the last one
  function automatic longint upcoming_boundary();
    if (boundary_last >= 0 && cycle == boundary_last + 1) begin
      return boundary_last + longint'(cfg.sequencer.interval);
    end
    return boundary_next;
  endfunction

  function automatic longint due(longint start, int after);
    if (after == Never) return -1;
    if (after == BeforeBoundary) return upcoming_boundary() - 1;
    return start + longint'(after);
  endfunction

  function automatic void drive();
    if (queued && boundary_last >= 0 && cycle == boundary_last + 1) begin
      cfg.sequencer.interval = interval_t'(queued_interval);
      for (int s = 0; s < NUM_STAGES; s++) cfg.sequencer.wd_limit[s] = WD_LIMIT_W'(queued_limit[s]);
      plan   = queued_plan;
      queued = 1'b0;
    end

    for (int s = 0; s < NUM_STAGES; s++) begin
      if (want_seq.start[s]) done_at[s] = due(cycle, plan.done_after[s]);
    end
    if (want_seq.start[STAGE_ESTIMATE]) thermal_at = due(cycle, plan.thermal_after);

    for (int s = 0; s < NUM_STAGES; s++) done[s] = (cycle == done_at[s]);
    thermal_done = (cycle == thermal_at);

    // Stray dones go only to stages that are not running
    if (stray_percent > 0 && rand_range(0, 99) < stray_percent) begin
      int s = rand_range(0, NUM_STAGES);
      if (!(running && cycle >= stage_begin && stage == s)) begin
        if (s == NUM_STAGES) begin
          if (!(running && stage == STAGE_ESTIMATE)) thermal_done = 1'b1;
        end else begin
          done[s] = 1'b1;
        end
      end
    end
  endfunction

  task automatic step();
    @(negedge clk);
    cycle++;
    compare();
    drive();
    model_step(done, thermal_done);
  endtask

  task automatic reset_dut();
    rst_n        = 1'b0;
    done         = '0;
    thermal_done = 1'b0;
    cfg          = '0;
    cfg.sequencer.interval = interval_t'(INTERVAL_MIN);
    cfg.sequencer.wd_limit = {
      9'(WC_RAMP), 9'(WC_ACTUATE), 9'(WC_ALLOCATE), 9'(WC_LIMITS), 9'(WC_CALIBRATE), 9'(WC_ESTIMATE)
    };
    queued       = 1'b0;
    thermal_at   = -1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      done_at[s] = -1;
      plan.done_after[s] = 0;
    end
    plan.thermal_after = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    compare();
    drive();
    model_step(done, thermal_done);
  endtask

  // Queues a window and runs until it is applied, in the cycle after its boundary
  task automatic next_window(plan_t next_plan, int interval, int limit[NUM_STAGES]);
    queued_plan     = next_plan;
    queued_interval = interval;
    queued_limit    = limit;
    queued          = 1'b1;
    while (queued) step();
  endtask

  task automatic run_to_boundary();
    longint target = boundary_next;
    while (cycle <= target + 1) step();
  endtask

  // A plan whose stages all end within their limits and the interval
  function automatic plan_t fitting_plan(int interval, int limit[NUM_STAGES]);
    plan_t result;
    int room = interval - 7 - NUM_STAGES;
    for (int s = 0; s < NUM_STAGES; s++) begin
      int most = (limit[s] < room / 2) ? limit[s] : room / 2;
      result.done_after[s] = rand_range(0, (most < 0) ? 0 : most);
      room -= result.done_after[s];
    end
    result.thermal_after = rand_range(0, result.done_after[STAGE_ESTIMATE]);
    if (rand_range(0, 1) == 1) begin
      result.thermal_after = result.done_after[STAGE_ESTIMATE];
      result.done_after[STAGE_ESTIMATE] = rand_range(0, result.thermal_after);
    end
    return result;
  endfunction

  function automatic void worst_limits(output int limit[NUM_STAGES]);
    limit = '{WC_ESTIMATE, WC_CALIBRATE, WC_LIMITS, WC_ALLOCATE, WC_ACTUATE, WC_RAMP};
  endfunction

  // CASES
  task automatic case_reset_values();
    start_case("reset_values");
    reset_dut();
    run_to_boundary();
    check("first boundary", boundary_last, INTERVAL_MIN);
    end_case(1000);
  endtask

  task automatic case_normal(int windows);
    int limit[NUM_STAGES];
    int interval;
    start_case("normal_sequences");
    reset_dut();
    stray_percent = 10;
    for (int w = 0; w < windows; w++) begin
      interval = (w % 3 == 0) ? INTERVAL_MIN : rand_range(INTERVAL_MIN, 1500);
      for (int s = 0; s < NUM_STAGES; s++) limit[s] = rand_range(0, CyclesMax);
      next_window(fitting_plan(interval, limit), interval, limit);
    end
    run_to_boundary();
    check("watchdog events", seen_timeouts + seen_boundary_aborts + seen_handoff_aborts, 0);
    stray_percent = 0;
    end_case(1000);
  endtask

  // Each stage in turn never finishes, and its done comes late in the next window
  task automatic case_stage_timeout();
    int limit[NUM_STAGES];
    plan_t timeout_plan;
    start_case("stage_timeout");
    reset_dut();
    for (int s = 0; s < NUM_STAGES; s++) begin
      for (int variant = 0; variant < 2; variant++) begin
        for (int other = 0; other < NUM_STAGES; other++) begin
          limit[other] = rand_range(20, 80);
          timeout_plan.done_after[other] = rand_range(0, 19);
        end
        limit[s] = (variant == 0) ? 0 : rand_range(1, 120);
        timeout_plan.thermal_after = rand_range(0, 19);
        if (s == STAGE_ESTIMATE && variant == 1) begin
          timeout_plan.thermal_after = Never;
        end else begin
          timeout_plan.done_after[s] = (variant == 0) ? Never : limit[s] + rand_range(1, 5);
        end
        next_window(timeout_plan, 1024, limit);
      end
    end
    worst_limits(limit);
    next_window(fitting_plan(INTERVAL_MIN, limit), INTERVAL_MIN, limit);
    run_to_boundary();
    check("timeouts", seen_timeouts, 2 * NUM_STAGES);
    end_case(1000);
  endtask

  // A stage at the largest limit that runs out reports 511 cycles, as does
  // one that ends exactly at that limit
  task automatic case_saturation();
    int limit[NUM_STAGES];
    plan_t long_plan;
    start_case("cycles_saturate");
    reset_dut();
    for (int s = 0; s < NUM_STAGES; s++) begin
      limit[s] = CyclesMax;
      long_plan.done_after[s] = 3;
    end
    long_plan.thermal_after = 3;
    long_plan.done_after[STAGE_ALLOCATE] = CyclesMax;
    next_window(long_plan, 2048, limit);
    long_plan.done_after[STAGE_ALLOCATE] = Never;
    next_window(long_plan, 2048, limit);
    long_plan.done_after[STAGE_ALLOCATE] = 3;
    long_plan.thermal_after = Never;
    next_window(long_plan, 2048, limit);
    run_to_boundary();
    check("saturated cuts", seen_saturated, 2);
    end_case(1000);
  endtask

  // A sequence that runs into the boundary, with every stage ending in the
  // cycle before it in turn
  task automatic case_boundary();
    int limit[NUM_STAGES];
    plan_t late_plan;
    start_case("boundary_abort");
    reset_dut();
    for (int s = 0; s < NUM_STAGES; s++) limit[s] = CyclesMax;
    for (int s = 0; s < NUM_STAGES; s++) begin
      for (int other = 0; other < NUM_STAGES; other++) begin
        late_plan.done_after[other] = rand_range(0, 30);
      end
      late_plan.thermal_after = rand_range(0, 30);
      late_plan.done_after[s] = Never;
      next_window(late_plan, INTERVAL_MIN, limit);
      late_plan.done_after[s] = BeforeBoundary;
      if (s == STAGE_ESTIMATE) late_plan.thermal_after = BeforeBoundary;
      next_window(late_plan, INTERVAL_MIN, limit);
    end
    worst_limits(limit);
    next_window(fitting_plan(INTERVAL_MIN, limit), INTERVAL_MIN, limit);
    run_to_boundary();
    check("boundary aborts", seen_boundary_aborts, NUM_STAGES);
    check("aborts at a handoff", seen_handoff_aborts, NUM_STAGES - 1);
    end_case(1000);
  endtask

  // A stage whose limit runs out in the cycle before the boundary aborts once
  task automatic case_timeout_at_boundary();
    int limit[NUM_STAGES];
    plan_t tight_plan;
    int begin_at;
    start_case("timeout_at_boundary");
    reset_dut();
    for (int s = 1; s < NUM_STAGES; s++) begin
      // Stages before s take 10 cycles each, so s starts 11 s + 1 cycles after t0
      begin_at = 11 * s + 1;
      for (int other = 0; other < NUM_STAGES; other++) begin
        tight_plan.done_after[other] = 10;
        limit[other] = 20;
      end
      tight_plan.thermal_after = 10;
      tight_plan.done_after[s] = Never;
      limit[s] = INTERVAL_MIN - 1 - begin_at;
      next_window(tight_plan, INTERVAL_MIN, limit);
    end
    worst_limits(limit);
    next_window(fitting_plan(INTERVAL_MIN, limit), INTERVAL_MIN, limit);
    run_to_boundary();
    check("aborts", seen_timeouts + seen_boundary_aborts, NUM_STAGES - 1);
    end_case(1000);
  endtask

  task automatic case_random(int windows);
    int limit[NUM_STAGES];
    int interval;
    plan_t random_plan;
    start_case("random_windows");
    reset_dut();
    stray_percent = 20;
    for (int w = 0; w < windows; w++) begin
      interval = rand_range(INTERVAL_MIN, (w % 2 == 0) ? 700 : 2000);
      for (int s = 0; s < NUM_STAGES; s++) begin
        limit[s] = rand_range(0, 3) == 0 ? rand_range(0, 10) : rand_range(0, CyclesMax);
        case (rand_range(0, 9))
          0: random_plan.done_after[s] = Never;
          1: random_plan.done_after[s] = BeforeBoundary;
          2: random_plan.done_after[s] = limit[s] + rand_range(0, 2);
          default: random_plan.done_after[s] = rand_range(0, limit[s]);
        endcase
      end
      random_plan.thermal_after = rand_range(0, 9) == 0 ? Never : rand_range(0, 100);
      next_window(random_plan, interval, limit);

      // Reset in the middle of a few windows
      if (w % 37 == 36) begin
        repeat (rand_range(1, 600)) step();
        reset_dut();
      end
    end
    run_to_boundary();
    stray_percent = 0;
    end_case(10000);
  endtask

  initial begin
    seed_random();
    stray_percent = 0;

    case_reset_values();
    case_normal(60);
    case_stage_timeout();
    case_saturation();
    case_boundary();
    case_timeout_at_boundary();
    case_random(300);

    if (total_failed != 0) $fatal(1, "%0d sequencer cases failed", total_failed);
    $display("sequencer: all cases passed");
    $finish;
  end

endmodule
