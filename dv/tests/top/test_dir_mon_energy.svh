// ENERGY COUNTERS
// Estimator coefficients matched to the plant, eight partitions of four
// cores and a 2,048-cycle interval. Every window's CORE_ESTIMATE is read
// after stage E and charged in the model with the window set's interval
// and map, and the 40 energy counters are compared exactly after the walk.
// Core 5 moves from partition 1 to partition 6 in a commit, so the window
// that ends at that boundary is still charged to partition 1.
localparam int unsigned MonEnergyInterval = 2048;
localparam int unsigned MonEnergyWindows = 6;
localparam int MonMovedCore = 5;
localparam int MonMovedTo = 6;

task automatic mon_read_estimates(output int unsigned estimate[NUM_CORES]);
  for (int c = 0; c < NUM_CORES; c++) begin
    logic [31:0] data;
    dir_read(REG_CORE_ESTIMATE + 16'(4 * c), data);
    estimate[c] = data[POWER_W-1:0];
  end
endtask

task automatic mon_check_energy(input ref_mon_energy model, input string what);
  for (int index = 0; index < int'(CNT_LEVEL); index++) begin
    longint unsigned value;
    mon_counter(index, value);
    test_check(value == model.counter(index), $sformatf(
               "%s: energy counter %0d reads %0d, model %0d after %0d windows",
               what, index, value, model.counter(index), model.windows));
  end
endtask

task automatic test_dir_mon_energy();
  ref_mon_energy model;
  int unsigned window_map[NUM_CORES];
  int unsigned active_map[NUM_CORES];
  int unsigned window_interval;
  int unsigned estimate[NUM_CORES];
  longint low;
  longint high;
  longint boundary;
  logic [31:0] count_before;
  logic [31:0] count_after;
  real charged;

  set_watchdog(100000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  for (int c = 0; c < NUM_CORES; c++) core_workload[c] = c % 5;
  dir_reset(8);
  model = new();

  // Reads in the first cycles wait for the clearing walk
  mon_check_energy(model, "after reset");

  // The reset configuration has no coefficients and an empty leakage
  // table, so every window before the commit charges nothing.
  write_estimator(MonEnergyInterval, 0.7);
  write_leakage();
  for (int c = 0; c < NUM_CORES; c++) begin
    dir_write(REG_CORE_PART + 16'(4 * c), c / 4);
    active_map[c] = c / 4;
    window_map[c] = 0;
  end
  dir_write(REG_PART_ENABLE, 32'hFF);
  mon_commit_bracket(low, high);
  boundary = high - 1;
  window_interval = INTERVAL_MIN;
  charged = 0.0;

  for (int window = 0; window < int'(MonEnergyWindows); window++) begin
    string what;
    what = $sformatf("window %0d", window);

    // Estimates of the window that ended at the boundary
    mon_until(boundary + 150);
    dir_read(REG_INTERVAL_COUNT, count_before);
    mon_read_estimates(estimate);
    dir_read(REG_INTERVAL_COUNT, count_after);
    test_check(count_before == count_after, {what, ": estimates read across a boundary"});
    model.charge(estimate, window_interval, window_map);
    foreach (estimate[c]) charged += real'(estimate[c]) * POWER_LSB;

    // Counters after the walk
    mon_until(boundary + WALK_START + WALK_CYCLES + 40);
    mon_check_energy(model, what);

    // New workloads, and the move committed for the next boundary
    for (int c = 0; c < NUM_CORES; c++) core_workload[c] = $urandom_range(4);
    window_map = active_map;
    window_interval = MonEnergyInterval;
    if (window == 2) begin
      dir_write(REG_CORE_PART + 16'(4 * MonMovedCore), MonMovedTo);
      mon_commit_bracket(low, high);
      test_check(boundary + longint'(MonEnergyInterval) >= low - 5 &&
                 boundary + longint'(MonEnergyInterval) <= high + 3, $sformatf(
                 "move applied in [%0d, %0d], boundary expected at %0d", low - 1, high - 1,
                 boundary + MonEnergyInterval));
      active_map[MonMovedCore] = MonMovedTo;
    end
    boundary += longint'(MonEnergyInterval);
  end
  measure("energy_windows", real'(model.windows), "windows");
  measure("estimate_sum", charged, "W");
endtask
