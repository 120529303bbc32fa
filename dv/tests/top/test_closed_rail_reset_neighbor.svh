// A virus partition (cores 0 to 5) runs at 0.4 of the virus event mix beside
// a neighbour (cores 6 and 7) with an 8 W minimum on rail 0, with every rail
// register at its reset value. Rail 0 draws about 82 A against the 125 A
// reset limit. In the middle of a window the virus moves to the full mix at
// the same issue rate, which takes the rail's load to about 148 A with no
// grant. The reset live-load weights must rank the virus above the
// neighbour, so that the trip and any escalation take the virus first. The
// neighbour's plant power must stay at or above its minimum in every window
// from the settled allocation on. The samples over the limit are reported.
localparam int unsigned ResetNeighbourSettle = 14;
localparam int unsigned ResetNeighbourBefore = 4;
localparam int unsigned ResetNeighbourAfter = 24;
localparam int unsigned ResetNeighbourVirusLast = 5;
localparam real ResetNeighbourLowMix = 0.4;
localparam real ResetNeighbourMinimum = 8.0;

task automatic test_closed_rail_reset_neighbor();
  int unsigned worst;
  int unsigned windows;
  int unsigned below;
  int unsigned bind_windows;
  int unsigned mismatches;
  real         lowest;
  real         virus_before;
  real         virus_after;

  set_watchdog(140_000);
  set_workloads(0, ResetNeighbourVirusLast, WorkVirus);
  set_workloads(ResetNeighbourVirusLast + 1, CORES_PER_RAIL - 1, WorkHeavy);
  set_workloads(CORES_PER_RAIL, NUM_CORES - 1, WorkLight);
  for (int c = 0; c <= ResetNeighbourVirusLast; c++) core_mix_scale[c] = ResetNeighbourLowMix;

  // SETUP
  rail_reset_mismatches(mismatches);
  write_plant_model(512);
  write_partition(0, CORES_PER_RAIL, NUM_CORES - 1, 16, 0.0, 0.0);
  write_partition(1, 0, ResetNeighbourVirusLast, 16, 0.0, 0.0);
  write_partition(2, ResetNeighbourVirusLast + 1, CORES_PER_RAIL - 1, 16, ResetNeighbourMinimum,
                  0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(400.0, 500.0);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < ResetNeighbourSettle; window++) wait_boundary();
  drain_rail_log();
  clear_rail_guard_figures();

  // RUN
  windows = 0;
  below = 0;
  bind_windows = 0;
  lowest = 1.0e9;
  virus_before = 0.0;
  virus_after = 0.0;
  for (int window = 0; window < ResetNeighbourBefore + ResetNeighbourAfter; window++) begin
    real neighbour;
    real virus;
    bit  binds;
    real budget;
    real demand;
    if (window == ResetNeighbourBefore) begin
      wait_until_cycle(boundary_cycle + longint'(active_cfg.interval) / 2);
      for (int c = 0; c <= ResetNeighbourVirusLast; c++) core_mix_scale[c] = 1.0;
    end
    wait_boundary();
    drain_rail_log();
    neighbour = window_core_power[ResetNeighbourVirusLast+1] + window_core_power[CORES_PER_RAIL-1];
    virus = 0.0;
    for (int c = 0; c <= ResetNeighbourVirusLast; c++) virus += window_core_power[c];
    read_rail_binding(0, binds, budget, demand);
    if (binds && window >= ResetNeighbourBefore) bind_windows++;
    $display("RESET_NEIGHBOUR window %0d neighbour %0.3f W virus %0.3f W rail 0 budget %0.2f W demand %0.2f W",
             boundary_index, neighbour, virus, budget, demand);
    if (window == ResetNeighbourBefore - 1) virus_before = virus;
    if (window == ResetNeighbourBefore + 1) virus_after = virus;
    windows++;
    if (neighbour < ResetNeighbourMinimum) below++;
    if (neighbour < lowest) lowest = neighbour;
  end

  worst = report_rail_guard();
  measure("neighbour_power_min", lowest, "W");
  measure("neighbour_below_minimum_windows", real'(below), "windows");
  measure("neighbour_windows", real'(windows), "windows");
  measure("virus_power_before", virus_before, "W");
  measure("virus_power_after", virus_after, "W");
  measure("rail0_binding_windows", real'(bind_windows), "windows");
  measure("reset_table_mismatches", real'(mismatches), "registers");
  test_check(mismatches == 0, $sformatf(
             "%0d rail registers differ from the register table after reset", mismatches));
  test_check(windows >= 20, "fewer than 20 windows measured");
  test_check(rail_trip_pulses[0] + rail_over_count[0] + bind_windows > 0,
             "no trip, no sample over the limit and no rail cut, so the reset limit never bound rail 0");
  test_check(below == 0, $sformatf(
             "neighbour drew %0.3f W, below its %0.1f W minimum, in %0d windows", lowest,
             ResetNeighbourMinimum, below));
  report_invariants();
endtask
