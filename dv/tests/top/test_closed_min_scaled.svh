// Four partitions, one per rail, each guaranteed 30 W, under PL1 and PL2
// far above their sum. The commit check allows PL1 and PL2 only down to the
// sum of the minimums plus the reserve, so the package budget is taken below
// that sum through the rail budgets. Each rail loop is clamped at
// RAIL_BUDGET_MAX, so the rail sum is half the sum of the minimums. From its
// reset value of full scale the loop at its reset gains comes down by about
// 3 W an interval, which would take more than a thousand intervals. The rail
// current limits are low and the nominal voltage for the commit check is set
// high, so the check passes.
localparam real MinScaledMinimum = 30.0;
localparam real MinScaledReserve = 2.0;
localparam real MinScaledRailBudget = 15.0;
localparam real MinScaledMargin = 4.0;  // amps
localparam int unsigned MinScaledWindows = 24;

task automatic test_closed_min_scaled();
  logic [31:0] data;
  int unsigned scaled_windows;
  int unsigned found;
  real lo_sum_min;
  real core_sum_max;

  set_watchdog(60_000);
  set_workloads(0, NUM_CORES - 1, WorkHeavy);

  // SETUP
  write_plant_model(512);
  for (int p = 0; p < NUM_RAILS; p++) begin
    write_partition(p, p * CORES_PER_RAIL, (p + 1) * CORES_PER_RAIL - 1, 16, MinScaledMinimum,
                    0.0);
  end
  reg_write(REG_PART_ENABLE, 32'h0F);
  write_limits(200.0, 200.0);
  reg_write(REG_RESERVE, watts(MinScaledReserve));
  for (int r = 0; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 24 * 64);
  // A rise as large as the clamp never binds below it
  write_rail_guard(MinScaledMargin, MinScaledRailBudget);
  reg_write(REG_RAIL_BUDGET_MAX, watts(MinScaledRailBudget));
  reg_write(REG_RAIL_NOMINAL_VOLTAGE, 12'hFFF);
  reg_write(REG_RAMP_STEP, (1 << STEP_W) - 1);
  wait_boundary();
  commit_or_fail();
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  found = 0;
  closed_log_count(EV_MIN_SCALED, -1, 128, found);
  found = 0;

  // RUN
  scaled_windows = 0;
  lo_sum_min = 1.0e9;
  core_sum_max = 0.0;
  for (int window = 0; window < MinScaledWindows; window++) begin
    real part_demand[NUM_PARTS];
    real share[NUM_PARTS];
    real budget;
    real lo_sum;
    real core_sum;
    bit scaled;
    logic [31:0] pl_budget;
    logic [31:0] reserve_code;
    logic [31:0] ceiling_code;

    wait_boundary();
    observe_interval(1'b0, 2);
    for (int p = 0; p < NUM_PARTS; p++) part_demand[p] = 0.0;
    for (int c = 0; c < NUM_CORES; c++) begin
      part_demand[window_active.core_part[c]] += real'(read_demand[c][POWER_W-1:0]) * POWER_LSB;
    end
    budget = real'(read_package_budget[POWER_W-1:0]) * POWER_LSB;
    scaled = ref_shares(window_active, part_demand, budget, share);
    lo_sum = 0.0;
    for (int p = 0; p < NUM_RAILS; p++) begin
      lo_sum += (part_demand[p] < MinScaledMinimum) ? part_demand[p] : MinScaledMinimum;
    end
    if (scaled) begin
      scaled_windows++;
      if (budget / lo_sum < lo_sum_min) lo_sum_min = budget / lo_sum;
    end

    // Core budgets within the package budget less the reserve
    core_sum = 0.0;
    for (int c = 0; c < NUM_CORES; c++) core_sum += real'(read_budget[c][POWER_W-1:0]) * POWER_LSB;
    test_check(core_sum <= budget + POWER_LSB * NUM_CORES, $sformatf(
               "window %0d core budgets sum to %0.3f W, above PACKAGE_BUDGET %0.3f W", window,
               core_sum, budget));

    // The same bound without the read budget. Every rail budget is clamped at
    // RAIL_BUDGET_MAX and the package budget is the smallest term less RESERVE.
    reg_read(REG_PL1_BUDGET, data);
    pl_budget = data[POWER_W-1:0];
    reg_read(REG_PL2_BUDGET, data);
    if (data[POWER_W-1:0] < pl_budget) pl_budget = data[POWER_W-1:0];
    reserve_code = watts(MinScaledReserve);
    ceiling_code = NUM_RAILS * watts(MinScaledRailBudget) - reserve_code;
    if (pl_budget <= reserve_code) ceiling_code = 0;
    else if (pl_budget - reserve_code < ceiling_code) ceiling_code = pl_budget - reserve_code;
    test_check(read_package_budget[POWER_W-1:0] <= ceiling_code, $sformatf(
               "window %0d PACKAGE_BUDGET %0.3f W above the smallest term less the reserve %0.3f W",
               window, budget, real'(ceiling_code) * POWER_LSB));
    test_check(core_sum <= real'(ceiling_code) * POWER_LSB + POWER_LSB * NUM_CORES, $sformatf(
               "window %0d core budgets sum to %0.3f W, above %0.3f W", window, core_sum,
               real'(ceiling_code) * POWER_LSB));
    if (core_sum > core_sum_max) core_sum_max = core_sum;

    // The flag follows the model's case at every allocation
    reg_read(REG_FLAGS, data);
    test_check(data[21] == scaled, $sformatf(
               "window %0d FLAGS minimums-scaled bit %0d, model %0d (budget %0.3f W, lo sum %0.3f W)",
               window, data[21], scaled, budget, lo_sum));

    // Rail trips fill the log early on, so it is drained as we go
    closed_log_count(EV_MIN_SCALED, 0, 24, found);
  end

  // CHECK
  measure("scaled_windows", real'(scaled_windows), "intervals");
  measure("budget_over_lo_sum_min", lo_sum_min, "");
  measure("share_error_max", share_error_max, "fraction");
  measure("core_budget_sum_max", core_sum_max, "W");
  test_check(scaled_windows > 0, "the package budget never fell below the sum of the minimums");
  test_check(share_checks > 0, "no share compared with the model");
  reg_read(REG_IRQ_STATUS, data);
  test_check(data[IRQ_MIN_SCALED], $sformatf("IRQ_STATUS 0x%08h without MIN_SCALED", data));
  closed_log_count(EV_MIN_SCALED, 0, 128, found);
  measure("log_entries", real'(found), "entries");
  test_check(found > 0, "no EV_MIN_SCALED entry in the log");
endtask
