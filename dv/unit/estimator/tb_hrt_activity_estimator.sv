// Unit testbench for the activity estimator and the calibration unit.
module tb_hrt_activity_estimator;
  import hrt_pkg::*;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ESTIMATOR PORTS
  hrt_cfg_t                                                      cfg;
  hrt_win_t                                                      win;
  hrt_seq_t                                                      seq;
  logic          [   NUM_CORES-1:0][NUM_EVENTS-1:0][EVENT_W-1:0] events;
  avail_t        [   NUM_CORES-1:0]                              avail;
  level_t        [   NUM_CORES-1:0]                              nonbudget;
  pstate_t       [   NUM_CORES-1:0]                              pstate;
  pstate_t       [   NUM_CORES-1:0]                              pstate_target;
  level_t        [   NUM_CORES-1:0]                              slow_level;
  logic                                                          grant_valid;
  grant_t        [   NUM_CORES-1:0]                              grant;
  logic          [             3:0]                              core_rate_limit;
  logic          [   NUM_RAILS-1:0][ VOLTAGE_W-1:0]              rail_voltage;
  temp_t         [NUM_HOTSPOTS-1:0]                              hotspot_temp;
  gain_t         [   NUM_RAILS-1:0]                              est_gain;
  spower_t       [   NUM_RAILS-1:0]                              est_offset;
  hrt_core_est_t [   NUM_CORES-1:0]                              est;
  count_t        [   NUM_CORES-1:0]                              issue_live;
  logic          [   NUM_CORES-1:0][ACTIVITY_W-1:0]              activity;
  logic                                                          est_done;

  hrt_activity_estimator #(
      .cfg_t(hrt_estimator_cfg_t)
  ) u_estimator (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg.estimator),
      .win_interval_i   (win.interval),
      .win_est_offset_i (win.est_offset),
      .win_est_scale_i  (win.est_scale),
      .win_est_weight_i (win.est_weight),
      .win_est_bias_i   (win.est_bias),
      .win_rate_scale_i (win.rate_scale),
      .seq_i            (seq),
      .events_i         (events),
      .avail_i          (avail),
      .nonbudget_level_i(nonbudget),
      .pstate_i         (pstate),
      .pstate_target_i  (pstate_target),
      .slow_level_i     (slow_level),
      .grant_valid_i    (grant_valid),
      .grant_i          (grant),
      .core_rate_limit_i(core_rate_limit),
      .rail_voltage_i   (rail_voltage),
      .hotspot_temp_i   (hotspot_temp),
      .cal_gain_i       (est_gain),
      .cal_offset_i     (est_offset),
      .est_o            (est),
      .issue_live_o     (issue_live),
      .activity_o       (activity),
      .done_o           (est_done)
  );

  // CALIBRATION PORTS
  hrt_core_est_t [NUM_CORES-1:0]                     cal_est;
  logic          [NUM_RAILS-1:0][ RAIL_ENERGY_W-1:0] rail_energy;
  logic          [NUM_RAILS-1:0][SAMPLE_COUNT_W-1:0] rail_samples;
  logic          [NUM_RAILS-1:0]                     rail_dropped;
  gain_t         [NUM_RAILS-1:0]                     cal_gain;
  spower_t       [NUM_RAILS-1:0]                     cal_offset;
  spower_t       [NUM_RAILS-1:0]                     cal_step;
  power_t        [NUM_RAILS-1:0]                     rail_estimate;
  logic                                              cal_done;

  hrt_calibration #(
      .cfg_t(hrt_calibration_cfg_t)
  ) u_calibration (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg.calibration),
      .seq_i          (seq),
      .est_i          (cal_est),
      .rail_energy_i  (rail_energy),
      .rail_samples_i (rail_samples),
      .rail_dropped_i (rail_dropped),
      .gain_o         (cal_gain),
      .offset_o       (cal_offset),
      .step_o         (cal_step),
      .rail_estimate_o(rail_estimate),
      .done_o         (cal_done)
  );

  // RANDOM NUMBERS
  // A local xorshift keeps every run reproducible from the seed alone.
  typedef longint unsigned u64_t;

  u64_t rng_state;

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic longint rnd_range(input longint low, input longint high);
    return low + longint'(rnd64() % u64_t'(high - low + 1));
  endfunction

  function automatic real rnd_real(input real low, input real high);
    return low + (high - low) * real'(rnd64() >> 11) / 9007199254740992.0;
  endfunction

  // RESULT BOOKKEEPING
  int failures;
  int case_errors;

  task automatic report(input string name, input string detail);
    if (case_errors == 0) begin
      $display("RESULT %s PASS %s", name, detail);
    end else begin
      $display("RESULT %s FAIL %s errors=%0d", name, detail, case_errors);
      failures++;
    end
    case_errors = 0;
  endtask

  task automatic error(input string text);
    if (case_errors < 10) begin
      $display("  error: %s", text);
    end
    case_errors++;
  endtask

  // WINDOW PARAMETERS
  // The window being driven is "current"; the one whose stage E runs
  // during it is "previous".
  typedef struct {
    int unsigned length;
    int unsigned target[NUM_CORES][NUM_EVENTS];
    hrt_win_t    coeffs;
    avail_t      slots[NUM_CORES];
    level_t      nonbudget[NUM_CORES];
    pstate_t     pstate[NUM_CORES];
    pstate_t     pstate_target[NUM_CORES];       // PSTATE_TARGET during the window's stage E
    int unsigned voltage[NUM_RAILS];
    int unsigned temp[NUM_HOTSPOTS];
    gain_t       gain[NUM_RAILS];
    spower_t     offset[NUM_RAILS];
    int unsigned issue_event;
    level_t      slow_level[NUM_CORES];          // at the boundary that ends the window
    int          grant_at[2];                    // grant pulses, cycle in the window or -1
    grant_t      grant[NUM_CORES];               // values of the last pulse
    int unsigned rate_limit;                     // CORE_RATE_LIMIT during the window's stage E
    bit          granted;                        // a pulse was driven in the window
    grant_t      grant_taken[NUM_CORES];
  } window_t;

  window_t current;
  window_t previous;

  typedef enum int {
    GenFullRange,
    GenRealistic,
    GenDemand,
    GenBoundary,
    GenSaturate
  } generator_e;

  generator_e  generator;
  int unsigned fixed_length;  // window length of every generator when not 0
  int          window_index;
  int          demand_combo;

  // CHECK STATISTICS
  real         max_estimate_error;
  real         max_leak_error;
  real         max_demand_ratio;
  real         max_full_ratio;
  real         max_slot_ratio;
  int          saturated_features;
  int          zero_dynamic;
  int          band_seen                                                    [3];
  int          rate_issue_seen;
  int          rate_kept_seen;
  int          rate_cap_seen;
  int          rate_run_seen;
  int          run_grow_seen;
  int          slot_path_seen;
  int          full_path_seen;
  int          slot_saturated_seen;
  int          rate_floor_seen;
  int          rate_top_seen;
  int          reach_cut_seen;
  int          max_est_cycles;
  int          max_cal_cycles;
  int          checked_cores;

  // MODEL: FIXED-POINT FORMATS AS REALS
  localparam real PowerLsb = 1.0 / 256.0;
  localparam real DynLsb = 1.0 / 4096.0;
  localparam real FeatureMax = 8.0 - 1.0 / 4096.0;
  localparam real PowerMaxW = real'(POWER_MAX) / 256.0;
  localparam real DynMaxW = 16777215.0 / 4096.0;
  localparam real EstimateTol = 0.04;

  // A window counter holds at its top value.
  function automatic int unsigned counted(input int unsigned driven);
    return (driven > 262143) ? 262143 : driven;
  endfunction

  function automatic real fabs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real clip(input real value, input real low, input real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Position on one table axis, as index plus fraction.
  function automatic void axis(input int unsigned value, input int unsigned base,
                               input int unsigned shift, output int index, output real frac);
    real position;
    if (value < base) begin
      index = 0;
      frac  = 0.0;
      return;
    end
    position = real'(value - base) / real'(1 << shift);
    if (position >= 7.0) begin
      index = 7;
      frac  = 0.0;
    end else begin
      index = int'($floor(position));
      frac  = position - real'(index);
    end
  endfunction

  function automatic real model_leak(input int cluster, input window_t w);
    int  vi;
    int  ti;
    int  vn;
    int  tn;
    real vf;
    real tf;
    real low;
    real high;
    axis(w.voltage[cluster/2], cfg.estimator.leak_v_base, cfg.estimator.leak_v_shift, vi, vf);
    axis(w.temp[cluster], cfg.estimator.leak_t_base, cfg.estimator.leak_t_shift, ti, tf);
    vn = (vi == 7) ? 7 : vi + 1;
    tn = (ti == 7) ? 7 : ti + 1;
    low  = real'(cfg.estimator.leak_table[ti][vi]) + (real'(cfg.estimator.leak_table[ti][vn]) - real'(cfg.estimator.leak_table[ti][vi])) * vf;
    high = real'(cfg.estimator.leak_table[tn][vi]) + (real'(cfg.estimator.leak_table[tn][vn]) - real'(cfg.estimator.leak_table[tn][vi])) * vf;
    return (low + (high - low) * tf) * PowerLsb;
  endfunction

  function automatic real model_dynamic(input int core, input window_t w, output int saturated);
    real total;
    saturated = 0;
    total = real'($signed(w.coeffs.est_bias)) * DynLsb;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      real feature;
      feature = (real'(counted(w.target[core][e])) - real'(w.coeffs.est_offset[e])) *
          real'(w.coeffs.est_scale[e]) / 16777216.0;  // 2^24
      if (feature > FeatureMax || feature < -8.0) saturated++;
      feature = clip(feature, -8.0, FeatureMax);
      total += feature * real'($signed(w.coeffs.est_weight[e])) / 4096.0;
    end
    return clip(total, 0.0, DynMaxW);
  endfunction

  // Fill band from the thresholds 1 - 2t and 1 - t/2, each truncated toward
  // the core, in 1/384 of an instruction
  function automatic band_e model_band(input longint unsigned slots, input longint unsigned issued,
                                       input int unsigned shift);
    longint unsigned triple;
    longint          under_threshold;
    if (slots == 0) return BAND_HELD;
    triple = 3 * slots;
    if (128 * issued >= triple - (triple >> (shift + 1))) return BAND_FILLED;
    under_threshold = longint'(triple) - 2 * longint'(triple >> shift);
    if (under_threshold > 0 && 128 * longint'(issued) < under_threshold) return BAND_UNDER;
    return BAND_HELD;
  endfunction

  // REMEMBERED RATES AND RUN COUNTS
  // The rate and filled run of every core at the last finished stage E,
  // 128.0 and 0 after reset
  longint unsigned memory_model[NUM_CORES];
  int unsigned     runs_model  [NUM_CORES];

  function automatic void reset_memory();
    for (int core = 0; core < NUM_CORES; core++) begin
      memory_model[core] = longint'(RATE_FULL);
      runs_model[core]   = 0;
    end
  endfunction

  // Issue rate in 1/128 of peak with 8 fraction bits, unrounded, held to the
  // range of the specification
  function automatic real issue_rate_real(input longint unsigned issued, input hrt_win_t coeffs);
    return clip(real'(issued) * real'(coeffs.rate_scale) / 512.0, 256.0, 32768.0);
  endfunction

  function automatic longint unsigned issue_rate_int(input longint unsigned issued,
                                                     input hrt_win_t coeffs);
    longint unsigned rounded;
    rounded = (issued * longint'(coeffs.rate_scale) + 256) >> 9;
    if (rounded < 256) return 256;
    if (rounded > 32768) return 32768;
    return rounded;
  endfunction

  // Filled cap and rate step of a core, in the rate format
  function automatic longint unsigned cap_rate(input window_t w, input int core);
    longint unsigned granted;
    granted = w.granted ? longint'(w.grant_taken[core]) : 0;
    return 256 * ((16 - longint'(w.slow_level[core])) * (8 - longint'(w.pstate[core])) + granted);
  endfunction

  function automatic longint unsigned step_rate(input window_t w, input int core);
    return 256 * longint'(w.rate_limit) * (8 - longint'(w.pstate[core]));
  endfunction

  function automatic longint unsigned min_full(input longint unsigned rate);
    return (rate > 32768) ? 32768 : rate;
  endfunction

  // COMPARE ONE STAGE E RESULT
  task automatic check_estimates(input window_t w);
    longint unsigned memory_next[NUM_CORES];
    int unsigned     runs_next  [NUM_CORES];
    for (int core = 0; core < NUM_CORES; core++) begin
      int cluster;
      int rail;
      int saturated;
      real dynamic;
      real leak;
      real estimate;
      real gain;
      real leak_cal;
      real dyn_cal;
      real dyn_full;
      real dyn_slot;
      real slot_ratio;
      real reach_full;
      real reach_slot;
      real demand;
      real got;
      real tolerance;
      real rate_ran;
      band_e band;
      longint unsigned issued;
      longint unsigned rate;
      longint unsigned cap;
      longint unsigned step;
      longint unsigned memory;
      longint unsigned slots_nb;
      longint unsigned runs_needed;
      longint unsigned full_exact;
      longint unsigned slot_exact;
      longint unsigned demand_exact;

      cluster = core / 4;
      rail = core / 8;
      dynamic = model_dynamic(core, w, saturated);
      leak = model_leak(cluster, w);
      estimate = clip(dynamic + leak, 0.0, PowerMaxW);
      gain = real'(w.gain[rail]) / 16384.0;
      leak_cal = clip(gain * leak + real'(w.offset[rail]) * PowerLsb / 8.0, 0.0, PowerMaxW);
      dyn_cal = gain * dynamic;
      issued = counted(w.target[core][w.issue_event]);
      band = model_band(w.slots[core], issued, cfg.estimator.cap_tol_shift);

      // Demand rate and run count, exact
      memory = memory_model[core];
      cap = cap_rate(w, core);
      step = step_rate(w, core);
      runs_needed = (cfg.estimator.fill_runs == 0) ? 1 : longint'(cfg.estimator.fill_runs);
      runs_next[core] = 0;
      case (band)
        BAND_UNDER: begin
          rate = issue_rate_int(issued, w.coeffs);
          rate_issue_seen++;
        end
        BAND_FILLED: begin
          if (cap >= memory) begin
            rate = min_full(cap + step);
            rate_cap_seen++;
          end else if (longint'(runs_model[core]) + 1 >= runs_needed) begin
            rate = min_full(memory + step);
            rate_run_seen++;
          end else begin
            rate = memory;
            runs_next[core] = (runs_model[core] + 1 > 15) ? 15 : runs_model[core] + 1;
            run_grow_seen++;
          end
        end
        default: begin
          rate = memory;
          rate_kept_seen++;
        end
      endcase
      memory_next[core] = rate;

      // Full rate over the issue rate and over the available slots a cycle
      rate_ran = issue_rate_real(issued, w.coeffs);
      dyn_full = clip(dyn_cal * 32768.0 / rate_ran, 0.0, DynMaxW);
      slot_ratio = 0.0;
      dyn_slot = dyn_full;
      if (band != BAND_UNDER && w.slots[core] != 0) begin
        slot_ratio = 128.0 * real'(w.coeffs.interval) / real'(w.slots[core]);
        if (slot_ratio > 16777215.0 / 65536.0) begin
          slot_ratio = 16777215.0 / 65536.0;
          slot_saturated_seen++;
        end
        dyn_slot = clip(dyn_cal * slot_ratio, 0.0, DynMaxW);
      end

      // Demand, the lower of the two reaches at the non-budget level and the
      // firmware P-state
      slots_nb = longint'(16 - w.nonbudget[core]) * longint'(8 - w.pstate_target[core]);
      reach_full = dyn_full * real'(rate);
      reach_slot = dyn_slot * 256.0 * real'(slots_nb);
      demand = clip(leak_cal + ((reach_full < reach_slot) ? reach_full : reach_slot) / 32768.0, 0.0,
                    PowerMaxW);
      if (reach_slot < reach_full) reach_cut_seen++;

      // The issue rate limits reach every band through the full-rate ratio
      if (real'(issued) * real'(w.coeffs.rate_scale) / 512.0 < 256.0) rate_floor_seen++;
      if (real'(issued) * real'(w.coeffs.rate_scale) / 512.0 > 32768.0) rate_top_seen++;

      saturated_features += saturated;
      if (dynamic == 0.0) zero_dynamic++;
      band_seen[int'(band)]++;
      checked_cores++;

      got = real'(est[core].estimate) * PowerLsb;
      if (fabs(got - estimate) > max_estimate_error) max_estimate_error = fabs(got - estimate);
      if (fabs(got - estimate) > EstimateTol) begin
        error($sformatf(
              "window %0d core %0d estimate %f model %f", window_index - 1, core, got, estimate));
      end

      got = real'(est[core].leak) * PowerLsb;
      if (fabs(got - leak_cal) > max_leak_error) max_leak_error = fabs(got - leak_cal);
      if (fabs(got - leak_cal) > EstimateTol) begin
        error($sformatf(
              "window %0d core %0d leak %f model %f", window_index - 1, core, got, leak_cal));
      end

      if (est[core].issued != count_t'(issued)) begin
        error($sformatf(
              "window %0d core %0d issued %0d driven %0d",
              window_index - 1,
              core,
              est[core].issued,
              issued
              ));
      end
      if (est[core].band != band) begin
        error($sformatf(
              "window %0d core %0d band %s model %s (slots %0d issued %0d shift %0d)",
              window_index - 1,
              core,
              est[core].band.name(),
              band.name(),
              w.slots[core],
              issued,
              cfg.estimator.cap_tol_shift
              ));
      end
      if (longint'(est[core].rate) != rate) begin
        error($sformatf(
              "window %0d core %0d rate %0d model %0d (band %s memory %0d cap %0d step %0d runs %0d)",
              window_index - 1,
              core,
              est[core].rate,
              rate,
              band.name(),
              memory,
              cap,
              step,
              runs_model[core]
              ));
      end
      if (int'(u_estimator.runs[core]) != int'(runs_next[core])) begin
        error($sformatf(
              "window %0d core %0d run count %0d model %0d",
              window_index - 1,
              core,
              u_estimator.runs[core],
              runs_next[core]
              ));
      end

      // The full-rate and per-slot figures carry the estimate error times
      // their ratios, so they are held to 1% of the model plus the output LSB
      // and the rounding of the dynamic figure (2^-13 W) times the ratio.
      got = real'(est[core].dyn_full) * DynLsb;
      tolerance = 0.01 * dyn_full + DynLsb + gain * 32768.0 / rate_ran / 8192.0;
      if (dyn_full > 0.5 && fabs(got - dyn_full) / dyn_full > max_full_ratio) begin
        max_full_ratio = fabs(got - dyn_full) / dyn_full;
      end
      if (generator != GenFullRange && fabs(got - dyn_full) > tolerance) begin
        error($sformatf(
              "window %0d core %0d dyn_full %f model %f", window_index - 1, core, got, dyn_full));
      end

      if (band == BAND_UNDER || w.slots[core] == 0) begin
        if (est[core].dyn_slot != est[core].dyn_full) begin
          error($sformatf(
                "window %0d core %0d dyn_slot %0d differs from dyn_full %0d (band %s slots %0d)",
                window_index - 1,
                core,
                est[core].dyn_slot,
                est[core].dyn_full,
                band.name(),
                w.slots[core]
                ));
        end
      end else begin
        got = real'(est[core].dyn_slot) * DynLsb;
        tolerance = 0.01 * dyn_slot + DynLsb + gain * slot_ratio / 8192.0;
        if (dyn_slot > 0.5 && fabs(got - dyn_slot) / dyn_slot > max_slot_ratio) begin
          max_slot_ratio = fabs(got - dyn_slot) / dyn_slot;
        end
        if (generator != GenFullRange && fabs(got - dyn_slot) > tolerance) begin
          error($sformatf(
                "window %0d core %0d dyn_slot %f model %f (slots %0d interval %0d)",
                window_index - 1,
                core,
                got,
                dyn_slot,
                w.slots[core],
                w.coeffs.interval
                ));
        end
      end

      // The demand rule on the figures the estimator reported is exact
      full_exact = longint'(est[core].dyn_full) * longint'(est[core].rate);
      slot_exact = longint'(est[core].dyn_slot) * 256 * slots_nb;
      if (slot_exact < full_exact) slot_path_seen++;
      else if (full_exact < slot_exact) full_path_seen++;
      demand_exact = longint'(est[core].leak)
                     + (((slot_exact < full_exact) ? slot_exact : full_exact) + (1 << 18)) / (1 << 19);
      if (demand_exact > longint'(POWER_MAX)) demand_exact = longint'(POWER_MAX);
      if (longint'(est[core].demand) != demand_exact) begin
        error($sformatf(
              "window %0d core %0d demand %0d from its figures %0d",
              window_index - 1,
              core,
              est[core].demand,
              demand_exact
              ));
      end

      got = real'(est[core].demand) * PowerLsb;
      tolerance = 0.01 * demand + PowerLsb
                  + gain * ((slot_ratio > 32768.0 / rate_ran) ? slot_ratio : 32768.0 / rate_ran)
                  / 8192.0;
      if (demand > 0.5 && fabs(got - demand) / demand > max_demand_ratio) begin
        max_demand_ratio = fabs(got - demand) / demand;
      end
      if (generator != GenFullRange && fabs(got - demand) > tolerance) begin
        error($sformatf(
              "window %0d core %0d demand %f model %f (nb %0d pf %0d slots %0d band %s)",
              window_index - 1,
              core,
              got,
              demand,
              w.nonbudget[core],
              w.pstate_target[core],
              w.slots[core],
              band.name()
              ));
      end
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      memory_model[core] = memory_next[core];
      runs_model[core]   = runs_next[core];
    end
  endtask

  // WINDOW GENERATORS
  task automatic random_table();
    for (int t = 0; t < LEAK_POINTS; t++) begin
      for (int v = 0; v < LEAK_POINTS; v++) begin
        cfg.estimator.leak_table[t][v] =
            power_t'(rnd_range(0, (generator == GenFullRange) ? 1048575 : 1536));
      end
    end
    cfg.estimator.leak_v_base  = 12'(rnd_range(0, 1200));
    cfg.estimator.leak_v_shift = 4'(rnd_range(4, 9));
    cfg.estimator.leak_t_base  = temp_t'(rnd_range(0, 600));
    cfg.estimator.leak_t_shift = 4'(rnd_range(3, 8));
  endtask

  task automatic generate_window();
    int unsigned length;
    bit          scale_up;
    case (generator)
      GenBoundary: length = 65535;
      GenSaturate: length = int'(rnd_range(20000, 30000));
      GenFullRange: length = int'(rnd_range(512, 8192));
      default: length = int'(rnd_range(512, 4096));
    endcase
    if (fixed_length != 0) length = fixed_length;
    current.length = length;
    current.issue_event = cfg.estimator.issue_event;

    // Coefficients
    for (int e = 0; e < NUM_EVENTS; e++) begin
      if (generator == GenSaturate) begin
        // Low offsets drive features to the top, high offsets to the bottom
        current.coeffs.est_offset[e] =
            count_t'((e % 2 == 0) ? rnd_range(0, 8000) : rnd_range(100000, 262143));
        current.coeffs.est_scale[e] = 24'(rnd_range(4194304, 16777215));
        current.coeffs.est_weight[e] = 16'(rnd64());
      end else if (generator == GenFullRange) begin
        current.coeffs.est_offset[e] = count_t'(rnd_range(0, 262143));
        current.coeffs.est_scale[e]  = 24'(rnd64() >> (40 + rnd_range(0, 20)));
        current.coeffs.est_weight[e] = 16'(rnd64());
      end else begin
        // Standardized features of a few units where the scale range allows
        real scale;
        scale = rnd_real(0.3, 3.0) * 16777216.0 / real'(3 * length);
        if (scale > 16777215.0) scale = 16777215.0;
        current.coeffs.est_offset[e] = count_t'(rnd_range(0, 3 * length / 2));
        current.coeffs.est_scale[e]  = 24'(longint'(scale));
        current.coeffs.est_weight[e] = 16'(rnd_range(-2048, 6144));
      end
    end
    case (generator)
      GenFullRange: current.coeffs.est_bias = 24'(rnd64());
      GenSaturate: current.coeffs.est_bias = 24'(rnd_range(1100 * 4096, 1200 * 4096));
      default: current.coeffs.est_bias = 24'(rnd_range(8192, 24576));
    endcase
    current.coeffs.interval = interval_t'((length > 65535) ? 65535 : length);
    // Rounded down as firmware should, and up in every fourth window as the
    // reset value is
    scale_up = (window_index % 4 == 1);
    current.coeffs.rate_scale = RATE_SCALE_W'((16777216 + (scale_up ? 3 * length - 1 : 0))
                                              / (3 * length));

    // Counts, slots and levels
    for (int core = 0; core < NUM_CORES; core++) begin
      int level;
      int pstate;
      int combo;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        current.target[core][e] = (generator == GenSaturate && e % 2 == 0) ?
            int'(rnd_range(3 * length / 2, 3 * length)) : int'(rnd_range(0, 3 * length));
      end
      combo = demand_combo + core;
      level = int'(rnd_range(0, 15));
      pstate = (generator == GenDemand) ? int'(rnd_range(0, 3)) : int'(rnd_range(0, 7));
      current.nonbudget[core] = level_t'((generator == GenDemand) ? combo % 16 : rnd_range(0, 15));
      current.pstate[core] = pstate_t'(rnd_range(0, 7));
      current.pstate_target[core] =
          pstate_t'((generator == GenDemand) ? (combo / 16) % 8 : rnd_range(0, 7));
      current.slots[core] = avail_t'(length * (16 - level) * (8 - pstate));
      if (generator != GenFullRange) begin
        // Filled for half the cores, held near a fill of 1 - t for some and
        // clearly under for the rest
        longint unsigned top;
        longint          pick;
        top  = (3 * longint'(current.slots[core]) + 127) / 128;
        pick = rnd_range(0, 7);
        if (pick < 4) begin
          current.target[core][cfg.estimator.issue_event] = int'(top - rnd_range(0, top / 200));
        end else if (pick == 4) begin
          current.target[core][cfg.estimator.issue_event] =
              int'(top - (top >> cfg.estimator.cap_tol_shift));
        end else begin
          current.target[core][cfg.estimator.issue_event] = int'(rnd_range(0, top * 3 / 4));
        end
      end
      current.slow_level[core] = level_t'(rnd_range(0, 15));
      current.grant[core]      = grant_t'(rnd_range(0, 120));
    end
    if (generator == GenDemand) demand_combo += NUM_CORES;

    // Grant pulses: none, one anywhere, one in the t0 cycle, or two
    current.rate_limit = int'(rnd_range(0, 15));
    current.grant_at   = '{-1, -1};
    case (rnd_range(
        0, 3
    ))
      1: current.grant_at[1] = int'(rnd_range(0, length - 1));
      2: current.grant_at[1] = 0;
      3: begin
        current.grant_at[0] = int'(rnd_range(0, length / 2 - 1));
        current.grant_at[1] = int'(rnd_range(length / 2, length - 1));
      end
      default: ;
    endcase

    // A core issuing at a low rate against few slots, and zero slots, which
    // are never cap-limited
    if (generator == GenRealistic) begin
      current.slots[30] = avail_t'(rnd_range(1, length / 2));
      current.slots[31] = '0;
      current.target[30][cfg.estimator.issue_event] = int'((3 * longint'(current.slots[30]) + 127) / 128);
      if (scale_up) current.target[31][cfg.estimator.issue_event] = 3 * length;
    end

    // Almost idle cores at full slots: none, one and a few instructions
    if (generator == GenRealistic || generator == GenDemand) begin
      current.slots[27] = avail_t'(length * 128);
      current.slots[28] = avail_t'(length * 128);
      current.slots[29] = avail_t'(length * 128);
      current.target[27][cfg.estimator.issue_event] = 0;
      current.target[28][cfg.estimator.issue_event] = 1;
      current.target[29][cfg.estimator.issue_event] = int'(rnd_range(2, 40));
    end

    // Rail and hotspot inputs for stage E
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      current.voltage[rail] = int'(rnd_range(1000, 2800));
      current.gain[rail]    = gain_t'(rnd_range(12000, 22000));
      current.offset[rail]  = spower_t'(rnd_range(-4096, 4096));
    end
    for (int hotspot = 0; hotspot < NUM_HOTSPOTS; hotspot++) begin
      current.temp[hotspot] = int'(rnd_range(200, 2000));
    end

    // The boundary window runs one core at the counter limit
    if (generator == GenBoundary) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        current.target[5][e] = 3 * length;
      end
      current.slots[5] = avail_t'(length * 128);
    end
  endtask

  // EVENT DRIVE
  // Events are spread evenly so that a window's count is exactly its target.
  function automatic logic [EVENT_W-1:0] spread(
      input int unsigned target, input int unsigned length, input int unsigned cycle);
    longint unsigned so_far;
    longint unsigned through;
    so_far  = longint'(target) * cycle / length;
    through = longint'(target) * (cycle + 1) / length;
    return EVENT_W'(through - so_far);
  endfunction

  // Reference running issue count and activity, checked every cycle.
  int unsigned issue_model[NUM_CORES][NUM_EVENTS];
  int switch_issue_event;  // applied after the t0 cycle when not negative
  bit live_checks;
  int live_errors;
  int live_cycles;

  task automatic tick(input bit t0, input bit start_estimate);
    logic        [NUM_CORES-1:0][ACTIVITY_W-1:0] activity_expect;
    int unsigned                                 issue_expect    [NUM_CORES];
    seq.t0 = t0;
    seq.start = '0;
    seq.start[STAGE_ESTIMATE] = start_estimate;
    for (int core = 0; core < NUM_CORES; core++) begin
      int unsigned sum;
      sum = 0;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        sum += int'(events[core][e]) * int'(cfg.estimator.blame_weight[e]);
      end
      activity_expect[core] = ACTIVITY_W'(sum);
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (t0) issue_model[core][e] = 0;
        issue_model[core][e] = counted(issue_model[core][e] + int'(events[core][e]));
      end
      issue_expect[core] = issue_model[core][cfg.estimator.issue_event];
    end
    @(posedge clk);
    #1;
    if (live_checks) begin
      live_cycles++;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (issue_live[core] != count_t'(issue_expect[core])) begin
          live_errors++;
          if (live_errors < 5)
            $display(
                "  error: core %0d issue_live %0d model %0d",
                core,
                issue_live[core],
                issue_expect[core]
            );
        end
        if (activity[core] != activity_expect[core]) begin
          live_errors++;
          if (live_errors < 5)
            $display(
                "  error: core %0d activity %0d model %0d",
                core,
                activity[core],
                activity_expect[core]
            );
        end
      end
    end
    #4;
  endtask

  // The slow level of the ended window in the t0 cycle and noise elsewhere,
  // and the grant pulses of the window being driven, noting what the
  // estimator latches
  task automatic drive_boundary(input int cycle);
    if (cycle == 0) current.granted = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      slow_level[core] = (cycle == 0) ? previous.slow_level[core] : level_t'(rnd64());
      grant[core]      = grant_t'(rnd64());
    end
    grant_valid = 1'b0;
    if (cycle == current.grant_at[0] || cycle == current.grant_at[1]) begin
      grant_valid = 1'b1;
      if (cycle == current.grant_at[1]) begin
        for (int core = 0; core < NUM_CORES; core++) grant[core] = current.grant[core];
      end
      current.granted = 1'b1;
      for (int core = 0; core < NUM_CORES; core++) current.grant_taken[core] = grant[core];
    end
  endtask

  // Runs one window of events, and stage E for the previous window during it.
  task automatic run_window(input bit check, input int abort_at);
    int start_cycle;
    int done_cycle;
    bit stage_open;

    start_cycle = int'(rnd_range(1, 4));
    done_cycle  = -1;
    stage_open  = check;

    // The window set and the captured inputs of the previous window
    if (check) begin
      win   = previous.coeffs;
      avail = '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        avail[core]         = previous.slots[core];
        nonbudget[core]     = previous.nonbudget[core];
        pstate[core]        = previous.pstate[core];
        pstate_target[core] = previous.pstate_target[core];
      end
      core_rate_limit = 4'(previous.rate_limit);
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        rail_voltage[rail] = VOLTAGE_W'(previous.voltage[rail]);
        est_gain[rail]     = previous.gain[rail];
        est_offset[rail]   = previous.offset[rail];
      end
      for (int hotspot = 0; hotspot < NUM_HOTSPOTS; hotspot++) begin
        hotspot_temp[hotspot] = temp_t'(previous.temp[hotspot]);
      end
    end

    for (int cycle = 0; cycle < int'(current.length); cycle++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          events[core][e] = spread(current.target[core][e], current.length, cycle);
        end
      end
      seq.abort = (abort_at >= 0) && (cycle == start_cycle + abort_at);
      drive_boundary(cycle);
      tick(cycle == 0, check && cycle == start_cycle);
      if (cycle == 0 && switch_issue_event >= 0) begin
        cfg.estimator.issue_event = EVENT_IDX_W'(switch_issue_event);
        current.issue_event = switch_issue_event;
        switch_issue_event = -1;
      end
      seq.abort = 1'b0;
      if (stage_open && est_done) begin
        done_cycle = cycle;
        stage_open = 1'b0;
        if (abort_at >= 0) begin
          error("done after abort");
        end else begin
          if (done_cycle + 1 - start_cycle > max_est_cycles) begin
            max_est_cycles = done_cycle + 1 - start_cycle;
          end
          check_estimates(previous);
        end
      end
    end
    if (check && abort_at < 0 && done_cycle < 0) error("no done within the window");
  endtask

  task automatic run_windows(input int count);
    window_index = 0;
    generate_window();
    run_window(1'b0, -1);
    for (int w = 1; w <= count; w++) begin
      window_index = w;
      previous = current;
      generate_window();
      run_window(1'b1, -1);
    end
  endtask

  task automatic reset_statistics();
    max_estimate_error  = 0.0;
    max_leak_error      = 0.0;
    max_demand_ratio    = 0.0;
    max_full_ratio      = 0.0;
    max_slot_ratio      = 0.0;
    saturated_features  = 0;
    zero_dynamic        = 0;
    band_seen           = '{0, 0, 0};
    rate_issue_seen     = 0;
    rate_kept_seen      = 0;
    rate_cap_seen       = 0;
    rate_run_seen       = 0;
    run_grow_seen       = 0;
    slot_path_seen      = 0;
    full_path_seen      = 0;
    slot_saturated_seen = 0;
    rate_floor_seen     = 0;
    rate_top_seen       = 0;
    reach_cut_seen      = 0;
    checked_cores       = 0;
  endtask

  // CALIBRATION MODEL
  // Integer evaluation of the update rule, written from its definition.
  function automatic int ceil_log2(input longint unsigned value);
    int k;
    k = 0;
    while ((u64_t'(1) << k) < value) k++;
    return k;
  endfunction

  typedef struct {
    longint gain;
    longint offset;
    longint estimate;
    longint step;  // prediction moved at the level
  } cal_result_t;

  // Load history of each rail, advanced at every completed stage C
  bit     prev_valid;
  longint load_prev  [NUM_RAILS];
  longint settle     [NUM_RAILS];
  longint level_load [NUM_RAILS];
  longint level_power[NUM_RAILS];
  int     level_count[NUM_RAILS];
  longint ref_load   [NUM_RAILS];
  longint ref_power  [NUM_RAILS];
  bit     ref_valid  [NUM_RAILS];

  function automatic void clear_history();
    prev_valid = 1'b0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      settle[rail]      = 0;
      level_load[rail]  = 0;
      level_power[rail] = 0;
      level_count[rail] = 0;
      ref_load[rail]    = 0;
      ref_power[rail]   = 0;
      ref_valid[rail]   = 1'b0;
    end
  endfunction

  function automatic longint magnitude_of(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic bit load_changed(input int rail, input longint sum);
    return prev_valid && sum != load_prev[rail] &&
        (magnitude_of(sum - load_prev[rail]) >= (load_prev[rail] >>> 3));
  endfunction

  function automatic bit window_quiet(input int rail, input longint sum);
    if (sum == 0) return 1'b0;
    return load_changed(rail, sum) ? (cfg.calibration.cal_settle == 0) : (settle[rail] == 0);
  endfunction

  function automatic void advance_history(input int rail, input longint sum, input longint energy,
                                          input longint samples, input bit dropped);
    bit changed;
    bit keep;
    changed = load_changed(rail, sum);
    keep = window_quiet(rail, sum) && !dropped && samples != 0 && (energy >> POWER_W) < samples;
    if (changed)
      settle[rail] = (cfg.calibration.cal_settle == 0) ? 0 : longint'(cfg.calibration.cal_settle) - 1;
    else if (settle[rail] != 0) settle[rail]--;
    if (changed && level_count[rail] != 0) begin
      ref_load[rail]  = level_load[rail];
      ref_power[rail] = level_power[rail];
      ref_valid[rail] = 1'b1;
    end
    if (keep && (changed || level_count[rail] == 0)) begin
      level_load[rail]  = sum;
      level_power[rail] = energy / samples;
      level_count[rail] = 1;
    end else if (keep) begin
      level_load[rail] += (sum - level_load[rail]) >>> level_count[rail];
      level_power[rail] += (energy / samples - level_power[rail]) >>> level_count[rail];
      level_count[rail] = 2;
    end else if (changed) begin
      level_count[rail] = 0;
    end
    load_prev[rail] = sum;
  endfunction

  function automatic longint mean_gap(input longint gain, input longint offset, input longint load,
                                      input longint power);
    return power - (((gain * load + 8192) >>> 14) + offset);
  endfunction

  function automatic cal_result_t model_calibration(
      input int rail, input longint gain, input longint offset, input longint sum,
      input longint energy, input longint samples, input bit dropped);
    cal_result_t result;
    longint      departure;
    bit          paired;
    bit          gain_down;
    longint      compensation;
    longint      predicted;
    longint      err;
    longint      difference;
    longint      gain_step;
    longint      offset_step;
    longint      gain_step_max;
    longint      offset_step_max;
    longint      gain_min;
    longint      gain_max;
    longint      offset_max;
    gain_step_max = longint'(cfg.calibration.cal_gain_step);
    offset_step_max = longint'(cfg.calibration.cal_offset_step);
    gain_min = longint'(cfg.calibration.cal_gain_min);
    gain_max = longint'(cfg.calibration.cal_gain_max);
    offset_max = longint'(cfg.calibration.cal_offset_max);
    predicted = ((gain * sum + 8192) >>> 14) + offset;
    result.estimate = (predicted < 0) ? 0 : (predicted > longint'(POWER_MAX)) ? longint'(POWER_MAX) : predicted;
    result.gain = gain;
    result.offset = offset;
    result.step = 0;
    if (dropped || samples == 0 || !window_quiet(rail, sum)) return result;

    // Level against reference
    difference = mean_gap(gain, offset, level_load[rail], level_power[rail]) -
        mean_gap(gain, offset, ref_load[rail], ref_power[rail]);
    departure = level_load[rail] - ref_load[rail];
    paired = ref_valid[rail] && level_count[rail] != 0 && departure != 0 &&
        (magnitude_of(departure) >= (ref_load[rail] >>> 3));

    // Steps
    err = energy - predicted * samples;
    gain_step = paired ? ((magnitude_of(difference) << 14) >> ceil_log2(magnitude_of(departure))) :
        0;
    if (gain_step > gain_step_max) gain_step = gain_step_max;
    offset_step = ((magnitude_of(err) >> ceil_log2(samples)) + 3) >> 2;
    if (offset_step > offset_step_max) offset_step = offset_step_max;
    gain_down = (difference < 0) != (departure < 0);
    compensation = (gain_step * level_load[rail] + 8192) >>> 14;
    if (compensation > 2097151) compensation = 2097151;

    // Clamped update
    result.gain = gain_down ? gain - gain_step : gain + gain_step;
    if (result.gain > gain_max) result.gain = gain_max;
    if (result.gain < gain_min) result.gain = gain_min;
    result.offset = ((err < 0) ? offset - offset_step : offset + offset_step)
                    + (gain_down ? compensation : -compensation);
    if (result.offset > offset_max) result.offset = offset_max;
    if (result.offset < -offset_max) result.offset = -offset_max;
    // The compensation keeps the prediction at the level, so the step is the rest
    result.step = result.offset - offset - (gain_down ? compensation : -compensation);
    return result;
  endfunction

  // Runs one stage C with the given rail loads and measured energies.
  task automatic run_calibration(input longint sums[NUM_RAILS], input longint energy[NUM_RAILS],
                                 input longint samples[NUM_RAILS], input bit dropped[NUM_RAILS]);
    cal_result_t expect_result[NUM_RAILS];
    gain_t       gain_before  [NUM_RAILS];
    longint      offset_bound [NUM_RAILS];
    spower_t     offset_before[NUM_RAILS];
    int          cycles;

    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      longint remaining;
      remaining = sums[rail];
      for (int slot = 0; slot < CORES_PER_RAIL; slot++) begin
        longint share;
        share = (slot == CORES_PER_RAIL - 1) ? remaining : rnd_range(0, remaining / 2);
        if (share > POWER_MAX) share = POWER_MAX;
        cal_est[rail*8+slot].estimate = power_t'(share);
        remaining -= share;
      end
      rail_energy[rail] = RAIL_ENERGY_W'(energy[rail]);
      rail_samples[rail] = SAMPLE_COUNT_W'(samples[rail]);
      rail_dropped[rail] = dropped[rail];
      gain_before[rail] = cal_gain[rail];
      offset_before[rail] = cal_offset[rail];
      offset_bound[rail] = longint'(cfg.calibration.cal_offset_step)
                           + ((longint'(cfg.calibration.cal_gain_step) * level_load[rail] + 8192) >>> 14);
      expect_result[rail] = model_calibration(
          rail,
          cal_gain[rail],
          cal_offset[rail],
          sums[rail],
          energy[rail],
          samples[rail],
          dropped[rail]
      );
    end

    // Load history, advanced whatever the rail's state
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      advance_history(rail, sums[rail], energy[rail], samples[rail], dropped[rail]);
    end
    prev_valid = 1'b1;

    seq.start = '0;
    seq.start[STAGE_CALIBRATE] = 1'b1;
    @(posedge clk);
    #5;
    seq.start = '0;
    cycles = 1;
    while (!cal_done && cycles < 40) begin
      @(posedge clk);
      #5;
      cycles++;
    end
    if (!cal_done) error("no calibration done");
    if (cycles > max_cal_cycles) max_cal_cycles = cycles;
    // The prediction step follows one cycle after the done
    @(posedge clk);
    #5;

    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      longint gain_move;
      longint offset_move;
      if (longint'(cal_gain[rail]) != expect_result[rail].gain
          || longint'(cal_offset[rail]) != expect_result[rail].offset
          || longint'(rail_estimate[rail]) != expect_result[rail].estimate
          || longint'(cal_step[rail]) != expect_result[rail].step) begin
        error($sformatf(
              "rail %0d gain %0d offset %0d estimate %0d step %0d, model %0d %0d %0d %0d",
              rail,
              cal_gain[rail],
              cal_offset[rail],
              rail_estimate[rail],
              cal_step[rail],
              expect_result[rail].gain,
              expect_result[rail].offset,
              expect_result[rail].estimate,
              expect_result[rail].step
              ));
      end
      gain_move   = longint'(cal_gain[rail]) - longint'(gain_before[rail]);
      offset_move = longint'(cal_offset[rail]) - longint'(offset_before[rail]);
      if (gain_move > longint'(cfg.calibration.cal_gain_step) || -gain_move > longint'(cfg.calibration.cal_gain_step)) begin
        error($sformatf("rail %0d gain moved by %0d", rail, gain_move));
      end
      if (offset_move > offset_bound[rail] || -offset_move > offset_bound[rail]) begin
        error($sformatf("rail %0d offset moved by %0d", rail, offset_move));
      end
      if (dropped[rail] && (gain_move != 0 || offset_move != 0)) begin
        error($sformatf("rail %0d moved while dropped", rail));
      end
    end
    @(posedge clk);
    #5;
  endtask

  // DEFAULT CONFIGURATION
  task automatic default_config();
    cfg = '0;
    cfg.estimator.issue_event = EVENT_IDX_W'(rnd_range(0, 15));
    cfg.estimator.cap_tol_shift = 3'(rnd_range(3, 6));
    cfg.estimator.fill_runs = FILL_RUNS_W'(rnd_range(0, 5));
    for (int e = 0; e < NUM_EVENTS; e++) begin
      cfg.estimator.blame_weight[e] = BLAME_WEIGHT_W'(rnd_range(0, 15));
    end
    cfg.calibration.cal_gain_min    = 16'h2000;
    cfg.calibration.cal_gain_max    = 16'h8000;
    cfg.calibration.cal_gain_step   = 16'd512;
    cfg.calibration.cal_offset_max  = power_t'(8 * 256);
    cfg.calibration.cal_offset_step = power_t'(64);
    random_table();
  endtask

  task automatic apply_reset();
    clear_history();
    reset_memory();
    issue_model = '{default: '{default: 0}};
    rst_n = 1'b0;
    seq = '0;
    events = '0;
    grant_valid = 1'b0;
    repeat (4) @(posedge clk);
    #5;
    rst_n = 1'b1;
  endtask

  // STEP TO THE NEXT WINDOW
  // The window just driven becomes the one whose stage E runs next.
  task automatic next_window();
    window_index++;
    previous = current;
    generate_window();
  endtask

  // BAND EDGES
  // With A = 128 x 2^(k+1) x m the thresholds are whole issued counts:
  // filled from 3m(2^(k+1) - 1), under below 3m(2^(k+1) - 4).
  task automatic run_band_edges();
    int    shifts[5];
    band_e expect_band[NUM_CORES];
    bit    expect_set[NUM_CORES];
    int    checked;
    shifts = '{4, 3, 2, 7, 0};
    generator = GenRealistic;
    default_config();
    reset_statistics();
    checked = 0;
    fixed_length = 4096;
    window_index = 0;
    generate_window();
    run_window(1'b0, -1);
    for (int index = 0; index < 5; index++) begin
      int shift;
      shift = shifts[index];
      next_window();
      expect_set = '{default: 1'b0};
      for (int group = 0; group < 2; group++) begin
        longint unsigned span;
        longint unsigned filled_count;
        longint          under_count;
        int              base;
        base = 4 * group;
        span = longint'(1) << (shift + 1);
        filled_count = 3 * (1 + 7 * group) * (span - 1);
        under_count = 3 * (1 + 7 * group) * (longint'(span) - 4);
        for (int core = base; core < base + 4; core++) begin
          current.slots[core] = avail_t'(128 * span * (1 + 7 * group));
          expect_set[core] = 1'b1;
        end
        current.target[base][cfg.estimator.issue_event] = int'(filled_count);
        current.target[base+1][cfg.estimator.issue_event] = int'(filled_count - 1);
        expect_band[base] = BAND_FILLED;
        expect_band[base+1] = BAND_HELD;
        if (under_count > 0) begin
          current.target[base+2][cfg.estimator.issue_event] = int'(under_count);
          current.target[base+3][cfg.estimator.issue_event] = int'(under_count - 1);
          expect_band[base+2] = BAND_HELD;
          expect_band[base+3] = BAND_UNDER;
        end else begin
          // Below a tolerance of 1/4 nothing is under
          current.target[base+2][cfg.estimator.issue_event] = 0;
          current.target[base+3][cfg.estimator.issue_event] = 1;
          expect_band[base+2] = BAND_HELD;
          expect_band[base+3] = BAND_HELD;
        end
      end

      // No slots, full slots at full issue, one slot
      current.slots[8] = '0;
      current.target[8][cfg.estimator.issue_event] = 0;
      current.slots[9] = '0;
      current.target[9][cfg.estimator.issue_event] = 500;
      current.slots[10] = avail_t'(128 * 4096);
      current.target[10][cfg.estimator.issue_event] = 3 * 4096;
      current.slots[11] = avail_t'(1);
      current.target[11][cfg.estimator.issue_event] = 0;
      expect_band[8] = BAND_HELD;
      expect_band[9] = BAND_HELD;
      expect_band[10] = BAND_FILLED;
      expect_band[11] = (shift >= 2) ? BAND_UNDER : BAND_HELD;
      for (int core = 8; core < 12; core++) expect_set[core] = 1'b1;
      run_window(1'b1, -1);

      // The edge window runs its stage under the new tolerance
      cfg.estimator.cap_tol_shift = 3'(shift);
      next_window();
      run_window(1'b1, -1);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (!expect_set[core]) continue;
        checked++;
        if (est[core].band != expect_band[core]) begin
          error($sformatf(
                "shift %0d core %0d band %s expected %s (slots %0d issued %0d)",
                shift,
                core,
                est[core].band.name(),
                expect_band[core].name(),
                previous.slots[core],
                est[core].issued
                ));
        end
      end
    end
    fixed_length = 0;
    report("band_edges", $sformatf(
           "shifts=4,3,2,7,0 checked=%0d under=%0d held=%0d filled=%0d",
           checked,
           band_seen[BAND_UNDER],
           band_seen[BAND_HELD],
           band_seen[BAND_FILLED]
           ));
  endtask

  // DIRECTED CASE SETUP
  // Standardized windows of one length at a tolerance of 1/8, with the first
  // window generated and not yet driven
  task automatic begin_directed(input int length);
    generator = GenRealistic;
    default_config();
    cfg.estimator.cap_tol_shift = 3'd3;
    reset_statistics();
    fixed_length = length;
    window_index = 0;
    generate_window();
  endtask

  // FILLED RULE SEQUENCE
  // Each step sets the window of core 0 of every cluster at P-state 0 with a
  // rate limit of 2 levels (4096 in the rate format) and a tolerance of 1/8.
  typedef enum int {
    FillUnder,
    FillHeld,
    FillFilled
  } fill_kind_e;

  typedef enum int {
    TakeIssue,
    TakeKept,
    TakeCap,
    TakeRun
  } fill_outcome_e;

  typedef struct {
    fill_kind_e    kind;
    int            issue_128;    // issue rate of an under window, in 1/128 of peak
    int            slow_level;
    int            grant;        // value of the pulse
    int            grant_cycle;  // -1 none, else the cycle of the pulse in the window
    bit            abort;
    int            fill_runs;    // FILL_RUNS for the step's stage
    fill_outcome_e outcome;
  } fill_step_t;

  task automatic run_fill_rule();
    localparam int Steps = 28;
    localparam longint unsigned Step = 4096;
    fill_step_t      steps         [Steps];
    int              length;
    longint unsigned held_rate;
    int              checked;
    int              counted_grant;

    // In order: under, the cap with a grant, a run broken by a held window,
    // a run step, a grant in the t0 cycle of the next window, a boundary with
    // no grant after one that had one, the cap equal to M, an aborted stage,
    // a run broken by an under window, the cap without a grant, FILL_RUNS of
    // 0 and 1, and a run left open for the reset.
    steps[0] = '{FillUnder, 40, 0, 0, -1, 1'b0, 3, TakeIssue};
    steps[1] = '{FillFilled, 0, 12, 16, 512, 1'b0, 3, TakeCap};
    steps[2] = '{FillFilled, 0, 10, 0, -1, 1'b0, 3, TakeKept};
    steps[3] = '{FillHeld, 0, 10, 0, -1, 1'b0, 3, TakeKept};
    steps[4] = '{FillFilled, 0, 10, 0, -1, 1'b0, 3, TakeKept};
    steps[5] = '{FillFilled, 0, 10, 0, -1, 1'b0, 3, TakeKept};
    steps[6] = '{FillFilled, 0, 10, 0, -1, 1'b0, 3, TakeRun};
    steps[7] = '{FillFilled, 0, 10, 0, -1, 1'b0, 3, TakeKept};
    steps[8] = '{FillFilled, 0, 10, 40, 0, 1'b0, 3, TakeCap};
    steps[9] = '{FillFilled, 0, 8, 0, -1, 1'b0, 3, TakeKept};
    steps[10] = '{FillFilled, 0, 8, 40, 900, 1'b0, 3, TakeCap};
    steps[11] = '{FillFilled, 0, 15, 0, -1, 1'b1, 3, TakeKept};
    steps[12] = '{FillFilled, 0, 15, 0, -1, 1'b0, 3, TakeKept};
    steps[13] = '{FillFilled, 0, 15, 0, -1, 1'b0, 3, TakeKept};
    steps[14] = '{FillUnder, 90, 15, 0, -1, 1'b0, 3, TakeIssue};
    steps[15] = '{FillFilled, 0, 15, 0, -1, 1'b0, 3, TakeKept};
    steps[16] = '{FillFilled, 0, 15, 0, -1, 1'b0, 3, TakeKept};
    steps[17] = '{FillFilled, 0, 15, 0, -1, 1'b0, 3, TakeRun};
    steps[18] = '{FillUnder, 20, 15, 0, -1, 1'b0, 3, TakeIssue};
    steps[19] = '{FillFilled, 0, 12, 0, -1, 1'b0, 3, TakeCap};
    steps[20] = '{FillUnder, 20, 15, 0, -1, 1'b0, 0, TakeIssue};
    steps[21] = '{FillFilled, 0, 15, 0, -1, 1'b0, 0, TakeRun};
    steps[22] = '{FillFilled, 0, 15, 0, -1, 1'b0, 0, TakeRun};
    steps[23] = '{FillFilled, 0, 15, 0, -1, 1'b0, 1, TakeRun};
    steps[24] = '{FillUnder, 20, 15, 0, -1, 1'b0, 2, TakeIssue};
    steps[25] = '{FillFilled, 0, 15, 0, -1, 1'b0, 2, TakeKept};
    steps[26] = '{FillFilled, 0, 15, 0, -1, 1'b0, 2, TakeRun};
    steps[27] = '{FillFilled, 0, 15, 0, -1, 1'b0, 2, TakeKept};

    checked = 0;
    length = 1024;
    begin_directed(length);
    run_window(1'b0, -1);
    held_rate = longint'(RATE_FULL);
    for (int step = 0; step <= Steps; step++) begin
      next_window();
      current.coeffs.rate_scale = RATE_SCALE_W'(16777216 / (3 * length));
      if (step < Steps) begin
        current.rate_limit = 2;
        current.grant_at   = '{-1, steps[step].grant_cycle};
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          int core;
          longint unsigned slots;
          longint unsigned issued;
          core = 4 * cluster;
          current.pstate[core] = '0;
          current.slow_level[core] = level_t'(steps[step].slow_level);
          current.grant[core] = grant_t'(steps[step].grant);
          case (steps[step].kind)
            FillUnder: begin
              slots  = 128 * length;
              issued = longint'(steps[step].issue_128) * 3 * length / 128;
            end
            FillHeld: begin
              slots  = 64 * length;
              issued = (3 * slots / 128) - ((3 * slots / 128) >> 3);
            end
            default: begin
              slots  = 64 * length;
              issued = 3 * slots / 128;
            end
          endcase
          current.slots[core] = avail_t'(slots);
          current.target[core][cfg.estimator.issue_event] = int'(issued);
        end
      end

      // The stage of the previous step runs during this window
      if (step > 0) cfg.estimator.fill_runs = FILL_RUNS_W'(steps[step-1].fill_runs);
      run_window(1'b1, (step > 0 && steps[step-1].abort) ? int'(rnd_range(0, 70)) : -1);
      if (step > 0 && !steps[step-1].abort) begin
        longint unsigned expect_rate;
        counted_grant = (steps[step-1].grant_cycle >= 0) ? steps[step-1].grant : 0;
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          int core;
          band_e expect_band;
          core = 4 * cluster;
          case (steps[step-1].kind)
            FillUnder: expect_band = BAND_UNDER;
            FillHeld:  expect_band = BAND_HELD;
            default:   expect_band = BAND_FILLED;
          endcase
          case (steps[step-1].outcome)
            TakeIssue: expect_rate = issue_rate_int(longint'(est[core].issued), previous.coeffs);
            TakeKept: expect_rate = held_rate;
            TakeCap:
            expect_rate = min_full(256 * (longint'(16 - steps[step-1].slow_level) * 8 +
                                          longint'(counted_grant)) + Step);
            default: expect_rate = min_full(held_rate + Step);
          endcase
          checked++;
          if (est[core].band != expect_band || longint'(est[core].rate) != expect_rate) begin
            error($sformatf(
                  "step %0d core %0d band %s rate %0d, expected %s %0d",
                  step - 1,
                  core,
                  est[core].band.name(),
                  est[core].rate,
                  expect_band.name(),
                  expect_rate
                  ));
          end
        end
        held_rate = expect_rate;
      end
    end

    // Two filled windows into a run, then reset clears the count
    begin
      int runs_before;
      runs_before = int'(u_estimator.runs[0]);
      if (runs_before == 0) error("no run count before the reset");
      rst_n = 1'b0;
      #1;
      if (u_estimator.runs != '0 || est[0].rate != RATE_FULL)
        error("run count or rate kept over reset");
      @(posedge clk);
      #4;
      apply_reset();
    end
    fixed_length = 0;
    report("fill_rule", $sformatf(
           "steps=%0d checked=%0d last_rate=%0d cap=%0d run=%0d kept=%0d",
           Steps,
           checked,
           held_rate,
           rate_cap_seen,
           rate_run_seen,
           rate_kept_seen
           ));
  endtask

  // PER-SLOT FIGURE AND DEMAND
  // The dynamic figure is the bias alone, so the per-slot figure of a nearly
  // empty window stays inside its range.
  task automatic run_slot_figure();
    int length;
    int checked;
    checked = 0;
    length  = 1024;
    begin_directed(length);
    run_window(1'b0, -1);
    for (int trial = 0; trial < 3; trial++) begin
      next_window();
      for (int e = 0; e < NUM_EVENTS; e++) current.coeffs.est_weight[e] = '0;
      current.coeffs.est_bias = 24'(rnd_range(2 * 4096, 4 * 4096));
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        int base;
        base = 4 * cluster;
        case (cluster)
          0: current.slots[base] = avail_t'(128 * length);
          1: current.slots[base] = avail_t'(128 * length - 1);
          2: current.slots[base] = avail_t'(length / 2 + 1);
          3: current.slots[base] = avail_t'(length / 2);
          4: current.slots[base] = avail_t'(1);
          5: current.slots[base] = avail_t'(64 * length);
          6: current.slots[base] = avail_t'(length / 2 + 1);
          default: current.slots[base] = '0;
        endcase
        // Filled, except an under core with few slots and a held core with none
        current.target[base][cfg.estimator.issue_event] =
            (cluster == 6) ? 0 : int'((3 * longint'(current.slots[base]) + 127) / 128);
        if (cluster == 7) current.target[base][cfg.estimator.issue_event] = 300;
        // Filled at half the slots, at every non-budget level
        current.slots[base+1] = avail_t'(64 * length);
        current.target[base+1][cfg.estimator.issue_event] = 3 * 64 * length / 128;
        current.nonbudget[base+1] = level_t'(2 * cluster + trial % 2);
        current.pstate[base+1] = '0;
        current.pstate_target[base+1] = '0;
      end
      run_window(1'b1, -1);
      checked++;
    end
    next_window();
    run_window(1'b1, -1);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      band_e expect_band;
      int base;
      base = 4 * cluster;
      expect_band = (cluster == 6) ? BAND_UNDER : (cluster == 7) ? BAND_HELD : BAND_FILLED;
      if (est[base].band != expect_band) begin
        error($sformatf("slot case %0d band %s", cluster, est[base].band.name()));
      end
    end
    if (slot_saturated_seen == 0 || slot_path_seen == 0 || full_path_seen == 0) begin
      error($sformatf(
            "saturated=%0d slot_path=%0d full_path=%0d",
            slot_saturated_seen,
            slot_path_seen,
            full_path_seen
            ));
    end
    fixed_length = 0;
    report("slot_figure", $sformatf(
           "windows=%0d slot_rel=%.5f demand_rel=%.5f saturated=%0d slot_path=%0d full_path=%0d",
           checked + 1,
           max_slot_ratio,
           max_demand_ratio,
           slot_saturated_seen,
           slot_path_seen,
           full_path_seen
           ));
  endtask

  // DEMAND AT THE FIRMWARE P-STATE
  // Each cluster runs core 0 filled at level 4 and core 1 under at half the
  // slots of level 0, both at present P-state p with PSTATE_TARGET pf. A reset
  // and a window with no available slots, which is held, keep their rates at
  // 128.0, so core 0 keeps the full rate and its slot reach at non-budget
  // level 4 is the lower one at every pf.
  // Core 1 at non-budget level 10 takes the slot reach when 3 (8 - pf) is
  // below 4 (8 - p), so at p itself but not at pf = 0 or 3 from p = 5.
  task automatic run_firmware_pstate();
    int pstates [NUM_CLUSTERS];
    int targets [NUM_CLUSTERS];
    int length;
    int checked;
    pstates = '{5, 5, 5, 5, 2, 7, 3, 0};
    targets = '{0, 3, 0, 3, 6, 7, 3, 0};
    checked = 0;
    length  = 1024;
    apply_reset();
    begin_directed(length);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      current.slots[4*cluster]   = '0;
      current.slots[4*cluster+1] = '0;
    end
    run_window(1'b0, -1);
    next_window();
    for (int e = 0; e < NUM_EVENTS; e++) current.coeffs.est_weight[e] = '0;
    current.coeffs.est_bias = 24'(rnd_range(2 * 4096, 4 * 4096));
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      int base;
      int steps;
      base  = 4 * cluster;
      steps = 8 - pstates[cluster];
      for (int core = base; core < base + 2; core++) begin
        current.pstate[core] = pstate_t'(pstates[cluster]);
        current.pstate_target[core] = pstate_t'(targets[cluster]);
      end
      current.nonbudget[base] = level_t'(4);
      current.slots[base] = avail_t'(length * 12 * steps);
      current.target[base][cfg.estimator.issue_event] = 3 * length * 12 * steps / 128;
      current.nonbudget[base+1] = level_t'(10);
      current.slots[base+1] = avail_t'(length * 16 * steps);
      current.target[base+1][cfg.estimator.issue_event] = 3 * length * 16 * steps / 256;
    end
    run_window(1'b1, -1);
    next_window();
    run_window(1'b1, -1);

    // The demand rule at pf from the reported figures, and the path taken
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      for (int core = 4 * cluster; core < 4 * cluster + 2; core++) begin
        longint unsigned headroom;
        longint unsigned reach_full;
        longint unsigned reach_target;
        longint unsigned reach_present;
        longint unsigned expect_demand;
        longint unsigned present_demand;
        bit              slot_expected;
        headroom = 16 - longint'(previous.nonbudget[core]);
        reach_full = longint'(est[core].dyn_full) * longint'(est[core].rate);
        reach_target = longint'(est[core].dyn_slot) * 256 * headroom * (8 - targets[cluster]);
        reach_present = longint'(est[core].dyn_slot) * 256 * headroom * (8 - pstates[cluster]);
        expect_demand = longint'(est[core].leak)
                        + (((reach_target < reach_full) ? reach_target : reach_full) + (1 << 18))
                        / (1 << 19);
        present_demand = longint'(est[core].leak)
                         + (((reach_present < reach_full) ? reach_present : reach_full) + (1 << 18))
                         / (1 << 19);
        slot_expected = (core == 4 * cluster) || (3 * (8 - targets[cluster]) < 4 * (8 - pstates[cluster]));
        checked++;
        if (longint'(est[core].demand) != expect_demand) begin
          error($sformatf(
                "core %0d p %0d pf %0d demand %0d, expected %0d (%0d at p)",
                core,
                pstates[cluster],
                targets[cluster],
                est[core].demand,
                expect_demand,
                present_demand
                ));
        end
        if ((reach_target < reach_full) != slot_expected) begin
          error($sformatf(
                "core %0d p %0d pf %0d took the %s reach",
                core,
                pstates[cluster],
                targets[cluster],
                (reach_target < reach_full) ? "slot" : "full"
                ));
        end
        if (targets[cluster] != pstates[cluster] && expect_demand == present_demand) begin
          error($sformatf(
                "core %0d does not tell pf %0d from p %0d", core, targets[cluster], pstates[cluster]
                ));
        end
      end
    end
    fixed_length = 0;
    report("firmware_pstate", $sformatf(
           "cores=%0d demand_rel=%.5f slot_path=%0d full_path=%0d",
           checked,
           max_demand_ratio,
           slot_path_seen,
           full_path_seen
           ));
  endtask

  // TEST CASES
  initial begin
    int seed;
    string detail;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e3779b97f4a7c15 ^ u64_t'(seed);
    failures = 0;
    case_errors = 0;
    fixed_length = 0;
    max_est_cycles = 0;
    max_cal_cycles = 0;
    live_checks = 1'b0;
    live_errors = 0;
    live_cycles = 0;
    switch_issue_event = -1;

    generator = GenFullRange;
    default_config();
    avail = '0;
    nonbudget = '0;
    pstate = '0;
    pstate_target = '0;
    rail_voltage = '0;
    hotspot_temp = '0;
    slow_level = '0;
    grant_valid = 1'b0;
    grant = '0;
    core_rate_limit = '0;
    est_gain = '0;
    est_offset = '0;
    win = '0;
    cal_est = '0;
    rail_energy = '0;
    rail_samples = '0;
    rail_dropped = '0;
    apply_reset();

    // Reset values, every rate at the full rate
    begin
      hrt_core_est_t [NUM_CORES-1:0] reset_est;
      reset_est = '0;
      for (int core = 0; core < NUM_CORES; core++) reset_est[core].rate = RATE_FULL;
      if (est_done || est != reset_est || issue_live != '0 || activity != '0)
        error("estimator reset values");
    end
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      if (cal_gain[rail] != 16'h4000 || cal_offset[rail] != '0) error("calibration reset values");
    end
    report("reset_values", "");

    // Full-range coefficients
    generator = GenFullRange;
    default_config();
    reset_statistics();
    live_checks = 1'b1;
    run_windows(6);
    detail = $sformatf(
        "cores=%0d max_err=%.4fW leak_err=%.4fW saturated_features=%0d zero_dynamic=%0d",
        checked_cores,
        max_estimate_error,
        max_leak_error,
        saturated_features,
        zero_dynamic
    );
    report("estimate_full_range", detail);

    // Features saturated at both ends with a positive dynamic figure
    generator = GenSaturate;
    default_config();
    reset_statistics();
    run_windows(2);
    detail = $sformatf(
        "cores=%0d max_err=%.4fW saturated_features=%0d zero_dynamic=%0d",
        checked_cores,
        max_estimate_error,
        saturated_features,
        zero_dynamic
    );
    report("estimate_saturation", detail);

    // Standardized coefficients
    generator = GenRealistic;
    default_config();
    reset_statistics();
    run_windows(8);
    if (rate_floor_seen == 0 || rate_top_seen == 0) error("rate limits not reached");
    detail = $sformatf(
        {
          "cores=%0d max_err=%.4fW leak_err=%.4fW full_rel=%.5f slot_rel=%.5f demand_rel=%.5f",
          " under=%0d held=%0d filled=%0d rate_floor=%0d rate_top=%0d"
        },
        checked_cores,
        max_estimate_error,
        max_leak_error,
        max_full_ratio,
        max_slot_ratio,
        max_demand_ratio,
        band_seen[BAND_UNDER],
        band_seen[BAND_HELD],
        band_seen[BAND_FILLED],
        rate_floor_seen,
        rate_top_seen
    );
    report("estimate_standardized", detail);

    // Full-rate demand at every non-budget level and cap level
    generator = GenDemand;
    default_config();
    cfg.estimator.fill_runs = 4'd3;
    reset_statistics();
    demand_combo = 0;
    run_windows(8);
    if (rate_issue_seen == 0 || rate_kept_seen == 0 || rate_cap_seen == 0 || rate_run_seen == 0
        || run_grow_seen == 0 || reach_cut_seen == 0 || slot_path_seen == 0 || full_path_seen == 0) begin
      error("a kind of rate or reach was not reached");
    end
    detail = $sformatf(
        {
          "combos=%0d max_err=%.4fW full_rel=%.5f slot_rel=%.5f demand_rel=%.5f",
          " rate_issue=%0d rate_kept=%0d rate_cap=%0d rate_run=%0d run_grow=%0d",
          " slot_path=%0d full_path=%0d"
        },
        checked_cores,
        max_estimate_error,
        max_full_ratio,
        max_slot_ratio,
        max_demand_ratio,
        rate_issue_seen,
        rate_kept_seen,
        rate_cap_seen,
        rate_run_seen,
        run_grow_seen,
        slot_path_seen,
        full_path_seen
    );
    report("demand_levels", detail);

    // Fill bands at their thresholds, the filled rule and run count across
    // windows, the per-slot figure at full and nearly empty counts, and the
    // demand at the firmware P-state
    run_band_edges();
    run_fill_rule();
    run_slot_figure();
    run_firmware_pstate();

    // Counter at its largest count at a boundary
    begin
      generator = GenBoundary;
      default_config();
      reset_statistics();
      window_index = 0;
      generate_window();
      run_window(1'b0, -1);
      window_index = 1;
      previous = current;
      current.length = 600;
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int e = 0; e < NUM_EVENTS; e++) current.target[core][e] = 0;
      end
      for (int e = 0; e < NUM_EVENTS; e++) current.target[5][e] = 1800;
      if (issue_live[5] != count_t'(196605)) begin
        error($sformatf("issue_live before the boundary %0d", issue_live[5]));
      end
      run_window(1'b1, -1);
      if (est[5].issued != count_t'(196605)) error($sformatf("issued %0d", est[5].issued));
      report("counter_limit_boundary", $sformatf(
             "issued=%0d max_err=%.4fW", est[5].issued, max_estimate_error));
    end

    // Counter held at its top in a window longer than any legal interval
    begin
      generator = GenRealistic;
      default_config();
      reset_statistics();
      window_index = 0;
      generate_window();
      current.length = 90000;
      current.coeffs.interval = 16'hffff;
      for (int e = 0; e < NUM_EVENTS; e++) current.target[9][e] = 3 * 90000;
      run_window(1'b0, -1);
      if (issue_live[9] != count_t'(262143)) begin
        error($sformatf("issue_live at the top %0d", issue_live[9]));
      end
      window_index = 1;
      previous = current;
      generate_window();
      run_window(1'b1, -1);
      if (est[9].issued != count_t'(262143)) error($sformatf("held count %0d", est[9].issued));
      report("counter_saturation", $sformatf(
             "issued=%0d max_err=%.4fW", est[9].issued, max_estimate_error));
    end

    // Reset in the middle of stage E and of a window, then a start in the
    // first cycle after reset with every count at zero
    begin
      hrt_core_est_t [NUM_CORES-1:0] zero_est;
      generator = GenRealistic;
      default_config();
      reset_statistics();
      window_index = 0;
      generate_window();
      run_window(1'b0, -1);
      previous = current;
      window_index = 1;
      generate_window();
      fork
        run_window(1'b1, -1);
        begin
          repeat (int'(rnd_range(10, 60))) @(posedge clk);
          #3;
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      #1;
      zero_est = '0;
      for (int core = 0; core < NUM_CORES; core++) zero_est[core].rate = RATE_FULL;
      if (est != zero_est || est_done || issue_live != '0 || activity != '0) begin
        error("outputs not at reset values during reset");
      end
      if (cal_gain != {NUM_RAILS{16'h4000}} || cal_offset != '0) error("calibration not reset");
      @(posedge clk);
      #5;
      clear_history();
      reset_memory();
      issue_model = '{default: '{default: 0}};
      events = '0;
      seq = '0;
      grant_valid = 1'b0;
      rst_n = 1'b1;

      // The window that ends at the next boundary starts from zero counts,
      // and with no boundary since reset its slow level and grant are 0
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int e = 0; e < NUM_EVENTS; e++) previous.target[core][e] = 0;
        previous.slow_level[core] = '0;
      end
      previous.granted = 1'b0;
      if (u_estimator.runs != '0) error("run counts not cleared by reset");
      begin
        int cycles;
        win = previous.coeffs;
        for (int core = 0; core < NUM_CORES; core++) begin
          avail[core]         = previous.slots[core];
          nonbudget[core]     = previous.nonbudget[core];
          pstate[core]        = previous.pstate[core];
          pstate_target[core] = previous.pstate_target[core];
        end
        core_rate_limit = 4'(previous.rate_limit);
        for (int rail = 0; rail < NUM_RAILS; rail++) begin
          rail_voltage[rail] = VOLTAGE_W'(previous.voltage[rail]);
          est_gain[rail]     = previous.gain[rail];
          est_offset[rail]   = previous.offset[rail];
        end
        for (int hotspot = 0; hotspot < NUM_HOTSPOTS; hotspot++) begin
          hotspot_temp[hotspot] = temp_t'(previous.temp[hotspot]);
        end
        tick(1'b0, 1'b1);
        cycles = 1;
        while (!est_done && cycles < 200) begin
          tick(1'b0, 1'b0);
          cycles++;
        end
        if (!est_done) error("no done after a start in the first cycle after reset");
        else check_estimates(previous);
      end

      // Normal windows resume
      window_index = 2;
      generate_window();
      run_window(1'b0, -1);
      previous = current;
      window_index = 3;
      generate_window();
      run_window(1'b1, -1);
      report("reset_mid_stage", $sformatf("max_err=%.4fW", max_estimate_error));
    end

    // Commit of a new issue event at a boundary: the ended window keeps the
    // old event, and the live count follows the new one from the boundary
    begin
      int old_event;
      generator = GenRealistic;
      default_config();
      reset_statistics();
      window_index = 0;
      generate_window();
      run_window(1'b0, -1);
      for (int trial = 0; trial < 3; trial++) begin
        old_event = int'(cfg.estimator.issue_event);
        window_index++;
        previous = current;
        generate_window();
        switch_issue_event = (old_event + int'(rnd_range(1, 15))) % NUM_EVENTS;
        run_window(1'b1, -1);
        if (est[3].issued != count_t'(counted(previous.target[3][old_event]))) begin
          error($sformatf("issued %0d for the old event %0d", est[3].issued, old_event));
        end
      end
      window_index++;
      previous = current;
      generate_window();
      run_window(1'b1, -1);
      report("issue_event_commit", $sformatf("max_err=%.4fW", max_estimate_error));
    end

    // Abort in the middle of stage E, then a clean stage right after
    begin
      hrt_core_est_t [NUM_CORES-1:0] held;
      generator = GenRealistic;
      default_config();
      reset_statistics();
      window_index = 0;
      generate_window();
      run_window(1'b0, -1);
      for (int trial = 0; trial < 4; trial++) begin
        held = est;
        window_index++;
        previous = current;
        generate_window();
        run_window(1'b1, int'(rnd_range(0, 70)));
        if (est != held) error("outputs changed after abort");
        window_index++;
        previous = current;
        generate_window();
        run_window(1'b1, -1);
      end
      report("abort_mid_stage", $sformatf("max_err=%.4fW", max_estimate_error));
    end

    // Issue count and activity, checked every cycle of the cases above
    live_checks = 1'b0;
    case_errors = live_errors;
    report("issue_live_activity", $sformatf("cycles=%0d", live_cycles));

    // Worst-case stage E cycles
    if (max_est_cycles > WC_ESTIMATE) error($sformatf("stage E took %0d cycles", max_est_cycles));
    report("estimate_cycles", $sformatf("max=%0d limit=%0d", max_est_cycles, WC_ESTIMATE));

    // Calibration against a rail with a gain error under varying load
    begin
      longint sums       [NUM_RAILS];
      longint energy     [NUM_RAILS];
      longint samples    [NUM_RAILS];
      bit     dropped    [NUM_RAILS];
      real    true_gain  [NUM_RAILS];
      real    true_offset[NUM_RAILS];
      real    last_error [NUM_RAILS];
      real    worst_late;

      default_config();
      apply_reset();
      true_gain   = '{1.18, 0.84, 1.0, 1.05};
      true_offset = '{0.0, 0.0, 2.5, -1.5};
      worst_late  = 0.0;
      for (int interval = 0; interval < 60; interval++) begin
        for (int rail = 0; rail < NUM_RAILS; rail++) begin
          real true_power;
          sums[rail] = rnd_range(20 * 256, 110 * 256);
          samples[rail] = rnd_range(8, 1024);
          dropped[rail] = 1'b0;
          true_power = true_gain[rail] * real'(sums[rail]) + true_offset[rail] * 256.0;
          energy[rail] = longint'(true_power * real'(samples[rail]));
          last_error[rail] = fabs(real'(longint'(cal_gain[rail])) / 16384.0 * real'(sums[rail])
                                  + real'(cal_offset[rail]) - true_power) / true_power;
          if (interval >= 50 && last_error[rail] > worst_late) worst_late = last_error[rail];
        end
        run_calibration(sums, energy, samples, dropped);
      end
      if (worst_late > 0.005) error($sformatf("rail error %f after 50 intervals", worst_late));
      report("calibration_converge", $sformatf(
             "late_rel_error=%.5f gains=%0h,%0h,%0h,%0h",
             worst_late,
             cal_gain[0],
             cal_gain[1],
             cal_gain[2],
             cal_gain[3]
             ));
    end

    // Calibration frozen on dropout and on an empty window, clamped at its limits,
    // with load steps skipped for three windows
    begin
      longint sums   [NUM_RAILS];
      longint energy [NUM_RAILS];
      longint samples[NUM_RAILS];
      bit     dropped[NUM_RAILS];

      cfg.calibration.cal_settle = 4'd3;
      for (int interval = 0; interval < 20; interval++) begin
        for (int rail = 0; rail < NUM_RAILS; rail++) begin
          sums[rail]    = rnd_range(0, 200 * 256);
          samples[rail] = (rail == 1) ? 0 : rnd_range(1, 2047);
          dropped[rail] = (rail == 0) || (rnd_range(0, 3) == 0);
          energy[rail]  = (rail == 3) ? 64'hffff_ffff : rnd_range(0, 64'hffff_ffff);
        end
        run_calibration(sums, energy, samples, dropped);
      end
      report("calibration_dropout_bounds", $sformatf(
             "gain=%0h,%0h,%0h,%0h", cal_gain[0], cal_gain[1], cal_gain[2], cal_gain[3]));
    end

    // Reset in the middle of stage C, then a stage C in the first cycle after
    begin
      longint sums   [NUM_RAILS];
      longint energy [NUM_RAILS];
      longint samples[NUM_RAILS];
      bit     dropped[NUM_RAILS];

      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        sums[rail]    = rnd_range(20 * 256, 110 * 256);
        samples[rail] = rnd_range(8, 1024);
        dropped[rail] = 1'b0;
        energy[rail]  = sums[rail] * samples[rail] * 5 / 4;
      end
      fork
        run_calibration(sums, energy, samples, dropped);
        begin
          repeat (int'(rnd_range(2, 10))) @(posedge clk);
          #3;
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      #1;
      if (cal_done || cal_gain != {NUM_RAILS{16'h4000}} || cal_offset != '0
          || rail_estimate != '0) begin
        error("calibration outputs not at reset values during reset");
      end
      @(posedge clk);
      #5;
      clear_history();
      seq   = '0;
      rst_n = 1'b1;
      for (int interval = 0; interval < 3; interval++) begin
        run_calibration(sums, energy, samples, dropped);
      end
      report("calibration_reset", $sformatf(
             "gain=%0h,%0h,%0h,%0h", cal_gain[0], cal_gain[1], cal_gain[2], cal_gain[3]));
    end

    if (max_cal_cycles > WC_CALIBRATE) error($sformatf("stage C took %0d cycles", max_cal_cycles));
    report("calibration_cycles", $sformatf("max=%0d limit=%0d", max_cal_cycles, WC_CALIBRATE));

    if (failures != 0) $fatal(1, "%0d case(s) failed", failures);
    $finish;
  end

endmodule
