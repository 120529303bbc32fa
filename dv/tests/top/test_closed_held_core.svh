// A core at 2.07 of its 3 issues a cycle, alone in a partition, is cut by
// its partition cap and then given a cap between the candidate powers of
// levels 4 and 3, so that its budget holds it at a level it does not fill,
// while the other 31 cores are share-limited under a binding PL1. After 10
// intervals of constant demand every partition's share and allocation must
// be within 1% of the reference model and package power within 2% of the
// limit, at CAP_TOL_SHIFT 4, 3 and 2. The core must sit at level 4, or at
// level 3 where level 4 reads filled, and not under, in most scored windows.
// That is checked after every tolerance has run.
localparam int unsigned HeldCore = 0;
localparam real HeldIssue = 2.07;
localparam int unsigned HeldInterval = 1024;
localparam real HeldLimit = 100.0;
localparam int unsigned HeldShifts[3] = '{4, 3, 2};
localparam int HeldRelaxWindows = 6;
localparam int HeldCutWindows = 6;
localparam int HeldConstantWindows = 10;
localparam int HeldScoredWindows = 6;
localparam real HeldCutSlots = 60.0;  // issued slots the cut cap pays for
localparam real HeldHoldSlots = 97.0;  // above 96 and under 104 times the fill of a cut core
localparam real HeldTolerance = 0.01;
localparam int unsigned HeldStep = 32 * (1 + 1 + 3);  // legal down to shift 2 at headroom 1

function automatic real held_abs(input real value);
  return (value < 0.0) ? -value : value;
endfunction

