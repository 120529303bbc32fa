// Per-rail gain and offset calibration of the core estimates against rail energy.
module hrt_calibration
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_pkg::hrt_cfg_t,
    parameter type est_t = hrt_pkg::hrt_core_est_t
) (
    input  logic                                         clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the calibration fields of the shared structs are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                         cfg_i,
    input  hrt_seq_t                                     seq_i,
    input  est_t     [NUM_CORES-1:0]                     est_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_RAILS-1:0][ RAIL_ENERGY_W-1:0] rail_energy_i,
    input  logic     [NUM_RAILS-1:0][SAMPLE_COUNT_W-1:0] rail_samples_i,
    input  logic     [NUM_RAILS-1:0]                     rail_dropped_i,
    output gain_t    [NUM_RAILS-1:0]                     gain_o,
    output spower_t  [NUM_RAILS-1:0]                     offset_o,
    output power_t   [NUM_RAILS-1:0]                     rail_estimate_o,
    output logic                                         done_o
);

  localparam int unsigned QuadW = POWER_W + 2;
  localparam int unsigned SumW = POWER_W + 3;
  localparam int unsigned SumHalfW = 12;
  localparam int unsigned GainPartW = GAIN_W + SumHalfW;
  localparam int unsigned ScaledW = GAIN_W + SumW;
  localparam int unsigned PredW = ScaledW - CAL_GAIN_FRAC + 2;  // signed, offset added
  localparam int unsigned EnergyPredW = PredW + SAMPLE_COUNT_W + 1;
  localparam int unsigned ErrorW = EnergyPredW + 1;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned GainLift = CAL_GAIN_FRAC - 1;  // half of the full gain correction
  localparam int unsigned LiftedW = ErrorW + GainLift;
  localparam int unsigned MeanShift = 3;  // load mean as an EMA with alpha 1/8
  localparam int unsigned Stages = 12;
  localparam gain_t GainOne = gain_t'(1 << CAL_GAIN_FRAC);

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

  // STAGE SEQUENCE
  logic [Stages-1:0] stage;
  logic              start;

  assign start = seq_i.start[STAGE_CALIBRATE] & ~seq_i.abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage <= '0;
    end else if (seq_i.abort) begin
      stage <= '0;
    end else begin
      stage <= {stage[Stages-2:0], start};
    end
  end

  // PER RAIL DATAPATH
  logic    [NUM_RAILS-1:0] update_next;
  gain_t   [NUM_RAILS-1:0] gain_next;
  spower_t [NUM_RAILS-1:0] offset_next;
  power_t  [NUM_RAILS-1:0] estimate_next;

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    localparam int unsigned Base = rail * CORES_PER_RAIL;

    logic        [               1:0][QuadW-1:0] quad;
    logic        [ RAIL_ENERGY_W-1:0]            energy;
    logic        [SAMPLE_COUNT_W-1:0]            samples;
    logic                                        enable;
    logic        [          SumW-1:0]            sum;
    logic        [        ShiftW-1:0]            sample_log;
    logic        [        ShiftW-1:0]            sum_log;
    logic        [     GainPartW-1:0]            scaled_high;
    logic        [     GainPartW-1:0]            scaled_low;
    logic        [         ScaledW:0]            scaled;
    logic signed [         PredW-1:0]            predicted;
    logic signed [   EnergyPredW-1:0]            energy_predicted;
    error_t                                      error;
    logic                                        error_negative;
    logic        [        ErrorW-1:0]            error_magnitude;
    logic        [       LiftedW-1:0]            gain_raw;
    logic        [        ErrorW-1:0]            offset_raw;
    gain_t                                       gain_delta;
    power_t                                      offset_delta;
    logic        [          SumW-1:0]            load_mean;
    logic                                        mean_valid;
    logic                                        departure_negative;
    logic        [          SumW-1:0]            departure;
    logic                                        attribute;
    logic                                        gain_down;
    logic        [     GainPartW-1:0]            shift_high;
    logic        [     GainPartW-1:0]            shift_low;
    logic        [         POWER_W:0]            compensation;
    // The rounding remainder below the compensation is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [       ScaledW-1:0]            shift_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    // SAMPLE AND PARTIAL SUMS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quad    <= '0;
        energy  <= '0;
        samples <= '0;
        enable  <= 1'b0;
      end else if (start) begin
        for (int half = 0; half < 2; half++) begin
          quad[half] <= QuadW'(est_i[Base+4*half].estimate) + QuadW'(est_i[Base+4*half+1].estimate)
                        + QuadW'(est_i[Base+4*half+2].estimate)
                        + QuadW'(est_i[Base+4*half+3].estimate);
        end
        energy  <= rail_energy_i[rail];
        samples <= rail_samples_i[rail];
        enable  <= !rail_dropped_i[rail] && (rail_samples_i[rail] != '0);
      end
    end

    // RAIL SUM AND PREDICTION
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum              <= '0;
        sample_log       <= '0;
        sum_log          <= '0;
        scaled_high      <= '0;
        scaled_low       <= '0;
        scaled           <= '0;
        predicted        <= '0;
        energy_predicted <= '0;
        error            <= '0;
      end else begin
        if (stage[0]) begin
          sum        <= SumW'(quad[0]) + SumW'(quad[1]);
          sample_log <= ceil_log2(SumW'(samples));
        end
        if (stage[1]) begin
          scaled_high <= gain_o[rail] * sum[SumW-1:SumHalfW];
          scaled_low  <= gain_o[rail] * sum[SumHalfW-1:0];
          sum_log     <= ceil_log2(sum);
        end
        if (stage[2]) begin
          scaled <= (ScaledW + 1)'({scaled_high, SumHalfW'(0)}) + (ScaledW + 1)'(scaled_low)
                    + (ScaledW + 1)'(1 << (CAL_GAIN_FRAC - 1));
        end
        if (stage[3]) begin
          predicted <= $signed(PredW'(scaled >> CAL_GAIN_FRAC)) + PredW'(offset_o[rail]);
        end
        if (stage[4]) begin
          energy_predicted <= predicted * $signed({1'b0, samples});
        end
        if (stage[5]) begin
          error <= ErrorW'($signed({1'b0, energy})) - ErrorW'(energy_predicted);
        end
      end
    end

    // LOAD DEPARTURE
    // Gain and offset cannot be told apart at one load. When the rail load
    // has moved from its running mean by an eighth or more, the gain follows
    // the sign of error times departure and the offset is compensated so the
    // prediction at the mean load stays put. Otherwise the error is shared as
    // at a steady load, which still drives it to zero.
    logic [SumW:0] departure_signed;

    assign departure_signed = {1'b0, sum} - {1'b0, load_mean};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        departure_negative <= 1'b0;
        departure          <= '0;
        attribute          <= 1'b0;
      end else if (stage[1]) begin
        departure_negative <= departure_signed[SumW];
        departure <= departure_signed[SumW] ? SumW'(-departure_signed) : SumW'(departure_signed);
      end else if (stage[2]) begin
        attribute <= mean_valid && (departure >= (load_mean >> MeanShift));
      end
    end

    // STEP SIZES
    // The gain step is half the correction that would clear the error by gain
    // alone, and the offset step a quarter of the error. Both divisions are
    // shifts by the rounded-up logarithm, so the combined step never passes
    // the error.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        error_negative  <= 1'b0;
        error_magnitude <= '0;
        gain_raw        <= '0;
        offset_raw      <= '0;
        gain_delta      <= '0;
        offset_delta    <= '0;
        gain_down       <= 1'b0;
        shift_high      <= '0;
        shift_low       <= '0;
        compensation    <= '0;
      end else begin
        if (stage[6]) begin
          error_negative  <= error < 0;
          error_magnitude <= (error < 0) ? ErrorW'(-error) : ErrorW'(error);
        end
        if (stage[7]) begin
          gain_raw   <= {error_magnitude, GainLift'(0)} >> (sample_log + sum_log);
          offset_raw <= (error_magnitude >> sample_log) + ErrorW'(3);
        end
        if (stage[8]) begin
          if (sum == '0) begin
            gain_delta <= '0;
          end else if (gain_raw > LiftedW'(cfg_i.cal_gain_step)) begin
            gain_delta <= cfg_i.cal_gain_step;
          end else begin
            gain_delta <= GAIN_W'(gain_raw);
          end
          if ((offset_raw >> 2) > ErrorW'(cfg_i.cal_offset_step)) begin
            offset_delta <= cfg_i.cal_offset_step;
          end else begin
            offset_delta <= POWER_W'(offset_raw >> 2);
          end
          gain_down <= attribute ? (error_negative ^ departure_negative) : error_negative;
        end
        if (stage[9]) begin
          shift_high <= attribute ? gain_delta * load_mean[SumW-1:SumHalfW] : '0;
          shift_low  <= attribute ? gain_delta * load_mean[SumHalfW-1:0] : '0;
        end
        if (stage[10]) begin
          compensation <= (|shift_sum[ScaledW-1:CAL_GAIN_FRAC+POWER_W+1])
                          ? '1 : shift_sum[CAL_GAIN_FRAC+:POWER_W+1];
        end
      end
    end

    assign shift_sum = ScaledW'({shift_high, SumHalfW'(0)}) + ScaledW'(shift_low)
                       + ScaledW'(1 << (CAL_GAIN_FRAC - 1));

    // LOAD MEAN
    // The mean stays between its old value and the new load, so the top bits
    // of the signed sum are always zero.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SumW+1:0] mean_moved;
    /* verilator lint_on UNUSEDSIGNAL */

    assign mean_moved = $signed(
        {2'b0, load_mean}
    ) + ($signed(
        {departure_signed[SumW], departure_signed}
    ) >>> MeanShift);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        load_mean  <= '0;
        mean_valid <= 1'b0;
      end else if (stage[Stages-1] && !seq_i.abort) begin
        load_mean  <= mean_valid ? SumW'(mean_moved) : sum;
        mean_valid <= 1'b1;
      end
    end

    // CLAMPED UPDATE
    logic        [ GAIN_W+1:0] gain_moved;
    logic signed [POWER_W+2:0] offset_step;
    logic signed [POWER_W+2:0] offset_shift;
    logic signed [POWER_W+2:0] offset_moved;
    logic signed [POWER_W+2:0] offset_limit;

    assign gain_moved = gain_down ? {2'b0, gain_o[rail]} - {2'b0, gain_delta}
                                  : {2'b0, gain_o[rail]} + {2'b0, gain_delta};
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
    assign offset_moved = (POWER_W + 3)'(offset_o[rail]) + offset_step + offset_shift;
    assign offset_limit = $signed({3'b0, cfg_i.cal_offset_max});

    always_comb begin
      update_next[rail] = enable;

      if (gain_moved[GAIN_W+1]) begin
        gain_next[rail] = cfg_i.cal_gain_min;
      end else if (gain_moved > {2'b0, cfg_i.cal_gain_max}) begin
        gain_next[rail] = cfg_i.cal_gain_max;
      end else if (gain_moved < {2'b0, cfg_i.cal_gain_min}) begin
        gain_next[rail] = cfg_i.cal_gain_min;
      end else begin
        gain_next[rail] = GAIN_W'(gain_moved);
      end

      if (offset_moved > offset_limit) begin
        offset_next[rail] = spower_t'(offset_limit);
      end else if (offset_moved < -offset_limit) begin
        offset_next[rail] = spower_t'(-offset_limit);
      end else begin
        offset_next[rail] = spower_t'(offset_moved);
      end

      if (predicted < 0) begin
        estimate_next[rail] = '0;
      end else if (predicted > $signed(PredW'(POWER_MAX))) begin
        estimate_next[rail] = POWER_MAX;
      end else begin
        estimate_next[rail] = POWER_W'(predicted);
      end
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_o          <= {NUM_RAILS{GainOne}};
      offset_o        <= '0;
      rail_estimate_o <= '0;
      done_o          <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (stage[Stages-1] && !seq_i.abort) begin
        for (int rail = 0; rail < NUM_RAILS; rail++) begin
          if (update_next[rail]) begin
            gain_o[rail]   <= gain_next[rail];
            offset_o[rail] <= offset_next[rail];
          end
          rail_estimate_o[rail] <= estimate_next[rail];
        end
        done_o <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> ##[1:WC_CALIBRATE] (done_o || seq_i.abort));

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.start[STAGE_CALIBRATE] |-> stage == '0);

  // BOUNDED STEPS
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_step_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_o && $past(
        cfg_i.cal_gain_min
    ) <= $past(
        cfg_i.cal_gain_max
    ) && $past(
        gain_o[rail]
    ) >= $past(
        cfg_i.cal_gain_min
    ) && $past(
        gain_o[rail]
    ) <= $past(
        cfg_i.cal_gain_max
    ) |-> ((gain_o[rail] >= $past(
        gain_o[rail]
    )) ? gain_o[rail] - $past(
        gain_o[rail]
    ) : $past(
        gain_o[rail]
    ) - gain_o[rail]) <= $past(
        cfg_i.cal_gain_step
    ));

    assert property (@(posedge clk_i) disable iff (!rst_ni) done_o && !$past(
        g_rail[rail].enable
    ) |-> $stable(
        gain_o[rail]
    ) && $stable(
        offset_o[rail]
    ));
  end
`endif

endmodule
