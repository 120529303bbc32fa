// PACKAGE LOOP SETTINGS
// Gains and short window of the package loop design
localparam logic [31:0] PkgLoopKp = 32'h0000;
localparam logic [31:0] PkgLoopKi = 32'h0400;
localparam int PkgShortShift = 5;
localparam real PkgSettleBand = 0.02;
localparam real PkgOvershootMax = 0.05;
localparam int PkgSettleMax = 20;
localparam int PkgBindReadDelay = 150;  // cycles after a boundary, after stage L
localparam logic [TEMP_W-1:0] PkgThermalLimit = 12'h5F0;  // 95 C

// Estimator weights at the plant's own gain need a larger feature scale to
// stay under 8. With them, and a bias that only gives back the offsets of
// events 1 and 2, the calibration only trims the voltage and leakage terms
// and the gain from budget to power is close to 1 at every load.
localparam real PkgFeaturePerRate = 0.1875;

int pkg_withheld_windows = 0;

// Figures of every window of the last limit_phase
real    pkg_phase_power[$];
real    pkg_phase_peak[$];  // largest short-window average
longint pkg_phase_budget[$];  // PL1_BUDGET code, read with the binding check only
real    pkg_phase_pstate[$];  // mean P-state of the cores, read with the binding check only

// The other limits are set where they cannot bind: rails and the thermal
// limit at their reset values, and the P-state only lowered after 15
// windows at a target level of 15.
task automatic write_package_loops();
  write_estimator(512, 1.0, PkgFeaturePerRate);
  reg_write(REG_EST_BIAS, 32'(int'((PlantEventPower[1] + PlantEventPower[2]) / 8.0 * 4096.0 + 0.5)));
  reg_write(REG_PL1_KP, PkgLoopKp);
  reg_write(REG_PL1_KI, PkgLoopKi);
  reg_write(REG_PL2_KP, PkgLoopKp);
  reg_write(REG_PL2_KI, PkgLoopKi);
  reg_write(REG_PL2_SHIFT, PkgShortShift);
  for (int r = 0; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 32'hFFFF);
  reg_write(REG_THERMAL_LIMIT, 32'(PkgThermalLimit));
  reg_write(REG_PSTATE_LEVEL, 15);
  reg_write(REG_PSTATE_LEVEL + 16'h4, 15);
  reg_write(REG_RAMP_STEP, 128);
endtask

// Reads the stage L results and the other limits of the running window and
// checks that the term in force is PL1, or a PL2 term at the same limit.
// With pstate_zero low the P-state policy is left running, so the cores'
// P-states are printed as a mean instead of being held at 0.
task automatic check_pl1_binds(input string label, input int window,
                               input bit pstate_zero = 1'b1);
  logic [31:0] value;
  logic [31:0] flags;
  longint      pl1_budget;
  longint      pl2_budget;
  longint      rail_sum;
  longint      package_budget;
  bit          pl1_term;
  bit          pl2_term;
  int          pstate_sum;

  wait_until_cycle(boundary_cycle + PkgBindReadDelay);
  reg_read(REG_PL1_BUDGET, value);
  pl1_budget = longint'(value[POWER_W-1:0]);
  reg_read(REG_PL2_BUDGET, value);
  pl2_budget = longint'(value[POWER_W-1:0]);
  reg_read(REG_PACKAGE_BUDGET, value);
  package_budget = longint'(value[POWER_W-1:0]);
  rail_sum = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_read(REG_RAIL_BUDGET + 16'(4 * r), value);
    rail_sum += longint'(value[POWER_W-1:0]);
  end
  pkg_phase_budget.push_back(pl1_budget);
  reg_read(REG_PL2_POWER, value);
  reg_read(REG_FLAGS, flags);
  $display("LOOP %s %s window %0d power %0.2f W short %0.2f W PL1 %0.2f W PL2 %0.2f W rail sum %0.2f W withheld %0d",
           test_name, label, window, window_package_power, real'(value[POWER_W-1:0]) * POWER_LSB,
           real'(pl1_budget) * POWER_LSB, real'(pl2_budget) * POWER_LSB,
           real'(rail_sum) * POWER_LSB, flags[20]);
  pl1_term = pl1_budget <= pl2_budget && pl1_budget <= rail_sum;
  pl2_term = pl2_budget <= rail_sum && active_cfg.pl2_limit == active_cfg.pl1_limit;
  test_check(pl1_term || pl2_term, $sformatf(
             "%s window %0d: PL1 budget %0.2f W, PL2 budget %0.2f W, rail sum %0.2f W",
             label,
             window,
             real'(pl1_budget) * POWER_LSB,
             real'(pl2_budget) * POWER_LSB,
             real'(rail_sum) * POWER_LSB
             ));
  test_check(package_budget == (pl1_term ? pl1_budget : pl2_budget), $sformatf(
             "%s window %0d: PACKAGE_BUDGET %0d is not the PL1 term", label, window, package_budget));

  for (int k = 0; k < NUM_HOTSPOTS; k++) begin
    reg_read(REG_HOTSPOT_TEMP + 16'(4 * k), value);
    test_check(value[TEMP_W-1:0] < PkgThermalLimit, $sformatf(
               "%s window %0d: hotspot %0d at %0.1f C, at the thermal limit",
               label,
               window,
               k,
               real'(value[TEMP_W-1:0]) / 16.0
               ));
  end
  pstate_sum = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    reg_read(REG_CORE_LEVEL + 16'(4 * c), value);
    pstate_sum += int'(value[14:12]);
    test_check(!pstate_zero || value[14:12] == 3'd0, $sformatf(
               "%s window %0d: core %0d at P-state %0d", label, window, c, value[14:12]));
  end
  pkg_phase_pstate.push_back(real'(pstate_sum) / real'(NUM_CORES));
  if (!pstate_zero) begin
    $display("PSTATE %s %s window %0d mean %0.3f", test_name, label, window,
             real'(pstate_sum) / real'(NUM_CORES));
  end
  if (flags[20]) pkg_withheld_windows++;
endtask

// Runs one phase and measures package power per window against the limit.
// Settling is the first window from which every later window stays within
// 2% of the limit. Overshoot is the largest short-window average above the
// limit, over the whole phase when power approaches from below and from the
// settling window on when it approaches from above.
//
// A step that raises power at a constant issue rate passes armed_from, the
// window in which the third interval after the step starts. The overshoot
// then counts every sample from the first one at or after that start whose
// short-window average is within 2% of the limit. A phase in which no such
// sample comes fails here, because a peak over no samples would pass.
//
// pstate_zero goes to the binding check, and is low where the P-state
// policy runs.
task automatic limit_phase(input string label, input real limit, input bit from_below,
                           input int windows, input bit check_binding, output int settle,
                           output real overshoot, input int armed_from = -1,
                           input bit pstate_zero = 1'b1);
  int     first;
  longint armed_at = -1;
  real    power[$];
  real    peak [$];
  longint opened[$];  // window starts, the partial window 0 from its boundary

  pkg_phase_budget.delete();
  pkg_phase_pstate.delete();
  opened.push_back(boundary_cycle);
  if (armed_from >= 0) short_trace_start();
  for (int window = 0; window < windows; window++) begin
    short_average_max = 0.0;
    wait_boundary();
    power.push_back(window_package_power);
    peak.push_back(short_average_max);
    opened.push_back(boundary_cycle);
    $display("WINDOW %s %s window %0d power %0.2f W short peak %0.2f W", test_name, label, window,
             window_package_power, short_average_max);
    if (check_binding) check_pl1_binds(label, window, pstate_zero);
  end
  short_trace_on = 1'b0;

  settle = windows;
  for (int window = windows - 1; window >= 0; window--) begin
    real error;
    error = (power[window] - limit) / limit;
    if (error < 0.0) error = -error;
    if (error > PkgSettleBand) break;
    settle = window;
  end

  overshoot = -1.0;
  if (armed_from >= 0) begin
    overshoot = short_trace_overshoot(limit, PkgSettleBand, opened[armed_from], armed_at);
    if (armed_at >= 0) begin
      int window;
      window = armed_from;
      while (window + 1 < windows && opened[window+1] <= armed_at) window++;
      $display("ARMED %s %s window %0d, %0d cycles after its start", test_name, label, window,
               armed_at - opened[window]);
    end
  end else begin
    first = from_below ? 0 : settle;
    for (int window = first; window < windows; window++) begin
      if ((peak[window] - limit) / limit > overshoot) overshoot = (peak[window] - limit) / limit;
    end
  end
  if (settle < windows) begin
    measure({label, "_settle"}, real'(settle), "intervals");
  end else begin
    $display("MEASURE %s %s_settle not settled, last window %0.4f W", test_name, label,
             power[windows-1]);
  end
  if (armed_from >= 0 && armed_at < 0) begin
    $display("MEASURE %s %s_overshoot not armed, short-window average outside 2%% of the limit",
             test_name, label);
  end else begin
    measure({label, "_overshoot"}, 100.0 * overshoot, "% of limit");
  end
  measure({label, "_final_power"}, power[windows-1], "W");
  pkg_phase_power = power;
  pkg_phase_peak  = peak;
  test_check(armed_from < 0 || armed_at >= 0, $sformatf(
             "%s: short-window average never within 2%% of the limit from window %0d", label,
             armed_from));
endtask

// PL1_BUDGET and the mean P-state of every window of the last phase
function automatic void report_phase_loop(input string label);
  string budgets;
  string pstates;
  budgets = "";
  pstates = "";
  foreach (pkg_phase_budget[window]) begin
    budgets = {budgets, $sformatf(" %0.2f", real'(pkg_phase_budget[window]) * POWER_LSB)};
  end
  foreach (pkg_phase_pstate[window]) begin
    pstates = {pstates, $sformatf(" %0.2f", pkg_phase_pstate[window])};
  end
  $display("BUDGETS %s %s%s W", test_name, label, budgets);
  $display("PSTATES %s %s%s", test_name, label, pstates);
endfunction

task automatic check_phase(input string what, input int settle, input real overshoot);
  test_check(settle <= PkgSettleMax, $sformatf("%s: settled after %0d intervals", what, settle));
  test_check(overshoot <= PkgOvershootMax, $sformatf(
             "%s: short-window overshoot %0.2f%%", what, 100.0 * overshoot));
endtask

// PL1 steps down by 30% and back up under a load well above both limits.
// PL2 follows PL1, so no phase runs at a PL2 target above PL1.
task automatic test_closed_limit_step();
  int  settle;
  real overshoot;
  real high_limit;
  real low_limit;

  set_watchdog(150_000);
  high_limit = 110.0;
  low_limit  = 77.0;

  // SETUP
  set_workloads(0, 31, WorkHeavy);
  write_plant_model(512);
  write_package_loops();
  write_limits(high_limit, high_limit);
  wait_boundary();
  commit_or_fail();
  limit_phase("initial", high_limit, 1'b1, 25, 1'b1, settle, overshoot);

  // STEP DOWN
  write_limits(low_limit, low_limit);
  commit_or_fail();
  limit_phase("down", low_limit, 1'b0, 25, 1'b1, settle, overshoot);
  check_phase("PL1 step down", settle, overshoot);

  // STEP UP
  write_limits(high_limit, high_limit);
  commit_or_fail();
  limit_phase("up", high_limit, 1'b1, 25, 1'b1, settle, overshoot);
  check_phase("PL1 step up", settle, overshoot);
  measure("withheld_windows", real'(pkg_withheld_windows), "windows");
  report_invariants();
endtask
