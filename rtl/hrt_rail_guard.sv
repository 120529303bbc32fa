// Rail current guard: regulator current prediction, shared-resource trip and rail loop.
module hrt_rail_guard
  import hrt_pkg::*;
#(
    parameter type         cfg_t     = hrt_cfg_t,
    parameter int unsigned RailIndex = 0
) (
    input  logic                                                 clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the rail fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                 cfg_i,
    input  hrt_core_alloc_t [CORES_PER_RAIL-1:0]                 core_alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 t0_i,
    input  logic                                                 sample_valid_i,  // port register
    input  logic            [     CURRENT_W-1:0]                 sample_current_i,
    input  logic            [     VOLTAGE_W-1:0]                 sample_voltage_i,
    input  logic                                                 dropout_i,
    input  power_t                                               rail_power_i,
    input  logic                                                 withheld_i,
    input  logic                                                 rail_limited_i,
    input  logic            [CORES_PER_RAIL-1:0][ACTIVITY_W-1:0] activity_i,
    input  level_t          [CORES_PER_RAIL-1:0]                 guard_level_i,
    input  level_t          [CORES_PER_RAIL-1:0]                 slow_level_i,
    output level_t          [CORES_PER_RAIL-1:0]                 trip_level_o,
    output logic                                                 trip_o,
    output logic                                                 guard_o,
    output logic            [     CURRENT_W-1:0]                 peak_o,
    output power_t                                               budget_o
);

  // FORMATS
  // Model currents carry StateFrac fraction bits of the current code. The
  // multiplier operands drop to OperandFrac fraction bits to keep them narrow.
  localparam int unsigned FrameCycles = 32;
  localparam int unsigned FrameShift = $clog2(FrameCycles);
  localparam int unsigned AheadSteps = 8;
  localparam int unsigned StateFrac = 8;
  localparam int unsigned StateWidth = CURRENT_W + StateFrac + 2;
  localparam int unsigned GuardBits = 8;
  localparam int unsigned OperandFrac = 4;
  localparam int unsigned OperandWidth = StateWidth - StateFrac + OperandFrac;
  localparam int unsigned CoefFrac = 16;
  localparam int unsigned CoefProductWidth = OperandWidth + RAIL_COEF_W + 1;
  localparam int unsigned CoefShift = OperandFrac + CoefFrac - StateFrac;
  localparam int unsigned LoadGainFrac = 8;
  localparam int unsigned ActivitySumWidth = ACTIVITY_W + $clog2(CORES_PER_RAIL);
  localparam int unsigned LoadWidth = ActivitySumWidth + FrameShift;
  localparam int unsigned LoadProductWidth = LoadWidth + RAIL_COEF_W;
  localparam int unsigned LoadShift = LoadGainFrac + FrameShift - StateFrac;
  localparam int unsigned LaneWidth = $clog2(CORES_PER_RAIL);
  localparam int unsigned MarginWidth = CURRENT_W + 1;
  localparam int unsigned ErrorWidth = POWER_W + 1;
  localparam int unsigned ErrorProductWidth = MarginWidth + VOLTAGE_W + 1;

  // Frame phases of the model step and the look-ahead
  localparam int unsigned PhaseProduct = 0;
  localparam int unsigned PhaseDrive = 1;
  localparam int unsigned PhaseDiff = 2;
  localparam int unsigned PhaseMultiply = 3;
  localparam int unsigned PhaseRate = 4;
  localparam int unsigned PhaseLevel = 5;
  localparam int unsigned PhaseAhead = 6;
  localparam int unsigned PhaseAheadLast = PhaseAhead + 3 * AheadSteps;
  localparam int unsigned PhaseEvaluate = FrameCycles - 1;

  typedef logic signed [StateWidth-1:0] state_t;
  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [CoefProductWidth-1:0] coef_product_t;
  typedef logic [FrameShift-1:0] phase_t;
  typedef logic [LaneWidth-1:0] lane_t;

  typedef struct packed {
    logic   valid;
    power_t excess;
    lane_t  lane;
  } pick_t;

  localparam state_t StateMax = {1'b0, {(StateWidth - 1) {1'b1}}};
  localparam state_t StateMin = {1'b1, {(StateWidth - 1) {1'b0}}};

  // ARITHMETIC
  typedef logic signed [StateWidth+GuardBits-1:0] wide_t;

  function automatic state_t saturate(wide_t value);
    if (value > wide_t'(StateMax)) begin
      return StateMax;
    end
    if (value < wide_t'(StateMin)) begin
      return StateMin;
    end
    return value[StateWidth-1:0];
  endfunction

  function automatic state_t add3(state_t a, state_t b, state_t c);
    return saturate(wide_t'(a) + wide_t'(b) + wide_t'(c));
  endfunction

  // Subtracts in the wide format, because negating the most negative state wraps
  function automatic state_t step3(state_t a, state_t b, state_t c);
    return saturate(wide_t'(a) + wide_t'(b) - wide_t'(c));
  endfunction

  function automatic operand_t narrow(state_t value);
    return operand_t'(value >>> (StateFrac - OperandFrac));
  endfunction

  function automatic state_t widen(coef_product_t product);
    return saturate(wide_t'(product >>> CoefShift));
  endfunction

  function automatic pick_t better(pick_t low, pick_t high);
    if (high.valid && (!low.valid || high.excess > low.excess)) begin
      return high;
    end
    return low;
  endfunction

  // FRAME
  phase_t phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // LIVE LOAD
  logic [ActivitySumWidth-1:0] activity_sum;
  logic [ActivitySumWidth-1:0] activity_sum_q;
  logic [       LoadWidth-1:0] load_acc_q;
  logic [       LoadWidth-1:0] frame_load_q;

  always_comb begin
    activity_sum = '0;
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      activity_sum += ActivitySumWidth'(activity_i[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      activity_sum_q <= '0;
      load_acc_q     <= '0;
      frame_load_q   <= '0;
    end else begin
      activity_sum_q <= activity_sum;
      if (phase_q == phase_t'(FrameCycles - 1)) begin
        frame_load_q <= load_acc_q + LoadWidth'(activity_sum_q);
        load_acc_q   <= '0;
      end else begin
        load_acc_q <= load_acc_q + LoadWidth'(activity_sum_q);
      end
    end
  end

  // MODEL
  logic          [   CURRENT_W-1:0] current_limit;
  logic          [LoadProductWidth-1:0] load_product_q;
  state_t                           drive_q;
  state_t                           diff_q;
  state_t                           level_q;
  state_t                           rate_q;
  state_t                           bias_q;
  state_t                           innovation_q;
  logic                             innovation_valid_q;
  logic                             sample_over_q;
  coef_product_t                    product_a_q;
  coef_product_t                    product_b_q;
  state_t                           ahead_level_q;
  state_t                           ahead_rate_q;
  state_t                           ahead_diff_q;
  state_t                           peak_q;
  logic          [             1:0] ahead_sub_q;

  logic                             ahead_busy;
  logic                             model_multiply;
  logic                             ahead_multiply;
  operand_t                         operand_a;
  operand_t                         operand_b;
  logic          [ RAIL_COEF_W-1:0] load_gain_q;
  logic          [   CURRENT_W-1:0] load_offset_q;
  logic          [ RAIL_COEF_W-1:0] coef_a_q;
  logic          [ RAIL_COEF_W-1:0] coef_b_q;
  logic          [             2:0] correct_shift_q;
  logic          [             2:0] bias_shift_q;
  state_t                           load_current;
  state_t                           offset_current;
  state_t                           measured;
  state_t                           correction;
  state_t                           bias_step;
  state_t                           ahead_start_rate;
  state_t                           peak_final;
  state_t                           limit_state;

  assign current_limit  = cfg_i.rail_current_limit[RailIndex];
  assign ahead_busy     = (phase_q > phase_t'(PhaseAhead)) && (phase_q <= phase_t'(PhaseAheadLast));
  assign model_multiply = (phase_q == phase_t'(PhaseMultiply));
  assign ahead_multiply = ahead_busy && (ahead_sub_q == 2'd0);

  assign operand_a      = model_multiply ? narrow(diff_q) : narrow(ahead_diff_q);
  assign operand_b      = model_multiply ? narrow(rate_q) : narrow(ahead_rate_q);

  assign load_current   = saturate(wide_t'({1'b0, load_product_q >> LoadShift}));
  assign offset_current = state_t'({load_offset_q, {StateFrac{1'b0}}});
  assign measured       = state_t'({sample_current_i, {StateFrac{1'b0}}});
  assign correction     = innovation_valid_q ? (innovation_q >>> correct_shift_q) : state_t'(0);
  assign bias_step      = innovation_valid_q ? (innovation_q >>> bias_shift_q) : state_t'(0);
  assign ahead_start_rate = saturate(wide_t'(rate_q) <<< cfg_i.rail_ahead_shift);
  assign peak_final     = (ahead_level_q > peak_q) ? ahead_level_q : peak_q;
  assign limit_state    = state_t'({current_limit, {StateFrac{1'b0}}});

  // SETTINGS COPIES
  // The model arithmetic reads registered copies of its settings (the load
  // gain and offset copies are kept with the bias clear below), because the
  // configuration port arrives too late in the cycle for a multiply behind it.
  // A commit reaches the model one cycle later. The model pair of coefficients
  // is picked in phase 2, a cycle ahead of its multiply, and the look-ahead
  // pair in every other phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_a_q        <= '0;
      coef_b_q        <= '0;
      correct_shift_q <= '0;
      bias_shift_q    <= '0;
    end else begin
      coef_a_q        <= (phase_q == phase_t'(PhaseDiff)) ? cfg_i.rail_model_a : cfg_i.rail_ahead_a;
      coef_b_q        <= (phase_q == phase_t'(PhaseDiff)) ? cfg_i.rail_model_b : cfg_i.rail_ahead_b;
      correct_shift_q <= cfg_i.rail_correct_shift;
      bias_shift_q    <= cfg_i.rail_bias_shift;
    end
  end

  // A new load gain or offset clears the bias, which would otherwise count
  // the load it had taken up a second time.
  logic load_changed;

  assign load_changed = (load_gain_q != cfg_i.rail_load_gain) ||
                        (load_offset_q != cfg_i.rail_load_offset);

  // Step: drive u, W' = W + A(u - I) - B W, I' = I + W' plus the correction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_gain_q    <= '0;
      load_offset_q  <= '0;
      load_product_q <= '0;
      drive_q        <= '0;
      diff_q         <= '0;
      level_q        <= '0;
      rate_q         <= '0;
      bias_q         <= '0;
      product_a_q    <= '0;
      product_b_q    <= '0;
    end else begin
      load_gain_q   <= cfg_i.rail_load_gain;
      load_offset_q <= cfg_i.rail_load_offset;
      if (model_multiply || ahead_multiply) begin
        product_a_q <= operand_a * $signed({1'b0, coef_a_q});
        product_b_q <= operand_b * $signed({1'b0, coef_b_q});
      end
      unique case (phase_q)
        phase_t'(PhaseProduct): load_product_q <= frame_load_q * load_gain_q;
        phase_t'(PhaseDrive):   drive_q <= add3(load_current, offset_current, bias_q);
        phase_t'(PhaseDiff):    diff_q <= step3(drive_q, '0, level_q);
        phase_t'(PhaseRate):    rate_q <= step3(rate_q, widen(product_a_q), widen(product_b_q));
        phase_t'(PhaseLevel): begin
          level_q <= add3(level_q, rate_q, correction);
          bias_q  <= add3(bias_q, bias_step, '0);
        end
        default: ;
      endcase
      if (load_changed) begin
        bias_q <= '0;
      end
    end
  end

  // Each sample corrects the next step by its difference from the model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      innovation_q       <= '0;
      innovation_valid_q <= 1'b0;
      sample_over_q      <= 1'b0;
    end else begin
      if (sample_valid_i) begin
        innovation_q       <= step3(measured, '0, level_q);
        innovation_valid_q <= 1'b1;
      end else if (phase_q == phase_t'(PhaseLevel)) begin
        innovation_valid_q <= 1'b0;
      end

      if (sample_valid_i && (sample_current_i > current_limit)) begin
        sample_over_q <= 1'b1;
      end else if (phase_q == phase_t'(PhaseEvaluate)) begin
        sample_over_q <= 1'b0;
      end
    end
  end

  // LOOK-AHEAD
  // The stepped model runs AheadSteps coarse steps forward with its drive
  // held, three cycles a step, and keeps the largest current it passes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_level_q <= '0;
      ahead_rate_q  <= '0;
      ahead_diff_q  <= '0;
      peak_q        <= '0;
      ahead_sub_q   <= '0;
      peak_o        <= '0;
    end else begin
      if (phase_q == phase_t'(PhaseAhead)) begin
        ahead_level_q <= level_q;
        ahead_rate_q  <= ahead_start_rate;
        ahead_diff_q  <= step3(drive_q, '0, level_q);
        peak_q        <= level_q;
        ahead_sub_q   <= '0;
      end else if (ahead_busy) begin
        peak_q      <= peak_final;
        ahead_sub_q <= (ahead_sub_q == 2'd2) ? 2'd0 : ahead_sub_q + 1'b1;
        unique case (ahead_sub_q)
          2'd1: ahead_rate_q <= step3(ahead_rate_q, widen(product_a_q), widen(product_b_q));
          2'd2: begin
            ahead_level_q <= add3(ahead_level_q, ahead_rate_q, '0);
            ahead_diff_q  <= step3(ahead_diff_q, '0, ahead_rate_q);
          end
          default: ;
        endcase
      end

      if (phase_q == phase_t'(PhaseEvaluate)) begin
        if (peak_final[StateWidth-1]) begin
          peak_o <= '0;
        end else if (|peak_final[StateWidth-2:StateFrac+CURRENT_W]) begin
          peak_o <= '1;
        end else begin
          peak_o <= peak_final[StateFrac+:CURRENT_W];
        end
      end
    end
  end

  // SHARED-RESOURCE ORDER
  // A candidate is a flagged core below its keep level. The choice is
  // pipelined over two cycles and is at most three cycles old when used.
  logic  [CORES_PER_RAIL-1:0] candidate_q;
  power_t [CORES_PER_RAIL-1:0] excess_q;
  pick_t [1:0]               half_pick_q;
  // The excess of the final choice is not needed, only its lane
  /* verilator lint_off UNUSEDSIGNAL */
  pick_t                     pick;
  /* verilator lint_on UNUSEDSIGNAL */
  level_t [CORES_PER_RAIL-1:0] trip_level_q;
  level_t [CORES_PER_RAIL-1:0] keep;

  for (genvar lane = 0; lane < CORES_PER_RAIL; lane++) begin : g_keep
    assign keep[lane] = keep_level(guard_level_i[lane], core_alloc_i[lane].guaranteed);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      excess_q    <= '0;
      half_pick_q <= '0;
    end else begin
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        automatic level_t present;
        automatic logic [POWER_W:0] excess;
        present = (slow_level_i[lane] > trip_level_q[lane]) ? slow_level_i[lane] : trip_level_q[lane];
        candidate_q[lane] <= core_alloc_i[lane].above && (present < keep[lane]);
        excess = {1'b0, core_alloc_i[lane].budget} - {1'b0, core_alloc_i[lane].guaranteed};
        excess_q[lane] <= excess[POWER_W] ? '0 : excess[POWER_W-1:0];
      end
      for (int half = 0; half < 2; half++) begin
        automatic pick_t best;
        best = '0;
        for (int k = CORES_PER_RAIL / 2 - 1; k >= 0; k--) begin
          automatic int lane = half * CORES_PER_RAIL / 2 + k;
          automatic pick_t entry;
          entry.valid  = candidate_q[lane];
          entry.excess = excess_q[lane];
          entry.lane   = lane_t'(lane);
          best         = better(entry, best);
        end
        half_pick_q[half] <= best;
      end
    end
  end

  assign pick = better(half_pick_q[0], half_pick_q[1]);

  // TRIP
  logic   evaluate;
  logic   over;
  logic   raise;
  logic   escalating_q;
  logic   settle_q;
  level_t escalation_q;
  logic [LEVEL_W:0] escalation_sum;
  level_t escalation_next;

  assign evaluate        = (phase_q == phase_t'(PhaseEvaluate));
  assign over            = (peak_final > limit_state) || sample_over_q;
  assign raise           = evaluate && over && !settle_q;
  assign escalation_sum  = {1'b0, escalation_q} + {1'b0, cfg_i.trip_step};
  assign escalation_next = !escalating_q ? cfg_i.trip_level :
                           escalation_sum[LEVEL_W] ? level_t'(LEVEL_MAX) :
                           escalation_sum[LEVEL_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_level_q <= '0;
      escalating_q <= 1'b0;
      escalation_q <= '0;
      settle_q     <= 1'b0;
      trip_o       <= 1'b0;
      guard_o      <= 1'b0;
    end else begin
      trip_o  <= raise;
      guard_o <= raise && !pick.valid;
      if (evaluate && !over) begin
        trip_level_q <= '0;
        escalating_q <= 1'b0;
        escalation_q <= '0;
        settle_q     <= 1'b0;
      end else if (evaluate && settle_q) begin
        settle_q <= 1'b0;
      end else if (raise && pick.valid) begin
        // A flag that fell since the choice was made waits for the next evaluation
        if (core_alloc_i[pick.lane].above) begin
          trip_level_q[pick.lane] <= keep[pick.lane];
          settle_q                <= 1'b1;
        end
      end else if (raise) begin
        escalating_q <= 1'b1;
        escalation_q <= escalation_next;
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          if (trip_level_q[lane] < escalation_next) begin
            trip_level_q[lane] <= escalation_next;
          end
        end
        settle_q <= 1'b1;
      end
    end
  end

  assign trip_level_o = trip_level_q;

  // RAIL LOOP
  // The setpoint sits RAIL_MARGIN under the limit. The error is the margin
  // to it in power terms, (setpoint - current) x voltage shifted into the
  // power format, and fits 21 bits.
  logic signed [      MarginWidth-1:0] margin_q;
  logic        [        VOLTAGE_W-1:0] voltage_q;
  logic                                margin_valid_q;
  logic signed [ErrorProductWidth-1:0] error_product_q;
  logic                                error_valid_q;
  logic                                start_q;
  logic signed [       ErrorWidth-1:0] loop_error_q;
  logic        [        CURRENT_W-1:0] setpoint_q;
  power_t                              clamp_q;
  logic                                trip_seen_q;
  logic                                trip_last_q;
  power_t                              rise_q;
  power_t                              budget_max_q;
  logic        [          POWER_W:0] headroom_q;  // RAIL_BUDGET_MAX - RAIL_RISE, borrow on top
  logic                                loop_busy;
  logic                                loop_start;
  logic                                loop_up_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setpoint_q      <= '0;
      clamp_q         <= '0;
      margin_q        <= '0;
      voltage_q       <= '0;
      margin_valid_q  <= 1'b0;
      error_product_q <= '0;
      error_valid_q   <= 1'b0;
      start_q         <= 1'b0;
      loop_error_q    <= '0;
      rise_q          <= '0;
      budget_max_q    <= '0;
      headroom_q      <= '0;
    end else begin
      setpoint_q <= (current_limit > cfg_i.rail_margin) ? current_limit - cfg_i.rail_margin : '0;

      // The clamp min(RAIL_BUDGET_MAX, P + RAIL_RISE) compares P with the
      // registered headroom instead of summing first, so the add and the
      // compare on the late rail power run side by side.
      rise_q       <= cfg_i.rail_rise;
      budget_max_q <= cfg_i.rail_budget_max;
      headroom_q   <= {1'b0, cfg_i.rail_budget_max} - {1'b0, cfg_i.rail_rise};
      if (!headroom_q[POWER_W] && (rail_power_i < headroom_q[POWER_W-1:0])) begin
        clamp_q <= rail_power_i + rise_q;
      end else begin
        clamp_q <= budget_max_q;
      end

      margin_valid_q <= sample_valid_i;
      if (sample_valid_i) begin
        margin_q  <= $signed({1'b0, setpoint_q}) - $signed({1'b0, sample_current_i});
        voltage_q <= sample_voltage_i;
      end

      error_valid_q <= margin_valid_q;
      if (margin_valid_q) begin
        error_product_q <= margin_q * $signed({1'b0, voltage_q});
      end

      start_q <= error_valid_q;
      if (error_valid_q) begin
        loop_error_q <= ErrorWidth'(error_product_q >>> RAIL_POWER_SHIFT);
      end
    end
  end

  // Upward integration needs a rail cut by the last allocation with no
  // trip raise in this interval or the one before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_seen_q <= 1'b0;
      trip_last_q <= 1'b0;
    end else if (t0_i) begin
      trip_seen_q <= raise;
      trip_last_q <= trip_seen_q;
    end else if (raise) begin
      trip_seen_q <= 1'b1;
    end
  end

  assign loop_start = start_q && !dropout_i && !loop_busy;
  assign loop_up_en = rail_limited_i && !withheld_i && !trip_seen_q && !trip_last_q;

  hrt_pi_loop #(
      .ErrorWidth(ErrorWidth),
      .OutWidth  (POWER_W),
      .ResetOut  (POWER_MAX)
  ) u_rail_loop (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (loop_start),
      .abort_i  (1'b0),
      .error_i  (loop_error_q),
      .kp_i     (cfg_i.rail_kp),
      .ki_i     (cfg_i.rail_ki),
      .up_en_i  (loop_up_en),
      .out_max_i(clamp_q),
      .out_o    (budget_o),
      .busy_o   (loop_busy)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_o |-> trip_o)
  else $error("hrt_rail_guard: guard break without a trip");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip_o |-> $past(phase_q) == phase_t'(PhaseEvaluate))
  else $error("hrt_rail_guard: trip outside the evaluation phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_o |=> !trip_o)
  else $error("hrt_rail_guard: trip pulse longer than one cycle");

  // Until escalation, a core is only ever raised to its keep level
  for (genvar lane = 0; lane < CORES_PER_RAIL; lane++) begin : g_lane_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !escalating_q && $changed(trip_level_q[lane]) && trip_level_q[lane] != '0 |->
        trip_level_q[lane] == $past(keep[lane]) && $past(core_alloc_i[lane].above))
    else $error("hrt_rail_guard: first stage raised a core past its keep level");
  end
`endif

endmodule
