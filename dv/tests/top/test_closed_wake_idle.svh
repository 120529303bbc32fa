// All 32 cores wake from two and from six idle intervals under a binding PL2
// limit. The limit then steps down while a light partition is set up beside a
// share-limited heavy one, and the light partition steps to full. Each step
// must settle within 2% of the limit in 20 intervals with a short-window
// overshoot of at most 5%.
localparam real WakeLimit = 100.0;
localparam real WakeLongLimit = 200.0;  // PL1 above PL2, so PL2 is the target throughout
localparam real WakeShareLimit = 80.0;
localparam int WakeIdleWindows[2] = '{2, 6};
localparam int WakePhaseWindows = 25;
localparam real WakeFullIssue = 3.0;

task automatic test_closed_wake_idle();
  string       labels[$];
  int          settles[$];
  real         overshoots[$];
  int          settle;
  int          settle_max;
  real         overshoot;
  real         overshoot_max;
  logic [31:0] data;
  real         share;
  real         demand;

  set_watchdog(200_000);
  set_workloads(0, 31, WorkHeavy);
  settle_max = 0;
  overshoot_max = -1.0;

  // SETUP
  write_plant_model(512);
  write_package_loops();
  write_limits(WakeLongLimit, WakeLimit);
  wait_boundary();
  commit_or_fail();
  fill_limit_phase("loaded", WakeLimit, 1'b1, WakePhaseWindows, settle, overshoot);
  fill_rise_start();

  // WAKE FROM IDLE
  foreach (WakeIdleWindows[run]) begin
    string label;
    label = $sformatf("wake_after_%0d", WakeIdleWindows[run]);
    set_workloads(0, 31, WorkIdle);
    for (int window = 0; window < WakeIdleWindows[run]; window++) wait_boundary();
    measure({label, "_idle_power"}, window_package_power, "W");
    set_workloads(0, 31, WorkHeavy);
    fill_limit_phase(label, WakeLimit, 1'b1, WakePhaseWindows, settle, overshoot);
    labels.push_back(label);
    settles.push_back(settle);
    overshoots.push_back(overshoot);
  end

  // LIGHT PARTITION BESIDE A SHARE-LIMITED ONE
  set_workloads(16, 31, WorkLight);
  write_partition(0, 0, 15, 16, 0.0, 0.0);
  write_partition(1, 16, 31, 16, 0.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h03);
  write_limits(WakeLongLimit, WakeShareLimit);
  commit_or_fail();
  fill_limit_phase("light", WakeShareLimit, 1'b0, WakePhaseWindows, settle, overshoot);
  labels.push_back("limit step beside the light partition");
  settles.push_back(settle);
  overshoots.push_back(overshoot);

  // The heavy partition must be held under its demand before the step
  wait_until_cycle(boundary_cycle + longint'(AllocReadDelay));
  reg_read(REG_PART_SHARE, data);
  share = real'(data[POWER_W-1:0]) * POWER_LSB;
  demand = 0.0;
  for (int c = 0; c < 16; c++) begin
    reg_read(REG_CORE_DEMAND + 16'(4 * c), data);
    demand += real'(data[POWER_W-1:0]) * POWER_LSB;
  end
  measure("heavy_share", share, "W");
  measure("heavy_demand", demand, "W");
  test_check(share < 0.98 * demand, $sformatf(
             "heavy partition share %0.2f W against a demand of %0.2f W, so it was not share-limited",
             share, demand));

  for (int c = 16; c < 32; c++) core_rate[c] = WakeFullIssue;
  fill_limit_phase("light_to_full", WakeShareLimit, 1'b1, WakePhaseWindows, settle, overshoot);
  labels.push_back("light partition to full");
  settles.push_back(settle);
  overshoots.push_back(overshoot);

  // Every step is measured before the first miss fails the test
  foreach (labels[phase]) begin
    if (settles[phase] > settle_max) settle_max = settles[phase];
    if (overshoots[phase] > overshoot_max) overshoot_max = overshoots[phase];
  end
  measure("settle_max", real'(settle_max), "intervals");
  measure("overshoot_max", 100.0 * overshoot_max, "% of limit");
  fill_rise_report("wake");
  report_invariants();
  foreach (labels[phase]) check_phase(labels[phase], settles[phase], overshoots[phase]);
endtask
