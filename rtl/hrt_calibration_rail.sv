// Gain and offset calibration datapath of one rail.
module hrt_calibration_rail
  import hrt_pkg::*;
#(
    parameter int unsigned Stages = 12
) (
    input  logic                                clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                start_i,
    input  logic    [        Stages-2:0]        stage_i,
    input  logic                                commit_i,  // last stage, unless aborted
    input  gain_t                               cal_gain_min_i,
    input  gain_t                               cal_gain_max_i,
    input  gain_t                               cal_gain_step_i,
    input  power_t                              cal_offset_max_i,
    input  power_t                              cal_offset_step_i,
    input  logic    [  CAL_SETTLE_W-1:0]        cal_settle_i,
    input  power_t  [CORES_PER_RAIL-1:0]        estimate_i,
    input  logic    [ RAIL_ENERGY_W-1:0]        energy_i,
    input  logic    [SAMPLE_COUNT_W-1:0]        samples_i,
    input  logic                                dropped_i,
    output gain_t                               gain_o,
    output spower_t                             offset_o,
    output spower_t                             step_o,     // prediction moved at the level
    output power_t                              estimate_o
);

  localparam int unsigned PairW = POWER_W + 1;
  localparam int unsigned SumW = POWER_W + 3;
  localparam int unsigned SumHalfW = 12;
  localparam int unsigned GainPartW = GAIN_W + SumHalfW;
  localparam int unsigned ScaledW = GAIN_W + SumW;
  localparam int unsigned PredW = ScaledW - CAL_GAIN_FRAC + 2;  // signed, offset added
  localparam int unsigned EnergyPredW = PredW + SAMPLE_COUNT_W + 1;
  localparam int unsigned ErrorW = EnergyPredW + 1;
  localparam int unsigned GapW = PredW + 1;  // signed, mean power less prediction
  localparam int unsigned DiffW = GapW + 1;
  localparam int unsigned ShiftW = 6;
  localparam spower_t SPowerMax = spower_t'((1 << POWER_W) - 1);
  localparam int unsigned LiftedW = DiffW + CAL_GAIN_FRAC;
  localparam int unsigned DivisorW = RAIL_ENERGY_W - POWER_W;
  localparam gain_t GainOne = gain_t'(1 << CAL_GAIN_FRAC);

  // Level and reference points of a rail
  localparam int unsigned PointLevel = 0;
  localparam int unsigned PointRef = 1;
  localparam int unsigned Points = 2;

  typedef logic signed [ErrorW-1:0] error_t;

  // LOG2 CEILING
  // Smallest k with 2^k at or above the value, 0 for 0 and 1.
  function automatic logic [ShiftW-1:0] ceil_log2(input logic [SumW-1:0] value);
    logic [  SumW-1:0] below;
    logic [ShiftW-1:0] result;
    below  = value - 1'b1;
    result = '0;
    if (value > SumW'(1)) begin
      for (int bit_idx = 0; bit_idx < SumW; bit_idx++) begin
        if (below[bit_idx]) begin
          result = ShiftW'(bit_idx + 1);
        end
      end
    end
    return result;
  endfunction

  // GAIN PRODUCT
  // Gain times a rail load in two partial products, summed and rounded a stage later.
  function automatic logic [2*GainPartW-1:0] gain_parts(input gain_t gain,
                                                        input logic [SumW-1:0] load);
    logic [GainPartW-1:0] high;
    logic [GainPartW-1:0] low;
    high = gain * load[SumW-1:SumHalfW];
    low  = gain * load[SumHalfW-1:0];
    return {high, low};
  endfunction

  function automatic logic [ScaledW:0] gain_sum(input logic [2*GainPartW-1:0] parts);
    return (ScaledW + 1)'({parts[2*GainPartW-1:GainPartW], SumHalfW'(0)})
           + (ScaledW + 1)'(parts[GainPartW-1:0]) + (ScaledW + 1)'(1 << (CAL_GAIN_FRAC - 1));
  endfunction

  // DATAPATH
  logic        [               3:0][PairW-1:0] pair;
  logic        [ RAIL_ENERGY_W-1:0]            energy;
  logic        [SAMPLE_COUNT_W-1:0]            samples;
  logic                                        enable;
  logic        [          SumW-1:0]            sum;
  logic        [        ShiftW-1:0]            sample_log;
  logic        [   2*GainPartW-1:0]            scaled_parts;
  logic        [         ScaledW:0]            scaled;
  logic signed [         PredW-1:0]            predicted;
  logic signed [   EnergyPredW-1:0]            energy_predicted;
  error_t                                      error;
  logic                                        error_negative;
  logic        [        ErrorW-1:0]            error_magnitude;
  logic signed [         DiffW-1:0]            difference;
  logic                                        difference_negative;
  logic        [         DiffW-1:0]            difference_magnitude;
  logic        [       LiftedW-1:0]            gain_raw;
  logic        [        ErrorW-1:0]            offset_raw;
  gain_t                                       gain_delta;
  power_t                                      offset_delta;
  logic                                        gain_down;
  logic        [     GainPartW-1:0]            shift_high;
  logic        [     GainPartW-1:0]            shift_low;
  logic        [         POWER_W:0]            compensation;
  // The rounding remainder below the compensation is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       ScaledW-1:0]            shift_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // Load history, written at commit
  logic        [          SumW-1:0]            load_prev;
  logic                                        prev_valid;
  logic        [  CAL_SETTLE_W-1:0]            settle;
  logic        [          SumW-1:0]            level_load;
  power_t                                      level_power;
  logic        [               1:0]            level_count;  // kept windows, up to 2
  logic        [          SumW-1:0]            ref_load;
  power_t                                      ref_power;
  logic                                        ref_valid;

  // SAMPLE AND PARTIAL SUMS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair    <= '0;
      energy  <= '0;
      samples <= '0;
      enable  <= 1'b0;
    end else if (start_i) begin
      // Only pairs are added behind the port, the rest in stage 0
      for (int index = 0; index < 4; index++) begin
        pair[index] <= PairW'(estimate_i[2*index])
                       + PairW'(estimate_i[2*index+1]);
      end
      energy  <= energy_i;
      samples <= samples_i;
      enable  <= !dropped_i && (samples_i != '0);
    end
  end

  // LEVEL AND REFERENCE GAPS
  // Mean power less prediction at the level and at the reference, under the
  // present gain and offset. Both points are held state, so this chain
  // starts with the stage. An element of a packed array reads as unsigned,
  // so every signed element is cast back before it is widened.
  logic        [Points-1:0][SumW-1:0]        point_load;
  power_t      [Points-1:0]                  point_power;
  logic        [Points-1:0][2*GainPartW-1:0] point_parts;
  logic        [Points-1:0][ScaledW:0]       point_scaled;
  logic signed [Points-1:0][PredW-1:0]       point_predicted;
  logic signed [Points-1:0][GapW-1:0]        point_gap;

  assign point_load[PointLevel]  = level_load;
  assign point_load[PointRef]    = ref_load;
  assign point_power[PointLevel] = level_power;
  assign point_power[PointRef]   = ref_power;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_parts     <= '0;
      point_scaled    <= '0;
      point_predicted <= '0;
      point_gap       <= '0;
      difference      <= '0;
    end else begin
      for (int point = 0; point < Points; point++) begin
        if (start_i) begin
          point_parts[point] <= gain_parts(gain_o, point_load[point]);
        end
        if (stage_i[0]) begin
          point_scaled[point] <= gain_sum(point_parts[point]);
        end
        if (stage_i[1]) begin
          point_predicted[point] <= $signed(PredW'(point_scaled[point] >> CAL_GAIN_FRAC))
                                    + PredW'(offset_o);
        end
        if (stage_i[2]) begin
          point_gap[point] <= $signed(GapW'(point_power[point]))
                              - GapW'($signed(point_predicted[point]));
        end
      end
      if (stage_i[3]) begin
        difference <= DiffW'($signed(point_gap[PointLevel]))
                      - DiffW'($signed(point_gap[PointRef]));
      end
    end
  end

  // RAIL SUM AND PREDICTION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum              <= '0;
      sample_log       <= '0;
      scaled_parts     <= '0;
      scaled           <= '0;
      predicted        <= '0;
      energy_predicted <= '0;
      error            <= '0;
    end else begin
      if (stage_i[0]) begin
        sum        <= SumW'(pair[0]) + SumW'(pair[1]) + SumW'(pair[2]) + SumW'(pair[3]);
        sample_log <= ceil_log2(SumW'(samples));
      end
      if (stage_i[1]) begin
        scaled_parts <= gain_parts(gain_o, sum);
      end
      if (stage_i[2]) begin
        scaled <= gain_sum(scaled_parts);
      end
      if (stage_i[3]) begin
        predicted <= $signed(PredW'(scaled >> CAL_GAIN_FRAC)) + PredW'(offset_o);
      end
      if (stage_i[4]) begin
        energy_predicted <= predicted * $signed({1'b0, samples});
      end
      if (stage_i[5]) begin
        error <= ErrorW'($signed({1'b0, energy})) - ErrorW'(energy_predicted);
      end
    end
  end

  // MEAN POWER PER SAMPLE
  // The quotient is ready in the commit cycle. A window whose mean would not
  // fit the power format does not enter the level.
  logic                fits;
  logic                divide_done;
  logic [POWER_W-1:0]  mean_power;
  // The remainder is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DivisorW-1:0] divide_remainder;
  logic                divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fits = enable && (energy[RAIL_ENERGY_W-1:POWER_W] < DivisorW'(samples));

  hrt_divider #(
      .DividendWidth(RAIL_ENERGY_W),
      .DivisorWidth (DivisorW),
      .QuotientWidth(POWER_W)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (stage_i[0] && fits),
      .dividend_i (energy),
      .divisor_i  (DivisorW'(samples)),
      .busy_o     (divide_busy),
      .done_o     (divide_done),
      .quotient_o (mean_power),
      .remainder_o(divide_remainder)
  );

  // LOAD CHANGE AND PAIRING
  logic [SumW:0]           departure_signed;
  logic [SumW:0]           change_signed;
  logic                    departure_negative;
  logic [SumW-1:0]         departure;
  logic [SumW-1:0]         change_size;
  logic [ShiftW-1:0]       departure_log;
  logic                    paired;
  logic                    change;
  logic                    quiet;
  logic [CAL_SETTLE_W-1:0] settle_next;

  assign departure_signed = {1'b0, level_load} - {1'b0, ref_load};
  assign change_signed    = {1'b0, sum} - {1'b0, load_prev};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departure_negative <= 1'b0;
      departure          <= '0;
      change_size        <= '0;
      departure_log      <= '0;
      paired             <= 1'b0;
      change             <= 1'b0;
      quiet              <= 1'b0;
      settle_next        <= '0;
    end else begin
      if (stage_i[1]) begin
        departure_negative <= departure_signed[SumW];
        departure <= departure_signed[SumW] ? SumW'(-departure_signed) : SumW'(departure_signed);
        change_size <= change_signed[SumW] ? SumW'(-change_signed) : SumW'(change_signed);
      end
      if (stage_i[2]) begin
        departure_log <= ceil_log2(departure);
        paired <= ref_valid && (level_count != '0) && (departure != '0)
                  && (departure >= (ref_load >> 3));
        change <= prev_valid && (change_size != '0) && (change_size >= (load_prev >> 3));
      end
      // A window with no estimated load, such as those ahead of the first
      // estimates after a reset, is skipped. Kept as a level it would become a
      // reference at zero load and pull the gain toward that chord.
      if (stage_i[3]) begin
        if (change) begin
          quiet       <= (cal_settle_i == '0) && (sum != '0);
          settle_next <= (cal_settle_i == '0) ? '0 : cal_settle_i - 1'b1;
        end else begin
          quiet       <= (settle == '0) && (sum != '0);
          settle_next <= (settle == '0) ? '0 : settle - 1'b1;
        end
      end
    end
  end

  // STEP SIZES
  // The gain step is a quarter to all of the correction that the gap
  // difference asks for, and the offset step an eighth to a quarter of the
  // mean error. Both divisions are shifts by the rounded-up logarithm, so
  // neither step passes its correction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_negative       <= 1'b0;
      error_magnitude      <= '0;
      difference_negative  <= 1'b0;
      difference_magnitude <= '0;
      gain_raw             <= '0;
      offset_raw           <= '0;
      gain_delta           <= '0;
      offset_delta         <= '0;
      gain_down            <= 1'b0;
      shift_high           <= '0;
      shift_low            <= '0;
      compensation         <= '0;
    end else begin
      if (stage_i[6]) begin
        error_negative       <= error < 0;
        error_magnitude      <= (error < 0) ? ErrorW'(-error) : ErrorW'(error);
        difference_negative  <= difference < 0;
        difference_magnitude <= (difference < 0) ? DiffW'(-difference) : DiffW'(difference);
      end
      if (stage_i[7]) begin
        gain_raw   <= {difference_magnitude, CAL_GAIN_FRAC'(0)} >> departure_log;
        offset_raw <= (error_magnitude >> sample_log) + ErrorW'(3);
      end
      if (stage_i[8]) begin
        if (!paired) begin
          gain_delta <= '0;
        end else if (gain_raw > LiftedW'(cal_gain_step_i)) begin
          gain_delta <= cal_gain_step_i;
        end else begin
          gain_delta <= GAIN_W'(gain_raw);
        end
        if ((offset_raw >> 2) > ErrorW'(cal_offset_step_i)) begin
          offset_delta <= cal_offset_step_i;
        end else begin
          offset_delta <= POWER_W'(offset_raw >> 2);
        end
        gain_down <= difference_negative ^ departure_negative;
      end
      if (stage_i[9]) begin
        {shift_high, shift_low} <= gain_parts(gain_delta, level_load);
      end
      if (stage_i[10]) begin
        compensation <= (|shift_sum[ScaledW-1:CAL_GAIN_FRAC+POWER_W+1])
                        ? '1 : shift_sum[CAL_GAIN_FRAC+:POWER_W+1];
      end
    end
  end

  assign shift_sum = ScaledW'(gain_sum({shift_high, shift_low}));

  // LOAD HISTORY
  // The level is a running mean of the kept windows since the last load
  // change, which takes 1, 1/2 and then 1/4 of each new window. The move is
  // written as ((2^k - 1) x level + new) / 2^k, so that one carry-save sum
  // and one add fit the commit cycle behind the divider. At a change the
  // level becomes the reference.
  logic                keep;
  logic [SumW+1:0]     level_load_sum;
  logic [POWER_W+1:0]  level_power_sum;

  assign keep = fits && quiet;
  assign level_load_sum = (level_count == 2'd2)
                          ? {1'b0, level_load, 1'b0} + {2'b0, level_load} + {2'b0, sum}
                          : {2'b0, level_load} + {2'b0, sum};
  assign level_power_sum = (level_count == 2'd2)
                           ? {1'b0, level_power, 1'b0} + {2'b0, level_power} + {2'b0, mean_power}
                           : {2'b0, level_power} + {2'b0, mean_power};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_prev   <= '0;
      prev_valid  <= 1'b0;
      settle      <= '0;
      level_load  <= '0;
      level_power <= '0;
      level_count <= '0;
      ref_load    <= '0;
      ref_power   <= '0;
      ref_valid   <= 1'b0;
    end else if (commit_i) begin
      load_prev  <= sum;
      prev_valid <= 1'b1;
      settle     <= settle_next;
      if (change && level_count != '0) begin
        ref_load  <= level_load;
        ref_power <= level_power;
        ref_valid <= 1'b1;
      end
      if (keep && (change || level_count == '0)) begin
        level_load  <= sum;
        level_power <= mean_power;
        level_count <= 2'd1;
      end else if (keep) begin
        level_load  <= SumW'(level_load_sum >> level_count);
        level_power <= POWER_W'(level_power_sum >> level_count);
        level_count <= 2'd2;
      end else if (change) begin
        level_count <= '0;
      end
    end
  end

  // CLAMPED UPDATE
  logic        [ GAIN_W+1:0] gain_moved;
  logic signed [POWER_W+2:0] offset_step;
  logic signed [POWER_W+2:0] offset_shift;
  logic signed [POWER_W+2:0] offset_moved;
  logic signed [POWER_W+2:0] offset_limit;
  logic                      update;
  gain_t                     gain_next;
  spower_t                   offset_next;
  logic signed [POWER_W+3:0] step_moved;
  logic                      step_due_q;  // the last commit updated
  spower_t                   step_base_q;  // offset before it
  logic signed [POWER_W+2:0] step_shift_q;  // compensation term it applied
  power_t                    estimate_next;

  assign gain_moved = gain_down ? {2'b0, gain_o} - {2'b0, gain_delta}
                                : {2'b0, gain_o} + {2'b0, gain_delta};
  assign offset_step = error_negative ? -$signed(
      {3'b0, offset_delta}
  ) : $signed(
      {3'b0, offset_delta}
  );
  assign offset_shift = gain_down ? $signed(
      {2'b0, compensation}
  ) : -$signed(
      {2'b0, compensation}
  );
  assign offset_moved = (POWER_W + 3)'(offset_o) + offset_step + offset_shift;
  assign offset_limit = $signed({3'b0, cal_offset_max_i});

  always_comb begin
    update = enable && quiet;

    if (gain_moved[GAIN_W+1]) begin
      gain_next = cal_gain_min_i;
    end else if (gain_moved > {2'b0, cal_gain_max_i}) begin
      gain_next = cal_gain_max_i;
    end else if (gain_moved < {2'b0, cal_gain_min_i}) begin
      gain_next = cal_gain_min_i;
    end else begin
      gain_next = GAIN_W'(gain_moved);
    end

    if (offset_moved > offset_limit) begin
      offset_next = spower_t'(offset_limit);
    end else if (offset_moved < -offset_limit) begin
      offset_next = spower_t'(-offset_limit);
    end else begin
      offset_next = spower_t'(offset_moved);
    end

    if (predicted < 0) begin
      estimate_next = '0;
    end else if (predicted > $signed(PredW'(POWER_MAX))) begin
      estimate_next = POWER_MAX;
    end else begin
      estimate_next = POWER_W'(predicted);
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_o     <= GainOne;
      offset_o   <= '0;
      estimate_o <= '0;
    end else if (commit_i) begin
      if (update) begin
        gain_o   <= gain_next;
        offset_o <= offset_next;
      end
      estimate_o <= estimate_next;
    end
  end

  // PREDICTION STEP
  // The compensation of a gain step leaves the prediction at the level where
  // it was, so the prediction moved by what remains of the offset move. It is
  // formed in the cycle after the commit, because the clamp of the offset
  // already fills the commit cycle. Stage L starts one cycle later still.
  assign step_moved = (POWER_W + 4)'(offset_o) - (POWER_W + 4)'(step_base_q)
                    - (POWER_W + 4)'(step_shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_due_q   <= 1'b0;
      step_base_q  <= '0;
      step_shift_q <= '0;
      step_o       <= '0;
    end else begin
      step_due_q <= commit_i;
      if (commit_i) begin
        step_base_q  <= offset_o;
        step_shift_q <= update ? offset_shift : '0;
      end
      if (step_due_q) begin
        if (step_moved > (POWER_W + 4)'(SPowerMax)) begin
          step_o <= SPowerMax;
        end else if (step_moved < -(POWER_W + 4)'(SPowerMax)) begin
          step_o <= -SPowerMax;
        end else begin
          step_o <= spower_t'(step_moved);
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The level takes the quotient of this very stage
  a_quotient_at_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i && fits |-> divide_done);

  a_gain_step_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_i && (cal_gain_min_i <= cal_gain_max_i)
    && (gain_o >= cal_gain_min_i) && (gain_o <= cal_gain_max_i)
    |=> ((gain_o >= $past(gain_o)) ? gain_o - $past(gain_o) : $past(gain_o) - gain_o)
        <= $past(cal_gain_step_i));

  a_hold_without_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_i && !update |=> $stable(gain_o) && $stable(offset_o));
`endif

endmodule
