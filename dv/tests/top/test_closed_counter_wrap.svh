// Cores 0 to 3 drive 3 counts on every event in every cycle, the boundary
// cycles included, while the other cores run a heavy random load. First
// every event in turn is made the issue event for one 512-cycle window, and
// CORE_ISSUED of every core must equal the plant's count of that event over
// the predicted window. Then two windows of 65,535 cycles end with every
// counter of cores 0 to 3 at its largest count, 196,605. CORE_ISSUED shows
// two of the events there, and the estimator coefficients make the raw
// estimate an exact sum over all 16 counts, so a count that is off by one in
// any event changes it. The issue-rate invariant is off because cores 0 to 3
// ignore their throttle.
localparam int unsigned WrapInterval = 65535;
localparam int unsigned WrapScale = 1 << 16;  // 16 feature LSBs per count

// Distance of each event's offset below the largest count, and its weight
// in whole watts per feature unit
function automatic int wrap_distance(input int e);
  return 64 * (e + 1);
endfunction

function automatic int wrap_weight(input int e);
  return 1 + e % 7;
endfunction

// Rounding of the specification, floor(x / 2^shift + 1/2)
function automatic longint wrap_round(input longint value, input int shift);
  return (value + (longint'(1) << (shift - 1))) >>> shift;
endfunction

function automatic longint wrap_clamp(input longint value, input longint low, input longint high);
  return (value < low) ? low : (value > high) ? high : value;
endfunction

// Raw estimate in power LSBs by the integer equations of stage E, with a
// zero leakage table and zero bias
function automatic longint wrap_estimate(input longint counts[NUM_EVENTS]);
  longint offset;
  longint feature;
  longint acc = 0;
  longint dynamic;
  for (int e = 0; e < NUM_EVENTS; e++) begin
    offset  = longint'(ISSUE_PEAK * WrapInterval) - wrap_distance(e);
    feature = wrap_clamp(wrap_round((counts[e] - offset) * WrapScale, 12), -(1 << 15),
                         (1 << 15) - 1);
    acc += feature * longint'(wrap_weight(e) * 4096);
  end
  dynamic = wrap_clamp(wrap_round(acc, 12), 0, (1 << DPOWER_W) - 1);
  return wrap_clamp(wrap_round(dynamic, 4), 0, (1 << POWER_W) - 1);
endfunction

task automatic write_wrap_estimator();
  reg_write(REG_INTERVAL, WrapInterval);
  reg_write(REG_RATE_SCALE, (16 * (1 << 20)) / (3 * WrapInterval));
  for (int e = 0; e < NUM_EVENTS; e++) begin
    reg_write(REG_EST_OFFSET + 16'(4 * e), ISSUE_PEAK * WrapInterval - wrap_distance(e));
    reg_write(REG_EST_SCALE + 16'(4 * e), WrapScale);
    reg_write(REG_EST_WEIGHT + 16'(4 * e), wrap_weight(e) * 4096);
  end
  reg_write(REG_EST_BIAS, 0);
  for (int i = 0; i < LEAK_ENTRIES; i++) reg_write(REG_LEAK_TABLE + 16'(4 * i), 0);
endtask

task automatic test_closed_counter_wrap();
  int unsigned long_events[2] = '{15, 9};
  bit          accepted;

  set_watchdog(320_000);
  set_workloads(0, 31, WorkHeavy);
  issue_check_enable = 1'b0;

  // SETUP
  write_plant_model(512);
  core_saturate[3:0] = '1;
  commit_or_fail();

  // EVERY EVENT, ONE WINDOW EACH
  for (int e = 0; e < NUM_EVENTS; e++) begin
    reg_write(REG_ISSUE_EVENT, e);
    commit_or_fail();
    wait_boundary();
    test_check(window_set.issue_event == e, "mirror not on the chosen issue event");
    observe_interval(1'b0, 0);
    for (int c = 0; c < 4; c++) begin
      test_check(read_issued[c] == ISSUE_PEAK * 512, $sformatf(
                 "event %0d core %0d CORE_ISSUED %0d in a saturated 512-cycle window",
                 e,
                 c,
                 read_issued[c]
                 ));
    end
  end
  measure("events_checked", real'(NUM_EVENTS), "events");

  // LONG WINDOWS AT THE LARGEST COUNT
  write_wrap_estimator();
  reg_write(REG_ISSUE_EVENT, long_events[0]);
  commit_or_fail();
  reg_write(REG_ISSUE_EVENT, long_events[1]);
  commit_config(1'b1, accepted);
  test_check(accepted, "commit of the second issue event rejected");

  for (int window = 0; window < 2; window++) begin
    if (window > 0) wait_boundary();
    test_check(window_interval == WrapInterval, "mirror not on the long interval");
    test_check(window_set.issue_event == long_events[window], "mirror not on the long issue event");
    for (int c = 0; c < 4; c++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        test_check(window_counts[c][e] == longint'(ISSUE_PEAK * WrapInterval), $sformatf(
                   "plant drove %0d counts of event %0d on core %0d, not the full window",
                   window_counts[c][e],
                   e,
                   c
                   ));
      end
    end
    observe_interval(1'b1, 0);
    for (int c = 0; c < 4; c++) begin
      longint counts[NUM_EVENTS];
      longint expected;
      counts   = window_counts[c];
      expected = wrap_estimate(counts);
      test_check(read_issued[c] == ISSUE_PEAK * WrapInterval, $sformatf(
                 "window %0d core %0d CORE_ISSUED %0d of event %0d, expected %0d",
                 window,
                 c,
                 read_issued[c],
                 long_events[window],
                 ISSUE_PEAK * WrapInterval
                 ));
      test_check(longint'(read_estimate[c][POWER_W-1:0]) == expected, $sformatf(
                 "window %0d core %0d CORE_ESTIMATE %0d LSB, exact sum over the 16 counts %0d",
                 window,
                 c,
                 read_estimate[c][POWER_W-1:0],
                 expected
                 ));
    end
    measure($sformatf("window%0d_issued_core0", window), real'(read_issued[0]), "counts");
    measure($sformatf("window%0d_estimate_core0", window), real'(read_estimate[0][POWER_W-1:0]),
            "LSB");
  end
  measure("estimate_error_max", 100.0 * est_error_max, "% of full scale");
  test_check(level_drop_violations == 0, $sformatf(
             "%0d output level falls away from grant application", level_drop_violations));
endtask
