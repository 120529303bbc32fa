// Traffic runs on a 1,024-cycle interval with one coefficient set, and a
// commit mid-traffic moves to 512 cycles with new coefficients. The window
// that closes at the commit boundary must be estimated with the old
// interval and coefficients, and later windows with the new ones. Every
// estimate is compared with the reference model.
task automatic test_closed_interval_commit();
  set_watchdog(60_000);
  set_workloads(0, 7, WorkHeavy);
  set_workloads(8, 15, WorkVector);
  set_workloads(16, 23, WorkLight);
  set_workloads(24, 31, WorkVirus);

  // SETUP
  write_plant_model(1024);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 4; window++) begin
    wait_boundary();
    observe_interval(1'b1, 1);
  end

  // NEW INTERVAL AND COEFFICIENTS
  // The commit lands at the next boundary, so the window observed just
  // after it is the last one of the old set.
  write_estimator(512, 0.5);
  commit_or_fail();
  observe_interval(1'b1, 0);
  measure("commit_window_estimate_error", 100.0 * est_error_max, "% of full scale");
  for (int window = 0; window < 8; window++) begin
    wait_boundary();
    observe_interval(1'b1, 0);
  end

  measure("estimate_error_max", 100.0 * est_error_max, "% of full scale");
  test_check(window_interval == 512, "mirror did not move to the new interval");
  report_invariants();
endtask
