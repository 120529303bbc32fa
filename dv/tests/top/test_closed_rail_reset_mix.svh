// The eight cores of rail 0 move from integer to vector code at an unchanged
// issue rate of 2.9 a cycle, with every rail register at its reset value.
// The plant's load moves from about 57 A to about 121 A, under the 125 A
// reset limit but past its setpoint, and the regulator rings well above the
// limit after the step. No grant is involved, so only a reset model that sees
// the change of mix through the reset event weights can trip in time. No
// rail may stay over its limit for more than 2 consecutive samples.
localparam real ResetMixRate = 2.9;
localparam int unsigned ResetMixSettle = 14;
localparam int unsigned ResetMixWindows = 16;

task automatic test_closed_rail_reset_mix();
  int unsigned worst;
  int unsigned mismatches;
  real         start_power;
  real         end_power;
  real         start_issue;
  real         end_issue;

  set_watchdog(80_000);
  set_workloads(0, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_rate[c] = ResetMixRate;

  // SETUP
  rail_reset_mismatches(mismatches);
  write_plant_model(512);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < ResetMixSettle; window++) wait_boundary();
  start_power = window_rail_power[0];
  start_issue = 0.0;
  for (int c = 0; c < CORES_PER_RAIL; c++) begin
    start_issue += real'(window_counts[c][0]) / real'(window_interval);
  end
  drain_rail_log();
  clear_rail_guard_figures();
  clear_rail_overruns();

  // RUN
  wait_until_cycle(boundary_cycle + longint'(active_cfg.interval) / 2);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_workload[c] = WorkVector;
  for (int window = 0; window < ResetMixWindows; window++) begin
    wait_boundary();
    drain_rail_log();
    print_rail_state();
  end
  end_power = window_rail_power[0];
  end_issue = 0.0;
  for (int c = 0; c < CORES_PER_RAIL; c++) begin
    end_issue += real'(window_counts[c][0]) / real'(window_interval);
  end

  worst = report_rail_guard();
  measure("rail0_power_before_mix", start_power, "W");
  measure("rail0_power_after_mix", end_power, "W");
  measure("rail0_issue_before_mix", start_issue, "per cycle");
  measure("rail0_issue_last_window", end_issue, "per cycle");
  measure("reset_table_mismatches", real'(mismatches), "registers");
  test_check(mismatches == 0, $sformatf(
             "%0d rail registers differ from the register table after reset", mismatches));
  test_check(start_power > 40.0, "rail 0 below 40 W before the switch");
  test_check(end_power > 1.5 * start_power, "the instruction mix did not raise the load");
  test_check(rail_trip_pulses[0] + rail_over_count[0] > 0,
             "no trip and no sample over the limit, so the step never reached the reset limit");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
