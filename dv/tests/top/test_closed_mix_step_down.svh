localparam real MixDownLimit = 100.0;
localparam real MixDownIssue = 3.0;
localparam int MixDownBefore = 30;
localparam int MixDownSettledFrom = 24;  // window of the vector phase
localparam int MixDownAfter = 30;

// PLANT AT FULL ISSUE
// Package power of the plant with every core at its full issue rate, 3 x fill
// or its set rate when lower, worked out from the power and issued count of
// each core in the last window. The leakage follows the plant's law at the
// present rail voltage and cluster temperature, and the dynamic part scales
// with the issue rate. Each rail then sags by its extra current through the
// network resistance. A core without a set rate keeps its window figure.
localparam real PlantResistance = 0.0003;  // series resistance of the network model

function automatic real full_issue_power();
  real total;
  total = 0.0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    real volts;
    real present;
    real dynamic;
    real leakage;
    real scale;
    volts = rail_voltage[r];
    present = 0.0;
    dynamic = 0.0;
    leakage = 0.0;
    for (int i = 0; i < CORES_PER_RAIL; i++) begin
      int  c;
      real leak;
      real rate;
      real full;
      c = r * CORES_PER_RAIL + i;
      leak = 0.6 * (volts / 0.85) ** 3 * $exp(0.02 * (cluster_temp[c/CORES_PER_CLUSTER] - 60.0));
      rate = real'(window_counts[c][0]) / real'(window_interval);
      full = 3.0 * core_fill[c];
      if (core_rate[c] < 0.0) full = rate;
      else if (core_rate[c] < full) full = core_rate[c];
      present += window_core_power[c];
      leakage += leak;
      if (rate > 0.0 && window_core_power[c] > leak) begin
        dynamic += (window_core_power[c] - leak) * full / rate;
      end
    end
    scale = 1.0 - PlantResistance * (dynamic + leakage - present) / volts / volts;
    total += dynamic * scale * scale + leakage * scale ** 3;
  end
  return total;
endfunction

// PHASE FIGURES
// Largest short-window average over the limit from a window of the last phase on
function automatic real phase_overshoot(input real limit, input int from);
  real overshoot;
  overshoot = -1.0;
  for (int window = from; window < pkg_phase_peak.size(); window++) begin
    if ((pkg_phase_peak[window] - limit) / limit > overshoot) begin
      overshoot = (pkg_phase_peak[window] - limit) / limit;
    end
  end
  return overshoot;
endfunction

// Largest rise of PL1_BUDGET between two windows of the last phase, in LSBs
function automatic longint phase_budget_rise();
  longint rise;
  rise = -longint'(POWER_MAX);
  for (int window = 1; window < pkg_phase_budget.size(); window++) begin
    if (pkg_phase_budget[window] - pkg_phase_budget[window-1] > rise) begin
      rise = pkg_phase_budget[window] - pkg_phase_budget[window-1];
    end
  end
  return rise;
endfunction

function automatic void report_phase_means(input string label);
  string line;
  line = "";
  foreach (pkg_phase_power[window]) line = {line, $sformatf(" %0.1f", pkg_phase_power[window])};
  $display("MEANS %s %s%s W", test_name, label, line);
endfunction

// Prints the figures of a step and checks them against the package target.
// The overshoot counts from the step on, and the budget may rise by at most
// the T / 8 of the stage L ceiling from one interval to the next.
task automatic check_package_step(input string what, input string label, input real limit,
                                  input int settle, input int unsigned rail_run);
  real    overshoot;
  real    late_overshoot;
  longint rise;
  longint rise_max;

  overshoot = phase_overshoot(limit, 0);
  late_overshoot = phase_overshoot(limit, 3);
  rise = phase_budget_rise();
  rise_max = longint'(watts(limit)) / 8;
  report_phase_means(label);
  $display("FIGURES %s %s settle %0d overshoot %0.2f%% (from window 3 %0.2f%%) rail run %0d budget rise %0.2f W of %0.2f W",
           test_name, label, settle, 100.0 * overshoot, 100.0 * late_overshoot, rail_run,
           real'(rise) * POWER_LSB, real'(rise_max) * POWER_LSB);
  measure({label, "_overshoot_from_3"}, 100.0 * late_overshoot, "% of limit");
  measure({label, "_budget_rise_max"}, real'(rise) * POWER_LSB, "W");

  check_phase(what, settle, overshoot);
  test_check(rail_run <= 2, $sformatf(
             "%s: a rail stayed over its current limit for %0d samples", what, rail_run));
  test_check(pkg_phase_budget.size() == pkg_phase_power.size(), $sformatf(
             "%s: %0d PL1_BUDGET reads in %0d windows", what, pkg_phase_budget.size(),
             pkg_phase_power.size()));
  test_check(rise <= rise_max, $sformatf(
             "%s: PL1_BUDGET rose by %0.2f W in one interval, above the %0.2f W of the ceiling",
             what, real'(rise) * POWER_LSB, real'(rise_max) * POWER_LSB));
endtask

// Every core issues 3 instructions a cycle with the vector mix under
// PL1 = PL2 = 100 W, set up as in closed_mix_step. Once the package has
// settled, every core moves back to the standard mix at the same issue rate,
// which drops package power by about two fifths within a cycle. The standard
// mix at full issue draws well above the limit, so the package must settle
// back at the limit.
task automatic test_closed_mix_step_down();
  int          settle;
  real         overshoot;
  real         full;
  int unsigned worst;

  set_watchdog(100_000);
  short_shift = PkgShortShift;

  // SETUP
  set_workloads(0, NUM_CORES - 1, WorkVector);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = MixDownIssue;
  write_plant_model(512);
  reg_write(REG_PSTATE_LEVEL, 15);
  reg_write(REG_PSTATE_LEVEL + 16'h4, 15);
  write_limits(MixDownLimit, MixDownLimit);
  for (int p = 0; p < NUM_PARTS; p++) begin
    write_partition(p, p, NUM_CORES - 1, 16, 0.0, 0.0, NUM_PARTS);
  end
  reg_write(REG_PART_ENABLE, 32'hFF);
  wait_boundary();
  commit_or_fail();

  // VECTOR MIX
  limit_phase("vector", MixDownLimit, 1'b1, MixDownBefore, 1'b1, settle, overshoot);
  test_check(settle <= MixDownSettledFrom, $sformatf(
             "vector mix settled from window %0d, so the case was not set up", settle));

  // STANDARD MIX
  for (int c = 0; c < NUM_CORES; c++) core_workload[c] = WorkHeavy;
  clear_rail_guard_figures();
  measure("step_offset", real'(cycle - boundary_cycle), "cycles");
  limit_phase("standard", MixDownLimit, 1'b1, MixDownAfter, 1'b1, settle, overshoot);
  worst = report_rail_guard();
  full = full_issue_power();
  measure("standard_full_issue_power", full, "W");
  measure("withheld_windows", real'(pkg_withheld_windows), "windows");
  test_check(full > MixDownLimit, $sformatf(
             "standard mix at full issue draws %0.2f W, under the limit, so the case was not set up",
             full));
  check_package_step("mix step down", "standard", MixDownLimit, settle, worst);
  report_invariants();
endtask
