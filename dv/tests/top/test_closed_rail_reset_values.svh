// A power virus on the eight cores of rail 0 with every register of the rail
// guard at its reset value: limits, margin, model coefficients, load gain and
// offset, shifts and blame weights. Only the estimator and the leakage table
// are programmed. The virus asks for about 180 A, above the 125 A reset limit
// of a nominal rail, so the reset limit must bind rail 0 (a cut rail budget,
// a trip or a sample over the limit), and no rail may stay over its limit
// for more than 2 consecutive samples.
task automatic test_closed_rail_reset_values();
  int unsigned worst;
  int unsigned bind_windows;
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
  bind_windows = 0;
  for (int window = 0; window < 30; window++) begin
    bit  binds;
    real budget;
    real demand;
    wait_boundary();
    drain_rail_log();
    read_rail_binding(0, binds, budget, demand);
    if (binds) bind_windows++;
    $display("RESET_VALUES window %0d rail 0 %0.2f W budget %0.2f W demand %0.2f W",
             boundary_index, window_rail_power[0], budget, demand);
  end

  worst = report_rail_guard();
  measure("rail0_binding_windows", real'(bind_windows), "windows");
  test_check(rail_samples[0] > 200, "too few rail 0 samples");
  test_check(bind_windows > 0 || rail_trip_pulses[0] > 0 || rail_over_count[0] > 0,
             "the reset limit never bound rail 0 under the virus");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
