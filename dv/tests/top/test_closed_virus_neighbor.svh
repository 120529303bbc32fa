// A power virus in partition 1 (cores 0 and 1) shares rail 0 and hotspot 0
// (cluster 0) with the neighbour, partition 2 (cores 2 and 3), which asks for
// more than its minimum. PL1 and PL2 are far above the load, the rail 0
// current limit binds and the thermal limit is low enough for hotspot 0 to
// bind. From window 10 on, over 24 windows, the neighbour's share and the
// plant power of its two cores must stay at or above its minimum.
task automatic test_closed_virus_neighbor();
  real minimum;
  real lowest_share;
  real lowest_power;
  real highest_temp;
  int unsigned trip_samples;

  set_watchdog(120_000);
  set_workloads(0, 1, WorkVirus);
  set_workloads(2, 3, WorkHeavy);
  set_workloads(4, 31, WorkLight);
  minimum = 8.0;

  // SETUP
  write_plant_model(512);
  write_partition(0, 4, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 1, 16, 0.0, 0.0);
  write_partition(2, 2, 3, 16, minimum, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, 40 * 64);
  reg_write(REG_THERMAL_LIMIT, 70 * 16);
  wait_boundary();
  commit_or_fail();

  // RUN
  lowest_share = 1.0e9;
  lowest_power = 1.0e9;
  highest_temp = 0.0;
  trip_samples = 0;
  for (int window = 0; window < 34; window++) begin
    logic [31:0] share;
    real power;
    wait_boundary();
    power = window_core_power[2] + window_core_power[3];
    if (window < 10) continue;
    if (power < lowest_power) lowest_power = power;
    if (cluster_temp[0] > highest_temp) highest_temp = cluster_temp[0];
    wait_until_cycle(boundary_cycle + AllocReadDelay);
    reg_read(REG_PART_SHARE + 16'(4 * 2), share);
    if (real'(share[POWER_W-1:0]) * POWER_LSB < lowest_share) begin
      lowest_share = real'(share[POWER_W-1:0]) * POWER_LSB;
    end
  end
  trip_samples = rail_over_samples[0];

  measure("neighbour_share_min", lowest_share, "W");
  measure("neighbour_power_min", lowest_power, "W");
  measure("virus_power", window_core_power[0] + window_core_power[1], "W");
  measure("hotspot0_temp_max", highest_temp, "C");
  measure("rail0_over_samples", real'(trip_samples), "samples");
  test_check(highest_temp > 70.0, "hotspot 0 never reached its limit, the hotspot did not bind");
  test_check(trip_samples > 0, "rail 0 never went over its current limit, the rail did not bind");
  test_check(lowest_share >= minimum, $sformatf(
             "neighbour share fell to %0.3f W, below its minimum %0.1f W", lowest_share, minimum));
  test_check(lowest_power >= minimum, $sformatf(
             "neighbour drew %0.3f W, below its minimum %0.1f W", lowest_power, minimum));
  report_invariants();
endtask
