localparam real PartStepLimit = 90.0;
localparam real PartStepIssue = 3.0;
localparam int PartStepParts = 4;  // partitions 0 to 3 step
localparam int PartStepBefore = 24;
localparam int PartStepSettledFrom = 20;  // window of the phase before the step
localparam int PartStepAfter = 30;
localparam real PartStepOverMin = 0.30;  // full-issue load over the limit after the step

// Core k sits in partition k mod 8, set up as in closed_mix_step. The cores of
// partitions 4 to 7 issue 3 instructions a cycle with the standard mix and
// those of partitions 0 to 3 idle, which holds the package at PL1 = PL2 =
// 90 W with the busy cores cut. At a boundary the idle cores move to the
// vector mix at 3 a cycle, and at full issue the package would then draw
// about three times the limit. The limit sits well under the load before
// the step, because the trim takes about 20 intervals to cut a load only a
// few percent over the limit.
task automatic test_closed_part_step();
  int          settle;
  real         overshoot;
  real         full;
  int unsigned worst;

  set_watchdog(80_000);
  short_shift = PkgShortShift;

  // SETUP
  for (int c = 0; c < NUM_CORES; c++) begin
    if (c % NUM_PARTS < PartStepParts) begin
      set_workloads(c, c, WorkIdle);
    end else begin
      set_workloads(c, c, WorkHeavy);
      core_rate[c] = PartStepIssue;
    end
  end
  write_plant_model(512);
  reg_write(REG_PSTATE_LEVEL, 15);
  reg_write(REG_PSTATE_LEVEL + 16'h4, 15);
  write_limits(PartStepLimit, PartStepLimit);
  for (int p = 0; p < NUM_PARTS; p++) begin
    write_partition(p, p, NUM_CORES - 1, 16, 0.0, 0.0, NUM_PARTS);
  end
  reg_write(REG_PART_ENABLE, 32'hFF);
  wait_boundary();
  commit_or_fail();

  // PART OF THE DIE IDLE
  limit_phase("partial", PartStepLimit, 1'b1, PartStepBefore, 1'b1, settle, overshoot);
  test_check(settle <= PartStepSettledFrom, $sformatf(
             "package settled from window %0d before the step, so the case was not set up",
             settle));

  // STEP AT A BOUNDARY
  wait_boundary();
  for (int c = 0; c < NUM_CORES; c++) begin
    if (c % NUM_PARTS < PartStepParts) begin
      core_workload[c] = WorkVector;
      core_rate[c] = PartStepIssue;
    end
  end
  clear_rail_guard_figures();
  measure("step_offset", real'(cycle - boundary_cycle), "cycles");
  limit_phase("step", PartStepLimit, 1'b1, PartStepAfter, 1'b1, settle, overshoot);
  worst = report_rail_guard();
  full = full_issue_power();
  measure("step_full_issue_power", full, "W");
  measure("withheld_windows", real'(pkg_withheld_windows), "windows");
  test_check(full >= (1.0 + PartStepOverMin) * PartStepLimit, $sformatf(
             "%0.2f W at full issue after the step, under %0.0f%% over the limit, so the case was not set up",
             full, 100.0 * PartStepOverMin));
  check_package_step("part step", "step", PartStepLimit, settle, worst);
  report_invariants();
endtask
