// Cluster 0 runs heavy work with extra heat under a low thermal limit, and
// its hotspot must settle at the limit. Hotspot 1 then loses every sensor
// to invalid readings and hotspot 2 to silence, and both must drive the safe
// level. Last, cluster 7 jumps above the critical limit.
localparam int unsigned ThermalLimit = 70 * 16;
localparam int unsigned ThermalMargin = 5 * 16;
localparam int unsigned ThermalSafeLevel = 9;
localparam int unsigned ThermalStaleTime = 1000;
localparam int unsigned ThermalWindows = 40;
localparam int unsigned ThermalSettleBand = 8;  // final windows that must stay in the band
localparam int unsigned CriticalLatency = 3;  // t+2 for critical, one more for the level

// Hottest plant reading of a hotspot, the sensor offsets of the bus model
// included and its noise left out
function automatic real thermal_hotspot_plant(input int hotspot);
  return cluster_temp[hotspot] + 1.0;
endfunction

task automatic test_closed_thermal();
  logic [31:0] data;
  real limit;
  real margin;
  real temps[ThermalWindows];
  int settled;
  int unsigned found;
  longint reading_cycle;
  longint level_cycle;
  bit any_low;

  set_watchdog(100_000);
  limit = real'(ThermalLimit) / 16.0;
  margin = real'(ThermalMargin) / 16.0;
  set_workloads(0, NUM_CORES - 1, WorkLight);
  set_workloads(0, 3, WorkHeavy);
  cluster_heat[0] = 15.0;

  // SETUP
  write_plant_model(512);
  reg_write(REG_THERMAL_LIMIT, ThermalLimit);
  reg_write(REG_THERMAL_MARGIN, ThermalMargin);
  reg_write(REG_HOTSPOT_SAFE_LEVEL, ThermalSafeLevel);
  reg_write(REG_TEMP_STALE_TIME, ThermalStaleTime);
  reg_write(REG_RAMP_STEP, (1 << STEP_W) - 1);
  wait_boundary();
  commit_or_fail();
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // HOTSPOT AT ITS LIMIT
  for (int window = 0; window < ThermalWindows; window++) begin
    wait_boundary();
    temps[window] = thermal_hotspot_plant(0);
  end
  settled = -1;
  for (int window = ThermalWindows - 1; window >= 0; window--) begin
    if (temps[window] > limit + margin || temps[window] < limit - margin) break;
    settled = window;
  end
  measure("hotspot0_final", temps[ThermalWindows-1], "C");
  measure("hotspot0_limit", limit, "C");
  measure("settling", (settled < 0) ? -1.0 : real'(settled), "intervals");
  begin
    real hottest = 0.0;
    foreach (temps[window]) if (temps[window] > hottest) hottest = temps[window];
    measure("hotspot0_max", hottest, "C");
    test_check(hottest > limit, "hotspot 0 never rose above its limit, so the loop was not exercised");
  end
  test_check(settled >= 0 && settled <= int'(ThermalWindows - ThermalSettleBand), $sformatf(
             "hotspot 0 not settled within %0.1f C of the limit %0.1f C, last %0.2f C", margin,
             limit, temps[ThermalWindows-1]));

  // HOTSPOTS WITHOUT A VALID SENSOR
  for (int c = 4; c < 12; c++) begin
    reg_read(REG_CORE_LEVEL + 16'(4 * c), data);
    test_check(data[11:8] < ThermalSafeLevel, $sformatf(
               "core %0d CORE_LEVEL 0x%08h already at the safe level before the injection", c, data));
  end
  for (int s = 0; s < NUM_SENSORS; s++) begin
    if (s / 5 == 1) sensor_invalid[s] = 1'b1;
    if (s / 5 == 2) sensor_stale[s] = 1'b1;
  end
  repeat (4) wait_boundary();
  wait_cycles(AllocReadDelay);
  reg_read(REG_FLAGS, data);
  test_check(data[5] && data[6], $sformatf("FLAGS 0x%08h, hotspots 1 and 2 not flagged", data));
  for (int c = 4; c < 12; c++) begin
    reg_read(REG_CORE_LEVEL + 16'(4 * c), data);
    test_check(data[11:8] >= ThermalSafeLevel && data[3:0] >= ThermalSafeLevel, $sformatf(
               "core %0d CORE_LEVEL 0x%08h, target not at the safe level %0d", c, data,
               ThermalSafeLevel));
  end
  reg_read(REG_IRQ_STATUS, data);
  test_check(data[IRQ_HOTSPOT_INVALID], $sformatf("IRQ_STATUS 0x%08h without HOTSPOT_INVALID",
                                                  data));
  found = 0;
  closed_log_count(EV_HOTSPOT_SAFE, 1, 128, found);
  test_check(found > 0, "no EV_HOTSPOT_SAFE entry for hotspot 1");
  sensor_invalid = '0;
  sensor_stale = '0;
  repeat (2) wait_boundary();

  // CRITICAL READING
  wait_cycles(100);
  cluster_heat[7] = 100.0;
  reading_cycle = -1;
  level_cycle = -1;
  any_low = 1'b0;
  while (level_cycle < 0 && cycle < test_start_cycle + max_cycles) begin
    bit all_high;
    @(negedge clk);
    all_high = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) if (core_rsp[c].throttle < 15) all_high = 1'b0;
    if (reading_cycle < 0) begin
      if (!all_high) any_low = 1'b1;
      if (therm.valid && int'(therm.id) / 5 == 7 && int'(therm.reading) > 'h6E0) reading_cycle = cycle;
    end else if (all_high) begin
      level_cycle = cycle;
    end
  end
  measure("critical_latency", real'(level_cycle - reading_cycle), "cycles");
  test_check(reading_cycle >= 0, "no reading above CRITICAL_LIMIT from cluster 7");
  test_check(level_cycle >= 0, "the critical reading never brought every core to the emergency level");
  test_check(any_low, "every core was at the emergency level before the critical reading");
  test_check(level_cycle - reading_cycle <= CriticalLatency, $sformatf(
             "emergency level on every core %0d cycles after the critical reading, stated %0d",
             level_cycle - reading_cycle, CriticalLatency));
  cluster_heat[7] = 0.0;
endtask
