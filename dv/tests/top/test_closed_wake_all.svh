// All 32 cores sit idle until their caps have been reclaimed, then wake at
// once to a power virus. Later a single idle window follows full load.
// The total issue rate of every window may exceed the previous one by at
// most the programmed step.
task automatic test_closed_wake_all();
  set_watchdog(80_000);
  set_workloads(0, 31, WorkHeavy);

  // SETUP
  write_plant_model(512);
  wait_boundary();
  commit_or_fail();

  // IDLE
  set_workloads(0, 31, WorkIdle);
  for (int window = 0; window < 8; window++) wait_boundary();
  measure("idle_issue_rate", issue_rate, "sixteenths");

  // WAKE
  set_workloads(0, 31, WorkVirus);
  for (int window = 0; window < 20; window++) wait_boundary();
  measure("loaded_issue_rate", issue_rate, "sixteenths");
  test_check(issue_rate > 200.0, $sformatf(
             "cores did not ramp up, issue rate %0.1f sixteenths", issue_rate));

  // SHORT IDLE
  set_workloads(0, 31, WorkIdle);
  wait_boundary();
  set_workloads(0, 31, WorkVirus);
  for (int window = 0; window < 10; window++) wait_boundary();
  report_invariants();
endtask
