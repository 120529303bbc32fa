// The mix step of closed_mix_step with the P-state policy at its reset
// values, so cores under a deep cut step down during the standard phase.
task automatic test_closed_mix_step_pstate();
  int          settle;
  real         overshoot;
  int unsigned worst;

  set_watchdog(80_000);
  short_shift = PkgShortShift;

  // SETUP
  set_workloads(0, NUM_CORES - 1, WorkHeavy);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = MixStepIssue;
  write_plant_model(512);
  write_limits(MixStepLimit, MixStepLimit);
  for (int p = 0; p < NUM_PARTS; p++) begin
    write_partition(p, p, NUM_CORES - 1, 16, 0.0, 0.0, NUM_PARTS);
  end
  reg_write(REG_PART_ENABLE, 32'hFF);
  wait_boundary();
  commit_or_fail();

  // STANDARD MIX
  limit_phase("standard", MixStepLimit, 1'b1, MixStepBefore, 1'b1, settle, overshoot, -1, 1'b0);
  report_phase_loop("standard");
  test_check(settle <= MixStepSettledFrom, $sformatf(
             "standard mix settled from window %0d, so the case was not set up", settle));

  // VECTOR MIX
  for (int c = 0; c < NUM_CORES; c++) core_workload[c] = WorkVector;
  clear_rail_guard_figures();
  measure("step_offset", real'(cycle - boundary_cycle), "cycles");
  limit_phase("vector", MixStepLimit, 1'b1, MixStepAfter, 1'b1, settle, overshoot,
              MixStepOvershootFrom, 1'b0);
  worst = report_rail_guard();
  report_phase_means("vector");
  report_phase_loop("vector");
  measure("vector_budget_rise_max", real'(phase_budget_rise()) * POWER_LSB, "W");
  measure("withheld_windows", real'(pkg_withheld_windows), "windows");

  // CHECKS
  // The invariants go first, so that their figures are printed even when
  // the package misses its target.
  report_invariants();
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  check_phase("mix step", settle, overshoot);
endtask
