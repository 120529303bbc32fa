// One allocation with a share at its floor, one at its cap and one on lambda.
// Partition 0 has a small weight and a minimum below its demand, partition 2
// a cap below its demand, and the virus partition 1 takes what lambda leaves.
// Shares are scored against the reference model once demand has been steady
// for 10 intervals, and the floor and the cap are checked against the
// programmed minimum and cap.
task automatic test_closed_share_clamps();
  logic [31:0] data;
  real share[NUM_PARTS];

  set_watchdog(60_000);
  set_workloads(0, 7, WorkHeavy);
  set_workloads(8, 15, WorkVirus);
  set_workloads(16, 23, WorkHeavy);
  set_workloads(24, 31, WorkLight);

  // SETUP
  write_plant_model(1024);
  write_partition(0, 0, 7, 4, 24.0, 0.0);
  write_partition(1, 8, 15, 32, 0.0, 0.0);
  write_partition(2, 16, 23, 16, 0.0, 15.0);
  write_partition(3, 24, 31, 8, 0.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h0F);
  write_limits(110.0, 150.0);
  wait_boundary();
  commit_or_fail();

  // SCORING
  for (int window = 0; window < 14; window++) begin
    wait_boundary();
    observe_interval(1'b0, (window >= 10) ? 2 : 1);
  end

  for (int p = 0; p < NUM_PARTS; p++) begin
    reg_read(REG_PART_SHARE + 16'(4 * p), data);
    share[p] = real'(data[POWER_W-1:0]) * POWER_LSB;
  end
  measure("floor_share", share[0], "W");
  measure("lambda_share", share[1], "W");
  measure("cap_share", share[2], "W");
  measure("share_error_max", 100.0 * share_error_max, "% of model share");
  test_check(share[0] >= 24.0 - POWER_LSB && share[0] <= 24.0 * 1.01, $sformatf(
             "partition 0 share %0.3f W is not at its 24 W floor", share[0]));
  test_check(share[2] >= 15.0 * 0.99 && share[2] <= 15.0 + POWER_LSB, $sformatf(
             "partition 2 share %0.3f W is not at its 15 W cap", share[2]));
  test_check(share[1] > share[0] && share[1] > share[2], $sformatf(
             "partition 1 share %0.3f W is not above the floor and the cap", share[1]));
  test_check(share_checks >= 4 * 8, "too few share checks");
  report_invariants();
endtask
