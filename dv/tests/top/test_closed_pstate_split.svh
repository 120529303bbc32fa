// Closed-loop test of the share split of a partition whose cores step their P-state apart.
localparam int unsigned SplitInterval = 512;
localparam int unsigned SplitPartCores = 4;
localparam real SplitCapFirst = 6.0;
localparam real SplitCapOther = 8.0;
localparam real SplitIssue = 3.0;
localparam int unsigned SplitWindows = 72;
localparam int unsigned SplitSettled = 40;  // first scored window of the issue and P-state checks
localparam int unsigned SplitModelFrom = 8;  // first scored window of the split check
localparam int unsigned SplitStepReach = 3;  // sequences after a step whose demand is compared
localparam real SplitTolerance = 0.01;
localparam real SplitDemandNoise = 0.05;  // spread of a three-window mean of a cut core's demand
localparam real SplitIssueNoise = 0.05;

typedef struct {
  bit     known;
  int     pstate;  // at the start of stage E
  real    demand;
  real    slot_w;  // dyn_slot in W
} split_demand_t;

function automatic real split_abs(input real value);
  return (value < 0.0) ? -value : value;
endfunction

// Issued instructions of one level step at P-state p over an interval
function automatic real split_level_issue(input int pstate);
  return real'(ISSUE_PEAK) * real'(SplitInterval) * real'(8 - pstate) / 128.0;
endfunction

