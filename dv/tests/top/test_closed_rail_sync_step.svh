// The eight cores of rail 0 issue close to 2.9 instructions a cycle with no
// events but the issue count, a light load of about 36 A that keeps their
// caps high. In the middle of a window all eight switch to the full virus
// mix in the same cycle, which asks for about 180 A against a 60 A limit at
// the caps they already hold. The next boundary is 256 cycles away, so only
// the guard can answer in time, and it must raise all eight cores in one
// evaluation. No rail may stay over its limit for more than 2 consecutive
// samples, and the rail 0 load must be back under the limit before the
// boundary.
localparam int unsigned SyncStepLimit = 60 * 64;
localparam int unsigned SyncStepOffset = 256;  // step, cycles after a boundary
localparam real SyncStepLightMix = 0.0;

task automatic test_closed_rail_sync_step();
  int unsigned worst;
  int unsigned levels_before[CORES_PER_RAIL];
  int unsigned grant_changes;
  longint      step_cycle;
  longint      under_cycle;
  real         load_peak;
  real         start_power;
  string       line;

  set_watchdog(100_000);
  set_workloads(0, 7, WorkVirus);
  set_workloads(8, 31, WorkLight);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_mix_scale[c] = SyncStepLightMix;

  // SETUP
  write_plant_model(512);
  write_rail_guard(6.0, 24.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, SyncStepLimit);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 12; window++) wait_boundary();
  start_power = window_rail_power[0];
  drain_rail_log();
  clear_rail_guard_figures();

  // STEP
  // Levels are taken just before the step and compared over the cycles
  // after it, which hold no boundary and so no grant.
  wait_until_cycle(boundary_cycle + SyncStepOffset - 1);
  @(negedge clk);
  line = "SYNC_STEP levels before";
  for (int i = 0; i < CORES_PER_RAIL; i++) begin
    levels_before[i] = core_rsp[i].throttle;
    line = {line, $sformatf(" %0d", levels_before[i])};
  end
  $display("%s", line);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_mix_scale[c] = 1.0;
  step_cycle = cycle;

  // Guard response within the window
  under_cycle = -1;
  load_peak = 0.0;
  grant_changes = 0;
  while (cycle < boundary_cycle + longint'(active_cfg.interval) - 2) begin
    @(negedge clk);
    if (rail_load[0] > load_peak) load_peak = rail_load[0];
    if (under_cycle < 0 && load_peak > real'(SyncStepLimit) / 64.0
        && rail_load[0] < real'(SyncStepLimit) / 64.0) begin
      under_cycle = cycle;
    end
  end
  line = "SYNC_STEP levels before the boundary";
  for (int i = 0; i < CORES_PER_RAIL; i++) begin
    line = {line, $sformatf(" %0d", core_rsp[i].throttle)};
    if (core_rsp[i].throttle < levels_before[i]) grant_changes++;
  end
  $display("%s", line);

  // RUN
  for (int window = 0; window < 16; window++) begin
    wait_boundary();
    drain_rail_log();
    print_rail_state();
  end

  worst = report_rail_guard();
  measure("rail0_power_before_step", start_power, "W");
  measure("rail0_load_peak", load_peak, "A");
  measure("load_under_limit_cycles",
          (under_cycle < 0) ? -1.0 : real'(under_cycle - step_cycle), "cycles");
  test_check(start_power < 0.75 * 60.0 * 0.85, "rail 0 not light before the step");
  test_check(load_peak > 1.5 * real'(SyncStepLimit) / 64.0,
             "the step did not take the rail 0 load past 1.5 times its limit");
  test_check(grant_changes == 0, "a level fell between the step and the boundary");
  test_check(under_cycle >= 0, "rail 0 load still over its limit at the next boundary");
  test_check(rail_trip_pulses[0] > 0, "no EV_RAIL_TRIP entry for rail 0");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
