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
  logic                                              trip;
  logic                                              guard;
  logic            [     CURRENT_W-1:0]              peak;
  power_t                                            budget;

  hrt_rail_guard #(
      .RailIndex(1)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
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
      .trip_o          (trip),
      .guard_o         (guard),
      .peak_o          (peak),
      .budget_o        (budget)
  );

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
    drive = sat(sat((frame_load * longint'(cfg.rail_load_gain)) >> 5)
                + (longint'(cfg.rail_load_offset) <<< StateFrac) + m_bias);
    diff = sat(drive - m_level);
    m_rate = sat(m_rate + scaled(diff, longint'(cfg.rail_model_a))
                 - scaled(m_rate, longint'(cfg.rail_model_b)));
    if (m_innovation_valid) begin
      m_level = sat(m_level + m_rate + (m_innovation >>> cfg.rail_correct_shift));
      m_bias  = sat(m_bias + (m_innovation >>> cfg.rail_bias_shift));
    end else begin
      m_level = sat(m_level + m_rate);
    end
    m_innovation_valid = 0;
    ahead_level = m_level;
    ahead_rate  = sat(m_rate <<< cfg.rail_ahead_shift);
    diff        = sat(drive - m_level);
    peak_state  = m_level;
    for (int k = 0; k < AheadSteps; k++) begin
      ahead_rate = sat(ahead_rate + scaled(diff, longint'(cfg.rail_ahead_a))
                       - scaled(ahead_rate, longint'(cfg.rail_ahead_b)));
      ahead_level = sat(ahead_level + ahead_rate);
      diff = sat(diff - ahead_rate);
      if (ahead_level > peak_state) peak_state = ahead_level;
    end
    if (peak_state < 0) m_peak_code = 0;
    else if ((peak_state >>> StateFrac) > 65535) m_peak_code = 65535;
    else m_peak_code = peak_state >>> StateFrac;
  endfunction

  // The model follows the frame phases of the specification, read from the
  // DUT's frame counter so that the bench and the DUT share phase 0. The
  // bench changes the configuration only in phases 29 to 31.
  longint m_frame_load;
  logic [RAIL_COEF_W-1:0] m_gain;
  logic [CURRENT_W-1:0] m_offset;

  always @(negedge clk) begin
    int     phase;
    longint level_before;
    if (rst_n) begin
      phase = int'(u_dut.phase_q);
      level_before = m_level;
      if (phase == 5) model_frame(m_frame_load);
      // a new load gain or offset clears the bias at the end of the cycle
      if (cfg.rail_load_gain != m_gain || cfg.rail_load_offset != m_offset) m_bias = 0;
      m_gain   = cfg.rail_load_gain;
      m_offset = cfg.rail_load_offset;
      if (sample_valid) begin
        m_innovation = sat((longint'(sample_current) <<< StateFrac) - level_before);
        m_innovation_valid = 1;
      end
      if (phase == Frame - 1) begin
        m_frame_load = m_acc + m_prev_sum;
        m_acc = 0;
      end else begin
        m_acc += m_prev_sum;
      end
      m_prev_sum = activity_sum();
    end
  end

  always @(posedge clk) cycle++;

  // Peak output, registered at the end of the evaluation phase
  bit model_check;
  always @(negedge clk) begin
    if (rst_n && model_check && u_dut.phase_q == '0) begin
      check(longint'(peak) == m_peak_code, $sformatf(
            "peak %0d expected %0d", peak, m_peak_code));
    end
  end

  // Waits until phase 29, where the configuration may change
  task automatic to_config_phase();
    do begin
      @(posedge clk);
      #1;
    end while (u_dut.phase_q != 5'd29);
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
    cfg.rail_current_limit    = '1;
    cfg.rail_current_limit[1] = CURRENT_W'(100 << CURRENT_FRAC);
    cfg.rail_kp               = gain_t'(16'h0200);
    cfg.rail_ki               = gain_t'(16'h0100);
    cfg.rail_budget_max       = power_t'(120 << POWER_FRAC);
    cfg.trip_level            = level_t'(6);
    cfg.trip_step             = level_t'(4);
    cfg.rail_model_a          = 16'd662;
    cfg.rail_model_b          = 16'd3953;
    cfg.rail_ahead_a          = 16'd10597;
    cfg.rail_ahead_b          = 16'd15812;
    cfg.rail_ahead_shift      = 2'd2;
    cfg.rail_load_gain        = 16'd1676;
    cfg.rail_load_offset      = CURRENT_W'(361);
    cfg.rail_correct_shift    = 3'd1;
    cfg.rail_bias_shift       = 3'd3;
    cfg.rail_rise             = POWER_MAX;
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
      cfg.rail_correct_shift = 3'($urandom_range(0, 7));
      cfg.rail_bias_shift    = 3'($urandom_range(0, 7));
      cfg.rail_ahead_shift   = 2'($urandom_range(0, 3));
      cfg.rail_load_gain     = 16'($urandom_range(0, 4000));
      cfg.rail_load_offset   = CURRENT_W'($urandom_range(0, 2000));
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
    cfg.rail_load_gain = 16'hFFFF;
    cfg.rail_model_a   = 16'hFFFF;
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

  // Every evaluation over the limit raises one flagged core, largest excess
  // first, to its keep level, then skips one evaluation. The keep level is
  // one under the guard level for a core with a guaranteed portion and the
  // guard level for lane 7, which has none. With every flagged core at its
  // keep level the rail escalates and pulses the guard break.
  task automatic case_order();
    int unsigned order[$];
    int unsigned raised;
    int unsigned limit;
    quiet_cores();
    activity = '0;
    limit    = cfg.rail_current_limit[1];
    // excess of lanes: 2 and 5 equal and largest, then 6, 0 unflagged
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      core_alloc[lane].budget     = power_t'(10 << POWER_FRAC);
      core_alloc[lane].guaranteed = power_t'((lane + 2) << POWER_FRAC);
      core_alloc[lane].above      = 1'b0;
    end
    core_alloc[2].guaranteed = power_t'(1 << POWER_FRAC);
    core_alloc[5].guaranteed = power_t'(1 << POWER_FRAC);
    core_alloc[0].guaranteed = '0;
    core_alloc[7].budget = power_t'(1 << POWER_FRAC);
    core_alloc[7].guaranteed = '0;
    foreach (order[k]) order.delete(k);
    for (int lane = 2; lane < CORES_PER_RAIL; lane++) core_alloc[lane].above = 1'b1;
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) guard_level[lane] = level_t'(9 + lane % 3);
    slow_level[4] = level_t'(12);  // already past its keep level
    idle(2 * Frame);
    check(trip_level == '0, "trip levels prior any over-limit sample");

    // hold the rail over its limit with a sample every 64 cycles
    raised = 0;
    for (int k = 0; k < 40 && raised == 0; k++) begin
      level_t [CORES_PER_RAIL-1:0] prior;
      int unsigned                 breaks;
      prior  = trip_level;
      breaks = guard_count;
      send(limit + 50, 1740);
      idle(Frame - 2);
      if (guard_count != breaks) begin
        raised = 1;
        continue;
      end
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        if (trip_level[lane] != prior[lane] && prior[lane] == '0) begin
          order.push_back(lane);
          check(trip_level[lane] == guard_level[lane] - ((lane == 7) ? 0 : 1), $sformatf(
                "lane %0d raised to %0d, guard %0d", lane, trip_level[lane], guard_level[lane]));
        end
      end
    end
    check(order.size() == 5, $sformatf("%0d first-stage raises, expected 5", order.size()));
    if (order.size() == 5) begin
      check(order[0] == 2 && order[1] == 5 && order[2] == 3 && order[3] == 6 && order[4] == 7,
            $sformatf("order %p", order));
    end
    check(raised == 1, "no escalation after the last flagged core reached its keep level");
    check(trip_level[0] == cfg.trip_level && trip_level[1] == cfg.trip_level &&
          trip_level[4] == cfg.trip_level, "first escalation not at TRIP_LEVEL");

    // the next escalation adds TRIP_STEP
    begin
      int unsigned breaks;
      breaks = guard_count;
      for (int k = 0; k < 6 && guard_count == breaks; k++) begin
        send(limit + 50, 1740);
        idle(Frame - 2);
      end
    end
    check(trip_level[0] == cfg.trip_level + cfg.trip_step && trip_level[2] == guard_level[2] - 1,
          "second escalation not at TRIP_LEVEL + TRIP_STEP");

    // release on an evaluation at or under the limit with a low prediction
    m_level = 0;
    send(0, 1740);
    idle(2 * Frame);
    send(0, 1740);
    idle(2 * Frame);
    check(trip_level == '0, "trip levels not released");
    report("shared_resource_order");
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
    sum = (up_en || error < 0) ? m_integral + longint'(cfg.rail_ki) * error : m_integral;
    if (sum < 0) sum = 0;
    if (sum > (out_max <<< PI_GAIN_FRAC)) sum = out_max <<< PI_GAIN_FRAC;
    m_integral = sum;
    out = (sum + longint'(cfg.rail_kp) * error + (1 << (PI_GAIN_FRAC - 1))) >>> PI_GAIN_FRAC;
    if (out < 0) out = 0;
    if (out > out_max) out = out_max;
    return out;
  endfunction

  task automatic loop_sample(int unsigned current, bit up_en);
    longint setpoint;
    longint error;
    longint reach;
    longint expected;
    setpoint = longint'(cfg.rail_current_limit[1]) - longint'(cfg.rail_margin);
    if (setpoint < 0) setpoint = 0;
    error = ((setpoint - longint'(current)) * 1740) >>> RAIL_POWER_SHIFT;
    reach = longint'(rail_power) + longint'(cfg.rail_rise);
    if (reach > longint'(cfg.rail_budget_max)) reach = longint'(cfg.rail_budget_max);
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

  // Setpoint under the limit, clamp at the rail power plus the rise, and
  // upward integration only for a rail cut with no trip in this interval
  // or the one prior.
  task automatic case_loop();
    int unsigned limit;
    quiet_cores();
    activity = '0;
    limit    = cfg.rail_current_limit[1];
    do_reset();
    m_integral       = longint'(POWER_MAX) <<< PI_GAIN_FRAC;
    cfg.rail_margin  = CURRENT_W'(10 << CURRENT_FRAC);
    cfg.rail_rise    = power_t'(8 << POWER_FRAC);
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
    cfg.rail_budget_max = power_t'(64 << POWER_FRAC);
    for (int k = 0; k < 4; k++) loop_sample(limit - (40 << CURRENT_FRAC), 1'b1);
    check(budget == power_t'(64 << POWER_FRAC), $sformatf("budget %0d not at the ceiling", budget));
    cfg.rail_budget_max = power_t'(68 << POWER_FRAC);
    for (int k = 0; k < 2; k++) loop_sample(limit - (40 << CURRENT_FRAC), 1'b1);
    cfg.rail_rise = POWER_MAX;
    for (int k = 0; k < 2; k++) loop_sample(limit - (40 << CURRENT_FRAC), 1'b1);
    cfg.rail_budget_max = power_t'(120 << POWER_FRAC);
    cfg.rail_rise       = power_t'(8 << POWER_FRAC);
    // withheld or not cut, it holds
    withheld = 1'b1;
    for (int k = 0; k < 3; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
    withheld     = 1'b0;
    rail_limited = 1'b0;
    rail_power   = power_t'(90 << POWER_FRAC);
    for (int k = 0; k < 3; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
    rail_limited = 1'b1;
    for (int k = 0; k < 3; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b1);
    // a trip holds upward integration for this interval and the next
    pulse_t0();
    trip_count = 0;
    loop_sample(limit + 100, 1'b0);
    idle(2 * Frame);
    check(trip_count > 0, "no trip on an over-limit sample");
    for (int k = 0; k < 2; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
    pulse_t0();
    for (int k = 0; k < 2; k++) loop_sample(limit - (60 << CURRENT_FRAC), 1'b0);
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

    case_prediction();
    case_ring();
    case_order();
    case_loop();

    if (failed_cases != 0) begin
      $fatal(1, "tb_hrt_rail_guard: %0d case(s) failed", failed_cases);
    end
    $display("tb_hrt_rail_guard: all cases passed after %0d cycles", cycle);
    $finish;
  end

endmodule
