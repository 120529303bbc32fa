// Rail 0 runs a power virus against a current limit far below its draw,
// the other rails run heavy work under limits they do not reach. No rail
// may stay over its limit for more than 2 consecutive samples.
task automatic test_closed_rail_limit();
  int unsigned worst;

  set_watchdog(80_000);
  set_workloads(0, 7, WorkVirus);
  set_workloads(8, 31, WorkHeavy);

  // SETUP
  write_plant_model(512);
  reg_write(REG_RAIL_CURRENT_LIMIT, 50 * 64);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  clear_rail_overruns();

  // RUN
  for (int window = 0; window < 30; window++) wait_boundary();

  worst = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    measure($sformatf("rail%0d_over_run_max", r), real'(rail_over_run_max[r]), "samples");
    measure($sformatf("rail%0d_over_samples", r), real'(rail_over_samples[r]), "samples");
    measure($sformatf("rail%0d_power", r), window_rail_power[r], "W");
    if (rail_over_run_max[r] > worst) worst = rail_over_run_max[r];
  end
  test_check(rail_samples[0] > 200, "too few rail 0 samples");
  test_check(window_rail_power[0] > 0.5 * 50.0 * 0.8,
             "rail 0 stayed below half its limit, so the limit was never exercised");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
