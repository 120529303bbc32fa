// Rail current model: frame loads, second-order step, correction and look-ahead.
module hrt_rail_model
  import hrt_pkg::*;
#(
    parameter int unsigned FrameCycles = 32,
    parameter int unsigned PhaseWidth  = $clog2(FrameCycles),
    parameter int unsigned ExcessWidth = 24
) (
    input  logic                                                        clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [CORES_PER_RAIL-1:0][           ACTIVITY_W-1:0] activity_i,
    input  logic                                                        sample_valid_i,
    input  logic        [     CURRENT_W-1:0]                            sample_current_i,
    input  logic        [     CURRENT_W-1:0]                            current_limit_i,
    input  logic        [     VOLTAGE_W-1:0]                            nominal_voltage_i,
    input  logic        [   RAIL_COEF_W-1:0]                            load_gain_i,
    input  logic        [     CURRENT_W-1:0]                            load_offset_i,
    input  logic        [   RAIL_COEF_W-1:0]                            model_a_i,
    input  logic        [   RAIL_COEF_W-1:0]                            model_b_i,
    input  logic        [   RAIL_COEF_W-1:0]                            ahead_a_i,
    input  logic        [   RAIL_COEF_W-1:0]                            ahead_b_i,
    input  logic        [               1:0]                            ahead_shift_i,
    input  logic        [               2:0]                            correct_shift_i,
    input  logic        [               2:0]                            bias_shift_i,
    output logic        [CORES_PER_RAIL-1:0][ACTIVITY_W+PhaseWidth-1:0] core_load_o,
    output logic signed [     CURRENT_W+9:0]                            forecast_peak_o,
    output logic signed [   ExcessWidth-1:0]                            forecast_excess_o,
    output logic        [     CURRENT_W-1:0]                            peak_o
);

  // FORMATS
  // Model currents carry StateFrac fraction bits of the current code. The
  // multiplier operands drop to OperandFrac fraction bits to keep them narrow.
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
  localparam int unsigned LoadWidth = ActivitySumWidth + PhaseWidth;
  localparam int unsigned LoadProductWidth = LoadWidth + RAIL_COEF_W;
  localparam int unsigned LoadShift = LoadGainFrac + PhaseWidth - StateFrac;
  localparam int unsigned CoreLoadWidth = ACTIVITY_W + PhaseWidth;

  // The forecast excess is (P - limit) x voltage in the power format: the
  // state's 8 fraction bits and the product's RAIL_POWER_SHIFT.
  localparam int unsigned ExcessDiffWidth = StateWidth + 1;
  localparam int unsigned ExcessProductWidth = ExcessDiffWidth + VOLTAGE_W + 1;
  localparam int unsigned ExcessShift = StateFrac + RAIL_POWER_SHIFT;

  // Frame phases of the model step, the look-ahead and the forecast excess
  localparam int unsigned PhaseProduct = 0;
  localparam int unsigned PhaseDrive = 1;
  localparam int unsigned PhaseDiff = 2;
  localparam int unsigned PhaseMultiply = 3;
  localparam int unsigned PhaseRate = 4;
  localparam int unsigned PhaseLevel = 5;
  localparam int unsigned PhaseAhead = 6;
  localparam int unsigned PhaseAheadLast = PhaseAhead + 2 * AheadSteps;
  localparam int unsigned PhasePeakFirst = PhaseAhead + 3;
  localparam int unsigned PhasePeakLast = PhaseAheadLast + 1;
  localparam int unsigned PhaseExcessDiff = PhasePeakLast + 2;
  localparam int unsigned PhaseExcessProduct = PhaseExcessDiff + 1;
  localparam int unsigned PhaseEvaluate = FrameCycles - 1;

  typedef logic signed [StateWidth-1:0] state_t;
  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [CoefProductWidth-1:0] coef_product_t;
  typedef logic [PhaseWidth-1:0] phase_t;

  localparam state_t StateMax = {1'b0, {(StateWidth - 1) {1'b1}}};
  localparam state_t StateMin = {1'b1, {(StateWidth - 1) {1'b0}}};

  // FRAME
  // Every block of every rail counts the same phase from reset
  phase_t phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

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

  // FRAME LOADS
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
      if (phase_q == phase_t'(PhaseEvaluate)) begin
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

  assign core_load_o = core_load_q;

  // MODEL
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

  logic                                 ahead_multiply;
  logic                                 ahead_update;
  logic                                 model_multiply;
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
  state_t                               ahead_rate_next;

  // Look-ahead steps take two cycles: the multiply on odd phases, the update
  // of rate, level and difference on the even phase after it.
  assign ahead_multiply = (phase_q > phase_t'(PhaseAhead)) &&
                          (phase_q < phase_t'(PhaseAheadLast)) && phase_q[0];
  assign ahead_update = (phase_q > phase_t'(PhaseAhead + 1)) &&
                        (phase_q <= phase_t'(PhaseAheadLast)) && !phase_q[0];
  assign model_multiply = (phase_q == phase_t'(PhaseMultiply));

  assign operand_a = model_multiply ? narrow(diff_q) : narrow(ahead_diff_q);
  assign operand_b = model_multiply ? narrow(rate_q) : narrow(ahead_rate_q);

  assign load_current = saturate(wide_t'({1'b0, load_product_q >> LoadShift}));
  assign offset_current = state_t'({load_offset_q, {StateFrac{1'b0}}});
  assign measured = state_t'({sample_current_i, {StateFrac{1'b0}}});
  assign correction = innovation_valid_q ? (innovation_q >>> correct_shift_q) : state_t'(0);
  assign bias_step = innovation_valid_q ? (innovation_q >>> bias_shift_q) : state_t'(0);
  assign ahead_start_rate = saturate(wide_t'(rate_q) <<< ahead_shift_i);
  assign ahead_rate_next = step3(ahead_rate_q, widen(product_a_q), widen(product_b_q));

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
      coef_a_q        <= (phase_q == phase_t'(PhaseDiff)) ? model_a_i : ahead_a_i;
      coef_b_q        <= (phase_q == phase_t'(PhaseDiff)) ? model_b_i : ahead_b_i;
      correct_shift_q <= correct_shift_i;
      bias_shift_q    <= bias_shift_i;
    end
  end

  // A new load gain or offset clears the bias, which would otherwise count
  // the load it had taken up a second time.
  logic load_changed;

  assign load_changed = (load_gain_q != load_gain_i) || (load_offset_q != load_offset_i);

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
      load_gain_q   <= load_gain_i;
      load_offset_q <= load_offset_i;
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
  // held and keeps the largest current after the first step. The present
  // current is left out, because a sample sets it to the measured value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_level_q <= '0;
      ahead_rate_q  <= '0;
      ahead_diff_q  <= '0;
      peak_q        <= '0;
      peak_o        <= '0;
    end else begin
      if (phase_q == phase_t'(PhaseAhead)) begin
        ahead_level_q <= level_q;
        ahead_rate_q  <= ahead_start_rate;
        ahead_diff_q  <= step3(drive_q, '0, level_q);
        peak_q        <= StateMin;
      end else if (ahead_update) begin
        ahead_rate_q  <= ahead_rate_next;
        ahead_level_q <= add3(ahead_level_q, ahead_rate_next, '0);
        ahead_diff_q  <= step3(ahead_diff_q, '0, ahead_rate_next);
      end

      if ((phase_q >= phase_t'(PhasePeakFirst)) && (phase_q <= phase_t'(PhasePeakLast)) &&
          (ahead_level_q > peak_q)) begin
        peak_q <= ahead_level_q;
      end

      if (phase_q == phase_t'(PhaseEvaluate)) begin
        if (peak_q[StateWidth-1]) begin
          peak_o <= '0;
        end else if (|peak_q[StateWidth-2:StateFrac+CURRENT_W]) begin
          peak_o <= '1;
        end else begin
          peak_o <= peak_q[StateFrac+:CURRENT_W];
        end
      end
    end
  end

  assign forecast_peak_o = peak_q;

  // FORECAST EXCESS
  // (P - limit) x voltage, with the limit and voltage from registered copies
  logic        [         CURRENT_W-1:0] limit_q;
  logic        [         VOLTAGE_W-1:0] voltage_q;
  logic signed [   ExcessDiffWidth-1:0] excess_diff_q;
  logic signed [ExcessProductWidth-1:0] excess_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q          <= '0;
      voltage_q        <= '0;
      excess_diff_q    <= '0;
      excess_product_q <= '0;
    end else begin
      limit_q   <= current_limit_i;
      voltage_q <= nominal_voltage_i;
      if (phase_q == phase_t'(PhaseExcessDiff)) begin
        excess_diff_q <= ExcessDiffWidth'(peak_q) -
            ExcessDiffWidth'($signed({1'b0, limit_q, {StateFrac{1'b0}}}));
      end
      if (phase_q == phase_t'(PhaseExcessProduct)) begin
        excess_product_q <= excess_diff_q * $signed({1'b0, voltage_q});
      end
    end
  end

  assign forecast_excess_o = ExcessWidth'(excess_product_q >>> ExcessShift);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(model_multiply && ahead_multiply))
  else $error("hrt_rail_model: model and look-ahead share a multiply cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ahead_multiply && ahead_update))
  else $error("hrt_rail_model: look-ahead multiply and update in one cycle");

  // The forecast excess is complete before the evaluation reads it
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q == phase_t'(PhaseEvaluate) |->
                   $stable(
      excess_product_q
  ))
  else $error("hrt_rail_model: forecast excess changes in the evaluation phase");
`endif

endmodule
