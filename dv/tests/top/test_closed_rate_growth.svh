// Two cores of one partition with equal work must end within one level of
// each other within FILL_RUNS + 10 intervals after one of them was set apart:
// known at 0.8 of its peak when its work rises to the other's, stretched for
// a hold at half clock, or ramping up on levels whose slots equal its stepped
// remembered rate under a rail cut.
// The pair sit on rail 1 in two clusters, so the stretch of one does not
// reach the other. Both issue at least 97.6% of the slots of a cut, which
// reads filled at a tolerance of 1/16.
localparam int unsigned GrowthFirst = 9;  // the core that is set apart
localparam int unsigned GrowthSecond = 13;
localparam int unsigned GrowthRail = 1;
localparam real GrowthFullIssue = 3.0;
localparam real GrowthKnownIssue = 2.4;  // 0.8 of the peak
localparam int unsigned GrowthFillRuns = 4;
localparam int GrowthWarmWindows = 8;
localparam int GrowthExtraWindows = 4;  // observed past the deadline
localparam real GrowthCutFraction = 0.55;  // of the two cores' unthrottled power
localparam real GrowthRailBudget = 36.0;
localparam int GrowthStretchCode = 40;  // below threshold 2

// Sets the pair's partition cap to a fraction of their plant power over the
// last two windows, and commits it
task automatic growth_cut(input string label);
  real power;
  power = 0.0;
  for (int window = 0; window < 2; window++) begin
    wait_boundary();
    power += (window_core_power[GrowthFirst] + window_core_power[GrowthSecond]) / 2.0;
  end
  measure({label, "_pair_power"}, power, "W");
  reg_write(REG_PART_CAP + 16'(4 * 1), watts(GrowthCutFraction * power));
  commit_or_fail();
endtask

task automatic test_closed_rate_growth();
  int     converged;
  string  failure;
  int     deadline;
  int     level;
  longint stretched;

  set_watchdog(250_000);
  set_workloads(0, 31, WorkLight);
  set_workloads(GrowthFirst, GrowthFirst, WorkHeavy);
  set_workloads(GrowthSecond, GrowthSecond, WorkHeavy);
  core_rate[GrowthFirst] = GrowthKnownIssue;
  core_rate[GrowthSecond] = GrowthFullIssue;
  deadline = int'(GrowthFillRuns) + 10;
  failure = "";

  // SETUP
  // No package, rail, thermal or P-state limit binds, and the pair forms
  // partition 1. A tolerance of 1/16 lets a core at 0.8 of its peak read
  // as under at level 0, so its remembered rate becomes 0.8.
  write_plant_model(512);
  write_package_loops();
  reg_write(REG_FILL_RUNS, GrowthFillRuns);
  reg_write(REG_CAP_TOL_SHIFT, 4);
  write_partition(0, 0, 31, 16, 0.0, 0.0);
  write_partition(1, GrowthFirst, GrowthFirst, 16, 0.0, 0.0);
  write_partition(1, GrowthSecond, GrowthSecond, 16, 0.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h03);
  wait_boundary();
  commit_or_fail();
  fill_rise_start();

  // KNOWN AT 0.8
  begin
    int under_windows;
    under_windows = 0;
    for (int window = 0; window < GrowthWarmWindows; window++) begin
      wait_boundary();
      if (fill_band(GrowthFirst) == BAND_UNDER) under_windows++;
    end
    measure("known_under_windows", real'(under_windows), "windows");
    test_check(under_windows > 0, $sformatf(
               "core %0d never under at 0.8 of its peak, so its rate was not known",
               GrowthFirst));
  end
  growth_cut("known");
  for (int window = 0; window < 2; window++) wait_boundary();
  level = fill_end_level[GrowthFirst];
  measure("known_cut_level", real'(level), "level");
  test_check(10 * ref_slots(level, 0) < 8 * 128, $sformatf(
             "core %0d at level %0d has the slots of 0.8 of its peak, so it was not cut below its rate",
             GrowthFirst, level));
  core_rate[GrowthFirst] = GrowthFullIssue;
  fill_converge("known", GrowthFirst, GrowthSecond, deadline + GrowthExtraWindows, converged);
  if (failure == "" && converged > deadline) begin
    failure = $sformatf("known at 0.8: cores %0d and %0d not within one level from interval %0d on",
                        GrowthFirst, GrowthSecond, deadline);
  end

  // STRETCH
  // Both cores at full work under the cut. A code below threshold 2 for a
  // few cycles stretches the first core for the whole hold.
  reg_write(REG_CAP_TOL_SHIFT, 3);
  reg_write(REG_PART_CAP + 16'(4 * 1), 32'hFFFFF);
  commit_or_fail();
  for (int window = 0; window < GrowthWarmWindows; window++) wait_boundary();
  growth_cut("stretch");
  for (int window = 0; window < GrowthWarmWindows; window++) wait_boundary();
  measure("stretch_levels_before", real'(fill_end_level[GrowthFirst] - fill_end_level[GrowthSecond]),
          "levels");
  wait_until_cycle(boundary_cycle + 40);
  stretched = mon_stretch_cycles[GrowthFirst];
  @(negedge clk);
  code_force[GrowthFirst] = GrowthStretchCode;
  wait_cycles(8);
  code_force[GrowthFirst] = -1;
  wait_boundary();
  stretched = mon_stretch_cycles[GrowthFirst] - stretched;
  measure("stretch_cycles", real'(stretched), "cycles");
  test_check(stretched >= longint'(active_cfg.droop_hold), $sformatf(
             "core %0d stretched for %0d cycles, under the hold of %0d", GrowthFirst, stretched,
             active_cfg.droop_hold));
  $display("GROWTH %s stretch window core %0d %s %0.3f with %0d stretched cycles, core %0d %s %0.3f",
           test_name, GrowthFirst, fill_band_name(fill_band(GrowthFirst)), fill_ratio(GrowthFirst),
           fill_stretched[GrowthFirst], GrowthSecond, fill_band_name(fill_band(GrowthSecond)),
           fill_ratio(GrowthSecond));
  fill_converge("stretch", GrowthFirst, GrowthSecond, deadline + GrowthExtraWindows, converged);
  if (failure == "" && converged + 1 > deadline) begin
    failure = $sformatf("stretch: cores %0d and %0d not within one level from interval %0d on",
                        GrowthFirst, GrowthSecond, deadline);
  end

  // RAIL CUT
  // Every core of the pair's rail at full work and the pair without a cap,
  // with RAIL_BUDGET_MAX under the rail's demand. The first core idles until
  // it is reclaimed, then its work rises and each grant leaves it on a level
  // whose slots equal the rate it has just stepped to.
  set_workloads(GrowthRail * CORES_PER_RAIL, GrowthRail * CORES_PER_RAIL + CORES_PER_RAIL - 1,
                WorkHeavy);
  for (int i = 0; i < CORES_PER_RAIL; i++) core_rate[GrowthRail*CORES_PER_RAIL+i] = GrowthFullIssue;
  core_rate[GrowthFirst] = 0.05;
  reg_write(REG_PART_CAP + 16'(4 * 1), 32'hFFFFF);
  reg_write(REG_RAIL_RISE, watts(24.0));
  reg_write(REG_RAIL_BUDGET_MAX, watts(GrowthRailBudget));
  commit_or_fail();
  for (int window = 0; window < GrowthWarmWindows; window++) wait_boundary();
  level = fill_end_level[GrowthFirst];
  measure("rail_idle_level", real'(level), "level");
  begin
    logic [31:0] data;
    real         rail_budget;
    real         rail_demand;
    wait_until_cycle(boundary_cycle + longint'(AllocReadDelay));
    reg_read(REG_RAIL_BUDGET + 16'(4 * GrowthRail), data);
    rail_budget = real'(data[POWER_W-1:0]) * POWER_LSB;
    rail_demand = 0.0;
    for (int i = 0; i < CORES_PER_RAIL; i++) begin
      reg_read(REG_CORE_DEMAND + 16'(4 * (GrowthRail * CORES_PER_RAIL + i)), data);
      rail_demand += real'(data[POWER_W-1:0]) * POWER_LSB;
    end
    measure("rail_budget", rail_budget, "W");
    measure("rail_demand", rail_demand, "W");
    test_check(rail_budget < 0.95 * rail_demand, $sformatf(
               "rail %0d budget %0.2f W against a demand of %0.2f W, so the rail was not cut",
               GrowthRail, rail_budget, rail_demand));
  end
  test_check(level >= 8, $sformatf("idle core %0d at level %0d, not reclaimed", GrowthFirst, level));
  wait_boundary();
  core_rate[GrowthFirst] = GrowthFullIssue;
  fill_converge("rail", GrowthFirst, GrowthSecond, deadline + GrowthExtraWindows, converged);
  if (failure == "" && converged > deadline) begin
    failure = $sformatf("rail cut: cores %0d and %0d not within one level from interval %0d on",
                        GrowthFirst, GrowthSecond, deadline);
  end
  fill_rise_report("growth");
  report_invariants();
  test_check(failure == "", failure);
endtask
