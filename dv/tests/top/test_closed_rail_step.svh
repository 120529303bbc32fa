// Rail 0 steps from light work to a power virus against a 60 A limit while
// the other rails stay light. The step reaches the rail through the ramp
// grants, one load step every interval, and each one rings the regulator.
task automatic test_closed_rail_step();
  int unsigned worst;
  real         start_power;

  set_watchdog(80_000);
  set_workloads(0, 31, WorkLight);

  // SETUP
  write_plant_model(512);
  write_rail_guard(6.0, 24.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, 60 * 64);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 8; window++) wait_boundary();
  start_power = window_rail_power[0];
  clear_rail_overruns();

  // RUN
  set_workloads(0, 7, WorkVirus);
  for (int window = 0; window < 24; window++) begin
    wait_boundary();
    print_rail_state();
  end

  worst = report_rail_runs();
  measure("rail0_power_before_step", start_power, "W");
  test_check(window_rail_power[0] > 1.5 * start_power, "the load step never reached rail 0");
  test_check(window_rail_power[0] > 0.5 * 60.0 * 0.8,
             "rail 0 stayed below half its limit, so the limit was never exercised");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
