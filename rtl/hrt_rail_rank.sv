// Rail trip: live excess in power, shared-resource order, sample trip and escalation.
module hrt_rail_rank
  import hrt_pkg::*;
#(
    parameter int unsigned FrameCycles = 32,
    parameter int unsigned PhaseWidth  = $clog2(FrameCycles),
    parameter int unsigned ExcessWidth = 24
) (
    input  logic                                                            clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            [CORES_PER_RAIL-1:0][ACTIVITY_W+PhaseWidth-1:0] core_load_i,
    // Only the flag and the guaranteed portion are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_core_alloc_t [CORES_PER_RAIL-1:0]                            core_alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  level_t          [CORES_PER_RAIL-1:0]                            guard_level_i,
    input  level_t          [CORES_PER_RAIL-1:0]                            slow_level_i,
    input  logic                                                            sample_valid_i,
    input  logic            [     CURRENT_W-1:0]                            sample_current_i,
    input  logic            [     CURRENT_W-1:0]                            current_limit_i,
    input  logic            [     VOLTAGE_W-1:0]                            nominal_voltage_i,
    input  logic            [   RAIL_COEF_W-1:0]                            load_gain_i,
    input  logic            [     CURRENT_W-1:0]                            load_offset_i,
    input  level_t                                                          trip_level_i,
    input  level_t                                                          trip_step_i,
    input  logic signed     [     CURRENT_W+9:0]                            forecast_peak_i,
    input  logic signed     [   ExcessWidth-1:0]                            forecast_excess_i,
    output level_t          [CORES_PER_RAIL-1:0]                            trip_level_o,
    output logic            [CORES_PER_RAIL-1:0]                            live_above_o,
    output logic                                                            trip_o,
    output logic                                                            guard_o
);

  // FORMATS
  // Live currents are in eighths of a current code. Live power, excess and
  // their sums are in the power format: eighths, the current code's and the
  // voltage code's fraction bits, less the power format's.
  localparam int unsigned LoadGainFrac = 8;
  localparam int unsigned LiveFrac = 3;
  localparam int unsigned CoreLoadWidth = ACTIVITY_W + PhaseWidth;
  localparam int unsigned LoadProductWidth = CoreLoadWidth + RAIL_COEF_W;
  localparam int unsigned LiveShift = LoadGainFrac + PhaseWidth - LiveFrac;
  localparam int unsigned LiveWidth = CoreLoadWidth + RAIL_COEF_W - LiveShift + 1;
  localparam int unsigned PowerProductWidth = LiveWidth + VOLTAGE_W;
  localparam int unsigned PowerShift = LiveFrac + RAIL_POWER_SHIFT;
  localparam int unsigned LaneWidth = $clog2(CORES_PER_RAIL);
  localparam int unsigned SumWidth = LiveWidth + LaneWidth;
  localparam int unsigned CompareWidth = SumWidth + 2;
  localparam int unsigned SamplePowerWidth = CURRENT_W + VOLTAGE_W;
  localparam int unsigned SampleDiffWidth = SamplePowerWidth + 1;

  // Frame phases of the live figures, one lane a cycle, and of the order
  localparam int unsigned PhasePower = 3;
  localparam int unsigned PhaseExcess = PhasePower + 1;
  localparam int unsigned PhaseRank = PhaseExcess + CORES_PER_RAIL;
  localparam int unsigned PhaseSum = PhaseRank + 1;
  localparam int unsigned PhaseSumLast = PhaseSum + CORES_PER_RAIL - 1;
  localparam int unsigned PhaseEvaluate = FrameCycles - 1;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [LiveWidth-1:0] live_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic signed [CompareWidth-1:0] compare_t;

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

  // SETTINGS COPIES
  logic [RAIL_COEF_W-1:0] load_gain_q;
  logic [  CURRENT_W-1:0] load_offset_q;
  logic [  VOLTAGE_W-1:0] voltage_q;
  logic [  CURRENT_W-1:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_gain_q   <= '0;
      load_offset_q <= '0;
      voltage_q     <= '0;
      limit_q       <= '0;
    end else begin
      load_gain_q   <= load_gain_i;
      load_offset_q <= load_offset_i;
      voltage_q     <= nominal_voltage_i;
      limit_q       <= current_limit_i;
    end
  end

  // LIVE EXCESS
  // One lane a cycle: the lane's load is picked in phase k, multiplied by the
  // gain in k + 1, scaled in k + 2 and taken to power in k + 3. The
  // guaranteed portion is registered in k + 3, because the port arrives late,
  // and the excess is registered at the end of k + 4.
  logic   [    CoreLoadWidth-1:0] live_load_q;
  logic   [ LoadProductWidth-1:0] live_product_q;
  live_t                          live_current_q;
  logic   [PowerProductWidth-1:0] live_power_product;
  live_t                          live_power_q;
  power_t                         guaranteed_q;
  live_t  [   CORES_PER_RAIL-1:0] excess_q;
  logic   [   CORES_PER_RAIL-1:0] live_above_q;
  lane_t                          guaranteed_lane;
  lane_t                          excess_lane;
  logic                           excess_write;
  logic                           live_above;

  assign guaranteed_lane = lane_t'(phase_q - phase_t'(PhasePower));
  assign excess_lane = lane_t'(phase_q - phase_t'(PhaseExcess));
  assign excess_write = (phase_q >= phase_t'(PhaseExcess)) && (phase_q < phase_t'(PhaseRank));
  assign live_power_product = PowerProductWidth'(live_current_q) * PowerProductWidth'(voltage_q);
  assign live_above = live_power_q > live_t'(guaranteed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_load_q    <= '0;
      live_product_q <= '0;
      live_current_q <= '0;
      live_power_q   <= '0;
      guaranteed_q   <= '0;
      excess_q       <= '0;
      live_above_q   <= '0;
    end else begin
      live_load_q    <= core_load_i[lane_t'(phase_q)];
      live_product_q <= LoadProductWidth'(live_load_q) * LoadProductWidth'(load_gain_q);
      live_current_q <= live_t'(live_product_q >> LiveShift) + live_t'(load_offset_q);
      live_power_q   <= live_t'(live_power_product >> PowerShift);
      guaranteed_q   <= core_alloc_i[guaranteed_lane].guaranteed;
      if (excess_write) begin
        live_above_q[excess_lane] <= live_above;
        excess_q[excess_lane]     <= live_above ? live_power_q - live_t'(guaranteed_q) : '0;
      end
    end
  end

  assign live_above_o = live_above_q;

  // SHARED-RESOURCE ORDER
  // Candidates are marked and ordered in phase PhaseRank. Each core then sums
  // the excess of the candidates ahead of it, one candidate a cycle.
  level_t [CORES_PER_RAIL-1:0]                     trip_level_q;
  level_t [CORES_PER_RAIL-1:0]                     keep;
  logic   [CORES_PER_RAIL-1:0]                     candidate_q;
  logic   [CORES_PER_RAIL-1:0]                     first_q;  // no candidate ahead
  logic   [CORES_PER_RAIL-1:0][CORES_PER_RAIL-1:0] ahead_q;
  sum_t   [CORES_PER_RAIL-1:0]                     ahead_sum_q;
  logic   [CORES_PER_RAIL-1:0]                     candidate;
  logic   [CORES_PER_RAIL-1:0][CORES_PER_RAIL-1:0] ahead;
  lane_t                                           sum_lane;
  logic                                            sum_step;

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
    end
  end

  // SAMPLE TRIP
  // Armed after reset and by a sample at or under the limit, so it fires
  // once per excursion. Its excess in power is formed in the sample's cycle
  // from the port register. A settle evaluation leaves it pending.
  logic                               sample_armed_q;  // last sample at or under the limit
  logic                               sample_pending_q;
  logic        [SamplePowerWidth-1:0] sample_power_q;
  logic        [SamplePowerWidth-1:0] limit_power_q;
  logic signed [ SampleDiffWidth-1:0] sample_diff;
  logic                               sample_trip;
  logic                               settle_q;

  assign sample_trip = sample_valid_i && (sample_current_i > current_limit_i) && sample_armed_q;
  // The sample's power is taken in its own cycle and the limit's power every
  // cycle, so neither multiply sits behind the port or the other's subtract.
  assign sample_diff = $signed({1'b0, sample_power_q}) - $signed({1'b0, limit_power_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_armed_q   <= 1'b1;
      sample_pending_q <= 1'b0;
      sample_power_q   <= '0;
      limit_power_q    <= '0;
    end else begin
      limit_power_q <= SamplePowerWidth'(limit_q) * SamplePowerWidth'(voltage_q);
      if (sample_valid_i) begin
        sample_armed_q <= (sample_current_i <= current_limit_i);
      end
      if (sample_trip) begin
        sample_pending_q <= 1'b1;
        sample_power_q   <= SamplePowerWidth'(sample_current_i) * SamplePowerWidth'(voltage_q);
      end else if ((phase_q == phase_t'(PhaseEvaluate)) && !settle_q) begin
        sample_pending_q <= 1'b0;
      end
    end
  end

  // TRIP
  // A candidate is raised while the candidates ahead of it leave part of the
  // forecast excess, or that of the pending sample, uncovered.
  logic                          evaluate;
  logic                          forecast_over;
  logic                          over;
  logic                          release_levels;
  logic                          raise;
  logic                          first_stage;
  logic     [CORES_PER_RAIL-1:0] selected;
  logic     [CORES_PER_RAIL-1:0] raised;
  logic                          escalating_a_q;
  logic                          escalating_b_q;
  level_t                        escalation_a_q;
  level_t                        escalation_b_q;
  level_t                        escalation_a_next;
  level_t                        escalation_b_next;
  logic     [CORES_PER_RAIL-1:0] group_a_lower;
  logic     [CORES_PER_RAIL-1:0] group_b_lower;
  compare_t                      forecast_reach;
  compare_t                      sample_reach;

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
  // The over test reads the limit of the evaluation cycle itself
  assign forecast_over = forecast_peak_i > $signed({2'b00, current_limit_i, 8'b0});
  assign over = forecast_over || sample_pending_q;
  assign release_levels = evaluate && !over && sample_armed_q;
  assign raise = evaluate && over && !settle_q;
  assign first_stage = |candidate_q;
  assign forecast_reach = CompareWidth'(forecast_excess_i);
  assign sample_reach = CompareWidth'(sample_diff >>> RAIL_POWER_SHIFT);
  assign escalation_a_next = next_level(escalating_a_q, escalation_a_q, trip_level_i, trip_step_i);
  assign escalation_b_next = next_level(escalating_b_q, escalation_b_q, trip_level_i, trip_step_i);

  always_comb begin
    for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
      automatic compare_t covered;
      covered = compare_t'({1'b0, ahead_sum_q[lane]});
      selected[lane] = candidate_q[lane] &&
          (first_q[lane] || (covered < forecast_reach) ||
           (sample_pending_q && (covered < sample_reach)));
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
      if (release_levels) begin
        trip_level_q   <= '0;
        escalating_a_q <= 1'b0;
        escalating_b_q <= 1'b0;
        escalation_a_q <= '0;
        escalation_b_q <= '0;
        settle_q       <= 1'b0;
      end else if (evaluate && (settle_q || !over)) begin
        // The last sample is still over: the levels hold, the settle is spent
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

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_o |-> trip_o)
  else $error("hrt_rail_rank: guard break without a trip");

  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_o |-> $past(
      phase_q
  ) == phase_t'(PhaseEvaluate))
  else $error("hrt_rail_rank: trip outside the evaluation phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_o |=> !trip_o)
  else $error("hrt_rail_rank: trip pulse longer than one cycle");

  // The trip levels never fall while the last sample is over the limit
  for (genvar lane = 0; lane < CORES_PER_RAIL; lane++) begin : g_hold_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
        sample_armed_q
    ) |-> trip_level_q[lane] >= $past(
        trip_level_q[lane]
    ))
    else $error("hrt_rail_rank: trip level released while the last sample is over");
  end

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
    else $error("hrt_rail_rank: first stage raised a core past its keep level");
  end
`endif

endmodule
