// The eight cores of rail 0 switch from integer to vector code at an
// unchanged issue rate of 2.07 a cycle. The plant's load moves from about
// 42 A to about 88 A against a 100 A limit and a 10 A margin. The load
// stays under the setpoint, but the regulator current rings to about
// 103 A, so only the predicted peak can trip in time.
localparam real MixRate = 2.07;

task automatic test_closed_rail_mix();
  int unsigned worst;
  real         start_power;

  set_watchdog(80_000);
  set_workloads(0, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_rate[c] = MixRate;

  // SETUP
  write_plant_model(512);
  write_rail_guard(10.0, 24.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, 100 * 64);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 14; window++) wait_boundary();
  start_power = window_rail_power[0];
  clear_rail_overruns();

  // RUN
  for (int c = 0; c < CORES_PER_RAIL; c++) core_workload[c] = WorkVector;
  for (int window = 0; window < 16; window++) begin
    wait_boundary();
    print_rail_state();
  end

  worst = report_rail_runs();
  measure("rail0_power_before_mix", start_power, "W");
  test_check(start_power > 30.0, "rail 0 below 30 W before the switch");
  test_check(window_rail_power[0] > 1.5 * start_power, "the instruction mix did not raise the load");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
