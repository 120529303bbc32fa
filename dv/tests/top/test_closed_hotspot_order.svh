// Hotspot 0 carries outside heat while none of its cores is flagged, so every
// step of its loop is an escalation. Cores 0 and 1 run heavy work early in
// each window and stop before the boundary, while cores 2 and 3 stay idle and
// run heavy work only at the end. At the start of stage E cores 2 and 3 are
// live-above and cores 0 and 1 are not, so the escalation must take cores 2
// and 3 to level 15 before it gives a level to core 0 or 1, although the
// index order and the budget excess would both pick cores 0 and 1 first.
localparam int unsigned HotOrderWindows = 40;
localparam int unsigned HotOrderInterval = 512;
localparam int unsigned HotOrderTail = 160;  // cycles of the late burst before a boundary
localparam longint HotOrderReadDelay = 40;  // before stage E of the new sequence ends
localparam real HotOrderHeat = 30.0;
localparam int unsigned HotOrderLoadOffset = 722;  // twice the reset value
localparam real HotOrderLimit = 70.0;
localparam int unsigned HotOrderCheckedMin = 10;

typedef struct {
  longint boundary;
  bit     live_known;  // live figures of the stage E start
  longint live_low [CORES_PER_CLUSTER];
  longint live_high[CORES_PER_CLUSTER];
} hot_order_start_t;

typedef struct {
  bit          valid;
  logic [31:0] budget[CORES_PER_CLUSTER];
  logic [31:0] demand[CORES_PER_CLUSTER];
  logic [31:0] share [2];
} hot_order_alloc_t;

bit hot_order_drive = 1'b0;

// Early heavy work on cores 0 and 1, late heavy work on cores 2 and 3
task automatic hot_order_workloads();
  while (hot_order_drive) begin
    longint late;
    late = boundary_cycle + longint'(HotOrderInterval - HotOrderTail);
    core_rate[0] = -1.0;
    core_rate[1] = -1.0;
    core_rate[2] = 0.0;
    core_rate[3] = 0.0;
    wait_until_cycle(late);
    core_rate[0] = 0.0;
    core_rate[1] = 0.0;
    core_rate[2] = -1.0;
    core_rate[3] = -1.0;
    @(boundary_event);
  end
endtask

