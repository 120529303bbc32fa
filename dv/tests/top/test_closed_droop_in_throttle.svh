// DROOP MONITOR
// Edges are counted as the DUT samples the ports. A code below threshold 2
// sampled at edge E must give stretch sampled at edge E + 2 on its own core
// and E + 3 on its siblings.
int unsigned droop_watch_core = 0;
bit          droop_watch = 1'b0;
longint      droop_low_edge = -1;
longint      droop_rise_edge             [CORES_PER_CLUSTER];
longint      droop_fall_edge             [CORES_PER_CLUSTER];
longint      droop_throttle_edge = -1;
bit          droop_stretch_before = 1'b0;

always @(posedge clk) begin
  if (droop_watch) begin
    int unsigned first;
    first = droop_watch_core - droop_watch_core % CORES_PER_CLUSTER;
    if (droop_low_edge < 0 && int'(core_req[droop_watch_core].code) < int'(active_cfg.droop_th2)) begin
      droop_low_edge = cycle + 1;
    end
    for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
      if (droop_low_edge < 0 && core_rsp[first+i].stretch) droop_stretch_before = 1'b1;
      if (droop_low_edge >= 0 && droop_rise_edge[i] < 0 && core_rsp[first+i].stretch) begin
        droop_rise_edge[i] = cycle + 1;
      end
      if (droop_rise_edge[i] >= 0 && droop_fall_edge[i] < 0 && !core_rsp[first+i].stretch) begin
        droop_fall_edge[i] = cycle + 1;
      end
    end
    if (droop_low_edge >= 0 && droop_throttle_edge < 0
        && int'(core_rsp[droop_watch_core].throttle) >= 8) begin
      droop_throttle_edge = cycle + 1;
    end
  end
end

// A droop on core 5 while every core is held down by a tight package limit.
// Stretch must reach the core within 2 cycles and its siblings within 3,
// every stretch must last at least the hold, the droop throttle must be
// raised, and levels must come back only through grants.
task automatic test_closed_droop_in_throttle();
  logic [31:0] level;
  int unsigned first;
  int unsigned budget_level;

  set_watchdog(60_000);
  set_workloads(0, 31, WorkHeavy);
  droop_watch_core = 5;
  first = 4;

  // SETUP
  write_plant_model(512);
  write_limits(70.0, 90.0);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 12; window++) wait_boundary();
  reg_read(REG_CORE_LEVEL + 16'(4 * droop_watch_core), level);
  budget_level = level[3:0];
  measure("budget_level", real'(budget_level), "level");
  test_check(budget_level > 0, "core not under a budget throttle before the droop");

  // DROOP
  for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
    droop_rise_edge[i] = -1;
    droop_fall_edge[i] = -1;
  end
  wait_until_cycle(boundary_cycle + 50 + longint'($urandom_range(300)));
  droop_watch = 1'b1;
  @(negedge clk);
  code_force[droop_watch_core] = 40;
  wait_cycles(30);
  code_force[droop_watch_core] = -1;
  wait_cycles(2 * 255);
  droop_watch = 1'b0;

  test_check(!droop_stretch_before, "cluster 1 already stretched before the droop");
  test_check(droop_low_edge >= 0, "forced code never reached the port");
  for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
    int unsigned allowed;
    allowed = (first + i == droop_watch_core) ? 2 : 3;
    test_check(droop_rise_edge[i] >= 0, $sformatf("core %0d never stretched", first + i));
    measure($sformatf("core%0d_stretch_latency", first + i),
            real'(droop_rise_edge[i] - droop_low_edge), "cycles");
    test_check(droop_rise_edge[i] - droop_low_edge <= longint'(allowed), $sformatf(
               "core %0d stretched %0d cycles after the code, allowed %0d",
               first + i,
               droop_rise_edge[i] - droop_low_edge,
               allowed
               ));
    test_check(droop_fall_edge[i] >= 0, $sformatf("core %0d stretch never released", first + i));
    measure($sformatf("core%0d_stretch_length", first + i),
            real'(droop_fall_edge[i] - droop_rise_edge[i]), "cycles");
    test_check(droop_fall_edge[i] - droop_rise_edge[i] >= longint'(active_cfg.droop_hold),
               $sformatf(
               "core %0d stretch released after %0d cycles, hold %0d",
               first + i,
               droop_fall_edge[i] - droop_rise_edge[i],
               active_cfg.droop_hold
               ));
  end
  test_check(droop_throttle_edge >= 0 && droop_throttle_edge - droop_low_edge <= 8, $sformatf(
             "droop throttle not raised within 8 cycles (edge %0d)", droop_throttle_edge));

  for (int window = 0; window < 6; window++) wait_boundary();
  report_invariants();
endtask
