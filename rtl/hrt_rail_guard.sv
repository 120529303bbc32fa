// Rail current guard: regulator current prediction, shared-resource trip and rail loop.
module hrt_rail_guard
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_rail_cfg_t
) (
    input  logic                                                 clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                                                 cfg_i,
    input  logic            [     CURRENT_W-1:0]                 current_limit_i,   // this rail's limit
    // Only the guaranteed portion and the above bit of each allocation are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_core_alloc_t [CORES_PER_RAIL-1:0]                 core_alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 t0_i,
    input  logic                                                 sample_valid_i,    // port register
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
    output logic            [CORES_PER_RAIL-1:0]                 live_above_o,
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
  localparam int unsigned CeilingWidth = POWER_W + 2;

  // Intervals from a trip raise until the loop may integrate upward again: a
  // core raised to 15 gets no grant at the next boundary and then comes down
  // CORE_RATE_LIMIT levels an interval, four intervals at the reset value.
  localparam int unsigned TripHoldIntervals = 5;
  localparam int unsigned TripAgeWidth = $clog2(TripHoldIntervals + 1);
  localparam int unsigned ErrorProductWidth = MarginWidth + VOLTAGE_W + 1;

  // Live figures are in eighths of a current code. The guaranteed portion is
  // converted at 0.85 V, 2^3 x 64 / (256 x 0.85) in UQ2.12.
  localparam int unsigned CoreLoadWidth = ACTIVITY_W + FrameShift;
  localparam int unsigned LiveFrac = 3;
  localparam int unsigned LiveShift = LoadGainFrac + FrameShift - LiveFrac;
  localparam int unsigned LiveWidth = CoreLoadWidth + RAIL_COEF_W - LiveShift + 1;
  localparam int unsigned GuaranteedScale = 9638;
  localparam int unsigned GuaranteedScaleWidth = 14;
  localparam int unsigned GuaranteedFrac = 12;
  localparam int unsigned GuaranteedProductWidth = POWER_W + GuaranteedScaleWidth;
  localparam int unsigned SumWidth = LiveWidth + LaneWidth;
  localparam int unsigned SumShift = StateFrac - LiveFrac;
  localparam int unsigned ThresholdWidth = SumWidth + SumShift + 1;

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

  // Frame phases of the live figures, one lane a cycle, and of the order
  localparam int unsigned PhaseExcess = 3;
  localparam int unsigned PhaseRank = PhaseExcess + CORES_PER_RAIL;
  localparam int unsigned PhaseSum = PhaseRank + 1;
  localparam int unsigned PhaseSumLast = PhaseSum + CORES_PER_RAIL - 1;

  typedef logic signed [StateWidth-1:0] state_t;
  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [CoefProductWidth-1:0] coef_product_t;
  typedef logic [FrameShift-1:0] phase_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [LiveWidth-1:0] live_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [ThresholdWidth-1:0] threshold_t;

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

  // A current of the model as a threshold operand, 0 when negative
  function automatic threshold_t reach(state_t value);
    if (value[StateWidth-1]) begin
      return '0;
    end
    return threshold_t'(value);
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
  logic [ActivitySumWidth-1:0]                    activity_sum;
  logic [ActivitySumWidth-1:0]                    activity_sum_q;
  logic [       LoadWidth-1:0]                    load_acc_q;
  logic [       LoadWidth-1:0]                    frame_load_q;
  logic [  CORES_PER_RAIL-1:0][   ACTIVITY_W-1:0] activity_q;
  logic [  CORES_PER_RAIL-1:0][CoreLoadWidth-1:0] core_acc_q;
  logic [  CORES_PER_RAIL-1:0][CoreLoadWidth-1:0] core_load_q;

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
      activity_q     <= '0;
      core_acc_q     <= '0;
      core_load_q    <= '0;
    end else begin
      activity_sum_q <= activity_sum;
      activity_q     <= activity_i;
      if (phase_q == phase_t'(FrameCycles - 1)) begin
        frame_load_q <= load_acc_q + LoadWidth'(activity_sum_q);
        load_acc_q   <= '0;
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          core_load_q[lane] <= core_acc_q[lane] + CoreLoadWidth'(activity_q[lane]);
          core_acc_q[lane]  <= '0;
        end
      end else begin
        load_acc_q <= load_acc_q + LoadWidth'(activity_sum_q);
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          core_acc_q[lane] <= core_acc_q[lane] + CoreLoadWidth'(activity_q[lane]);
        end
      end
    end
  end

  // MODEL
  logic          [       CURRENT_W-1:0] current_limit;
  logic          [LoadProductWidth-1:0] load_product_q;
  state_t                               drive_q;
  state_t                               diff_q;
  state_t                               level_q;
  state_t                               rate_q;
  state_t                               bias_q;
  state_t                               innovation_q;
  logic                                 innovation_valid_q;
  coef_product_t                        product_a_q;
  coef_product_t                        product_b_q;
  state_t                               ahead_level_q;
  state_t                               ahead_rate_q;
  state_t                               ahead_diff_q;
  state_t                               peak_q;
  logic          [                 1:0] ahead_sub_q;

  logic                                 ahead_busy;
  logic                                 model_multiply;
  logic                                 ahead_multiply;
  operand_t                             operand_a;
  operand_t                             operand_b;
  logic          [     RAIL_COEF_W-1:0] load_gain_q;
  logic          [       CURRENT_W-1:0] load_offset_q;
  logic          [     RAIL_COEF_W-1:0] coef_a_q;
  logic          [     RAIL_COEF_W-1:0] coef_b_q;
  logic          [                 2:0] correct_shift_q;
  logic          [                 2:0] bias_shift_q;
  state_t                               load_current;
  state_t                               offset_current;
  state_t                               measured;
  state_t                               correction;
  state_t                               bias_step;
  state_t                               ahead_start_rate;
  state_t                               peak_final;
  state_t                               limit_state;

  assign current_limit = current_limit_i;
  assign ahead_busy = (phase_q > phase_t'(PhaseAhead)) && (phase_q <= phase_t'(PhaseAheadLast));
  assign model_multiply = (phase_q == phase_t'(PhaseMultiply));
  assign ahead_multiply = ahead_busy && (ahead_sub_q == 2'd0);

  assign operand_a = model_multiply ? narrow(diff_q) : narrow(ahead_diff_q);
  assign operand_b = model_multiply ? narrow(rate_q) : narrow(ahead_rate_q);

  assign load_current = saturate(wide_t'({1'b0, load_product_q >> LoadShift}));
  assign offset_current = state_t'({load_offset_q, {StateFrac{1'b0}}});
  assign measured = state_t'({sample_current_i, {StateFrac{1'b0}}});
  assign correction = innovation_valid_q ? (innovation_q >>> correct_shift_q) : state_t'(0);
  assign bias_step = innovation_valid_q ? (innovation_q >>> bias_shift_q) : state_t'(0);
  assign ahead_start_rate = saturate(wide_t'(rate_q) <<< cfg_i.rail_ahead_shift);
  assign peak_final = (ahead_level_q > peak_q) ? ahead_level_q : peak_q;
  assign limit_state = state_t'({current_limit, {StateFrac{1'b0}}});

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
    end else begin
      if (sample_valid_i) begin
        innovation_q       <= step3(measured, '0, level_q);
        innovation_valid_q <= 1'b1;
      end else if (phase_q == phase_t'(PhaseLevel)) begin
        innovation_valid_q <= 1'b0;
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

  // LIVE EXCESS
  // One lane a cycle through a shared pair of multipliers: the lane's load
  // and guaranteed portion are picked in phase k, multiplied in k + 1, scaled
  // in k + 2 and its excess registered at the end of k + 3. The guaranteed
  // portion is registered before its multiply, because the port arrives late.
  logic  [         CoreLoadWidth-1:0] live_load_q;
  power_t                             guaranteed_pick_q;
  logic  [      LoadProductWidth-1:0] live_product_q;
  logic  [GuaranteedProductWidth-1:0] guaranteed_product_q;
  live_t                              live_current_q;
  live_t                              guaranteed_current_q;
  live_t [        CORES_PER_RAIL-1:0] excess_q;
  logic  [        CORES_PER_RAIL-1:0] live_above_q;
  lane_t                              excess_lane;
  logic                               excess_write;

  assign excess_lane  = lane_t'(phase_q - phase_t'(PhaseExcess));
  assign excess_write = (phase_q >= phase_t'(PhaseExcess)) && (phase_q < phase_t'(PhaseRank));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_load_q          <= '0;
      guaranteed_pick_q    <= '0;
      live_product_q       <= '0;
      guaranteed_product_q <= '0;
      live_current_q       <= '0;
      guaranteed_current_q <= '0;
      excess_q             <= '0;
      live_above_q         <= '0;
    end else begin
      live_load_q <= core_load_q[lane_t'(phase_q)];
      live_product_q <= LoadProductWidth'(live_load_q) * LoadProductWidth'(load_gain_q);
      guaranteed_pick_q <= core_alloc_i[lane_t'(phase_q)].guaranteed;
      guaranteed_product_q <= GuaranteedProductWidth'(guaranteed_pick_q)
                              * GuaranteedProductWidth'(GuaranteedScale);
      live_current_q <= live_t'(live_product_q >> LiveShift) + live_t'(load_offset_q);
      guaranteed_current_q <= live_t'(guaranteed_product_q >> GuaranteedFrac);
      if (excess_write) begin
        live_above_q[excess_lane] <= live_current_q > guaranteed_current_q;
        excess_q[excess_lane]     <= (live_current_q > guaranteed_current_q) ?
                                     live_current_q - guaranteed_current_q : '0;
      end
    end
  end

  assign live_above_o = live_above_q;

  // SHARED-RESOURCE ORDER
  // Candidates are marked and ordered in phase PhaseRank. Each core then sums
  // the excess of the candidates ahead of it, one candidate a cycle, and its
  // threshold follows the limit every cycle after that.
  level_t     [CORES_PER_RAIL-1:0]                     trip_level_q;
  level_t     [CORES_PER_RAIL-1:0]                     keep;
  logic       [CORES_PER_RAIL-1:0]                     candidate_q;
  logic       [CORES_PER_RAIL-1:0]                     first_q;  // no candidate ahead
  logic       [CORES_PER_RAIL-1:0][CORES_PER_RAIL-1:0] ahead_q;
  sum_t       [CORES_PER_RAIL-1:0]                     ahead_sum_q;
  threshold_t [CORES_PER_RAIL-1:0]                     threshold_q;
  logic       [CORES_PER_RAIL-1:0]                     candidate;
  logic       [CORES_PER_RAIL-1:0][CORES_PER_RAIL-1:0] ahead;
  lane_t                                               sum_lane;
  logic                                                sum_step;

  for (genvar lane = 0; lane < CORES_PER_RAIL; lane++) begin : g_keep
    assign keep[lane] = keep_level(guard_level_i[lane], core_alloc_i[lane].guaranteed);
  end

  always_comb begin
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      automatic level_t present;
      present = (slow_level_i[lane] > trip_level_q[lane]) ? slow_level_i[lane] : trip_level_q[lane];
      candidate[lane] = core_alloc_i[lane].above && (present < keep[lane]);
    end
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      for (int other = 0; other < CORES_PER_RAIL; other++) begin
        ahead[lane][other] = (other != lane) && candidate[other] &&
                             ((excess_q[other] > excess_q[lane]) ||
                              ((excess_q[other] == excess_q[lane]) && (other < lane)));
      end
    end
  end

  assign sum_lane = lane_t'(phase_q - phase_t'(PhaseSum));
  assign sum_step = (phase_q >= phase_t'(PhaseSum)) && (phase_q <= phase_t'(PhaseSumLast));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      first_q     <= '0;
      ahead_q     <= '0;
      ahead_sum_q <= '0;
      threshold_q <= '0;
    end else begin
      if (phase_q == phase_t'(PhaseRank)) begin
        candidate_q <= candidate;
        ahead_q     <= ahead;
        ahead_sum_q <= '0;
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          first_q[lane] <= !(|ahead[lane]);
        end
      end else if (sum_step) begin
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          if (ahead_q[lane][sum_lane]) begin
            ahead_sum_q[lane] <= ahead_sum_q[lane] + sum_t'(excess_q[sum_lane]);
          end
        end
      end
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        threshold_q[lane] <= (threshold_t'(current_limit) << StateFrac)
                             + (threshold_t'(ahead_sum_q[lane]) << SumShift);
      end
    end
  end

  // SAMPLE TRIP
  // Armed after reset and by a sample at or under the limit, so it fires
  // once per excursion. A settle evaluation leaves it pending.
  logic                 sample_armed_q;
  logic                 sample_pending_q;
  logic [CURRENT_W-1:0] trip_sample_q;
  logic                 sample_trip;
  logic                 settle_q;

  assign sample_trip = sample_valid_i && (sample_current_i > current_limit) && sample_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_armed_q   <= 1'b1;
      sample_pending_q <= 1'b0;
      trip_sample_q    <= '0;
    end else begin
      if (sample_valid_i) begin
        sample_armed_q <= (sample_current_i <= current_limit);
      end
      if (sample_trip) begin
        sample_pending_q <= 1'b1;
        trip_sample_q    <= sample_current_i;
      end else if ((phase_q == phase_t'(PhaseEvaluate)) && !settle_q) begin
        sample_pending_q <= 1'b0;
      end
    end
  end

  // TRIP
  // A candidate is raised while the candidates ahead of it leave part of the
  // predicted excess, or that of the pending sample, uncovered.
  logic                            evaluate;
  logic                            over;
  logic                            raise;
  logic                            first_stage;
  logic       [CORES_PER_RAIL-1:0] selected;
  logic       [CORES_PER_RAIL-1:0] raised;
  logic                            escalating_a_q;
  logic                            escalating_b_q;
  level_t                          escalation_a_q;
  level_t                          escalation_b_q;
  level_t                          escalation_a_next;
  level_t                          escalation_b_next;
  logic       [CORES_PER_RAIL-1:0] group_a_lower;
  logic       [CORES_PER_RAIL-1:0] group_b_lower;
  threshold_t                      sample_reach;

  function automatic level_t next_level(logic escalating, level_t level, level_t first,
                                        level_t step);
    logic [LEVEL_W:0] sum;
    sum = {1'b0, level} + {1'b0, step};
    if (!escalating) begin
      return first;
    end
    return sum[LEVEL_W] ? level_t'(LEVEL_MAX) : sum[LEVEL_W-1:0];
  endfunction

  assign evaluate = (phase_q == phase_t'(PhaseEvaluate));
  assign over = (peak_final > limit_state) || sample_pending_q;
  assign raise = evaluate && over && !settle_q;
  assign first_stage = |candidate_q;
  assign sample_reach = threshold_t'(trip_sample_q) << StateFrac;
  assign escalation_a_next = next_level(
      escalating_a_q, escalation_a_q, cfg_i.trip_level, cfg_i.trip_step
  );
  assign escalation_b_next = next_level(
      escalating_b_q, escalation_b_q, cfg_i.trip_level, cfg_i.trip_step
  );

  always_comb begin
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      selected[lane] = candidate_q[lane] &&
          (first_q[lane] || (threshold_q[lane] < reach(ahead_level_q)) ||
           (threshold_q[lane] < reach(peak_q)) ||
           (sample_pending_q && (threshold_q[lane] < sample_reach)));
      raised[lane] = selected[lane] && core_alloc_i[lane].above;
      group_a_lower[lane] = live_above_q[lane] && (trip_level_q[lane] < escalation_a_next);
      group_b_lower[lane] = trip_level_q[lane] < escalation_b_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_level_q   <= '0;
      escalating_a_q <= 1'b0;
      escalating_b_q <= 1'b0;
      escalation_a_q <= '0;
      escalation_b_q <= '0;
      settle_q       <= 1'b0;
      trip_o         <= 1'b0;
      guard_o        <= 1'b0;
    end else begin
      trip_o  <= raise;
      guard_o <= raise && !first_stage;
      if (evaluate && !over) begin
        trip_level_q   <= '0;
        escalating_a_q <= 1'b0;
        escalating_b_q <= 1'b0;
        escalation_a_q <= '0;
        escalation_b_q <= '0;
        settle_q       <= 1'b0;
      end else if (evaluate && settle_q) begin
        settle_q <= 1'b0;
      end else if (raise && first_stage) begin
        // A flag that fell since the marks were taken waits for the next evaluation
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          if (raised[lane]) begin
            trip_level_q[lane] <= keep[lane];
          end
        end
        settle_q <= |raised;
      end else if (raise && (|group_a_lower)) begin
        escalating_a_q <= 1'b1;
        escalation_a_q <= escalation_a_next;
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          if (group_a_lower[lane]) begin
            trip_level_q[lane] <= escalation_a_next;
          end
        end
        settle_q <= 1'b1;
      end else if (raise) begin
        escalating_b_q <= 1'b1;
        escalation_b_q <= escalation_b_next;
        for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
          if (group_b_lower[lane]) begin
            trip_level_q[lane] <= escalation_b_next;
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
  logic        [     TripAgeWidth-1:0] trip_age_q;  // intervals since the last raise
  power_t                              rise_q;
  power_t                              budget_max_q;
  logic signed [       ErrorWidth-1:0] loop_error;
  logic signed [       ErrorWidth-1:0] rise_wide;
  logic signed [       ErrorWidth-1:0] ceiling_step;  // error when negative, else RAIL_RISE
  logic signed [     CeilingWidth-1:0] step_wide;
  logic signed [     CeilingWidth-1:0] headroom;  // RAIL_BUDGET_MAX - ceiling_step
  logic signed [     CeilingWidth-1:0] power_floor;  // -ceiling_step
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
    end else begin
      setpoint_q   <= (current_limit > cfg_i.rail_margin) ? current_limit - cfg_i.rail_margin : '0;

      // The clamp min(RAIL_BUDGET_MAX, P + ceiling_step) compares P with the
      // headroom and the floor instead of summing first, so the add and the
      // compares on the late rail power run side by side. Only the cycle
      // before the loop starts holds the power and the error of one sample.
      rise_q       <= cfg_i.rail_rise;
      budget_max_q <= cfg_i.rail_budget_max;
      if ($signed({2'b00, rail_power_i}) <= power_floor) begin
        clamp_q <= '0;
      end else if ($signed({2'b00, rail_power_i}) < headroom) begin
        clamp_q <= power_t'($signed({2'b00, rail_power_i}) + step_wide);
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
        loop_error_q <= loop_error;
      end
    end
  end

  // CEILING
  // Over the setpoint, P plus the error is the setpoint power at the
  // sample's voltage, and the budget is clamped there at once. Integrating
  // down from full scale took the loop over a thousand intervals after reset.
  assign loop_error = ErrorWidth'(error_product_q >>> RAIL_POWER_SHIFT);
  assign rise_wide = $signed({1'b0, rise_q});
  assign ceiling_step = loop_error[ErrorWidth-1] ? loop_error : rise_wide;
  assign step_wide = $signed({ceiling_step[ErrorWidth-1], ceiling_step});
  assign headroom = $signed({2'b00, budget_max_q}) - step_wide;
  assign power_floor = -step_wide;

  // Upward integration needs a rail cut by the last allocation with no
  // trip raise in this interval or the four before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_age_q <= TripAgeWidth'(TripHoldIntervals);
    end else if (raise) begin
      trip_age_q <= '0;
    end else if (t0_i && (trip_age_q != TripAgeWidth'(TripHoldIntervals))) begin
      trip_age_q <= trip_age_q + 1'b1;
    end
  end

  assign loop_start = start_q && !dropout_i && !loop_busy;
  assign loop_up_en = rail_limited_i && !withheld_i &&
                      (trip_age_q == TripAgeWidth'(TripHoldIntervals));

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

  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_o |-> $past(
      phase_q
  ) == phase_t'(PhaseEvaluate))
  else $error("hrt_rail_guard: trip outside the evaluation phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_o |=> !trip_o)
  else $error("hrt_rail_guard: trip pulse longer than one cycle");

  // Until escalation, a core is only ever raised to its keep level
  for (genvar lane = 0; lane < CORES_PER_RAIL; lane++) begin : g_lane_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !escalating_a_q && !escalating_b_q && $changed(
        trip_level_q[lane]
    ) && trip_level_q[lane] != '0 |-> trip_level_q[lane] == $past(
        keep[lane]
    ) && $past(
        core_alloc_i[lane].above
    ))
    else $error("hrt_rail_guard: first stage raised a core past its keep level");
  end
`endif

endmodule