// Cores 4p to 4p + 3 form partition p, each core issues 3 instructions a
// cycle with the same mix, and partition caps of 6 W for partition 0 and 8 W
// for the others set every budget. The P-state registers are at reset, so
// the cores of partition 0 step down. A step of one of them alone must leave
// its demand, and so its part of the share, where it was.
task automatic test_closed_pstate_split();
  split_demand_t history[SplitPartCores][$];
  longint        previous_base;
  int            pstate_last[SplitPartCores];
  real           issued_sum[SplitPartCores];
  int unsigned   issued_windows;
  int unsigned   split_checks;
  int unsigned   split_violations;
  real           split_error_max;
  string         split_first;
  int unsigned   step_checks;
  int unsigned   step_violations;
  real           step_change_max;
  string         step_first;
  int unsigned   issue_violations_part;
  real           issue_gap_max;
  string         issue_first;
  int unsigned   lock_windows;
  string         lock_first;
  int unsigned   modelled;
  int            pstate_max[SplitPartCores];

  set_watchdog(60_000);
  set_workloads(0, 31, WorkHeavy);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = SplitIssue;

  // SETUP
  write_plant_model(SplitInterval);
  write_limits(200.0, 200.0);
  for (int r = 0; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 32'hFFFF);
  for (int p = 0; p < NUM_PARTS; p++) begin
    write_partition(p, int'(SplitPartCores) * p, int'(SplitPartCores) * p + 3, 16, 0.0,
                    (p == 0) ? SplitCapFirst : SplitCapOther);
  end
  reg_write(REG_PART_ENABLE, 32'hFF);
  wait_boundary();
  commit_or_fail();
  for (int c = 0; c < NUM_CORES; c++) stagex_nonbudget[c] = 0;

  issued_windows = 0;
  split_checks = 0;
  split_violations = 0;
  split_error_max = 0.0;
  split_first = "";
  step_checks = 0;
  step_violations = 0;
  step_change_max = 0.0;
  step_first = "";
  issue_violations_part = 0;
  issue_gap_max = 0.0;
  issue_first = "";
  lock_windows = 0;
  lock_first = "";
  modelled = 0;
  for (int c = 0; c < SplitPartCores; c++) begin
    issued_sum[c] = 0.0;
    pstate_last[c] = -1;
    pstate_max[c] = 0;
  end
  previous_base = -1;

  for (int window = 0; window < SplitWindows; window++) begin
    longint           base;
    stagex_sequence_t model;
    logic      [31:0] data;
    real              share;
    int               pstate [SplitPartCores];
    longint           issued [SplitPartCores];
    int               level  [SplitPartCores];

    wait_boundary();
    base = boundary_cycle;

    // WINDOW THAT CLOSED
    for (int c = 0; c < SplitPartCores; c++) begin
      pstate[c] = stagex_pstate_at(c, base - 1);
      issued[c] = fill_issued(c);
      level[c] = fill_end_level[c];
      if (pstate[c] != pstate_last[c] && pstate_last[c] >= 0) begin
        $display("SPLIT %s window %0d core %0d steps from P-state %0d to %0d", test_name, window,
                 c, pstate_last[c], pstate[c]);
      end
      pstate_last[c] = pstate[c];
      if (pstate[c] > pstate_max[c]) pstate_max[c] = pstate[c];
    end

    // P-state lock and comparable service from the settled point
    if (window >= int'(SplitSettled)) begin
      int fastest;
      fastest = 7;
      for (int c = 0; c < SplitPartCores; c++) if (pstate[c] < fastest) fastest = pstate[c];
      issued_windows++;
      for (int c = 0; c < SplitPartCores; c++) begin
        longint others[$];
        real    median;
        real    bound;
        issued_sum[c] += real'(issued[c]);
        for (int s = 0; s < SplitPartCores; s++) if (s != c) others.push_back(issued[s]);
        others.sort();
        median = real'(others[1]);
        bound = 2.0 * split_level_issue(fastest) + SplitIssueNoise * median;
        if (split_abs(real'(issued[c]) - median) > issue_gap_max) begin
          issue_gap_max = split_abs(real'(issued[c]) - median);
        end
        if (split_abs(real'(issued[c]) - median) > bound) begin
          issue_violations_part++;
          if (issue_first == "") begin
            issue_first = $sformatf(
                "window %0d: core %0d issued %0d at P-state %0d level %0d, its siblings' median %0.0f, bound %0.0f",
                window, c, issued[c], pstate[c], level[c], median, bound);
          end
        end
        if (pstate[c] == 7 && fastest < 7) begin
          lock_windows++;
          if (lock_first == "") begin
            lock_first = $sformatf(
                "window %0d: core %0d at P-state 7 and level %0d while a sibling runs at P-state %0d",
                window, c, level[c], fastest);
          end
        end
      end
    end

    // SEQUENCE OF THE LAST BOUNDARY
    // Its share is still in PART_SHARE until stage A of this sequence
    reg_read(REG_PART_SHARE, data);
    share = real'(data[POWER_W-1:0]) * POWER_LSB;
    model = stagex_find(previous_base);
    if (previous_base >= 0 && model.valid) begin
      bit  known;
      real demand_sum;
      known = 1'b1;
      demand_sum = 0.0;
      for (int c = 0; c < SplitPartCores; c++) begin
        split_demand_t entry;
        entry.known = model.demand_known[c];
        entry.pstate = stagex_pstate_at(c, previous_base + 1);
        entry.demand = model.demand_w[c];
        entry.slot_w = real'(model.inputs[c].slot_lo) / 4096.0;
        history[c].push_back(entry);
        known &= entry.known;
        demand_sum += entry.demand;
      end
      if (known) modelled++;

      // Split of the share by the model's demands against CORE_BUDGET
      for (int c = 0; c < SplitPartCores; c++) begin
        real expected;
        real seen;
        seen = real'(model.inputs[c].budget) * POWER_LSB;
        expected = (known && demand_sum > 0.0) ? share * model.demand_w[c] / demand_sum : 0.0;
        $display("SPLIT %s window %0d core %0d P-state %0d level %0d issued %0d, demand %s %0.4f W, budget %0.4f W model %0.4f W, share %0.4f W",
                 test_name, window, c, history[c][$].pstate, level[c], issued[c],
                 known ? "model" : "unknown", model.demand_w[c], seen, expected, share);
        if (!known || window < int'(SplitModelFrom)) continue;
        split_checks++;
        if (split_abs(seen - expected) / expected > split_error_max) begin
          split_error_max = split_abs(seen - expected) / expected;
        end
        if (split_abs(seen - expected) > SplitTolerance * expected + 2.0 * POWER_LSB) begin
          split_violations++;
          if (split_first == "") begin
            split_first = $sformatf(
                "window %0d: core %0d at P-state %0d CORE_BUDGET %0.4f W, model split %0.4f W of share %0.4f W",
                window, c, history[c][$].pstate, seen, expected, share);
          end
        end
      end
    end else if (previous_base >= 0) begin
      for (int c = 0; c < SplitPartCores; c++) history[c].push_back('{1'b0, -1, 0.0, 0.0});
    end
    previous_base = base;
  end

  // DEMAND ACROSS EVERY STEP
  // Mean of the known demands in up to three sequences before a step, at
  // the old P-state, against the mean of those in up to three after it, at
  // the new one. Means are taken because a cut core's per-slot figure moves
  // by several percent from one window to the next.
  for (int c = 0; c < SplitPartCores; c++) begin
    for (int k = 1; k < history[c].size(); k++) begin
      real prior_sum;
      real later_sum;
      real slot_sum;
      int  prior_count;
      int  later_count;
      real prior_mean;
      real later_mean;
      real change;
      real bound;
      if (history[c][k].pstate < 0 || history[c][k-1].pstate < 0) continue;
      if (history[c][k].pstate == history[c][k-1].pstate) continue;
      prior_sum = 0.0;
      later_sum = 0.0;
      slot_sum = 0.0;
      prior_count = 0;
      later_count = 0;
      for (int back = k - 1; back >= 0 && back >= k - int'(SplitStepReach); back--) begin
        if (history[c][back].pstate != history[c][k-1].pstate) break;
        if (!history[c][back].known) continue;
        prior_sum += history[c][back].demand;
        prior_count++;
      end
      for (int later = k; later < history[c].size() && later < k + int'(SplitStepReach); later++) begin
        if (history[c][later].pstate != history[c][k].pstate) break;
        if (!history[c][later].known) continue;
        later_sum += history[c][later].demand;
        slot_sum += history[c][later].slot_w;
        later_count++;
      end
      if (prior_count == 0 || later_count == 0) continue;
      prior_mean = prior_sum / real'(prior_count);
      later_mean = later_sum / real'(later_count);
      step_checks++;
      change = split_abs(later_mean - prior_mean);
      bound = SplitDemandNoise * prior_mean
            + slot_sum / real'(later_count) * real'(8 - history[c][k].pstate) / 128.0;
      if (change / prior_mean > step_change_max) step_change_max = change / prior_mean;
      if (change > bound) begin
        step_violations++;
        if (step_first == "") begin
          step_first = $sformatf(
              "core %0d demand %0.4f W at P-state %0d, then %0.4f W at P-state %0d, bound %0.4f W",
              c, prior_mean, history[c][k-1].pstate, later_mean, history[c][k].pstate, bound);
        end
      end
    end
  end

  // FIGURES
  for (int c = 0; c < SplitPartCores; c++) begin
    measure($sformatf("core%0d_pstate_max", c), real'(pstate_max[c]), "");
    measure($sformatf("core%0d_final_pstate", c), real'(pstate_last[c]), "");
    measure($sformatf("core%0d_issued_mean", c),
            (issued_windows > 0) ? issued_sum[c] / real'(issued_windows) : 0.0,
            "instructions per interval");
  end
  measure("modelled_sequences", real'(modelled), "sequences");
  measure("split_checks", real'(split_checks), "core budgets");
  measure("split_error_max", 100.0 * split_error_max, "% of model budget");
  measure("step_checks", real'(step_checks), "demand pairs");
  measure("step_demand_change_max", 100.0 * step_change_max, "% of demand before the step");
  measure("issue_gap_max", issue_gap_max, "instructions per interval");
  measure("lock_windows", real'(lock_windows), "core windows");

  test_check(lock_windows == 0, $sformatf(
             "%0d core windows of partition 0 at P-state 7 beside a faster sibling, first: %s",
             lock_windows, lock_first));
  test_check(issue_violations_part == 0, $sformatf(
             "%0d core windows of partition 0 apart from their siblings, first: %s",
             issue_violations_part, issue_first));
  test_check(split_violations == 0, $sformatf(
             "%0d core budgets of partition 0 off the model split, first: %s", split_violations,
             split_first));
  test_check(step_violations == 0, $sformatf(
             "%0d demands moved by a P-state step, first: %s", step_violations, step_first));
  test_check(2 * modelled >= SplitWindows, $sformatf(
             "the model knew the demands of partition 0 in %0d of %0d sequences", modelled,
             SplitWindows));
  test_check(split_checks > 0, "no split check ran");
  test_check(pstate_max[0] > 0 && pstate_max[1] > 0 && pstate_max[2] > 0 && pstate_max[3] > 0,
             "a core of partition 0 never stepped down, so the case was not set up");
  report_invariants();
endtask
