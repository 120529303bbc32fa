module tb_hrt_limit_controller;
  import hrt_pkg::*;

  localparam int unsigned Seed = 32'd20515;
  localparam int unsigned Ring = 32;
  localparam int unsigned GainFrac = PI_GAIN_FRAC;
  localparam longint PowerMax = longint'(POWER_MAX);

  // Output latencies from the port cycle of a sample
  localparam int unsigned LatDropout = 2;
  localparam int unsigned LatVoltage = 2;
  localparam int unsigned LatPower = 3;
  localparam int unsigned LatEma = 5;
  localparam int unsigned LatEnergy = 2;

  // DUT CONNECTIONS
  logic                                                clk;
  logic                                                rst_n;
  hrt_cfg_t                                            cfg;
  hrt_seq_t                                            seq;
  hrt_vr_sample_t  [NUM_RAILS-1:0]                     vr;
  power_t          [NUM_RAILS-1:0]                     rail_estimate;
  logic                                                withheld;
  logic            [NUM_RAILS-1:0]                     rail_limited;
  hrt_core_alloc_t [NUM_CORES-1:0]                     core_alloc;
  level_t          [NUM_CORES-1:0]                     guard_level;
  level_t          [NUM_CORES-1:0]                     slow_level;
  logic            [NUM_CORES-1:0][    ACTIVITY_W-1:0] activity;
  level_t          [NUM_CORES-1:0]                     trip_level;
  logic            [NUM_CORES-1:0]                     live_above;
  power_t                                              package_budget;
  power_t                                              pl1_budget;
  power_t                                              pl2_budget;
  power_t          [NUM_RAILS-1:0]                     rail_budget;
  power_t                                              pl1_power;
  power_t                                              pl2_power;
  power_t          [NUM_RAILS-1:0]                     rail_power;
  logic            [NUM_RAILS-1:0][     VOLTAGE_W-1:0] rail_voltage;
  logic            [NUM_RAILS-1:0][ RAIL_ENERGY_W-1:0] rail_energy;
  logic            [NUM_RAILS-1:0][SAMPLE_COUNT_W-1:0] rail_samples;
  logic            [NUM_RAILS-1:0]                     rail_dropped;
  logic            [NUM_RAILS-1:0]                     dropout;
  logic            [NUM_RAILS-1:0]                     rail_trip;
  logic            [NUM_RAILS-1:0]                     rail_guard;
  logic            [          1:0]                     binding;
  spower_t         [NUM_RAILS-1:0]                     cal_step;
  logic                                                done;

  hrt_limit_controller u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .pl1_limit_i           (cfg.limit.pl1_limit),
      .pl2_limit_i           (cfg.limit.pl2_limit),
      .reserve_i             (cfg.limit.reserve),
      .pl1_shift_i           (cfg.limit.pl1_shift),
      .pl2_shift_i           (cfg.limit.pl2_shift),
      .pl1_kp_i              (cfg.limit.pl1_kp),
      .pl1_ki_i              (cfg.limit.pl1_ki),
      .pl2_kp_i              (cfg.limit.pl2_kp),
      .pl2_ki_i              (cfg.limit.pl2_ki),
      .rail_current_limit_i  (cfg.limit.rail_current_limit),
      .dropout_timeout_i     (cfg.limit.dropout_timeout),
      .rail_nominal_voltage_i(cfg.limit.rail_nominal_voltage),
      .rail_cfg_i            (cfg.rail),
      .seq_i                 (seq),
      .vr_i                  (vr),
      .rail_estimate_i       (rail_estimate),
      .cal_step_i            (cal_step),
      .withheld_i            (withheld),
      .rail_limited_i        (rail_limited),
      .core_alloc_i          (core_alloc),
      .guard_level_i         (guard_level),
      .slow_level_i          (slow_level),
      .activity_i            (activity),
      .trip_level_o          (trip_level),
      .live_above_o          (live_above),
      .package_budget_o      (package_budget),
      .pl1_budget_o          (pl1_budget),
      .pl2_budget_o          (pl2_budget),
      .rail_budget_o         (rail_budget),
      .pl1_power_o           (pl1_power),
      .pl2_power_o           (pl2_power),
      .rail_power_o          (rail_power),
      .rail_voltage_o        (rail_voltage),
      .rail_energy_o         (rail_energy),
      .rail_samples_o        (rail_samples),
      .rail_dropped_o        (rail_dropped),
      .dropout_o             (dropout),
      .rail_trip_o           (rail_trip),
      .rail_guard_o          (rail_guard),
      .binding_o             (binding),
      .done_o                (done)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // BOOKKEEPING
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned failed_cases;
  bit          model_on;

  `define CHECK(cond, msg) \
    begin \
      checks++; \
      if (!(cond)) begin \
        errors++; \
        if (errors <= 20) $display("  mismatch at cycle %0d: %s", cycle, msg); \
      end \
    end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("  mismatch at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void report(string name);
    if (errors == 0 && checks > 0) begin
      $display("RESULT %s PASS checks=%0d", name, checks);
    end else begin
      $display("RESULT %s FAIL checks=%0d errors=%0d", name, checks, errors);
      failed_cases++;
    end
    errors = 0;
    checks = 0;
  endfunction

  // REFERENCE ARITHMETIC
  // PI update: integrator gains ki x error unless held, clamps to [0, max],
  // and the output is integrator + kp x error rounded to nearest and clamped.
  function automatic void pi_step(inout longint integral, output longint out, input longint error,
                                  input longint kp, input longint ki, input bit up_en,
                                  input longint out_max);
    longint sum;
    sum = integral;
    if (up_en || error < 0) sum = integral + error * ki;
    if (sum < 0) sum = 0;
    if (sum > (out_max <<< GainFrac)) sum = out_max <<< GainFrac;
    integral = sum;
    out = (sum + error * kp + (longint'(1) <<< (GainFrac - 1))) >>> GainFrac;
    if (out < 0) out = 0;
    if (out > out_max) out = out_max;
  endfunction

  // Package loop: target plus a trim bounded by a quarter of the target,
  // never integrated above the short-window power plus a quarter of the target
  // or the last budget plus an eighth of it.
  function automatic void trim_step(inout longint trim, output longint out, input longint target,
                                    input longint power, input longint last, input longint kp,
                                    input longint ki, input bit up_en, input longint shift,
                                    output longint ceiling);
    longint error;
    longint bound;
    longint upper;
    longint sum;
    error   = target - power;
    ceiling = power + (target >>> 2);
    if (ceiling > PowerMax) ceiling = PowerMax;
    if (last + (target >>> 3) < ceiling) ceiling = last + (target >>> 3);
    bound = (target >>> 2) <<< GainFrac;
    upper = ((ceiling - target) <<< GainFrac > trim) ? (ceiling - target) <<< GainFrac : trim;
    if (upper > bound) upper = bound;
    sum = trim;
    if (up_en || error < 0) sum = trim + error * ki;
    sum = sum + (shift <<< GainFrac);
    if (sum > upper) sum = upper;
    if (sum < -bound) sum = -bound;
    trim = sum;
    out = ((target <<< GainFrac) + sum + error * kp + (longint'(1) <<< (GainFrac - 1))) >>> GainFrac;
    if (out < 0) out = 0;
    if (out > ceiling) out = ceiling;
  endfunction

  function automatic longint ema_step(longint state, longint power, int shift);
    return state - (state >>> shift) + (power <<< (16 - shift));
  endfunction

  function automatic longint ema_out(longint state);
    longint whole = state >>> 16;
    return (whole > PowerMax) ? PowerMax : whole;
  endfunction

  // MODEL STATE
  longint m_power        [NUM_RAILS];
  int     m_gap          [NUM_RAILS];
  bit     m_dropout      [NUM_RAILS];
  bit     m_good         [NUM_RAILS];
  longint m_pl1_state;
  longint m_pl2_state;
  longint m_pl1_integral;
  longint m_pl2_integral;
  bit     m_pl1_min;
  longint m_pl1_target;
  longint m_pl2_target;
  bit     [1:0] m_pl1_forced;  // last two budgets set by a new target or the ceiling
  bit     [1:0] m_pl2_forced;
  bit     m_pl1_reached;  // PL1 target held
  longint m_power_last;  // short-window average at the last stage L
  bit     m_pl2_min;
  longint m_energy_acc   [NUM_RAILS];
  longint m_count_acc    [NUM_RAILS];
  bit     m_seen_drop    [NUM_RAILS];

  // pending work from the previous port cycle
  bit     p_ema;
  longint p_power        [NUM_RAILS];

  // Expected outputs and the ring of scheduled changes
  bit     e_dropout      [NUM_RAILS];
  longint e_voltage      [NUM_RAILS];
  longint e_power        [NUM_RAILS];
  longint e_pl1_power;
  longint e_pl2_power;
  longint e_energy       [NUM_RAILS];
  longint e_samples      [NUM_RAILS];
  bit     e_dropped      [NUM_RAILS];
  longint e_pl1_budget;
  longint e_pl2_budget;
  longint e_package;
  int     e_binding;

  bit     r_dropout_v    [     Ring] [NUM_RAILS];
  bit     r_dropout      [     Ring] [NUM_RAILS];
  bit     r_voltage_v    [     Ring] [NUM_RAILS];
  longint r_voltage      [     Ring] [NUM_RAILS];
  bit     r_power_v      [     Ring] [NUM_RAILS];
  longint r_power        [     Ring] [NUM_RAILS];
  bit     r_ema_v        [     Ring];
  longint r_pl1          [     Ring];
  longint r_pl2          [     Ring];
  bit     r_energy_v     [     Ring] [NUM_RAILS];
  longint r_energy       [     Ring] [NUM_RAILS];

  function automatic int slot(int unsigned at);
    return int'(at % Ring);
  endfunction

  task automatic model_reset();
    for (int r = 0; r < NUM_RAILS; r++) begin
      m_power[r]      = 0;
      m_gap[r]        = 1;  // reset release acts as a sample two cycles earlier
      m_dropout[r]    = 0;
      m_good[r]       = 0;
      m_energy_acc[r] = 0;
      m_count_acc[r]  = 0;
      m_seen_drop[r]  = 0;
      e_dropout[r]    = 0;
      e_voltage[r]    = 0;
      e_power[r]      = 0;
      e_energy[r]     = 0;
      e_samples[r]    = 0;
      e_dropped[r]    = 0;
    end
    for (int s = 0; s < Ring; s++) begin
      r_ema_v[s] = 0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        r_dropout_v[s][r] = 0;
        r_voltage_v[s][r] = 0;
        r_power_v[s][r]   = 0;
        r_energy_v[s][r]  = 0;
      end
    end
    m_pl1_state    = 0;
    m_pl2_state    = 0;
    m_pl1_integral = 0;
    m_pl2_integral = 0;
    m_pl1_min      = 1'b1;
    m_pl1_target   = PowerMax;
    m_pl2_target   = PowerMax;
    m_pl1_forced   = 2'b11;
    m_pl2_forced   = 2'b11;
    m_pl1_reached  = 1'b0;
    m_power_last   = 0;
    m_pl2_min      = 1'b1;
    e_pl1_power    = 0;
    e_pl2_power    = 0;
    e_pl1_budget   = PowerMax;
    e_pl2_budget   = PowerMax;
    e_package      = PowerMax;
    e_binding      = 0;
    p_ema          = 0;
  endtask

  // Apply the changes scheduled for the cycle that starts now
  always @(posedge clk) begin
    int s;
    cycle++;
    s = slot(cycle);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (r_dropout_v[s][r]) e_dropout[r] = r_dropout[s][r];
      if (r_voltage_v[s][r]) e_voltage[r] = r_voltage[s][r];
      if (r_power_v[s][r]) e_power[r] = r_power[s][r];
      if (r_energy_v[s][r]) begin
        e_samples[r] = r_energy[s][r] >> 40;
        e_energy[r]  = r_energy[s][r] & 64'hFFFF_FFFF;
      end
      r_dropout_v[s][r] = 0;
      r_voltage_v[s][r] = 0;
      r_power_v[s][r]   = 0;
      r_energy_v[s][r]  = 0;
    end
    if (r_ema_v[s]) begin
      e_pl1_power = r_pl1[s];
      e_pl2_power = r_pl2[s];
      r_ema_v[s]  = 0;
    end
  end

  // Energy delay line, sample power at the port plus two cycles
  bit     d_energy_v[LatEnergy+1][NUM_RAILS];
  longint d_energy  [LatEnergy+1][NUM_RAILS];

  // Model of one port cycle, run in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n && model_on) model_cycle();
  end

  task automatic model_cycle();
    bit          any_sample;
    longint      snapshot    [NUM_RAILS];
    int unsigned now = cycle;

    // Dropout gaps and restores
    for (int r = 0; r < NUM_RAILS; r++) begin
      bit was_dropped = m_dropout[r];
      if (vr[r].valid) begin
        m_gap[r] = 0;
        if (m_dropout[r]) begin
          if (m_good[r]) begin
            m_dropout[r] = 0;
            m_good[r]    = 0;
          end else begin
            m_good[r] = 1;
          end
        end
      end else begin
        m_gap[r]++;
        if (m_gap[r] > int'(cfg.limit.dropout_timeout)) begin
          m_dropout[r] = 1;
          m_good[r]    = 0;
        end
      end
      if (was_dropped != m_dropout[r]) begin
        r_dropout_v[slot(now+LatDropout)][r] = 1;
        r_dropout[slot(now+LatDropout)][r]   = m_dropout[r];
      end
    end

    // Average update from the previous cycle
    if (p_ema) begin
      longint package_power = 0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        package_power += m_dropout[r] ? longint'(rail_estimate[r]) : p_power[r];
      end
      m_pl1_state = ema_step(m_pl1_state, package_power, int'(cfg.limit.pl1_shift));
      m_pl2_state = ema_step(m_pl2_state, package_power, int'(cfg.limit.pl2_shift));
      r_ema_v[slot(now-1+LatEma)] = 1;
      r_pl1[slot(now-1+LatEma)] = ema_out(m_pl1_state);
      r_pl2[slot(now-1+LatEma)] = ema_out(m_pl2_state);
      p_ema = 0;
    end

    // Samples of this cycle
    any_sample = 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      d_energy_v[LatEnergy][r] = 0;
      if (vr[r].valid) begin
        longint current = longint'(vr[r].current);
        longint voltage = longint'(vr[r].voltage);
        longint limit = longint'(cfg.limit.rail_current_limit[r]);
        bit     over = current > limit;
        any_sample                           = 1;
        m_power[r]                           = (current * voltage) >>> RAIL_POWER_SHIFT;
        r_power_v[slot(now+LatPower)][r]     = 1;
        r_power[slot(now+LatPower)][r]       = m_power[r];
        r_voltage_v[slot(now+LatVoltage)][r] = 1;
        r_voltage[slot(now+LatVoltage)][r]   = voltage;
        d_energy_v[LatEnergy][r]             = 1;
        d_energy[LatEnergy][r]               = m_power[r];
      end
      snapshot[r] = m_power[r];
    end
    if (any_sample) begin
      p_ema = 1;
      for (int r = 0; r < NUM_RAILS; r++) p_power[r] = snapshot[r];
    end

    // Window energy, sample count and dropout seen in the window
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (seq.t0) begin
        r_energy_v[slot(now+1)][r] = 1;
        r_energy[slot(now+1)][r]   = (m_count_acc[r] << 40) | m_energy_acc[r];
        e_dropped_next[r]          = m_seen_drop[r];
        m_energy_acc[r]            = 0;
        m_count_acc[r]             = 0;
        m_seen_drop[r]             = e_dropout[r];
      end else begin
        m_seen_drop[r] = m_seen_drop[r] | e_dropout[r];
      end
      if (d_energy_v[0][r]) begin
        m_energy_acc[r] += d_energy[0][r];
        if (m_energy_acc[r] > 64'hFFFF_FFFF) m_energy_acc[r] = 64'hFFFF_FFFF;
        if (m_count_acc[r] < 2047) m_count_acc[r]++;
      end
      for (int k = 0; k < LatEnergy; k++) begin
        d_energy_v[k][r] = d_energy_v[k+1][r];
        d_energy[k][r]   = d_energy[k+1][r];
      end
    end
  endtask

  bit e_dropped_next[NUM_RAILS];

  always @(posedge clk) begin
    if (seq.t0) begin
      for (int r = 0; r < NUM_RAILS; r++) e_dropped[r] <= e_dropped_next[r];
    end
  end

  // CONTINUOUS CHECKS
  always @(negedge clk) begin
    if (rst_n && model_on) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        `CHECK(dropout[r] == e_dropout[r], $sformatf(
               "dropout[%0d] %0b expected %0b", r, dropout[r], e_dropout[r]));
        `CHECK(longint'(rail_voltage[r]) == e_voltage[r], $sformatf("rail_voltage[%0d]", r));
        `CHECK(longint'(rail_power[r]) == e_power[r], $sformatf(
               "rail_power[%0d] %0d expected %0d", r, rail_power[r], e_power[r]));
        `CHECK(longint'(rail_energy[r]) == e_energy[r], $sformatf(
               "rail_energy[%0d] %0d expected %0d", r, rail_energy[r], e_energy[r]));
        `CHECK(longint'(rail_samples[r]) == e_samples[r], $sformatf(
               "rail_samples[%0d] %0d expected %0d", r, rail_samples[r], e_samples[r]));
        `CHECK(rail_dropped[r] == e_dropped[r], $sformatf("rail_dropped[%0d]", r));
      end
      `CHECK(longint'(pl1_power) == e_pl1_power, $sformatf(
             "pl1_power %0d expected %0d", pl1_power, e_pl1_power));
      `CHECK(longint'(pl2_power) == e_pl2_power, $sformatf(
             "pl2_power %0d expected %0d", pl2_power, e_pl2_power));
      `CHECK(longint'(pl1_budget) == e_pl1_budget, $sformatf(
             "pl1_budget %0d expected %0d", pl1_budget, e_pl1_budget));
      `CHECK(longint'(pl2_budget) == e_pl2_budget, $sformatf(
             "pl2_budget %0d expected %0d", pl2_budget, e_pl2_budget));
      `CHECK(longint'(package_budget) == e_package, $sformatf(
             "package_budget %0d expected %0d", package_budget, e_package));
      `CHECK(int'(binding) == e_binding, $sformatf("binding %0d expected %0d", binding, e_binding));
    end
  end

  // DRIVERS
  task automatic idle(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // One sample on each rail in the mask, in the same cycle
  task automatic send(logic [NUM_RAILS-1:0] mask, int unsigned current, int unsigned voltage);
    @(posedge clk);
    #1;
    for (int r = 0; r < NUM_RAILS; r++) begin
      vr[r].valid   = mask[r];
      vr[r].current = CURRENT_W'(current);
      vr[r].voltage = VOLTAGE_W'(voltage);
    end
    @(posedge clk);
    #1;
    for (int r = 0; r < NUM_RAILS; r++) vr[r].valid = 1'b0;
  endtask

  task automatic pulse_t0();
    @(posedge clk);
    #1;
    seq.t0 = 1'b1;
    @(posedge clk);
    #1;
    seq.t0 = 1'b0;
  endtask

  // Stage L with the model evaluated from the outputs visible at start
  task automatic run_stage(output int unsigned cycles, input bit abort_at_3 = 0);
    longint rail_sum;
    longint out1;
    longint out2;
    longint minimum;
    int     term;
    longint pl1_int;
    longint pl2_int;
    bit     up1;
    bit     up2;
    longint target1;
    longint ki1;
    longint ki2;
    longint ceil1;
    longint ceil2;
    bit     change1;
    bit     change2;
    longint moved;
    bit     steady1;
    bit     steady2;
    longint shift;

    @(posedge clk);
    #1;
    up1 = m_pl1_min && (!withheld || (e_pl1_budget < e_pl2_power));
    up2 = m_pl2_min && (!withheld || (e_pl2_budget < e_pl2_power));
    m_pl1_reached = e_pl1_power >= longint'(cfg.limit.pl1_limit)
                 || (m_pl1_reached
                     && e_pl1_power >= longint'(cfg.limit.pl1_limit) - (longint'(cfg.limit.pl1_limit) >>> 4));
    target1 = (m_pl1_reached && cfg.limit.pl1_limit <= cfg.limit.pl2_limit)
            ? longint'(cfg.limit.pl1_limit) : longint'(cfg.limit.pl2_limit);
    pl1_int = m_pl1_integral;
    pl2_int = m_pl2_integral;
    // The trim skips a new target, the two stage L after a budget set by a new
    // target or the ceiling, a short-window average that moved by more than a
    // sixteenth of the target, and every stage L while a rail is dropped out
    change1 = target1 != m_pl1_target;
    change2 = longint'(cfg.limit.pl2_limit) != m_pl2_target;
    moved   = (e_pl2_power > m_power_last) ? e_pl2_power - m_power_last : m_power_last - e_pl2_power;
    steady1 = moved <= (target1 >>> 4);
    steady2 = moved <= (longint'(cfg.limit.pl2_limit) >>> 4);
    m_power_last = e_pl2_power;
    ki1 = (m_pl1_forced == 0 && !change1 && steady1 && dropout == '0) ? longint'(cfg.limit.pl1_ki) : 0;
    ki2 = (m_pl2_forced == 0 && !change2 && steady2 && dropout == '0) ? longint'(cfg.limit.pl2_ki) : 0;
    m_pl1_target = target1;
    m_pl2_target = longint'(cfg.limit.pl2_limit);
    // Both trims take the calibration's move of the prediction, whatever the gain
    shift = 0;
    for (int r = 0; r < NUM_RAILS; r++) shift += longint'(cal_step[r]);
    trim_step(pl1_int, out1, target1, e_pl2_power, e_pl1_budget, cfg.limit.pl1_kp, ki1, up1, shift,
              ceil1);
    trim_step(pl2_int, out2, longint'(cfg.limit.pl2_limit), e_pl2_power, e_pl2_budget, cfg.limit.pl2_kp, ki2,
              up2, shift, ceil2);
    rail_sum = 0;
    // The rail budgets come from the rail guards, which have a bench of their own
    for (int r = 0; r < NUM_RAILS; r++) rail_sum += longint'(rail_budget[r]);
    if (out1 <= out2 && out1 <= rail_sum) begin
      minimum = out1;
      term    = 0;
    end else if (out2 <= rail_sum) begin
      minimum = out2;
      term    = 1;
    end else begin
      minimum = rail_sum;
      term    = 2;
    end

    seq.start[STAGE_LIMITS] = 1'b1;
    @(posedge clk);
    #1;
    seq.start[STAGE_LIMITS] = 1'b0;
    cycles = 1;
    while (!done && cycles < 40) begin
      if (abort_at_3 && cycles == 3) seq.abort = 1'b1;
      @(posedge clk);
      #1;
      seq.abort = 1'b0;
      cycles++;
    end
    if (abort_at_3) begin
      check(!done && cycles >= 40, "done after abort");
      return;
    end
    check(done, "stage L never finished");
    check(cycles <= WC_LIMITS, $sformatf("stage L took %0d cycles", cycles));
    m_pl1_integral = pl1_int;
    m_pl2_integral = pl2_int;
    m_pl1_min      = out1 <= out2 && out1 <= rail_sum;
    m_pl2_min      = out2 <= out1 && out2 <= rail_sum;
    m_pl1_forced   = {m_pl1_forced[0], change1 || out1 >= ceil1};
    m_pl2_forced   = {m_pl2_forced[0], change2 || out2 >= ceil2};
    e_pl1_budget   = out1;
    e_pl2_budget   = out2;
    e_binding      = term;
    e_package      = (minimum > longint'(cfg.limit.reserve)) ? minimum - longint'(cfg.limit.reserve) : 0;
    @(posedge clk);
    #1;
    check(!done, "done longer than one cycle");
  endtask

  // CONFIGURATION
  task automatic cfg_default();
    cfg                 = '0;
    cfg.limit.pl1_limit       = power_t'(200 << POWER_FRAC);
    cfg.limit.pl2_limit       = power_t'(260 << POWER_FRAC);
    cfg.limit.reserve         = power_t'(4 << POWER_FRAC);
    cfg.limit.pl1_shift       = 4'd6;
    cfg.limit.pl2_shift       = 4'd2;
    cfg.limit.pl1_kp          = gain_t'(16'h0400);
    cfg.limit.pl1_ki          = gain_t'(16'h0100);
    cfg.limit.pl2_kp          = gain_t'(16'h0800);
    cfg.limit.pl2_ki          = gain_t'(16'h0200);
    cfg.rail.rail_kp         = gain_t'(16'h0200);
    cfg.rail.rail_ki         = gain_t'(16'h0080);
    cfg.rail.rail_budget_max = power_t'(120 << POWER_FRAC);
    cfg.rail.trip_level      = level_t'(6);
    cfg.rail.trip_step       = level_t'(4);
    cfg.limit.dropout_timeout = 8'd100;
    cfg.rail.rail_rise       = POWER_MAX;
    for (int r = 0; r < NUM_RAILS; r++) cfg.limit.rail_current_limit[r] = CURRENT_W'(80 << CURRENT_FRAC);
  endtask

  task automatic do_reset();
    model_on = 0;
    rst_n    = 1'b0;
    seq      = '0;
    vr       = '0;
    idle(4);
    model_reset();
    for (int k = 0; k <= LatEnergy; k++) begin
      for (int r = 0; r < NUM_RAILS; r++) d_energy_v[k][r] = 0;
    end
    for (int r = 0; r < NUM_RAILS; r++) e_dropped_next[r] = 0;
    // release right after an edge, so the model runs from the first cycle
    rst_n    = 1'b1;
    model_on = 1;
  endtask

  // Random sample spaced on every rail so the loops never collide
  task automatic random_traffic(int unsigned rounds, int unsigned current_max);
    for (int k = 0; k < rounds; k++) begin
      logic [NUM_RAILS-1:0] mask = NUM_RAILS'($urandom_range(1, (1 << NUM_RAILS) - 1));
      send(mask, $urandom_range(0, current_max), $urandom_range(1400, 2047));
      idle($urandom_range(6, 14));
    end
  endtask

  // CASES
  task automatic case_reset();
    idle(3);
    check(package_budget == POWER_MAX && pl1_budget == POWER_MAX && pl2_budget == POWER_MAX,
          "package budgets not at full scale after reset");
    for (int r = 0; r < NUM_RAILS; r++)
      check(rail_budget[r] == POWER_MAX, "rail budget not at full scale");
    check(trip_level == '0 && dropout == '0 && binding == 2'd0,
          "trip, dropout or binding not clear");
    report("reset_values");
  endtask

  task automatic case_rail_power();
    random_traffic(150, 65535);
    idle(12);
    report("rail_power_and_loops");
  endtask

  task automatic case_ema();
    for (int k = 0; k < 12; k++) begin
      cfg.limit.pl1_shift = 4'($urandom_range(0, 15));
      cfg.limit.pl2_shift = 4'($urandom_range(0, 4));
      random_traffic(20, 12000);
    end
    idle(12);
    report("package_averages");
  endtask

  task automatic case_coincident();
    // every rail in one cycle is one average update
    for (int k = 0; k < 10; k++) begin
      send(4'hF, $urandom_range(2000, 9000), $urandom_range(1500, 2000));
      idle(10);
      send(4'b0101, $urandom_range(2000, 9000), $urandom_range(1500, 2000));
      send(4'b1010, $urandom_range(2000, 9000), $urandom_range(1500, 2000));
      idle(10);
    end
    report("coincident_samples");
  endtask

  task automatic case_window();
    // t0 lands on the cycles around a sample's accumulate
    for (int offset = 0; offset < 5; offset++) begin
      random_traffic(6, 8000);
      @(posedge clk);
      #1;
      for (int r = 0; r < NUM_RAILS; r++) begin
        vr[r].valid   = 1'b1;
        vr[r].current = CURRENT_W'($urandom_range(1000, 6000));
        vr[r].voltage = VOLTAGE_W'($urandom_range(1500, 2000));
      end
      repeat (offset) begin
        @(posedge clk);
        #1;
        for (int r = 0; r < NUM_RAILS; r++) vr[r].valid = 1'b0;
      end
      seq.t0 = 1'b1;
      @(posedge clk);
      #1;
      seq.t0 = 1'b0;
      for (int r = 0; r < NUM_RAILS; r++) vr[r].valid = 1'b0;
      idle(12);
    end
    pulse_t0();
    idle(4);
    report("window_energy");
  endtask

  task automatic case_dropout();
    int unsigned timeout = cfg.limit.dropout_timeout;
    for (int r = 0; r < NUM_RAILS; r++) rail_estimate[r] = power_t'((30 + 5 * r) << POWER_FRAC);
    // rail 2 stops while the others keep sampling every 64 cycles
    for (int k = 0; k < 8; k++) begin
      send(4'b1011, $urandom_range(1000, 4000), 1800);
      idle(62);
      if (k == 3) pulse_t0();
    end
    check(dropout[2] && !dropout[0], "rail 2 not dropped out");
    pulse_t0();
    idle(2);
    check(rail_dropped[2] && !rail_dropped[0], "dropped flag not captured");
    // the held budget does not move on a single good sample
    send(4'b0100, 200, 1800);
    idle(12);
    check(dropout[2], "restored after one good sample");
    send(4'b0100, 200, 1800);
    idle(12);
    check(!dropout[2], "not restored after two good samples");
    // a gap longer than the timeout between good samples restarts the count
    idle(timeout + 8);
    check(dropout[2], "second dropout missing");
    send(4'b0100, 300, 1800);
    idle(timeout + 4);
    send(4'b0100, 300, 1800);
    idle(8);
    check(dropout[2], "restored across a gap");
    send(4'b0100, 300, 1800);
    idle(8);
    check(!dropout[2], "not restored after the gap");
    pulse_t0();
    idle(4);
    pulse_t0();
    idle(4);
    // random gaps on every rail
    for (int k = 0; k < 60; k++) begin
      send(NUM_RAILS'($urandom_range(1, 15)), $urandom_range(500, 6000), $urandom_range(1500, 2000
           ));
      idle($urandom_range(6, 3 * timeout));
      if (k % 10 == 0) pulse_t0();
    end
    report("dropout_and_restore");
  endtask

  task automatic case_package();
    int unsigned cycles;
    for (int k = 0; k < 40; k++) begin
      cfg.limit.pl1_limit = power_t'($urandom_range(20, 400) << POWER_FRAC);
      cfg.limit.pl2_limit = power_t'($urandom_range(20, 400) << POWER_FRAC);
      cfg.limit.reserve   = power_t'($urandom_range(0, 60) << POWER_FRAC);
      cfg.limit.pl1_kp    = gain_t'($urandom_range(0, 16'h2000));
      cfg.limit.pl1_ki    = gain_t'($urandom_range(0, 16'h1000));
      cfg.limit.pl2_kp    = gain_t'($urandom_range(0, 16'h2000));
      cfg.limit.pl2_ki    = gain_t'($urandom_range(0, 16'h1000));
      rail_limited  = NUM_RAILS'($urandom_range(0, 15));
      withheld      = 1'($urandom_range(0, 3) == 0);
      random_traffic(4, 20000);
      idle(10);
      run_stage(cycles);
      idle(2);
    end
    // reserve above every term saturates at zero
    cfg.limit.reserve = POWER_MAX;
    run_stage(cycles);
    check(package_budget == '0, "reserve did not saturate at zero");
    cfg.limit.reserve = power_t'(4 << POWER_FRAC);
    withheld    = 1'b0;
    report("package_budget");
  endtask

  // PL1 target hold: taken when the average reaches PL1, let go a sixteenth
  // below it. Each sample sets the average at once with PL1_SHIFT of 0.
  task automatic case_pl1_hold();
    localparam int unsigned Voltage = 1740;
    int unsigned cycles;
    int unsigned watts[4] = '{120, 96, 92, 98};
    bit          held [4] = '{1'b1, 1'b1, 1'b0, 1'b0};
    cfg.limit.pl1_limit = power_t'(100 << POWER_FRAC);
    cfg.limit.pl2_limit = power_t'(200 << POWER_FRAC);
    cfg.limit.pl1_shift = 4'd0;
    for (int k = 0; k < 4; k++) begin
      send(4'hF, watts[k] * 2048 * 64 / (NUM_RAILS * Voltage), Voltage);
      idle(10);
      run_stage(cycles);
      check(u_dut.u_package.pl1_reached_q == held[k], $sformatf(
            "PL1 target hold %0b after %0d W, expected %0b", u_dut.u_package.pl1_reached_q, watts[k],
            held[k]));
    end
    report("pl1_hold");
  endtask

  task automatic case_package_windup();
    int unsigned       cycles;
    power_t            pl1_before;
    power_t            pl2_before;
    longint            trim1_before;
    longint            trim2_before;
    cfg.limit.pl1_kp    = '0;
    cfg.limit.pl1_ki    = gain_t'(16'h0800);
    cfg.limit.pl2_kp    = '0;
    cfg.limit.pl2_ki    = gain_t'(16'h0800);
    cfg.limit.pl1_limit = power_t'(300 << POWER_FRAC);
    cfg.limit.pl2_limit = power_t'(400 << POWER_FRAC);
    cfg.limit.pl1_shift = 4'd0;
    cfg.limit.pl2_shift = 4'd0;
    // pull both loops down with power over both limits
    for (int k = 0; k < 6; k++) begin
      send(4'hF, 60000, 2000);
      idle(10);
      run_stage(cycles);
    end
    // light load, the rail loops recover first
    rail_limited = '1;
    for (int k = 0; k < 30; k++) begin
      send(4'hF, 2000, 1800);
      idle(10);
    end
    rail_limited = '0;
    // withheld, a trim only rises while its budget is under the measured power
    withheld = 1'b1;
    for (int k = 0; k < 4; k++) begin
      pl1_before  = pl1_budget;
      pl2_before  = pl2_budget;
      trim1_before = longint'(u_dut.u_package.u_pl1_loop.integral_q);
      trim2_before = longint'(u_dut.u_package.u_pl2_loop.integral_q);
      run_stage(cycles);
      check((longint'(u_dut.u_package.u_pl1_loop.integral_q) <= trim1_before || pl1_before < pl2_power) &&
            (longint'(u_dut.u_package.u_pl2_loop.integral_q) <= trim2_before || pl2_before < pl2_power),
            "a package trim rose while withheld");
    end
    // only a loop that was a minimum may integrate upward, and no trim takes
    // its target above the short-window power plus a quarter of the target
    withheld = 1'b0;
    for (int k = 0; k < 12; k++) begin
      longint rail_sum = 0;
      longint power    = longint'(pl2_power);
      longint target   = longint'(cfg.limit.pl2_limit);
      bit     min1;
      bit     min2;
      for (int r = 0; r < NUM_RAILS; r++) rail_sum += longint'(rail_budget[r]);
      min1 = pl1_budget <= pl2_budget && longint'(pl1_budget) <= rail_sum;
      min2 = pl2_budget <= pl1_budget && longint'(pl2_budget) <= rail_sum;
      trim1_before = longint'(u_dut.u_package.u_pl1_loop.integral_q);
      trim2_before = longint'(u_dut.u_package.u_pl2_loop.integral_q);
      run_stage(cycles);
      check(min1 || longint'(u_dut.u_package.u_pl1_loop.integral_q) <= trim1_before,
            "PL1 integrated upward while not the minimum");
      check(min2 || longint'(u_dut.u_package.u_pl2_loop.integral_q) <= trim2_before,
            "PL2 integrated upward while not the minimum");
      check(longint'(u_dut.u_package.u_pl2_loop.integral_q) <= trim2_before ||
            longint'(u_dut.u_package.u_pl2_loop.integral_q) <= (power + (target >>> 2) - target) <<< GainFrac,
            "PL2 integrated above the power plus one permitted rise");
      if (k == 5) begin
        // light load again, the trims may not wind up on the gap
        for (int j = 0; j < 6; j++) begin
          send(4'hF, 1000, 1800);
          idle(10);
        end
      end
    end
    cfg_default();
    report("package_anti_windup");
  endtask

  // At 1 V a current code c gives 4c power LSBs a rail, so a step of 100
  // codes on all four rails moves P by exactly a sixteenth of a 100 W target.
  task automatic package_steady_run(int unsigned current, int unsigned stages);
    int unsigned cycles;
    repeat (stages) begin
      send(4'hF, current, 2048);
      idle(10);
      run_stage(cycles);
    end
  endtask

  // One sample on every rail at the current code, then stage L
  task automatic check_trims(string what, int unsigned current, bit moved);
    longint trim1 = longint'(u_dut.u_package.u_pl1_loop.integral_q);
    longint trim2 = longint'(u_dut.u_package.u_pl2_loop.integral_q);
    int unsigned cycles;
    send(4'hF, current, 2048);
    idle(10);
    run_stage(cycles);
    check((longint'(u_dut.u_package.u_pl1_loop.integral_q) != trim1) == moved
          && (longint'(u_dut.u_package.u_pl2_loop.integral_q) != trim2) == moved,
          $sformatf("%s: trims %0s", what, moved ? "held" : "moved"));
  endtask

  // A load step leaves the trims where they were, and a steady average that
  // is off the target still moves them
  task automatic case_package_load_step();
    cfg.limit.pl1_kp    = '0;
    cfg.limit.pl1_ki    = gain_t'(16'h0400);
    cfg.limit.pl2_kp    = '0;
    cfg.limit.pl2_ki    = gain_t'(16'h0400);
    cfg.limit.pl1_limit = power_t'(100 << POWER_FRAC);
    cfg.limit.pl2_limit = power_t'(100 << POWER_FRAC);
    cfg.limit.pl1_shift = 4'd0;
    cfg.limit.pl2_shift = 4'd0;
    withheld            = 1'b0;
    do_reset();
    package_steady_run(1664, 4);

    // steady at 104 W, then a step to 160 W and back down to 50 W
    check_trims("steady 104 W", 1664, 1'b1);
    check_trims("step to 160 W", 2560, 1'b0);
    check_trims("steady 160 W", 2560, 1'b1);
    check_trims("step to 50 W", 800, 1'b0);

    // a move of exactly a sixteenth of the target still integrates
    package_steady_run(1664, 4);
    check_trims("move of T/16", 1764, 1'b1);
    check_trims("move over T/16", 1865, 1'b0);
    cfg_default();
    report("package_load_step");
  endtask

  // The trims take the sum of the rail steps of the calibration at every
  // stage L, also when they do not integrate, up to their bound
  task automatic case_calibration_shift();
    longint trim1;
    longint trim2;
    int unsigned cycles;
    cfg.limit.pl1_kp    = '0;
    cfg.limit.pl1_ki    = '0;
    cfg.limit.pl2_kp    = '0;
    cfg.limit.pl2_ki    = '0;
    cfg.limit.pl1_limit = power_t'(100 << POWER_FRAC);
    cfg.limit.pl2_limit = power_t'(100 << POWER_FRAC);
    cfg.limit.pl1_shift = 4'd0;
    cfg.limit.pl2_shift = 4'd0;
    withheld            = 1'b0;
    do_reset();
    package_steady_run(1600, 4);

    // +16 +16 -8 +0 LSBs
    cal_step = {spower_t'(0), -spower_t'(8), spower_t'(16), spower_t'(16)};
    trim1 = longint'(u_dut.u_package.u_pl1_loop.integral_q);
    trim2 = longint'(u_dut.u_package.u_pl2_loop.integral_q);
    send(4'hF, 1600, 2048);
    idle(10);
    run_stage(cycles);
    check(longint'(u_dut.u_package.u_pl1_loop.integral_q) - trim1 == (longint'(24) <<< GainFrac)
          && longint'(u_dut.u_package.u_pl2_loop.integral_q) - trim2 == (longint'(24) <<< GainFrac),
          "trims did not take a calibration step of 24 LSBs");

    // a large step down stops at the trim bound, a quarter of the target
    cal_step = {4{-spower_t'(12 << POWER_FRAC)}};
    send(4'hF, 1600, 2048);
    idle(10);
    run_stage(cycles);
    check(longint'(u_dut.u_package.u_pl1_loop.integral_q) == -(longint'(25 << POWER_FRAC) <<< GainFrac),
          "PL1 trim not at its lower bound after a calibration step of -48 W");

    // random steps with the integral gain back
    cfg.limit.pl1_ki = gain_t'(16'h0400);
    cfg.limit.pl2_ki = gain_t'(16'h0400);
    for (int k = 0; k < 24; k++) begin
      for (int r = 0; r < NUM_RAILS; r++) cal_step[r] = spower_t'($urandom_range(0, 512)) - spower_t'(256);
      send(4'hF, 1500 + $urandom_range(0, 200), 2048);
      idle(10);
      run_stage(cycles);
    end
    cal_step = '0;
    cfg_default();
    report("package_calibration_shift");
  endtask

  task automatic case_abort();
    int unsigned cycles;
    power_t      prior;
    cfg.limit.pl1_limit = power_t'(50 << POWER_FRAC);
    send(4'hF, 9000, 1800);
    idle(10);
    prior = package_budget;
    run_stage(cycles, 1'b1);
    check(package_budget == prior, "abort changed the package budget");
    run_stage(cycles);
    report("stage_abort");
  endtask

  // MAIN
  initial begin
    void'($urandom(Seed));
    cycle         = 0;
    errors        = 0;
    checks        = 0;
    failed_cases  = 0;
    withheld      = 1'b0;
    rail_limited  = '0;
    rail_estimate = '0;
    cal_step      = '0;
    core_alloc    = '0;
    guard_level   = '0;
    slow_level    = '0;
    activity      = '0;
    cfg_default();
    do_reset();

    case_reset();
    case_rail_power();
    case_ema();
    case_coincident();
    case_window();
    case_dropout();
    case_package();
    case_package_windup();
    case_package_load_step();
    case_calibration_shift();
    case_abort();
    case_pl1_hold();

    if (failed_cases != 0) begin
      $fatal(1, "tb_hrt_limit_controller: %0d case(s) failed", failed_cases);
    end
    $display("tb_hrt_limit_controller: all cases passed after %0d cycles", cycle);
    $finish;
  end

endmodule
