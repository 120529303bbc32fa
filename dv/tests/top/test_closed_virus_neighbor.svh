// A power virus in partition 1 (cores 0 and 1) shares rail 0 and hotspot 0
// (cluster 0) with the neighbour, partition 2 (cores 2 and 3), which asks for
// more than its 8 W minimum. Partition 0 runs heavy work on the rest of rail 0
// (cores 4 to 7) and light work elsewhere. PL1 and PL2 are far above the load.
// The rail 0 current limit is below the load the hotspot leaves, and the
// thermal limit is below the temperature the rail leaves, so both limits bind
// at once. That temperature moves by a few degrees with the seed, so the test
// first runs the rail alone with the thermal limit at its reset value, takes
// the mean HOTSPOT_TEMP of hotspot 0 once the node has settled and commits a
// thermal limit NeighbourThermalBelow under it. On some seeds that limit
// holds rail 0 under its setpoint, so the mean rail 0 current is then taken
// under both limits and the rail limit is lowered to that current plus
// NeighbourRailAbove when that is under NeighbourRailLimit. In every window
// from NeighbourFirstWindow on, the plant power of
// the neighbour's two cores must stay at or above its minimum. In every window
// read, its share must be at least its lo, the minimum or its demand when that
// is lower, and its core budgets must keep lo through the rail cut. At least
// NeighbourBothWindows of the windows read must have both limits binding.
//
// A limit binds when it limits cores, not when it is exceeded. The rail binds
// in a window with a rail trip or with the rail 0 core budgets cut below their
// demands. The hotspot binds when its loop places steps, which a model of the
// hotspot loop computes from the latched hotspot temperature.
localparam int unsigned NeighbourWindows = 44;
localparam int unsigned NeighbourFirstWindow = 14;
localparam int unsigned NeighbourBothWindows = 20;
localparam int unsigned NeighbourSettleWindows = 24;  // four time constants of the node
localparam int unsigned NeighbourTempWindows = 4;
localparam int unsigned NeighbourThermalBelow = 2 * 16;  // 2 C
localparam int unsigned NeighbourRailLimit = 40 * 64;
localparam int unsigned NeighbourRailWindows = 8;  // under the thermal limit
localparam int unsigned NeighbourRailMeanWindows = 4;
localparam real NeighbourRailAbove = 4.0;  // A, a 1 A bite out of the 5 A margin
localparam int unsigned NeighbourThermalKp = 'h1000;
localparam int unsigned NeighbourThermalKi = 'h0400;
localparam logic [15:0] NeighbourRegThermalKp = 16'h048C;
localparam logic [15:0] NeighbourRegThermalKi = 16'h0490;
localparam real NeighbourMinimum = 8.0;
localparam int unsigned NeighbourReadDelay = 370;  // stage X done at its worst case
localparam int unsigned NeighbourSplitLoss = 2;  // LSBs, one per core of the split

// Plant power of the neighbour in every window, read or not
bit neighbour_tracking = 1'b0;
int unsigned neighbour_thermal_limit;
real neighbour_power_low;
int unsigned neighbour_power_windows;

always @(boundary_event) begin
  if (neighbour_tracking) begin
    neighbour_power_windows++;
    if (window_core_power[2] + window_core_power[3] < neighbour_power_low) begin
      neighbour_power_low = window_core_power[2] + window_core_power[3];
    end
  end
end

// HOTSPOT LOOP MODEL
// One update of the hotspot loop on a latched temperature; returns the steps
// it places, floor((240 - u + 2) / 4).
longint neighbour_hotspot_integrator;

