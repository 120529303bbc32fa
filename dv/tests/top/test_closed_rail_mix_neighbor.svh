// A virus partition (cores 0 and 1) runs at 0.4 of the virus event mix
// beside a neighbour (cores 2 and 3) held at its 8 W minimum by a 40 A limit
// on rail 0. Partition 0 runs heavy work on cores 4 to 7. In the middle of a
// window the virus moves to the full mix at the same issue rate, which
// doubles its energy per instruction (3.2 W to 6.4 W an instruction in the
// plant) with no grant. Its guard levels come from the allocation before the
// change, so only a guard that ranks the virus by its live load keeps the
// neighbour. The neighbour's plant power must stay at or above its minimum
// in every window from the settled allocation on, and no rail may stay over
// its limit for more than 2 consecutive samples.
localparam int unsigned MixNeighbourSettle = 14;
localparam int unsigned MixNeighbourBefore = 4;  // windows read before the change
localparam int unsigned MixNeighbourAfter = 24;
localparam real MixNeighbourLowMix = 0.4;
localparam real MixNeighbourMinimum = 8.0;
localparam int unsigned MixNeighbourLimit = 40 * 64;

task automatic test_closed_rail_mix_neighbor();
  int unsigned worst;
  int unsigned windows;
  int unsigned below;
  real         lowest;
  real         virus_before;
  real         virus_after;
  real         issued_before;
  real         issued_after;

  set_watchdog(140_000);
  set_workloads(0, 1, WorkVirus);
  set_workloads(2, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);
  core_mix_scale[0] = MixNeighbourLowMix;
  core_mix_scale[1] = MixNeighbourLowMix;

  // SETUP
  write_plant_model(512);
  write_rail_guard(5.0, 24.0);
  write_partition(0, 4, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 1, 16, 0.0, 0.0);
  write_partition(2, 2, 3, 16, MixNeighbourMinimum, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, MixNeighbourLimit);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < MixNeighbourSettle; window++) wait_boundary();
  drain_rail_log();
  clear_rail_guard_figures();

  // RUN
  windows = 0;
  below = 0;
  lowest = 1.0e9;
  virus_before = 0.0;
  issued_before = 0.0;
  for (int window = 0; window < MixNeighbourBefore + MixNeighbourAfter; window++) begin
    real neighbour;
    real virus;
    real issued;
    if (window == MixNeighbourBefore) begin
      wait_until_cycle(boundary_cycle + longint'(active_cfg.interval) / 2);
      core_mix_scale[0] = 1.0;
      core_mix_scale[1] = 1.0;
    end
    wait_boundary();
    drain_rail_log();
    neighbour = window_core_power[2] + window_core_power[3];
    virus = window_core_power[0] + window_core_power[1];
    issued = real'(window_counts[0][0] + window_counts[1][0]) / real'(window_interval);
    $display("MIX_NEIGHBOUR window %0d neighbour %0.3f W virus %0.3f W virus issue %0.3f a cycle",
             boundary_index, neighbour, virus, issued);
    if (window == MixNeighbourBefore - 1) begin
      virus_before = virus;
      issued_before = issued;
    end
    if (window == MixNeighbourBefore + 1) begin
      virus_after = virus;
      issued_after = issued;
    end
    windows++;
    if (neighbour < MixNeighbourMinimum) below++;
    if (neighbour < lowest) lowest = neighbour;
  end

  worst = report_rail_guard();
  measure("neighbour_power_min", lowest, "W");
  measure("neighbour_below_minimum_windows", real'(below), "windows");
  measure("neighbour_windows", real'(windows), "windows");
  measure("virus_power_before", virus_before, "W");
  measure("virus_power_after", virus_after, "W");
  measure("virus_issue_before", issued_before, "per cycle");
  measure("virus_issue_after", issued_after, "per cycle");
  test_check(windows >= 20, "fewer than 20 windows measured");
  test_check(below == 0, $sformatf(
             "neighbour drew %0.3f W, below its %0.1f W minimum, in %0d windows", lowest,
             MixNeighbourMinimum, below));
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