// Calibrated leakage of the held core and its calibrated dynamic power per
// issued slot (slots in 1/128 of a cycle's peak), from the window that closed
// last. The partition caps below are set from these figures.
task automatic held_figures(output real leak_cal, output real per_slot);
  logic [31:0] data;
  real         estimate;
  real         leak_raw;
  real         gain;
  real         offset;
  real         issued_slots;

  wait_until_cycle(boundary_cycle + longint'(EstimateReadDelay));
  reg_read(REG_CORE_ESTIMATE + 16'(4 * HeldCore), data);
  estimate = real'(data[POWER_W-1:0]) * POWER_LSB;
  reg_read(REG_HOTSPOT_TEMP + 16'(4 * (HeldCore / CORES_PER_CLUSTER)), data);
  leak_raw = ref_leakage(window_active, window_voltage[HeldCore/CORES_PER_RAIL],
                          int'(data[TEMP_W-1:0]));
  reg_read(REG_CAL_GAIN + 16'(4 * (HeldCore / CORES_PER_RAIL)), data);
  gain = real'(data[15:0]) / 16384.0;
  reg_read(REG_CAL_OFFSET + 16'(4 * (HeldCore / CORES_PER_RAIL)), data);
  offset = real'($signed(data)) / 2048.0;
  issued_slots = real'(fill_issued(HeldCore)) * 128.0 / (3.0 * real'(window_set.interval));
  leak_cal = gain * leak_raw + offset;
  per_slot = (issued_slots > 1.0) ? gain * (estimate - leak_raw) / issued_slots : 0.0;
  $display("HELD %s figures leak %0.4f W dynamic %0.4f W per slot at %0.2f issued slots, level %0d %s",
           test_name, leak_cal, per_slot, issued_slots, fill_end_level[HeldCore],
           fill_band_name(fill_band(HeldCore)));
endtask

// Model of the sequence started at a boundary, waited for until the stage X
// model has read its inputs
task automatic held_model(input longint boundary, output stagex_sequence_t model);
  model = stagex_find(boundary);
  while (!model.valid && cycle < boundary + longint'(HeldInterval) - 8) begin
    @(negedge clk);
    model = stagex_find(boundary);
  end
endtask

task automatic test_closed_held_core();
  real share_error_all;
  real alloc_error_all;
  real power_error_all;
  string setup_failure;

  set_watchdog(200_000);
  set_workloads(0, 31, WorkHeavy);
  core_rate[HeldCore] = HeldIssue;
  share_error_all = 0.0;
  alloc_error_all = 0.0;
  power_error_all = 0.0;
  setup_failure = "";

  // SETUP
  // The estimator runs at the plant's own gain, PL1 and PL2 share one
  // limit, and no rail, thermal or P-state limit can bind
  write_plant_model(HeldInterval);
  write_package_loops();
  write_estimator(HeldInterval, 1.0, PkgFeaturePerRate);
  reg_write(REG_EST_BIAS, int'((PlantEventPower[1] + PlantEventPower[2]) / 8.0 * 4096.0 + 0.5));
  write_limits(HeldLimit, HeldLimit);
  reg_write(REG_RAMP_STEP, HeldStep);
  write_partition(0, 1, 31, 16, 0.0, 0.0);
  write_partition(1, HeldCore, HeldCore, 255, 0.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h03);
  wait_boundary();
  commit_or_fail();
  for (int c = 0; c < NUM_CORES; c++) stagex_nonbudget[c] = 0;
  for (int window = 0; window < HeldRelaxWindows; window++) wait_boundary();
  fill_rise_start();

  foreach (HeldShifts[run]) begin
    int unsigned shift;
    real         leak;
    real         per_slot;
    real         model_share_error;
    real         model_alloc_error;
    real         power_error_max;
    int unsigned cut_windows;
    int unsigned level4_windows;
    int unsigned modelled;
    real         demand_error_max;
    int          cut_level;
    string       label;

    shift = HeldShifts[run];
    label = $sformatf("shift%0d", shift);

    // RELAX
    reg_write(REG_CAP_TOL_SHIFT, shift);
    reg_write(REG_PART_CAP + 16'(4 * 1), 32'hFFFFF);
    commit_or_fail();
    for (int window = 0; window < HeldRelaxWindows; window++) wait_boundary();
    held_figures(leak, per_slot);
    test_check(per_slot > 0.0, $sformatf("%s: core %0d issued nothing", label, HeldCore));

    // CUT
    reg_write(REG_PART_CAP + 16'(4 * 1), watts(leak + per_slot * HeldCutSlots));
    commit_or_fail();
    for (int window = 0; window < HeldCutWindows; window++) wait_boundary();
    cut_level = fill_end_level[HeldCore];
    held_figures(leak, per_slot);
    measure({label, "_cut_level"}, real'(cut_level), "level");

    // HOLD
    reg_write(REG_PART_CAP + 16'(4 * 1), watts(leak + per_slot * HeldHoldSlots));
    commit_or_fail();
    measure({label, "_hold_cap"}, leak + per_slot * HeldHoldSlots, "W");
    for (int window = 0; window < HeldConstantWindows; window++) wait_boundary();

    // SCORING
    model_share_error = 0.0;
    model_alloc_error = 0.0;
    power_error_max = 0.0;
    demand_error_max = 0.0;
    cut_windows = 0;
    level4_windows = 0;
    modelled = 0;
    share_error_max = 0.0;
    budget_error_max = 0.0;
    for (int window = 0; window < HeldScoredWindows; window++) begin
      stagex_sequence_t model;
      longint           base;
      ref_cfg_t         act;
      real              part_demand[NUM_PARTS];
      real              share[NUM_PARTS];
      real              budget[NUM_CORES];
      real              alloc[NUM_PARTS];
      real              seen_alloc[NUM_PARTS];
      real              package_budget;
      real              power_error;
      bit               known;
      band_e            band;
      int               level;

      wait_boundary();
      base = boundary_cycle;
      act = window_active;
      band = fill_band(HeldCore);
      level = fill_end_level[HeldCore];
      if (band != BAND_UNDER && (level == 3 || level == 4)) cut_windows++;
      if (band == BAND_HELD && level == 4) level4_windows++;
      power_error = held_abs(window_package_power - HeldLimit) / HeldLimit;
      if (power_error > power_error_max) power_error_max = power_error;

      // Shares and core budgets against the model from CORE_DEMAND
      observe_interval(1'b0, 2);

      // Allocations from the model's own demands, which follow the band
      // rule, in every window where the model knows every remembered rate
      held_model(base, model);
      known = model.valid;
      for (int c = 0; c < NUM_CORES; c++) known &= model.demand_known[c];
      $display("HELD %s %s window %0d core %0d level %0d %s %0.3f, package %0.2f W, model %s",
               test_name, label, window, HeldCore, level, fill_band_name(band),
               fill_ratio(HeldCore), window_package_power, known ? "known" : "unknown");
      if (!known) continue;
      modelled++;
      package_budget = real'(read_package_budget[POWER_W-1:0]) * POWER_LSB;
      for (int p = 0; p < NUM_PARTS; p++) part_demand[p] = 0.0;
      for (int c = 0; c < NUM_CORES; c++) part_demand[act.core_part[c]] += model.demand_w[c];
      void'(ref_shares(act, part_demand, package_budget, share));
      ref_split(act, share, model.demand_w, budget);
      for (int p = 0; p < NUM_PARTS; p++) begin
        alloc[p] = 0.0;
        seen_alloc[p] = 0.0;
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        alloc[act.core_part[c]] += budget[c];
        seen_alloc[act.core_part[c]] += real'(read_budget[c][POWER_W-1:0]) * POWER_LSB;
      end

      // The held core's demand against the model
      begin
        real seen;
        real error;
        seen = real'(read_demand[HeldCore][POWER_W-1:0]) * POWER_LSB;
        error = held_abs(seen - model.demand_w[HeldCore]) / model.demand_w[HeldCore];
        if (error > demand_error_max) demand_error_max = error;
        test_check(error <= HeldTolerance, $sformatf(
                   "%s window %0d: core %0d CORE_DEMAND %0.4f W, model %0.4f W (%s, rate %0.2f of 128)",
                   label, window, HeldCore, seen, model.demand_w[HeldCore], fill_band_name(band),
                   real'(model.inputs[HeldCore].rate) / 256.0));
      end

      for (int p = 0; p < 2; p++) begin
        real seen_share;
        real share_error;
        real alloc_error;
        seen_share = real'(read_share[p][POWER_W-1:0]) * POWER_LSB;
        share_error = held_abs(seen_share - share[p]) / share[p];
        alloc_error = held_abs(seen_alloc[p] - alloc[p]) / alloc[p];
        if (share_error > model_share_error) model_share_error = share_error;
        if (alloc_error > model_alloc_error) model_alloc_error = alloc_error;
        $display("HELD %s %s window %0d partition %0d share %0.4f W model %0.4f W allocation %0.4f W model %0.4f W",
                 test_name, label, window, p, seen_share, share[p], seen_alloc[p], alloc[p]);
        test_check(held_abs(seen_share - share[p]) <= HeldTolerance * share[p] + POWER_LSB,
                   $sformatf("%s window %0d: partition %0d share %0.4f W, model %0.4f W", label,
                             window, p, seen_share, share[p]));
        test_check(held_abs(seen_alloc[p] - alloc[p]) <= HeldTolerance * alloc[p]
                                                         + 8.0 * POWER_LSB, $sformatf(
                   "%s window %0d: partition %0d core budgets sum to %0.4f W, model %0.4f W",
                   label, window, p, seen_alloc[p], alloc[p]));
      end
    end

    measure({label, "_allocation_error_max"}, 100.0 * model_alloc_error, "% of model allocation");
    measure({label, "_model_share_error_max"}, 100.0 * model_share_error, "% of model share");
    measure({label, "_share_error_max"}, 100.0 * share_error_max, "% of model share");
    measure({label, "_core_budget_error_max"}, 100.0 * budget_error_max, "% of model budget");
    measure({label, "_demand_error_max"}, 100.0 * demand_error_max, "% of model demand");
    measure({label, "_package_error_max"}, 100.0 * power_error_max, "% of limit");
    measure({label, "_modelled_windows"}, real'(modelled), "windows");
    measure({label, "_cut_windows"}, real'(cut_windows), "windows");
    measure({label, "_level4_held_windows"}, real'(level4_windows), "windows");
    measure({label, "_final_level"}, real'(fill_end_level[HeldCore]), "level");
    test_check(power_error_max <= PkgSettleBand, $sformatf(
               "%s: package power off the %0.1f W limit by %0.2f%% after %0d constant intervals",
               label, HeldLimit, 100.0 * power_error_max, HeldConstantWindows));
    test_check(2 * modelled >= HeldScoredWindows, $sformatf(
               "%s: the model knew every demand in %0d of %0d scored windows", label, modelled,
               HeldScoredWindows));
    if (setup_failure == "" && 2 * cut_windows <= HeldScoredWindows) begin
      setup_failure = $sformatf(
          "%s: core %0d cut to level 3 or 4 in %0d of %0d scored windows, ending at level %0d (%s) under a cap that pays for level 4",
          label, HeldCore, cut_windows, HeldScoredWindows, fill_end_level[HeldCore],
          fill_band_name(fill_band(HeldCore)));
    end
    if (share_error_max > share_error_all) share_error_all = share_error_max;
    if (model_share_error > share_error_all) share_error_all = model_share_error;
    if (model_alloc_error > alloc_error_all) alloc_error_all = model_alloc_error;
    if (power_error_max > power_error_all) power_error_all = power_error_max;
  end

  measure("allocation_error_max", 100.0 * alloc_error_all, "% of model allocation");
  measure("share_error_max", 100.0 * share_error_all, "% of model share");
  measure("package_error_max", 100.0 * power_error_all, "% of limit");
  fill_rise_report("held");
  report_invariants();
  test_check(setup_failure == "", setup_failure);
endtask
