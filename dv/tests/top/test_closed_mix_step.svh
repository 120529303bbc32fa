// Every core issues 3 instructions a cycle under PL1 = PL2 = 100 W, with
// core k in partition k mod 8. Once the standard mix has settled, every core
// moves to the vector mix at the same issue rate, which raises package power
// by about four fifths within a cycle. The estimator is programmed for the
// nominal die, the package loops keep their reset values and the P-state
// policy is off, so the package limits are the only limits.
localparam real MixStepLimit = 100.0;
localparam real MixStepIssue = 3.0;
// With the estimator at the nominal die the standard mix comes within 2% of
// the limit only from about window 18, later than with a programmed estimator.
localparam int MixStepBefore = 24;
localparam int MixStepSettledFrom = 20;  // window of the standard mix phase
localparam int MixStepAfter = 30;

// The mix changes as the standard phase returns, inside window 0 of the
// vector phase, so window 3 is the third whole interval after the step.
localparam int MixStepOvershootFrom = 3;

task automatic test_closed_mix_step();
  int          settle;
  real         overshoot;
  int unsigned worst;

  set_watchdog(80_000);
  short_shift = PkgShortShift;

  // SETUP
  set_workloads(0, NUM_CORES - 1, WorkHeavy);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = MixStepIssue;
  write_plant_model(512);
  reg_write(REG_PSTATE_LEVEL, 15);
  reg_write(REG_PSTATE_LEVEL + 16'h4, 15);
  write_limits(MixStepLimit, MixStepLimit);
  for (int p = 0; p < NUM_PARTS; p++) begin
    write_partition(p, p, NUM_CORES - 1, 16, 0.0, 0.0, NUM_PARTS);
  end
  reg_write(REG_PART_ENABLE, 32'hFF);
  wait_boundary();
  commit_or_fail();

  // STANDARD MIX
  limit_phase("standard", MixStepLimit, 1'b1, MixStepBefore, 1'b1, settle, overshoot);
  test_check(settle <= MixStepSettledFrom, $sformatf(
             "standard mix settled from window %0d, so the case was not set up", settle));

  // VECTOR MIX
  for (int c = 0; c < NUM_CORES; c++) core_workload[c] = WorkVector;
  clear_rail_guard_figures();
  measure("step_offset", real'(cycle - boundary_cycle), "cycles");
  limit_phase("vector", MixStepLimit, 1'b1, MixStepAfter, 1'b1, settle, overshoot,
              MixStepOvershootFrom);
  worst = report_rail_guard();
  measure("withheld_windows", real'(pkg_withheld_windows), "windows");
  check_phase("mix step", settle, overshoot);
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
