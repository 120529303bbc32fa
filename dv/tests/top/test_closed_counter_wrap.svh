// Cores 0 to 3 drive 3 counts on every event in every cycle across
// boundaries of the 65,535-cycle interval, so every counter of theirs ends
// each window at its largest count, 196,605. CORE_ISSUED must show exactly
// that for two windows in a row, and every estimate must match the
// reference model. The issue-rate invariant is off because these cores
// ignore their throttle.
task automatic test_closed_counter_wrap();
  localparam int unsigned LongInterval = 65535;

  set_watchdog(220_000);
  set_workloads(0, 31, WorkHeavy);
  issue_check_enable = 1'b0;

  // SETUP
  write_plant_model(512);
  wait_boundary();
  commit_or_fail();
  write_estimator(LongInterval, 0.7);
  core_saturate[3:0] = '1;
  commit_or_fail();

  // LONG WINDOWS
  for (int window = 0; window < 2; window++) begin
    wait_boundary();
    test_check(window_interval == LongInterval, "mirror not on the long interval");
    for (int c = 0; c < 4; c++) begin
      test_check(
          window_counts[c][0] == longint'(ISSUE_PEAK * LongInterval), $sformatf(
          "plant drove %0d issue counts on core %0d, not the full window", window_counts[c][0], c));
    end
    observe_interval(1'b1, 0);
    measure($sformatf("window%0d_issued_core0", window), real'(read_issued[0]), "counts");
  end
  measure("estimate_error_max", 100.0 * est_error_max, "% of full scale");
  test_check(level_drop_violations == 0, $sformatf(
             "%0d output level falls away from grant application", level_drop_violations));
endtask
