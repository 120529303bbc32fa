localparam real MixStartLimit = 100.0;
localparam real MixStartIssue = 3.0;
localparam int MixStartWindows = 30;

// Set up as closed_mix_step, but with the P-state policy and every other
// register at its reset value. The cores idle while the configuration is
// written and checked, and at the boundary that applies it every core starts
// issuing 3 instructions a cycle with the vector mix.
task automatic test_closed_mix_start();
  int          settle;
  real         overshoot;
  int unsigned worst;
  bit          accepted;
  logic [31:0] status;

  set_watchdog(60_000);
  short_shift = PkgShortShift;

  // SETUP
  set_workloads(0, NUM_CORES - 1, WorkIdle);
  write_plant_model(512);
  write_limits(MixStartLimit, MixStartLimit);
  for (int p = 0; p < NUM_PARTS; p++) begin
    write_partition(p, p, NUM_CORES - 1, 16, 0.0, 0.0, NUM_PARTS);
  end
  reg_write(REG_PART_ENABLE, 32'hFF);
  wait_boundary();
  commit_config(1'b0, accepted);
  test_check(accepted, "commit rejected");
  test_check(commit_armed, "commit applied before the load could start with it");

  // START AT THE APPLYING BOUNDARY
  while (commit_armed) @(boundary_event);
  for (int c = 0; c < NUM_CORES; c++) begin
    core_workload[c] = WorkVector;
    core_rate[c] = MixStartIssue;
  end
  clear_rail_guard_figures();
  measure("start_offset", real'(cycle - boundary_cycle), "cycles");
  test_check(commit_apply == boundary_cycle, "load started away from the applying boundary");
  wait_cycles(ApplySlack);
  reg_read(REG_COMMIT_STATUS, status);
  test_check(!status[COMMIT_PENDING_BIT] && status[COMMIT_APPLIED_BIT], $sformatf(
             "commit not applied at the boundary, COMMIT_STATUS 0x%08h", status));

  // VECTOR MIX FROM IDLE
  // The issue rate rises from idle, so this is no step at a constant issue
  // rate and the overshoot counts over the whole phase as for any approach
  // from below.
  limit_phase("start", MixStartLimit, 1'b1, MixStartWindows, 1'b1, settle, overshoot, -1, 1'b0);
  worst = report_rail_guard();
  report_phase_means("start");
  report_phase_loop("start");
  measure("start_budget_rise_max", real'(phase_budget_rise()) * POWER_LSB, "W");
  measure("withheld_windows", real'(pkg_withheld_windows), "windows");

  // CHECKS
  // The invariants go first, so that their figures are printed even when
  // the package misses its target.
  report_invariants();
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  check_phase("mix start", settle, overshoot);
endtask