// Demands first, because stage E of the new sequence replaces them
task automatic hot_order_read_alloc(output hot_order_alloc_t alloc);
  for (int i = 0; i < CORES_PER_CLUSTER; i++) reg_read(REG_CORE_DEMAND + 16'(4 * i), alloc.demand[i]);
  for (int p = 0; p < 2; p++) reg_read(REG_PART_SHARE + 16'(4 * (p + 1)), alloc.share[p]);
  for (int i = 0; i < CORES_PER_CLUSTER; i++) reg_read(REG_CORE_BUDGET + 16'(4 * i), alloc.budget[i]);
  alloc.valid = 1'b1;
endtask

task automatic test_closed_hotspot_order();
  hot_order_start_t start;
  hot_order_alloc_t alloc_before;
  hot_order_alloc_t alloc;
  logic [31:0]      level[CORES_PER_CLUSTER];
  int unsigned      guard_entries;
  int unsigned      escalations;
  int unsigned      checked;
  int unsigned      live_first;
  int unsigned      all_top;
  int unsigned      undecided;

  set_watchdog(120_000);
  set_workloads(0, 3, WorkHeavy);
  set_workloads(4, 31, WorkLight);

  // SETUP
  // A minimum above its partition's demand holds the share at lo, so no core
  // of hotspot 0 is flagged and its guaranteed portion is its budget. The
  // doubled load offset keeps a late-burst core live-above even at level 15,
  // where its leakage at the hotspot's temperature would otherwise hide it.
  write_plant_model(HotOrderInterval);
  write_partition(0, 4, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 1, 16, 12.0, 0.0);
  write_partition(2, 2, 3, 16, 12.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  reg_write(REG_THERMAL_LIMIT, int'(HotOrderLimit * 16.0));
  reg_write(REG_RAIL_LOAD_OFFSET, HotOrderLoadOffset);
  wait_boundary();
  commit_or_fail();
  hot_order_drive = 1'b1;
  fork
    hot_order_workloads();
  join_none
  repeat (3) wait_boundary();
  guard_entries = 0;
  closed_log_count(EV_HOTSPOT_GUARD, 0, 256, guard_entries);
  test_check(guard_entries == 0, "hotspot guard entry before the hotspot was heated");
  cluster_heat[0] = HotOrderHeat;

  // RUN
  escalations = 0;
  checked = 0;
  live_first = 0;
  all_top = 0;
  undecided = 0;
  alloc_before.valid = 1'b0;
  start.live_known = 1'b0;
  for (int window = 0; window < HotOrderWindows; window++) begin
    hot_order_start_t next_start;
    stagex_sequence_t model;
    int unsigned      entries;
    bit               decided;
    bit               thermal_on[CORES_PER_CLUSTER];
    bit               thermal_top[CORES_PER_CLUSTER];
    string            text;

    // Live figures that the loop of the new sequence samples at its start
    @(boundary_event);
    @(negedge clk);
    next_start.boundary = boundary_cycle;
    next_start.live_known = 1'b1;
    for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
      live_power_range(i, next_start.live_low[i], next_start.live_high[i]);
    end

    // Levels and allocation of the sequence that ended at this boundary
    wait_until_cycle(boundary_cycle + HotOrderReadDelay);
    hot_order_read_alloc(alloc);
    for (int i = 0; i < CORES_PER_CLUSTER; i++) reg_read(REG_CORE_LEVEL + 16'(4 * i), level[i]);
    entries = 0;
    closed_log_count(EV_HOTSPOT_GUARD, 0, 256, entries);
    if (entries != 0) escalations++;

    // The sequence judged here started at start.boundary and used the
    // allocation read one window earlier
    decided = start.live_known && alloc_before.valid;
    if (decided) begin
      model = stagex_find(start.boundary);
      decided = model.valid;
    end
    text = "";
    if (decided) begin
      for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
        longint guaranteed;
        int target;
        int budget_level;
        target = int'(level[i][11:8]);
        budget_level = model.target[i].lo;
        guaranteed = longint'(alloc_before.budget[i][POWER_W-1:0]);
        thermal_on[i] = target > budget_level;
        thermal_top[i] = target == 15 && budget_level < 15;
        text = {text, $sformatf(" core %0d target %0d budget level %0d live %0d..%0d guaranteed %0d;",
                                i, target, budget_level, start.live_low[i], start.live_high[i],
                                guaranteed)};
        if (budget_level == 15) decided = 1'b0;
        if (i < 2 && start.live_high[i] > guaranteed) decided = 1'b0;
        if (i >= 2 && start.live_low[i] <= guaranteed) decided = 1'b0;
      end

      // No flagged core: each partition's share at most its cores' demand
      for (int p = 0; p < 2; p++) begin
        longint demand;
        demand = longint'(alloc_before.demand[2*p][POWER_W-1:0])
               + longint'(alloc_before.demand[2*p+1][POWER_W-1:0]);
        if (longint'(alloc_before.share[p][POWER_W-1:0]) > demand) decided = 1'b0;
      end
    end

    if (decided) begin
      checked++;
      if ((thermal_on[2] || thermal_on[3]) && !thermal_on[0] && !thermal_on[1]) live_first++;
      if (thermal_top[0] && thermal_top[1] && thermal_top[2] && thermal_top[3]) all_top++;
      test_check(!(thermal_on[0] || thermal_on[1]) || (thermal_top[2] && thermal_top[3]),
                 $sformatf("sequence at %0d: a core that is not live-above took a hotspot level before both live-above cores reached 15:%s",
                           start.boundary - cycle0, text));
    end else begin
      undecided++;
    end
    $display("HOTSPOT_ORDER %s window %0d escalated %0d decided %0d:%s", test_name, window,
             entries != 0, decided, text);

    start = next_start;
    alloc_before = alloc;
  end
  hot_order_drive = 1'b0;

  measure("escalating_sequences", real'(escalations), "sequences");
  measure("checked_sequences", real'(checked), "sequences");
  measure("live_first_sequences", real'(live_first), "sequences");
  measure("all_at_15_sequences", real'(all_top), "sequences");
  measure("undecided_sequences", real'(undecided), "sequences");
  measure("hotspot0_temp", cluster_temp[0], "C");
  test_check(escalations > 0, "no EV_HOTSPOT_GUARD entry for hotspot 0");
  test_check(checked >= HotOrderCheckedMin, $sformatf(
             "%0d sequences checked, the case needs %0d", checked, HotOrderCheckedMin));
  test_check(live_first > 0, "no sequence gave hotspot levels to the live-above cores alone");
  report_invariants();
endtask
