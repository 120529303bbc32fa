// Four partitions with different loads on a binding PL1 limit. Every window
// is scored against the reference model: estimates from the first window,
// and shares and core budgets once demand has been constant for 10
// intervals. The sum of the shares is checked against PACKAGE_BUDGET in
// every sequence.
task automatic test_closed_main_path();
  set_watchdog(60_000);
  set_workloads(0, 7, WorkHeavy);
  set_workloads(8, 15, WorkVirus);
  set_workloads(16, 23, WorkLight);
  set_workloads(24, 31, WorkVector);

  // SETUP
  write_plant_model(1024);
  write_partition(0, 0, 7, 16, 12.0, 0.0);
  write_partition(1, 8, 15, 32, 0.0, 0.0);
  write_partition(2, 16, 23, 16, 10.0, 40.0);
  write_partition(3, 24, 31, 8, 0.0, 30.0);
  reg_write(REG_PART_ENABLE, 32'h0F);
  write_limits(120.0, 150.0);
  wait_boundary();
  commit_or_fail();

  // SCORING
  for (int window = 0; window < 16; window++) begin
    wait_boundary();
    observe_interval(1'b1, (window >= 10) ? 2 : 1);
  end

  measure("estimate_error_max", 100.0 * est_error_max, "% of full scale");
  measure("share_error_max", 100.0 * share_error_max, "% of model share");
  measure("core_budget_error_max", 100.0 * budget_error_max, "% of model budget");
  measure("package_power", window_package_power, "W");
  test_check(est_checks >= 32 * 16, "too few estimate checks");
  test_check(share_checks >= 8 * 6, "too few share checks");
  report_invariants();
endtask
