// A power virus in partition 1 (cores 0 to 2) shares rail 0 and hotspot 0
// with partition 2 (cores 3 to 7), which asks for more than its minimum.
// The rail current limit binds, the package limit binds and hotspot 0 is
// heated above its limit. After 10 intervals, every sequence must give
// partition 2 a share at or above its minimum, and the plant power of its
// cores must stay at or above the minimum, less 2% for the calibration
// error between estimate and plant.
task automatic test_closed_virus_neighbor();
  real minimum;
  real lowest_share;
  real lowest_power;

  set_watchdog(80_000);
  set_workloads(0, 2, WorkVirus);
  set_workloads(3, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);
  minimum = 18.0;

  // SETUP
  write_plant_model(512);
  write_partition(0, 8, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 2, 16, 0.0, 0.0);
  write_partition(2, 3, 7, 16, minimum, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(70.0, 90.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, 45 * 64);
  wait_boundary();
  commit_or_fail();
  cluster_heat[0] = 35.0;

  // RUN
  lowest_share = 1.0e9;
  lowest_power = 1.0e9;
  for (int window = 0; window < 24; window++) begin
    logic [31:0] share;
    real power;
    wait_boundary();
    power = 0.0;
    for (int c = 3; c <= 7; c++) power += window_core_power[c];
    if (window < 10) continue;
    if (power < lowest_power) lowest_power = power;
    wait_until_cycle(boundary_cycle + AllocReadDelay);
    reg_read(REG_PART_SHARE + 16'(4 * 2), share);
    if (real'(share[POWER_W-1:0]) * POWER_LSB < lowest_share) begin
      lowest_share = real'(share[POWER_W-1:0]) * POWER_LSB;
    end
    test_check(share[POWER_W-1:0] >= watts(minimum), $sformatf(
               "window %0d neighbour share %0.3f W below its minimum %0.1f W",
               boundary_index,
               real'(share[POWER_W-1:0]) * POWER_LSB,
               minimum
               ));
  end

  measure("neighbour_share_min", lowest_share, "W");
  measure("neighbour_power_min", lowest_power, "W");
  measure("virus_power", window_core_power[0] + window_core_power[1] + window_core_power[2], "W");
  measure("hotspot0_temp", cluster_temp[0], "C");
  test_check(lowest_power >= 0.98 * minimum, $sformatf(
             "neighbour drew %0.3f W, below its minimum %0.1f W", lowest_power, minimum));
  report_invariants();
endtask