function automatic int neighbour_hotspot_steps(input int unsigned temp_code);
  longint error;
  longint sum;
  longint out;
  error = longint'(neighbour_thermal_limit) - longint'(temp_code);
  sum = neighbour_hotspot_integrator + longint'(NeighbourThermalKi) * error;
  if (sum < 0) sum = 0;
  if (sum > 240 * 4096) sum = 240 * 4096;
  neighbour_hotspot_integrator = sum;
  out = (sum + longint'(NeighbourThermalKp) * error + 2048) >>> 12;
  if (out < 0) out = 0;
  if (out > 240) out = 240;
  return int'((240 - out + 2) / 4);
endfunction

task automatic test_closed_virus_neighbor();
  real lowest_share;
  real lowest_budget;
  real lowest_demand;
  int unsigned short_demand_windows;
  int unsigned below_minimum_windows;
  int unsigned share_misses;
  int unsigned budget_misses;
  real highest_temp;
  int unsigned rail_windows;
  int unsigned hotspot_windows;
  int unsigned both_windows;
  int unsigned measured;
  real settled_temp;
  real rail_amps;
  int unsigned rail_limit;

  set_watchdog(180_000);
  set_workloads(0, 1, WorkVirus);
  set_workloads(2, 3, WorkHeavy);
  set_workloads(4, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);

  // SETUP
  write_plant_model(512);
  write_rail_guard(5.0, 24.0);
  write_partition(0, 4, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 1, 16, 0.0, 0.0);
  write_partition(2, 2, 3, 16, NeighbourMinimum, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, NeighbourRailLimit);
  reg_write(NeighbourRegThermalKp, NeighbourThermalKp);
  reg_write(NeighbourRegThermalKi, NeighbourThermalKi);
  wait_boundary();
  commit_or_fail();

  // Temperature the rail leaves
  settled_temp = 0.0;
  for (int window = 0; window < NeighbourSettleWindows; window++) begin
    logic [31:0] data;
    wait_boundary();
    if (window < NeighbourSettleWindows - NeighbourTempWindows) continue;
    reg_read(REG_HOTSPOT_TEMP, data);
    settled_temp += real'(data[TEMP_W-1:0]) / real'(NeighbourTempWindows);
  end
  neighbour_thermal_limit = int'(settled_temp + 0.5) - NeighbourThermalBelow;
  measure("hotspot0_settled_temp", settled_temp / 16.0, "C");
  measure("thermal_limit", real'(neighbour_thermal_limit) / 16.0, "C");
  reg_write(REG_THERMAL_LIMIT, neighbour_thermal_limit);
  commit_or_fail();

  // The loop ran at the 95 C reset limit until now, so its integrator sits at
  // the top. Its first run under the new limit is in the sequence of the
  // applying boundary.
  neighbour_hotspot_integrator = 240 * 4096;
  begin
    logic [31:0] data;
    reg_read(REG_HOTSPOT_TEMP, data);
    void'(neighbour_hotspot_steps(data[TEMP_W-1:0]));
  end

  // Rail current under both limits
  rail_amps = 0.0;
  for (int window = 0; window < NeighbourRailWindows; window++) begin
    logic [31:0] data;
    wait_boundary();
    reg_read(REG_HOTSPOT_TEMP, data);
    void'(neighbour_hotspot_steps(data[TEMP_W-1:0]));
    if (window < NeighbourRailWindows - NeighbourRailMeanWindows) continue;
    rail_amps += window_rail_power[0] / (real'(window_voltage[0]) / 2048.0)
               / real'(NeighbourRailMeanWindows);
  end
  rail_limit = int'((rail_amps + NeighbourRailAbove) * 64.0 + 0.5);
  if (rail_limit > NeighbourRailLimit) rail_limit = NeighbourRailLimit;
  measure("rail0_current_under_thermal_limit", rail_amps, "A");
  measure("rail0_limit", real'(rail_limit) / 64.0, "A");
  if (rail_limit != NeighbourRailLimit) begin
    logic [31:0] data;
    reg_write(REG_RAIL_CURRENT_LIMIT, rail_limit);
    commit_or_fail();
    reg_read(REG_HOTSPOT_TEMP, data);
    void'(neighbour_hotspot_steps(data[TEMP_W-1:0]));
  end
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // RUN
  lowest_share = 1.0e9;
  lowest_demand = 1.0e9;
  short_demand_windows = 0;
  below_minimum_windows = 0;
  share_misses = 0;
  budget_misses = 0;
  neighbour_power_low = 1.0e9;
  neighbour_power_windows = 0;
  lowest_budget = 1.0e9;
  highest_temp = 0.0;
  rail_windows = 0;
  hotspot_windows = 0;
  both_windows = 0;
  measured = 0;
  for (int window = 0; window < NeighbourWindows; window++) begin
    logic [31:0] data;
    logic [31:0] status;
    real share;
    real rail_demand;
    real rail_budget;
    real neighbour_budget;
    int unsigned share_code;
    int unsigned demand_code;
    int unsigned budget_code;
    int unsigned low_code;
    int steps;
    bit rail_binds;
    bit hotspot_binds;
    string line;

    wait_boundary();
    if (window == NeighbourFirstWindow) neighbour_tracking = 1'b1;
    reg_read(REG_HOTSPOT_TEMP, data);
    steps = neighbour_hotspot_steps(data[TEMP_W-1:0]);
    reg_read(REG_IRQ_STATUS, status);
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAIL_TRIP);

    wait_until_cycle(boundary_cycle + NeighbourReadDelay);
    reg_read(REG_PART_SHARE + 16'(4 * 2), data);
    share = real'(data[POWER_W-1:0]) * POWER_LSB;
    rail_demand = 0.0;
    rail_budget = 0.0;
    neighbour_budget = 0.0;
    share_code = int'(data[POWER_W-1:0]);
    demand_code = 0;
    budget_code = 0;
    line = $sformatf("NEIGHBOUR window %0d temp %0.2f steps %0d trip %0b share %0.2f power %0.2f",
                     boundary_index, cluster_temp[0], steps, status[IRQ_RAIL_TRIP], share,
                     window_core_power[2] + window_core_power[3]);
    for (int c = 0; c < CORES_PER_RAIL; c++) begin
      logic [31:0] demand;
      logic [31:0] budget;
      logic [31:0] level;
      reg_read(REG_CORE_DEMAND + 16'(4 * c), demand);
      reg_read(REG_CORE_BUDGET + 16'(4 * c), budget);
      reg_read(REG_CORE_LEVEL + 16'(4 * c), level);
      rail_demand += real'(demand[POWER_W-1:0]) * POWER_LSB;
      rail_budget += real'(budget[POWER_W-1:0]) * POWER_LSB;
      if (c == 2 || c == 3) begin
        demand_code += int'(demand[POWER_W-1:0]);
        budget_code += int'(budget[POWER_W-1:0]);
      end
      line = {line, $sformatf(" | %0d %03h %0.2f %0.2f", c, level[11:0],
                              real'(demand[POWER_W-1:0]) * POWER_LSB,
                              real'(budget[POWER_W-1:0]) * POWER_LSB)};
    end
    $display("%s", line);

    rail_binds = status[IRQ_RAIL_TRIP] || (rail_budget < rail_demand - 0.05);
    hotspot_binds = steps > 0;
    if (window < NeighbourFirstWindow) continue;
    measured++;
    neighbour_budget = real'(budget_code) * POWER_LSB;
    low_code = int'(watts(NeighbourMinimum));
    if (demand_code < low_code) begin
      low_code = demand_code;
      short_demand_windows++;
    end
    if (share_code < low_code) share_misses++;
    if (share_code < int'(watts(NeighbourMinimum))) below_minimum_windows++;
    if (budget_code + NeighbourSplitLoss < low_code) budget_misses++;
    if (real'(demand_code) * POWER_LSB < lowest_demand) lowest_demand = real'(demand_code) * POWER_LSB;
    if (rail_binds) rail_windows++;
    if (hotspot_binds) hotspot_windows++;
    if (rail_binds && hotspot_binds) both_windows++;
    if (share < lowest_share) lowest_share = share;
    if (neighbour_budget < lowest_budget) lowest_budget = neighbour_budget;
    if (cluster_temp[0] > highest_temp) highest_temp = cluster_temp[0];
  end

  measure("neighbour_share_min", lowest_share, "W");
  measure("neighbour_budget_min", lowest_budget, "W");
  measure("neighbour_demand_min", lowest_demand, "W");
  measure("neighbour_demand_short_windows", real'(short_demand_windows), "windows");
  measure("neighbour_share_below_minimum_windows", real'(below_minimum_windows), "windows");
  measure("neighbour_windows_read", real'(measured), "windows");
  neighbour_tracking = 1'b0;
  measure("neighbour_power_min", neighbour_power_low, "W");
  measure("neighbour_power_windows", real'(neighbour_power_windows), "windows");
  measure("virus_power", window_core_power[0] + window_core_power[1], "W");
  measure("hotspot0_temp_max", highest_temp, "C");
  measure("rail_binding_windows", real'(rail_windows), "windows");
  measure("hotspot_binding_windows", real'(hotspot_windows), "windows");
  measure("both_binding_windows", real'(both_windows), "windows");
  measure("rail0_over_samples", real'(rail_over_samples[0]), "samples");
  test_check(both_windows >= NeighbourBothWindows, $sformatf(
             "rail 0 and hotspot 0 bound together in %0d of %0d windows, %0d needed", both_windows,
             measured, NeighbourBothWindows));
  test_check(share_misses == 0, $sformatf(
             "neighbour share below its lo in %0d windows (lowest %0.3f W)", share_misses,
             lowest_share));
  test_check(budget_misses == 0, $sformatf(
             "neighbour core budgets below its lo in %0d windows (lowest %0.3f W)", budget_misses,
             lowest_budget));
  test_check(neighbour_power_windows >= NeighbourBothWindows, "too few windows measured");
  test_check(neighbour_power_low >= NeighbourMinimum, $sformatf(
             "neighbour drew %0.3f W, below its minimum %0.1f W", neighbour_power_low,
             NeighbourMinimum));
  report_invariants();
endtask
