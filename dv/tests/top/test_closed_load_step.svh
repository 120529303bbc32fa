// The load steps from light cores under PL1 to heavy cores well above it,
// then part of it falls back to light while the rest stays above the limit.
task automatic test_closed_load_step();
  int  settle;
  real overshoot;
  real limit;

  set_watchdog(150_000);
  limit = 90.0;

  // SETUP
  set_workloads(0, 31, WorkLight);
  write_plant_model(512);
  write_package_loops();
  write_limits(limit, limit);

  // Cores 0 to 7 get their own partition, weighted by core count so that the
  // heavy phase splits as one partition. In a shared partition the light
  // cores would be cut in proportion with the heavy ones, which under the
  // demand rate holds them at level 15 long enough for a P-state step down.
  write_partition(0, 8, 31, 48, 0.0, 0.0);
  write_partition(1, 0, 7, 16, 0.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h03);
  wait_boundary();
  commit_or_fail();
  limit_phase("light", limit, 1'b1, 12, 1'b0, settle, overshoot);

  // LOAD UP
  set_workloads(0, 31, WorkHeavy);
  limit_phase("load_up", limit, 1'b1, 25, 1'b1, settle, overshoot);
  check_phase("load step up", settle, overshoot);

  // LOAD DOWN
  set_workloads(0, 7, WorkLight);
  limit_phase("load_down", limit, 1'b0, 25, 1'b1, settle, overshoot);
  check_phase("load step down", settle, overshoot);
  measure("withheld_windows", real'(pkg_withheld_windows), "windows");
  report_invariants();
endtask
