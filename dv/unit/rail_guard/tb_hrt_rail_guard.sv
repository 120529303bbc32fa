module tb_hrt_rail_guard;
  import hrt_pkg::*;

  localparam int unsigned Seed = 32'd40961;
  localparam int unsigned Frame = 32;
  localparam int unsigned AheadSteps = 8;
  localparam int unsigned StateFrac = 8;
  localparam int unsigned StateBits = CURRENT_W + StateFrac + 2;
  localparam longint StateMax = (longint'(1) <<< (StateBits - 1)) - 1;
  localparam longint StateMin = -(longint'(1) <<< (StateBits - 1));
  localparam int unsigned LatBudget = 9;  // budget after the sample at the guard input

  // DUT CONNECTIONS
  logic                                              clk;
  logic                                              rst_n;
  hrt_cfg_t                                          cfg;
  hrt_core_alloc_t [CORES_PER_RAIL-1:0]              core_alloc;
  logic                                              t0;
  logic                                              sample_valid;
  logic            [     CURRENT_W-1:0]              sample_current;
  logic            [     VOLTAGE_W-1:0]              sample_voltage;
  logic                                              dropout;
  power_t                                            rail_power;
  logic                                              withheld;
  logic                                              rail_limited;
  logic            [CORES_PER_RAIL-1:0][ACTIVITY_W-1:0] activity;
  level_t          [CORES_PER_RAIL-1:0]              guard_level;
  level_t          [CORES_PER_RAIL-1:0]              slow_level;
  level_t          [CORES_PER_RAIL-1:0]              trip_level;
  logic            [CORES_PER_RAIL-1:0]              live_above;
  logic                                              trip;
  logic                                              guard;
  logic            [     CURRENT_W-1:0]              peak;
  power_t                                            budget;

  hrt_rail_guard u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg.rail),
      .current_limit_i (cfg.limit.rail_current_limit[1]),
      .nominal_voltage_i(cfg.limit.rail_nominal_voltage),
      .core_alloc_i    (core_alloc),
      .t0_i            (t0),
      .sample_valid_i  (sample_valid),
      .sample_current_i(sample_current),
      .sample_voltage_i(sample_voltage),
      .dropout_i       (dropout),
      .rail_power_i    (rail_power),
      .withheld_i      (withheld),
      .rail_limited_i  (rail_limited),
      .activity_i      (activity),
      .guard_level_i   (guard_level),
      .slow_level_i    (slow_level),
      .trip_level_o    (trip_level),
      .live_above_o    (live_above),
      .trip_o          (trip),
      .guard_o         (guard),
      .peak_o          (peak),
      .budget_o        (budget)
  );

  // RESET CONFIGURATION
  // The register block's active set after reset, never written
  hrt_cfg_t reset_cfg;

  /* verilator lint_off PINCONNECTEMPTY */
  hrt_config_regs u_regs (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .write_i (1'b0),
      .index_i ('0),
      .wdata_i ('0),
      .strb_i  ('0),
      .apply_i (1'b0),
      .t0_i    (1'b0),
      .shadow_o(),
      .active_o(reset_cfg),
      .window_o(),
      .words_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // BOOKKEEPING
  longint      cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned failed_cases;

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

  // REFERENCE MODEL OF THE PREDICTION
  // Integer arithmetic of the specification: currents with 8 fraction bits
  // saturated to 26-bit signed, multiplier operands with 4 fraction bits.
  function automatic longint sat(longint value);
    if (value > StateMax) return StateMax;
    if (value < StateMin) return StateMin;
    return value;
  endfunction

  function automatic longint scaled(longint value, longint coef);
    return sat(((value >>> 4) * coef) >>> 12);
  endfunction

  longint m_level;
  longint m_rate;
  longint m_bias;
  longint m_innovation;
  bit     m_innovation_valid;
  longint m_acc;
  longint m_prev_sum;  // activity sum of the previous cycle
  longint m_peak_code;
  longint m_peak_state;

  function automatic longint activity_sum();
    longint total = 0;
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) total += longint'(activity[lane]);
    return total;
  endfunction

  // One frame step and look-ahead from the load of the frame just ended
  function automatic void model_frame(longint frame_load);
    longint drive;
    longint diff;
    longint ahead_level;
    longint ahead_rate;
    longint peak_state;
    drive = sat(sat((frame_load * longint'(cfg.rail.rail_load_gain)) >> 5)
                + (longint'(cfg.rail.rail_load_offset) <<< StateFrac) + m_bias);
    diff = sat(drive - m_level);
    m_rate = sat(m_rate + scaled(diff, longint'(cfg.rail.rail_model_a))
                 - scaled(m_rate, longint'(cfg.rail.rail_model_b)));
    if (m_innovation_valid) begin
      m_level = sat(m_level + m_rate + (m_innovation >>> cfg.rail.rail_correct_shift));
      m_bias  = sat(m_bias + (m_innovation >>> cfg.rail.rail_bias_shift));
    end else begin
      m_level = sat(m_level + m_rate);
    end
    m_innovation_valid = 0;
    ahead_level = m_level;
    ahead_rate  = sat(m_rate <<< cfg.rail.rail_ahead_shift);
    diff        = sat(drive - m_level);
    peak_state  = StateMin;
    for (int k = 0; k < AheadSteps; k++) begin
      ahead_rate = sat(ahead_rate + scaled(diff, longint'(cfg.rail.rail_ahead_a))
                       - scaled(ahead_rate, longint'(cfg.rail.rail_ahead_b)));
      ahead_level = sat(ahead_level + ahead_rate);
      diff = sat(diff - ahead_rate);
      if (ahead_level > peak_state) peak_state = ahead_level;
    end
    m_peak_state = peak_state;
    if (peak_state < 0) m_peak_code = 0;
    else if ((peak_state >>> StateFrac) > 65535) m_peak_code = 65535;
    else m_peak_code = peak_state >>> StateFrac;
  endfunction

  // REFERENCE MODEL OF THE TRIP
  // Live currents in eighths of a current code, live power, excess and the
  // excess to cover in the power format, as the specification's rail trip
  // defines them.

  longint m_core_acc [CORES_PER_RAIL];
  longint m_core_prev[CORES_PER_RAIL];
  longint m_core_load[CORES_PER_RAIL];
  longint r_excess   [CORES_PER_RAIL];
  bit     r_above    [CORES_PER_RAIL];
  bit     r_candidate[CORES_PER_RAIL];
  bit     r_first    [CORES_PER_RAIL];
  longint r_ahead_sum[CORES_PER_RAIL];
  int     r_trip     [CORES_PER_RAIL];
  bit     r_settle;
  bit     r_escalating_a;
  bit     r_escalating_b;
  int     r_level_a;
  int     r_level_b;
  bit     r_armed;
  bit     r_pending;
  longint r_sample_excess;
  longint r_forecast_excess;
  bit     r_expect_trip;
  bit     r_expect_guard;
  bit     trip_check;
  int unsigned r_first_raises;  // first-stage raises that changed a level
  int unsigned r_raised_cores;  // cores raised by them
  int unsigned r_holds;  // evaluations that held the levels on the last sample

  function automatic int keep_of(int lane);
    if (core_alloc[lane].guaranteed == '0 || guard_level[lane] == '0) return int'(guard_level[lane]);
    return int'(guard_level[lane]) - 1;
  endfunction

  function automatic void ref_reset();
    foreach (r_trip[lane]) begin
      m_core_acc[lane]  = 0;
      m_core_prev[lane] = 0;
      m_core_load[lane] = 0;
      r_excess[lane]    = 0;
      r_above[lane]     = 0;
      r_candidate[lane] = 0;
      r_first[lane]     = 0;
      r_ahead_sum[lane] = 0;
      r_trip[lane]      = 0;
    end
    r_settle       = 0;
    r_escalating_a = 0;
    r_escalating_b = 0;
    r_level_a      = 0;
    r_level_b      = 0;
    r_armed        = 1;
    r_pending      = 0;
    r_sample_excess   = 0;
    r_forecast_excess = 0;
    r_expect_trip  = 0;
    r_expect_guard = 0;
  endfunction

  // Phase 12: live figures of the last frame's loads, candidates and sums
  function automatic void ref_rank();
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      longint live;
      longint live_power;
      longint guaranteed;
      int     present;
      live = ((m_core_load[lane] * longint'(cfg.rail.rail_load_gain)) >>> 10)
           + longint'(cfg.rail.rail_load_offset);
      live_power = (live * longint'(cfg.limit.rail_nominal_voltage)) >>> 12;
      guaranteed = longint'(core_alloc[lane].guaranteed);
      r_above[lane]  = live_power > guaranteed;
      r_excess[lane] = r_above[lane] ? live_power - guaranteed : 0;
      present = (int'(slow_level[lane]) > r_trip[lane]) ? int'(slow_level[lane]) : r_trip[lane];
      r_candidate[lane] = core_alloc[lane].above && present < keep_of(lane);
    end
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      r_first[lane] = 1;
      r_ahead_sum[lane] = 0;
      for (int other = 0; other < CORES_PER_RAIL; other++) begin
        if (other != lane && r_candidate[other] &&
            (r_excess[other] > r_excess[lane] ||
             (r_excess[other] == r_excess[lane] && other < lane))) begin
          r_first[lane] = 0;
          r_ahead_sum[lane] += r_excess[other];
        end
      end
    end
  endfunction

  function automatic int next_level(bit escalating, int level);
    if (!escalating) return int'(cfg.rail.trip_level);
    return (level + int'(cfg.rail.trip_step) > 15) ? 15 : level + int'(cfg.rail.trip_step);
  endfunction

  // Phase 31: the trip rule
  function automatic void ref_evaluate();
    bit     over;
    bit     any_candidate;
    bit     was_settle;
    longint limit_state;
    was_settle = r_settle;
    limit_state = longint'(cfg.limit.rail_current_limit[1]) <<< StateFrac;
    over = (m_peak_state > limit_state) || r_pending;
    r_expect_trip  = 0;
    r_expect_guard = 0;
    any_candidate  = 0;
    foreach (r_candidate[lane]) any_candidate |= r_candidate[lane];
    if (!over && r_armed) begin
      foreach (r_trip[lane]) r_trip[lane] = 0;
      r_escalating_a = 0;
      r_escalating_b = 0;
      r_level_a      = 0;
      r_level_b      = 0;
      r_settle       = 0;
    end else if (!over) begin
      // the last sample is over: the levels hold
      r_settle = 0;
      r_holds++;
    end else if (r_settle) begin
      r_settle = 0;
    end else if (any_candidate) begin
      int unsigned count;
      r_expect_trip = 1;
      count = 0;
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        if (r_candidate[lane] && core_alloc[lane].above &&
            (r_first[lane] || r_ahead_sum[lane] < r_forecast_excess ||
             (r_pending && r_ahead_sum[lane] < r_sample_excess))) begin
          r_trip[lane] = keep_of(lane);
          count++;
        end
      end
      r_settle = (count != 0);
      if (count != 0) begin
        r_first_raises++;
        r_raised_cores += count;
      end
    end else begin
      int  next_a;
      bit  lower_a;
      r_expect_trip  = 1;
      r_expect_guard = 1;
      next_a  = next_level(r_escalating_a, r_level_a);
      lower_a = 0;
      foreach (r_trip[lane]) lower_a |= r_above[lane] && r_trip[lane] < next_a;
      if (lower_a) begin
        r_escalating_a = 1;
        r_level_a      = next_a;
        foreach (r_trip[lane]) if (r_above[lane] && r_trip[lane] < next_a) r_trip[lane] = next_a;
      end else begin
        int next_b;
        next_b         = next_level(r_escalating_b, r_level_b);
        r_escalating_b = 1;
        r_level_b      = next_b;
        foreach (r_trip[lane]) if (r_trip[lane] < next_b) r_trip[lane] = next_b;
      end
      r_settle = 1;
    end
    if (!was_settle) r_pending = 0;
  endfunction

  // The model follows the frame phases of the specification, read from the
  // DUT's frame counter so that the bench and the DUT share phase 0. The
  // bench changes the model settings only in phases 29 to 31.
  longint m_frame_load;
  logic [RAIL_COEF_W-1:0] m_gain;
  logic [CURRENT_W-1:0] m_offset;

  always @(negedge clk) begin
    int     phase;
    longint level_before;
    if (rst_n) begin
      phase = int'(u_dut.u_model.phase_q);
      level_before = m_level;
      if (phase == 5) model_frame(m_frame_load);
      if (phase == 0 && trip_check) begin
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          check(int'(trip_level[lane]) == r_trip[lane], $sformatf(
                "lane %0d trip level %0d expected %0d", lane, trip_level[lane], r_trip[lane]));
        end
        check(trip == r_expect_trip && guard == r_expect_guard, $sformatf(
              "trip %0b guard %0b expected %0b %0b", trip, guard, r_expect_trip, r_expect_guard));
      end
      if (phase == 25) begin
        r_forecast_excess = ((m_peak_state - (longint'(cfg.limit.rail_current_limit[1]) <<< StateFrac))
                             * longint'(cfg.limit.rail_nominal_voltage)) >>> (StateFrac + RAIL_POWER_SHIFT);
      end
      if (phase == 12) begin
        ref_rank();
        if (trip_check) begin
          for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
            check(live_above[lane] == r_above[lane], $sformatf(
                  "lane %0d live-above %0b expected %0b", lane, live_above[lane], r_above[lane]));
          end
        end
      end
      if (phase == Frame - 1) ref_evaluate();
      // a new load gain or offset clears the bias at the end of the cycle
      if (cfg.rail.rail_load_gain != m_gain || cfg.rail.rail_load_offset != m_offset) m_bias = 0;
      m_gain   = cfg.rail.rail_load_gain;
      m_offset = cfg.rail.rail_load_offset;
      if (sample_valid) begin
        m_innovation = sat((longint'(sample_current) <<< StateFrac) - level_before);
        m_innovation_valid = 1;
        if (sample_current > cfg.limit.rail_current_limit[1] && r_armed) begin
          r_pending = 1;
          r_sample_excess = ((longint'(sample_current) - longint'(cfg.limit.rail_current_limit[1]))
                             * longint'(cfg.limit.rail_nominal_voltage)) >>> RAIL_POWER_SHIFT;
        end
        r_armed = (sample_current <= cfg.limit.rail_current_limit[1]);
      end
      if (phase == Frame - 1) begin
        m_frame_load = m_acc + m_prev_sum;
        m_acc = 0;
        foreach (m_core_acc[lane]) begin
          m_core_load[lane] = m_core_acc[lane] + m_core_prev[lane];
          m_core_acc[lane]  = 0;
        end
      end else begin
        m_acc += m_prev_sum;
        foreach (m_core_acc[lane]) m_core_acc[lane] += m_core_prev[lane];
      end
      m_prev_sum = activity_sum();
      foreach (m_core_prev[lane]) m_core_prev[lane] = longint'(activity[lane]);
    end
  end

  always @(posedge clk) cycle++;

  // Peak output, registered at the end of the evaluation phase
  bit model_check;
  always @(negedge clk) begin
    if (rst_n && model_check && u_dut.u_model.phase_q == '0) begin
      check(longint'(peak) == m_peak_code, $sformatf(
            "peak %0d expected %0d", peak, m_peak_code));
    end
  end

  // Waits until phase 29, where the configuration may change
  task automatic to_config_phase();
    do begin
      @(posedge clk);
      #1;
    end while (u_dut.u_model.phase_q != 5'd29);
  endtask

  // DRIVERS
  task automatic idle(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic send(int unsigned current, int unsigned voltage);
    @(posedge clk);
    #1;
    sample_valid   = 1'b1;
    sample_current = CURRENT_W'(current);
    sample_voltage = VOLTAGE_W'(voltage);
    @(posedge clk);
    #1;
    sample_valid = 1'b0;
  endtask

  task automatic cfg_default();
    cfg                       = '0;
    cfg.limit.rail_current_limit    = '1;
    cfg.limit.rail_current_limit[1] = CURRENT_W'(100 << CURRENT_FRAC);
    cfg.rail.rail_kp               = gain_t'(16'h0200);
    cfg.rail.rail_ki               = gain_t'(16'h0100);
    cfg.rail.rail_budget_max       = power_t'(120 << POWER_FRAC);
    cfg.rail.trip_level            = level_t'(6);
    cfg.rail.trip_step             = level_t'(4);
    cfg.rail.rail_model_a          = 16'd662;
    cfg.rail.rail_model_b          = 16'd3953;
    cfg.rail.rail_ahead_a          = 16'd10597;
    cfg.rail.rail_ahead_b          = 16'd15812;
    cfg.rail.rail_ahead_shift      = 2'd2;
    cfg.rail.rail_load_gain        = 16'd1676;
    cfg.rail.rail_load_offset      = CURRENT_W'(361);
    cfg.rail.rail_correct_shift    = 3'd1;
    cfg.rail.rail_bias_shift       = 3'd3;
    cfg.rail.rail_rise             = POWER_MAX;
    cfg.limit.rail_nominal_voltage  = VOLTAGE_W'(12'h6CD);
  endtask

  task automatic do_reset();
    rst_n          = 1'b0;
    t0             = 1'b0;
    sample_valid   = 1'b0;
    sample_current = '0;
    sample_voltage = '0;
    idle(3);
    cycle              = 0;
    m_level            = 0;
    m_rate             = 0;
    m_bias             = 0;
    m_innovation       = 0;
    m_innovation_valid = 0;
    m_acc              = 0;
    m_prev_sum         = 0;
    m_peak_code        = 0;
    m_frame_load       = 0;
    m_gain             = '0;
    m_offset           = '0;
    m_peak_state       = 0;
    ref_reset();
    @(negedge clk);
    rst_n = 1'b1;
    idle(1);
  endtask

  // A core that no trip may raise: unflagged, guard at 15
  task automatic quiet_cores();
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      core_alloc[lane] = '0;
      guard_level[lane] = level_t'(15);
      slow_level[lane] = '0;
    end
  endtask

  // CASES
  task automatic case_prediction();
    model_check = 1;
    for (int k = 0; k < 60; k++) begin
      to_config_phase();
      cfg.rail.rail_correct_shift = 3'($urandom_range(0, 7));
      cfg.rail.rail_bias_shift    = 3'($urandom_range(0, 7));
      cfg.rail.rail_ahead_shift   = 2'($urandom_range(0, 3));
      cfg.rail.rail_load_gain     = 16'($urandom_range(0, 4000));
      cfg.rail.rail_load_offset   = CURRENT_W'($urandom_range(0, 2000));
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        activity[lane] = ACTIVITY_W'($urandom_range(0, 300));
      end
      repeat ($urandom_range(1, 6)) begin
        idle($urandom_range(3, 70));
        send($urandom_range(0, 12000), 1740);
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          activity[lane] = ACTIVITY_W'($urandom_range(0, 1023));
        end
      end
    end
    // extreme gains and loads drive the saturation
    to_config_phase();
    cfg.rail.rail_load_gain = 16'hFFFF;
    cfg.rail.rail_model_a   = 16'hFFFF;
    activity           = '1;
    idle(600);
    to_config_phase();
    cfg_default();
    activity = '0;
    idle(20 * Frame);
    model_check = 0;
    report("prediction_model");
  endtask

  // A load step the model rings on: the peak must exceed the step's level
  task automatic case_ring();
    longint settled;
    // the saturation of the case before leaves a bias that only samples undo
    activity = '0;
    do_reset();
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) activity[lane] = ACTIVITY_W'(40);
    idle(200 * Frame);
    settled = longint'(peak);
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) activity[lane] = ACTIVITY_W'(80);
    idle(4 * Frame);
    // steady load of 8 x 80 x 1676 / 256 codes plus the offset, overshoot about a third
    check(real'(peak) > 1.25 * real'(8 * 80 * 1676 / 256 + 361) - 0.25 * real'(settled),
          $sformatf("peak %0d shows no overshoot after a step from %0d", peak, settled));
    activity = '0;
    report("load_step_ring");
  endtask

  // Waits until the given frame phase, just after its rising edge
  task automatic to_phase(int unsigned target);
    do begin
      @(posedge clk);
      #1;
    end while (u_dut.u_model.phase_q != 5'(target));
  endtask

  // Flagged cores with a guaranteed portion of the given watts and guard level 10
  task automatic flag_cores(int unsigned first, int unsigned last, int unsigned budget_watts,
                            int unsigned guaranteed_watts);
    for (int lane = first; lane <= last; lane++) begin
      core_alloc[lane].budget     = power_t'(budget_watts << POWER_FRAC);
      core_alloc[lane].guaranteed = power_t'(guaranteed_watts << POWER_FRAC);
      core_alloc[lane].above      = 1'b1;
      guard_level[lane]           = level_t'(10);
    end
  endtask

  // A settled model on a steady load, with the limit out of reach
  task automatic settle_model();
    cfg.limit.rail_current_limit[1] = '1;
    do_reset();
    trip_check = 1;
    idle(320 * Frame);
  endtask

  task automatic set_limit(int unsigned code);
    to_config_phase();
    cfg.limit.rail_current_limit[1] = CURRENT_W'(code);
  endtask

  // All eight cores step in the same frame. One evaluation raises as many of
  // them as the predicted excess needs, and a raised core falls to the load
  // of its guaranteed portion, as a core at its keep level would.
  int unsigned keep_activity;
  bit          plant_on;

  always @(posedge clk) begin
    #2;
    if (plant_on) begin
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        if (trip_level[lane] != '0) activity[lane] = ACTIVITY_W'(keep_activity);
      end
    end
  end

  task automatic case_step_all();
    int unsigned trips_before;
    int unsigned guards_before;
    int unsigned raises_before;
    int unsigned raised_before;
    quiet_cores();
    flag_cores(0, 7, 10, 2);
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) activity[lane] = ACTIVITY_W'(40);
    // 40 x 32 x 1676 / 2^10 + 361 = 2456 eighths, 1043 at 0.85 V against a guaranteed 512
    keep_activity = 16;
    settle_model();
    set_limit(80 << CURRENT_FRAC);
    trips_before = trip_count;
    idle(4 * Frame);
    check(trip_count == trips_before, "trip before the step");

    trips_before  = trip_count;
    guards_before = guard_count;
    raises_before = r_first_raises;
    raised_before = r_raised_cores;
    plant_on      = 1;
    to_phase(Frame - 1);
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) activity[lane] = ACTIVITY_W'(100);
    // the step fills the next frame, which the evaluation a frame later sees
    idle(2 * Frame + 2);
    check(trip_count == trips_before + 1, $sformatf(
          "%0d trips by the first evaluation that sees the step", trip_count - trips_before));
    check(trip_level[0] == 4'd9 && trip_level[1] == 4'd9 && trip_level[2] == 4'd9 &&
          trip_level[3] == 4'd0, $sformatf("answer to the step %p", trip_level));
    idle(20 * Frame);
    check(trip_count == trips_before + 1 && guard_count == guards_before, $sformatf(
          "%0d raises and %0d escalations for one step", trip_count - trips_before,
          guard_count - guards_before));
    check(r_first_raises == raises_before + 1 && r_raised_cores == raised_before + 3, $sformatf(
          "reference: %0d raises of %0d cores", r_first_raises - raises_before,
          r_raised_cores - raised_before));
    check(peak <= cfg.limit.rail_current_limit[1], $sformatf("prediction %0d still over", peak));
    plant_on = 0;
    activity = '0;
    report("step_all_cores");
  endtask

  // Lane 3 has the larger budget excess from the allocation but little load.
  // Lane 5 has the smaller budget excess and changed to a heavy load, so its
  // live excess is the larger, and it alone is raised for a small excess.
  task automatic case_rank_live();
    quiet_cores();
    flag_cores(3, 3, 12, 2);
    flag_cores(5, 5, 4, 2);
    activity    = '0;
    activity[3] = ACTIVITY_W'(10);
    activity[5] = ACTIVITY_W'(120);
    settle_model();
    // the settled drive is 1212 codes
    set_limit(1150);
    idle(Frame);
    check(trip_level[5] == 4'd9 && trip_level[3] == 4'd0, $sformatf(
          "first raise %p, expected lane 5 only", trip_level));
    idle(2 * Frame);
    check(trip_level[3] == 4'd9, "lane 3 not raised by the next evaluation");
    set_limit(16'hFFFF);
    idle(2 * Frame);
    activity = '0;
    report("rank_by_live_excess");
  endtask

  // Every flagged core is at its keep level. Lanes 0 to 3 draw above their
  // guaranteed portions by the live measure and go up to 15 first, then
  // lanes 4 to 7, which draw less, follow.
  task automatic case_escalation_order();
    int unsigned steps;
    int          group_a[$];
    int          group_b[$];
    quiet_cores();
    flag_cores(0, 3, 6, 1);
    flag_cores(4, 7, 6, 4);
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) slow_level[lane] = level_t'(9);
    activity = '0;
    for (int lane = 0; lane < 4; lane++) activity[lane] = ACTIVITY_W'(80);
    settle_model();
    set_limit(1000);
    steps = 0;
    while (steps < 12) begin
      int unsigned breaks;
      breaks = guard_count;
      idle(Frame);
      if (guard_count != breaks) begin
        group_a.push_back(int'(trip_level[0]));
        group_b.push_back(int'(trip_level[4]));
        for (int lane = 1; lane < 4; lane++) begin
          check(trip_level[lane] == trip_level[0] && trip_level[lane+4] == trip_level[4],
                "levels differ within a group");
        end
      end
      steps++;
    end
    // TRIP_LEVEL 6 and TRIP_STEP 4
    check(group_a.size() == 6, $sformatf("%0d escalations in 12 frames", group_a.size()));
    if (group_a.size() == 6) begin
      check(group_a[0] == 6 && group_a[1] == 10 && group_a[2] == 14 && group_a[3] == 15 &&
            group_a[4] == 15 && group_a[5] == 15, $sformatf("live-above levels %p", group_a));
      check(group_b[0] == 0 && group_b[1] == 0 && group_b[2] == 0 && group_b[3] == 0 &&
            group_b[4] == 6 && group_b[5] == 10, $sformatf("other levels %p", group_b));
    end
    set_limit(16'hFFFF);
    idle(2 * Frame);
    check(trip_level == '0, "trip levels not released");
    activity = '0;
    report("escalation_order");
  endtask

  // A prediction trip raises every flagged core. The limit then moves above
  // the prediction, and a sample over it arrives before the settle
  // evaluation, which must leave the sample trip pending for the evaluation
  // after it. That one escalates, with no candidate left.
  task automatic case_sample_in_settle();
    int unsigned trips;
    int unsigned guards;
    quiet_cores();
    flag_cores(0, 7, 10, 2);
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) activity[lane] = ACTIVITY_W'(40);
    settle_model();
    trips  = trip_count;
    guards = guard_count;
    // the limit moves ahead of phase 25, where the forecast excess takes it
    to_phase(20);
    cfg.limit.rail_current_limit[1] = CURRENT_W'(1000);
    idle(15);
    check(trip_count == trips + 1 && trip_level[7] == 4'd9, "no first-stage raise of every core");
    cfg.limit.rail_current_limit[1] = CURRENT_W'(6000);
    send(6100, 1740);
    idle(Frame);
    check(trip_count == trips + 1 && trip_level[0] == 4'd9, "settle evaluation acted or released");
    idle(Frame);
    check(trip_count == trips + 2 && guard_count == guards + 1, $sformatf(
          "%0d trips and %0d escalations after the settle evaluation, expected 2 and 1",
          trip_count - trips, guard_count - guards));
    check(peak < 6000, "the prediction reached the limit, so the case did not isolate the sample");
    to_config_phase();
    cfg_default();
    idle(4 * Frame);
    activity = '0;
    report("sample_trip_kept_over_settle");
  endtask

  // With a model that sees no load, samples over the limit trip once per
  // excursion, and a sample at the limit arms the trip again.
  task automatic case_sample_trip();
    int unsigned limit;
    int unsigned trips;
    quiet_cores();
    activity = '0;
    cfg_default();
    do_reset();
    trip_check                = 1;
    cfg.rail.rail_load_gain        = '0;
    cfg.rail.rail_load_offset      = '0;
    cfg.rail.rail_correct_shift    = 3'd7;
    cfg.rail.rail_bias_shift       = 3'd7;
    limit                     = cfg.limit.rail_current_limit[1];
    idle(4 * Frame);
    trips = trip_count;
    send(limit + 50, 1740);
    idle(2 * Frame + 4);
    check(trip_count == trips + 1, "no trip on the first sample over the limit");
    for (int k = 0; k < 4; k++) begin
      send(limit + 60 + k, 1740);
      idle(2 * Frame - 2);
    end
    check(trip_count == trips + 1, $sformatf(
          "%0d trips in one excursion", trip_count - trips));
    send(limit, 1740);
    idle(2 * Frame - 2);
    check(trip_count == trips + 1, "trip on a sample at the limit");
    send(limit + 1, 1740);
    idle(2 * Frame + 4);
    check(trip_count == trips + 2, "no trip after the trip was armed again");
    check(peak < limit, "the prediction reached the limit, so the case did not isolate samples");
    cfg_default();
    idle(4 * Frame);
    report("sample_trip_per_excursion");
  endtask

  // With a model that sees no load and corrects fully on each sample, the
  // first sample over the limit trips once. The later samples of the
  // excursion neither escalate, because the forecast ahead stays under the
  // limit, nor release the levels, because the last sample is over.
  task automatic case_forecast_escalation();
    int unsigned limit;
    int unsigned trips;
    int unsigned guards;
    int unsigned holds;
    quiet_cores();
    activity = '0;
    cfg_default();
    do_reset();
    trip_check             = 1;
    cfg.rail.rail_load_gain     = '0;
    cfg.rail.rail_load_offset   = '0;
    cfg.rail.rail_correct_shift = 3'd0;
    cfg.rail.rail_bias_shift    = 3'd7;
    limit                  = cfg.limit.rail_current_limit[1];
    idle(4 * Frame);
    trips  = trip_count;
    guards = guard_count;
    holds  = r_holds;
    send(limit + 50, 1740);
    idle(2 * Frame + 4);
    check(trip_count == trips + 1 && guard_count == guards + 1,
          "no escalation on the first sample over the limit with no candidate");
    for (int k = 0; k < 6; k++) begin
      send(limit + 200 + 40 * k, 1740);
      idle(2 * Frame - 2);
      check(peak < limit, $sformatf("forecast %0d over the limit %0d", peak, limit));
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        check(trip_level[lane] == cfg.rail.trip_level, $sformatf(
              "lane %0d trip level %0d while the last sample is over", lane, trip_level[lane]));
      end
    end
    check(trip_count == trips + 1 && guard_count == guards + 1, $sformatf(
          "%0d trips and %0d escalations in one excursion with the forecast under the limit",
          trip_count - trips, guard_count - guards));
    check(r_holds >= holds + 4, $sformatf("%0d evaluations held the levels", r_holds - holds));
    send(limit - 10, 1740);
    idle(2 * Frame + 4);
    check(trip_level == '0, "trip levels kept after a sample under the limit");
    cfg_default();
    idle(4 * Frame);
    report("escalation_on_forecast");
  endtask

  // Lane 3 draws more than lane 5 and has the larger guaranteed portion.
  // At 0.85 V its live excess in power is the larger, at 0.60 V lane 5's is,
  // so a commit of RAIL_NOMINAL_VOLTAGE changes which one a small excess
  // raises. Lane 6 is live-above at 0.85 V only.
  task automatic case_rank_voltage();
    quiet_cores();
    for (int lane = 3; lane <= 6; lane++) begin
      if (lane != 4) begin
        core_alloc[lane].budget = power_t'(4 << POWER_FRAC);
        core_alloc[lane].above  = 1'b1;
        guard_level[lane]       = level_t'(10);
      end
    end
    core_alloc[3].guaranteed = power_t'(636);
    core_alloc[5].guaranteed = power_t'(256);
    core_alloc[6].guaranteed = power_t'(900);
    activity                 = '0;
    activity[3]              = ACTIVITY_W'(60);
    activity[5]              = ACTIVITY_W'(40);
    activity[6]              = ACTIVITY_W'(40);
    settle_model();
    check(live_above[3] && live_above[5] && live_above[6], $sformatf(
          "live-above %b at 0.85 V", live_above));
    // the settled drive is 1277 codes
    set_limit(1260);
    idle(Frame);
    check(trip_level[3] == 4'd9 && trip_level[5] == 4'd0 && trip_level[6] == 4'd0, $sformatf(
          "first raise at 0.85 V %p, expected lane 3 only", trip_level));
    set_limit(16'hFFFF);
    idle(2 * Frame);
    to_config_phase();
    cfg.limit.rail_nominal_voltage = VOLTAGE_W'(1229);
    idle(2 * Frame);
    check(live_above[3] && live_above[5] && !live_above[6], $sformatf(
          "live-above %b at 0.60 V", live_above));
    set_limit(1260);
    idle(Frame);
    check(trip_level[5] == 4'd9 && trip_level[3] == 4'd0 && trip_level[6] == 4'd0, $sformatf(
          "first raise at 0.60 V %p, expected lane 5 only", trip_level));
    set_limit(16'hFFFF);
    idle(2 * Frame);
    to_config_phase();
    cfg_default();
    activity = '0;
    idle(4 * Frame);
    report("rank_after_voltage_change");
  endtask

  // NOMINAL DIE
  // Power of one count a cycle of each e at 0.85 V, and the mixes
  localparam real NominalVoltage = 0.85;
  localparam real NominalLeakage = 0.6;
  localparam real EventPower[NUM_EVENTS] = '{
      1.10, 0.30, 0.55, 0.45, 0.90, 0.90, 0.90, 0.90,
      0.20, 0.70, 1.30, 0.75, 0.60, 0.95, 0.30, 0.10
  };

  function automatic real standard_mix(int e);
    case (e)
      0: return 1.0;
      1: return 0.50;
      2: return 0.30;
      3, 8: return 0.15;
      10: return 0.02;
      11: return 0.10;
      13: return 0.01;
      15: return 0.0;
      default: return 0.05;
    endcase
  endfunction

  function automatic real vector_mix(int e);
    return (e >= 4 && e < 8) ? 0.70 : standard_mix(e);
  endfunction

  function automatic real virus_mix(int e);
    if (e == 0) return 1.0;
    return (e < 15) ? 0.55 : 0.0;
  endfunction

  function automatic longint round_half_up(real value);
    return longint'($floor(value + 0.5 + 1.0e-9));
  endfunction

  // Every rail register at reset against the nominal die, then the reset
  // model's prediction for eight cores of a heavy standard mix and of the
  // virus against the die's current.
  task automatic case_reset_values();
    real vector_power;
    real virus_power;
    real heavy_power;
    real mix_weight;
    real die_current;
    longint budget_max;
    int unsigned trips;
    virus_power  = 0.0;
    vector_power = 0.0;
    heavy_power  = 0.0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      check(longint'(reset_cfg.estimator.blame_weight[e]) == round_half_up(10.0 * EventPower[e]),
            $sformatf("BLAME_WEIGHT[%0d] %0d", e, reset_cfg.estimator.blame_weight[e]));
      virus_power  += EventPower[e] * virus_mix(e);
      vector_power += EventPower[e] * vector_mix(e);
      heavy_power  += EventPower[e] * standard_mix(e);
    end
    check(longint'(reset_cfg.rail.rail_load_gain) == round_half_up(0.1 / NominalVoltage * 64.0 * 256.0),
          $sformatf("RAIL_LOAD_GAIN %0d", reset_cfg.rail.rail_load_gain));
    check(longint'(reset_cfg.rail.rail_load_offset) ==
          round_half_up(8.0 * NominalLeakage / NominalVoltage * 64.0),
          $sformatf("RAIL_LOAD_OFFSET %0d", reset_cfg.rail.rail_load_offset));
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      check(longint'(reset_cfg.limit.rail_current_limit[rail]) == 64 * round_half_up(
            (8.0 * 3.0 * vector_power + 8.0 * NominalLeakage) / NominalVoltage),
            $sformatf("RAIL_CURRENT_LIMIT[%0d] %0d", rail, reset_cfg.limit.rail_current_limit[rail]));
    end
    check(longint'(reset_cfg.rail.rail_margin) == longint'(reset_cfg.limit.rail_current_limit[0]) / 10,
          $sformatf("RAIL_MARGIN %0d", reset_cfg.rail.rail_margin));
    check(reset_cfg.limit.rail_nominal_voltage == VOLTAGE_W'(12'h6CD), "RAIL_NOMINAL_VOLTAGE");
    budget_max = (longint'(reset_cfg.limit.rail_current_limit[0]) * longint'(12'h6CD)) >>>
                 RAIL_POWER_SHIFT;
    check(longint'(reset_cfg.rail.rail_budget_max) == budget_max, $sformatf(
          "RAIL_BUDGET_MAX %0d expected %0d", reset_cfg.rail.rail_budget_max, budget_max));
    check(longint'(reset_cfg.rail.rail_rise) == budget_max / 4, $sformatf(
          "RAIL_RISE %0d", reset_cfg.rail.rail_rise));
    // a 2,000-cycle ring with damping 0.3, steps of 32 and 128 cycles
    check(longint'(reset_cfg.rail.rail_model_a) == round_half_up(
          (2.0 * 3.14159265358979 * 32.0 / 2000.0) ** 2 * 65536.0), "RAIL_MODEL_A");
    check(longint'(reset_cfg.rail.rail_model_b) == round_half_up(
          4.0 * 3.14159265358979 * 0.3 * 32.0 / 2000.0 * 65536.0), "RAIL_MODEL_B");
    check(longint'(reset_cfg.rail.rail_ahead_a) == round_half_up(
          (2.0 * 3.14159265358979 * 128.0 / 2000.0) ** 2 * 65536.0), "RAIL_AHEAD_A");
    check(longint'(reset_cfg.rail.rail_ahead_b) == round_half_up(
          4.0 * 3.14159265358979 * 0.3 * 128.0 / 2000.0 * 65536.0), "RAIL_AHEAD_B");
    check(reset_cfg.rail.rail_ahead_shift == 2'd2, "RAIL_AHEAD_SHIFT");
    report("reset_registers");

    // eight cores at 2.4 instructions a cycle of the standard mix
    quiet_cores();
    cfg = reset_cfg;
    do_reset();
    cfg = reset_cfg;
    trip_check  = 1;
    model_check = 1;
    mix_weight  = 0.0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      mix_weight += real'(reset_cfg.estimator.blame_weight[e]) * standard_mix(e);
    end
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      activity[lane] = ACTIVITY_W'(round_half_up(2.4 * mix_weight));
    end
    idle(320 * Frame);
    die_current = 8.0 * (2.4 * heavy_power + NominalLeakage) / NominalVoltage * 64.0;
    check(real'(peak) > 0.98 * die_current && real'(peak) < 1.02 * die_current, $sformatf(
          "heavy standard mix predicted at %0d codes against the die's %0.1f", peak, die_current));
    check(real'(peak) < real'(reset_cfg.limit.rail_current_limit[1] - reset_cfg.rail.rail_margin),
          "heavy standard mix over the setpoint");

    // the virus: 2.9 instructions a cycle, trips on the forecast
    mix_weight = 0.0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      mix_weight += real'(reset_cfg.estimator.blame_weight[e]) * virus_mix(e);
    end
    trips = trip_count;
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      activity[lane] = ACTIVITY_W'(round_half_up(2.9 * mix_weight));
    end
    idle(4 * Frame);
    check(trip_count > trips, "no trip on a virus at the reset values");
    idle(316 * Frame);
    die_current = 8.0 * (2.9 * virus_power + NominalLeakage) / NominalVoltage * 64.0;
    check(real'(peak) > 0.98 * die_current && real'(peak) < 1.02 * die_current, $sformatf(
          "virus predicted at %0d codes against the die's %0.1f", peak, die_current));
    model_check = 0;
    activity = '0;
    quiet_cores();
    to_config_phase();
    cfg_default();
    idle(4 * Frame);
    report("reset_values_model");
  endtask

  // Pulses come from the evaluation phase only, and a guard break always
  // comes with a trip.
  int unsigned trip_count;
  int unsigned guard_count;
  always @(posedge clk) begin
    if (rst_n) begin
      if (trip) trip_count++;
      if (guard) begin
        guard_count++;
        if (!trip) begin
          errors++;
          $display("  guard pulse without a trip at cycle %0d", cycle);
        end
      end
    end
  end

  // PI reference of the rail loop
  longint m_integral;

  function automatic longint pi_step(longint error, bit up_en, longint out_max);
    longint sum;
    longint out;
    sum = (up_en || error < 0) ? m_integral + longint'(cfg.rail.rail_ki) * error : m_integral;
    if (sum < 0) sum = 0;
    if (sum > (out_max <<< PI_GAIN_FRAC)) sum = out_max <<< PI_GAIN_FRAC;
    m_integral = sum;
    out = (sum + longint'(cfg.rail.rail_kp) * error + (1 << (PI_GAIN_FRAC - 1))) >>> PI_GAIN_FRAC;
    if (out < 0) out = 0;
    if (out > out_max) out = out_max;
    return out;
  endfunction

  task automatic loop_sample(int unsigned current, bit up_en);
    longint setpoint;
    longint error;
    longint reach;
    longint expected;
    setpoint = longint'(cfg.limit.rail_current_limit[1]) - longint'(cfg.rail.rail_margin);
    if (setpoint < 0) setpoint = 0;
    error = ((setpoint - longint'(current)) * 1740) >>> RAIL_POWER_SHIFT;
    reach = longint'(rail_power) + ((error < 0) ? error : longint'(cfg.rail.rail_rise));
    if (reach < 0) reach = 0;
    if (reach > longint'(cfg.rail.rail_budget_max)) reach = longint'(cfg.rail.rail_budget_max);
    expected = pi_step(error, up_en, reach);
    send(current, 1740);
    idle(LatBudget);
    check(longint'(budget) == expected, $sformatf(
          "budget %0d expected %0d for current %0d", budget, expected, current));
    idle(20);
  endtask

  task automatic pulse_t0();
    @(posedge clk);
    #1;
    t0 = 1'b1;
    @(posedge clk);
    #1;
    t0 = 1'b0;
  endtask

  // Setpoint under the limit, clamp at the rail power plus the rise or, over
  // the setpoint, at the setpoint power, and upward integration only for a
  // rail cut with no trip in this interval or the four before it.
  task automatic case_loop();
    int unsigned limit;
    quiet_cores();
    activity = '0;
    limit    = cfg.limit.rail_current_limit[1];
    do_reset();
    m_integral       = longint'(POWER_MAX) <<< PI_GAIN_FRAC;
    cfg.rail.rail_margin  = CURRENT_W'(10 << CURRENT_FRAC);
    cfg.rail.rail_rise    = power_t'(8 << POWER_FRAC);
    rail_power       = power_t'(60 << POWER_FRAC);
    rail_limited     = 1'b1;
    withheld         = 1'b0;
    dropout          = 1'b0;
    // over the setpoint but under the limit pulls the budget down
    for (int k = 0; k < 6; k++) loop_sample(limit - (5 << CURRENT_FRAC), 1'b1);
    // under the setpoint it climbs back, up to the rail power plus the rise
    for (int k = 0; k < 20; k++) loop_sample(limit - (40 << CURRENT_FRAC), 1'b1);
    check(budget == power_t'(68 << POWER_FRAC), $sformatf("budget %0d not at the clamp", budget));
    // a ceiling under the rail power plus the rise takes over, also at the edge
    // and with a rise that overflows the power format
    cfg.rail.rail_budget_max = power_t'(64 << POWER_FRAC);
    for (int k = 0; k < 4; k++) loop_sample(limit - (40 << CURRENT_FRAC), 1'b1);
    check(budget == power_t'(64 << POWER_FRAC), $sformatf("budget %0d not at the ceiling", budget));
    cfg.rail.rail_budget_max = power_t'(68 << POWER_FRAC);
    for (int k = 0; k < 2; k++) loop_sample(limit - (40 << CURRENT_FRAC), 1'b1);
    cfg.rail.rail_rise = POWER_MAX;
    for (int k = 0; k < 2; k++) loop_sample(limit - (40 << CURRENT_FRAC), 1'b1);
    // with no ceiling and no rise, a sample over the setpoint clamps the
    // budget at the setpoint power of its voltage at once
    cfg.rail.rail_budget_max = POWER_MAX;
    for (int k = 0; k < 4; k++) loop_sample(limit - (15 << CURRENT_FRAC), 1'b1);
    loop_sample(limit - (8 << CURRENT_FRAC), 1'b1);
    check(longint'(budget) <= longint'(rail_power) - ((longint'(2 << CURRENT_FRAC) * 1740) >>>
                                                      RAIL_POWER_SHIFT), $sformatf(
          "budget %0d not at the setpoint power", budget));
    cfg.rail.rail_budget_max = power_t'(120 << POWER_FRAC);
    cfg.rail.rail_rise       = power_t'(8 << POWER_FRAC);
    // withheld or not cut, it holds
    withheld = 1'b1;
    for (int k = 0; k < 3; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
    withheld     = 1'b0;
    rail_limited = 1'b0;
    rail_power   = power_t'(90 << POWER_FRAC);
    for (int k = 0; k < 3; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
    rail_limited = 1'b1;
    for (int k = 0; k < 3; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b1);
    // a trip holds upward integration for this interval and the four after it
    pulse_t0();
    trip_count = 0;
    loop_sample(limit + 100, 1'b0);
    idle(2 * Frame);
    check(trip_count > 0, "no trip on an over-limit sample");
    for (int k = 0; k < 2; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
    for (int interval = 0; interval < 4; interval++) begin
      pulse_t0();
      for (int k = 0; k < 2; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
    end
    pulse_t0();
    for (int k = 0; k < 2; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b1);
    // a dropped-out rail holds its budget
    dropout = 1'b1;
    begin
      power_t held;
      held = budget;
      send(limit + 2000, 1740);
      idle(20);
      check(budget == held, "budget moved while dropped out");
    end
    dropout = 1'b0;
    report("rail_loop");
  endtask

  // MAIN
  initial begin
    void'($urandom(Seed));
    cycle        = 0;
    errors       = 0;
    checks       = 0;
    failed_cases = 0;
    trip_count   = 0;
    guard_count  = 0;
    model_check  = 0;
    withheld     = 1'b0;
    rail_limited = 1'b0;
    rail_power   = '0;
    dropout      = 1'b0;
    activity     = '0;
    quiet_cores();
    cfg_default();
    do_reset();

    trip_check   = 1;
    plant_on     = 0;
    case_prediction();
    case_ring();
    case_step_all();
    case_rank_live();
    case_escalation_order();
    case_sample_trip();
    case_sample_in_settle();
    case_forecast_escalation();
    case_rank_voltage();
    case_loop();
    case_reset_values();

    if (failed_cases != 0) begin
      $fatal(1, "tb_hrt_rail_guard: %0d case(s) failed", failed_cases);
    end
    $display("tb_hrt_rail_guard: all cases passed after %0d cycles", cycle);
    $finish;
  end

endmodule
