// A power virus on the eight cores of rail 0 with every register of the rail
// guard at its reset value: limits, margin, model coefficients, load gain and
// offset, shifts and blame weights. Only the estimator and the leakage table
// are programmed. The reset limit of a nominal rail is below the virus load,
// so the guard must trip on rail 0, and no rail may stay over its limit for
// more than 2 consecutive samples.
task automatic test_closed_rail_reset_values();
  int unsigned worst;
  logic [31:0] value;

  set_watchdog(100_000);
  set_workloads(0, 7, WorkVirus);
  set_workloads(8, 31, WorkLight);

  // SETUP
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_read(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), value);
    test_check(value[CURRENT_W-1:0] == RailResetLimit, $sformatf(
               "RAIL_CURRENT_LIMIT[%0d] reads 0x%04h after reset, 0x%04h in the register table",
               r, value[CURRENT_W-1:0], RailResetLimit));
  end
  reg_read(REG_RAIL_MARGIN, value);
  test_check(value[CURRENT_W-1:0] == RailResetMargin, $sformatf(
             "RAIL_MARGIN reads 0x%04h after reset, 0x%04h in the register table",
             value[CURRENT_W-1:0], RailResetMargin));
  write_plant_model(512);
  wait_boundary();
  commit_or_fail();
  drain_rail_log();
  clear_rail_guard_figures();

  // RUN
  for (int window = 0; window < 30; window++) begin
    wait_boundary();
    drain_rail_log();
    print_rail_state();
  end

  worst = report_rail_guard();
  test_check(rail_samples[0] > 200, "too few rail 0 samples");
  test_check(rail_sample_max[0] > rail_active.current_limit[0]
             || rail_predict_over[0] > 0 || rail_trip_pulses[0] > 0,
             "the virus never reached the reset limit of rail 0, so the limit was never exercised");
  test_check(rail_trip_pulses[0] > 0, "no EV_RAIL_TRIP entry for rail 0 at the reset values");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
