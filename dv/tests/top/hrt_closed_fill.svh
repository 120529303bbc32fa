// FILL BANDS AT THE PORTS
// Available slots of every window counted as stage E counts them, from the
// output level and the acknowledged P-state at the ports, with no slots in
// a stretched cycle. With the issued count of the window they give the band
// that stage E must have found, which no register shows.
longint fill_avail_sum[NUM_CORES];
longint fill_avail[NUM_CORES];  // last closed window
longint fill_stretched_sum[NUM_CORES];
longint fill_stretched[NUM_CORES];
int     fill_pstate[NUM_CORES];
longint fill_closed_at = -1;

// Output level 16 cycles before each boundary, clear of the boundary clamp
int     fill_late_level[NUM_CORES];
int     fill_end_level[NUM_CORES];  // of the last closed window

// Falls of the output level on watched cores
bit     fill_watch[NUM_CORES];
int     fill_level_last[NUM_CORES];
int     fill_falls[NUM_CORES];

localparam longint FillAvailMax = (longint'(1) << 23) - 1;
localparam longint FillLateCycles = 16;

function automatic void fill_clear();
  for (int c = 0; c < NUM_CORES; c++) begin
    fill_avail_sum[c] = 0;
    fill_avail[c] = 0;
    fill_stretched_sum[c] = 0;
    fill_stretched[c] = 0;
    fill_pstate[c] = 0;
    fill_late_level[c] = 15;
    fill_end_level[c] = 15;
    fill_level_last[c] = 15;
  end
  fill_closed_at = -1;
endfunction

initial begin
  fill_clear();
  for (int c = 0; c < NUM_CORES; c++) begin
    fill_watch[c] = 1'b0;
    fill_falls[c] = 0;
  end
end

always @(negedge clk) begin
  if (!(rst_n === 1'b1 && aligned)) begin
    fill_clear();
  end else if (cycle >= cycle0) begin
    // Close the window in the boundary cycle, before its own slots
    if (cycle == boundary_cycle && fill_closed_at != cycle) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        fill_avail[c] = (fill_avail_sum[c] > FillAvailMax) ? FillAvailMax : fill_avail_sum[c];
        fill_stretched[c] = fill_stretched_sum[c];
        fill_avail_sum[c] = 0;
        fill_stretched_sum[c] = 0;
        fill_end_level[c] = fill_late_level[c];
      end
      fill_closed_at = cycle;
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      int level;
      level = int'(core_rsp[c].throttle);
      if (core_rsp[c].stretch === 1'b1) fill_stretched_sum[c]++;
      else fill_avail_sum[c] += longint'(ref_slots(level, fill_pstate[c]));
      if (cycle + FillLateCycles == next_boundary) fill_late_level[c] = level;
      if (fill_watch[c] && level < fill_level_last[c]) fill_falls[c]++;
      fill_level_last[c] = level;
      if (core_rsp[c].pstate_valid === 1'b1 && core_req[c].pstate_ack === 1'b1) begin
        fill_pstate[c] = int'(core_rsp[c].pstate_target);
      end
    end
  end
end

// Issued count of a core in the window that closed last, as stage E reads it
function automatic longint fill_issued(input int core);
  return clamp_long(window_counts[core][window_set.issue_event], 0, (longint'(1) << COUNT_W) - 1);
endfunction

// Band of the window that closed last, under the tolerance stage E used
function automatic band_e fill_band(input int core);
  return ref_band(fill_issued(core), fill_avail[core], window_active.cap_tol_shift);
endfunction

// Issued over available slots of the window that closed last
function automatic real fill_ratio(input int core);
  if (fill_avail[core] == 0) return 0.0;
  return real'(128 * fill_issued(core)) / real'(3 * fill_avail[core]);
endfunction

function automatic string fill_band_name(input band_e band);
  case (band)
    BAND_UNDER:  return "under";
    BAND_HELD:   return "held";
    BAND_FILLED: return "filled";
    default:     return "none";
  endcase
endfunction

function automatic void fill_watch_cores(input int first, input int last);
  for (int c = 0; c < NUM_CORES; c++) begin
    fill_watch[c] = c >= first && c <= last;
    fill_falls[c] = 0;
  end
endfunction

// ISSUE-RATE RISE
// Largest rise of the total issue rate from one window to the next over a
// span a test chooses, next to the whole-run figure of the testbench
bit  fill_rise_on = 1'b0;
real fill_rise_max = -1.0e9;
real fill_rate_previous = 0.0;

always @(boundary_event) begin
  if (fill_rise_on && issue_rate - fill_rate_previous > fill_rise_max) begin
    fill_rise_max = issue_rate - fill_rate_previous;
  end
  fill_rate_previous = issue_rate;
end

function automatic void fill_rise_start();
  fill_rise_on = 1'b1;
  fill_rise_max = -1.0e9;
  fill_rate_previous = issue_rate;
endfunction

// Reports the largest rise since fill_rise_start against the active step
function automatic void fill_rise_report(input string label);
  fill_rise_on = 1'b0;
  measure({label, "_issue_rise_max"}, fill_rise_max, "sixteenths");
  measure({label, "_issue_rise_of_step"}, 100.0 * fill_rise_max / real'(active_cfg.ramp_step),
          "% of RAMP_STEP");
endfunction

// PACKAGE PHASES
// Checks that the package loops set the budget in the running window: the
// package budget is the lower loop budget and no rail sum sits under it, no
// hotspot is at the thermal limit and every core runs at P-state 0.
task automatic fill_check_package_binds(input string label, input int window);
  logic [31:0] value;
  longint      pl1_budget;
  longint      pl2_budget;
  longint      loop_budget;
  longint      rail_sum;
  longint      package_budget;

  wait_until_cycle(boundary_cycle + longint'(PkgBindReadDelay));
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
  reg_read(REG_PL2_POWER, value);
  loop_budget = (pl1_budget < pl2_budget) ? pl1_budget : pl2_budget;
  $display("LOOP %s %s window %0d power %0.2f W short %0.2f W PL1 %0.2f W PL2 %0.2f W rail sum %0.2f W",
           test_name, label, window, window_package_power, real'(value[POWER_W-1:0]) * POWER_LSB,
           real'(pl1_budget) * POWER_LSB, real'(pl2_budget) * POWER_LSB,
           real'(rail_sum) * POWER_LSB);
  test_check(loop_budget <= rail_sum && package_budget == loop_budget, $sformatf(
             "%s window %0d: PACKAGE_BUDGET %0.2f W, PL1 budget %0.2f W, PL2 budget %0.2f W, rail sum %0.2f W",
             label, window, real'(package_budget) * POWER_LSB, real'(pl1_budget) * POWER_LSB,
             real'(pl2_budget) * POWER_LSB, real'(rail_sum) * POWER_LSB));

  for (int k = 0; k < NUM_HOTSPOTS; k++) begin
    reg_read(REG_HOTSPOT_TEMP + 16'(4 * k), value);
    test_check(value[TEMP_W-1:0] < PkgThermalLimit, $sformatf(
               "%s window %0d: hotspot %0d at %0.1f C, at the thermal limit", label, window, k,
               real'(value[TEMP_W-1:0]) / 16.0));
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    reg_read(REG_CORE_LEVEL + 16'(4 * c), value);
    test_check(value[14:12] == 3'd0, $sformatf(
               "%s window %0d: core %0d at P-state %0d", label, window, c, value[14:12]));
  end
endtask

// Settling and overshoot of package power against a limit, measured as
// limit_phase does, with the package binding check of every window
task automatic fill_limit_phase(input string label, input real limit, input bit from_below,
                                input int windows, output int settle, output real overshoot);
  real power[$];
  real peak [$];

  for (int window = 0; window < windows; window++) begin
    short_average_max = 0.0;
    wait_boundary();
    power.push_back(window_package_power);
    peak.push_back(short_average_max);
    fill_check_package_binds(label, window);
  end

  settle = windows;
  for (int window = windows - 1; window >= 0; window--) begin
    real error;
    error = (power[window] - limit) / limit;
    if (error < 0.0) error = -error;
    if (error > PkgSettleBand) break;
    settle = window;
  end

  overshoot = -1.0;
  for (int window = from_below ? 0 : settle; window < windows; window++) begin
    if ((peak[window] - limit) / limit > overshoot) overshoot = (peak[window] - limit) / limit;
  end
  if (settle < windows) begin
    measure({label, "_settle"}, real'(settle), "intervals");
  end else begin
    $display("MEASURE %s %s_settle not settled, last window %0.4f W", test_name, label,
             power[windows-1]);
  end
  measure({label, "_overshoot"}, 100.0 * overshoot, "% of limit");
  measure({label, "_final_power"}, power[windows-1], "W");
endtask

// LEVEL CONVERGENCE
// Output levels of two cores late in each window from a change on. The
// result is the number of windows before the run in which the two stay
// within one level of each other up to the last window, or the window count
// when the last window is apart.
task automatic fill_converge(input string label, input int first, input int second,
                             input int windows, output int converged);
  int gap[$];

  for (int window = 0; window < windows; window++) begin
    int spread;
    wait_boundary();
    spread = fill_end_level[first] - fill_end_level[second];
    gap.push_back(spread);
    $display("GROWTH %s %s window %0d core %0d level %0d %s %0.3f, core %0d level %0d %s %0.3f",
             test_name, label, window, first, fill_end_level[first],
             fill_band_name(fill_band(first)), fill_ratio(first), second, fill_end_level[second],
             fill_band_name(fill_band(second)), fill_ratio(second));
  end

  converged = windows;
  for (int window = windows - 1; window >= 0; window--) begin
    if (gap[window] > 1 || gap[window] < -1) break;
    converged = window;
  end
  if (converged < windows) begin
    measure({label, "_converge"}, real'(converged), "intervals");
  end else begin
    $display("MEASURE %s %s_converge not converged, last levels %0d and %0d", test_name, label,
             fill_end_level[first], fill_end_level[second]);
  end
  measure({label, "_final_gap"}, real'(gap[windows-1]), "levels");
endtask
