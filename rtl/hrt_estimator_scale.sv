// Cap-limited test and calibrated full-rate factor for the four cores of a cluster.
module hrt_estimator_scale
  import hrt_pkg::*;
#(
    parameter int unsigned FACTOR_W = 26  // full-rate factor, 16 fraction bits
) (
    input  logic                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                            start_i,
    input  logic                                            flush_i,
    input  interval_t                                       interval_i,
    input  logic      [                  2:0]               tol_shift_i,
    input  gain_t                                           gain_i,
    input  avail_t    [CORES_PER_CLUSTER-1:0]               avail_i,
    input  count_t    [CORES_PER_CLUSTER-1:0]               issued_i,
    output logic      [CORES_PER_CLUSTER-1:0]               cap_limited_o,
    output logic      [CORES_PER_CLUSTER-1:0][FACTOR_W-1:0] factor_o,
    output logic      [CORES_PER_CLUSTER-1:0]               ready_o
);

  localparam int unsigned RatioFrac = 16;
  localparam int unsigned RatioW = 24;  // 8 integer bits, so at most 255 times
  localparam int unsigned AvailShift = $clog2(AVAIL_UNIT);
  localparam int unsigned DividendW = INTERVAL_W + AvailShift + RatioFrac;
  localparam int unsigned TripleW = AVAIL_W + 2;
  localparam int unsigned RatioHalfW = RatioW / 2;
  localparam int unsigned GainPartW = GAIN_W + RatioHalfW;
  localparam int unsigned FactorSumW = GAIN_W + RatioW + 1;
  localparam int unsigned GainToFactor = RatioFrac - CAL_GAIN_FRAC;

  typedef enum logic [2:0] {
    ScaleIdle,
    ScaleTest,
    ScaleLaunch,
    ScaleWait,
    ScaleFactor
  } scale_state_e;

  // CAP-LIMITED TEST
  // Three registered steps: triple the slots, take off the tolerance, compare.
  // The tolerance shift is sampled at start with the slots, which is safe
  // because the active configuration only changes at a boundary.
  logic [                  2:0]              tol_shift;
  logic [CORES_PER_CLUSTER-1:0][TripleW-1:0] triple;
  logic [CORES_PER_CLUSTER-1:0][TripleW-1:0] threshold;
  logic [CORES_PER_CLUSTER-1:0]              saturate;
  logic [                  2:0]              test_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tol_shift     <= '0;
      triple        <= '0;
      threshold     <= '0;
      saturate      <= '0;
      cap_limited_o <= '0;
      test_step     <= '0;
    end else begin
      test_step <= {test_step[1:0], start_i} & {3{~flush_i}};
      if (start_i) begin
        tol_shift <= tol_shift_i;
      end
      for (int core = 0; core < CORES_PER_CLUSTER; core++) begin
        if (start_i) begin
          triple[core]   <= TripleW'(avail_i[core]) + TripleW'({avail_i[core], 1'b0});
          saturate[core] <= ({1'b0, avail_i[core]} << 1) <= (AVAIL_W + 1)'(interval_i);
        end
        if (test_step[0]) begin
          threshold[core] <= triple[core] - (triple[core] >> tol_shift);
        end
        if (test_step[1]) begin
          cap_limited_o[core] <= (avail_i[core] != '0)
                                 && (TripleW'({issued_i[core], AvailShift'(0)}) >= threshold[core]);
        end
      end
    end
  end

  // SLOT RATIO
  // One division per core, 128 * interval * 2^16 / slots. Slots at or below
  // half the interval would overflow the quotient, so they skip the divider
  // and the ratio saturates.
  scale_state_e                  state;
  logic         [           1:0] core_sel;
  logic                          divide_start;
  logic                          divide_done;
  logic         [    RatioW-1:0] quotient;
  logic                          divide_busy;
  logic         [    RatioW-1:0] ratio;
  gain_t                         gain;
  logic         [ GainPartW-1:0] factor_high;
  logic         [ GainPartW-1:0] factor_low;
  // The rounding remainder below the factor is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [FactorSumW-1:0] factor_sum;
  logic         [   AVAIL_W-1:0] unused_remainder;
  /* verilator lint_on UNUSEDSIGNAL */

  assign divide_start = (state == ScaleLaunch) && !saturate[core_sel];

  hrt_divider #(
      .DividendWidth(DividendW),
      .DivisorWidth (AVAIL_W),
      .QuotientWidth(RatioW)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (divide_start),
      .dividend_i (DividendW'({interval_i, AvailShift'(0), RatioFrac'(0)})),
      .divisor_i  (avail_i[core_sel]),
      .busy_o     (divide_busy),
      .done_o     (divide_done),
      .quotient_o (quotient),
      .remainder_o(unused_remainder)
  );

  assign ratio = saturate[core_sel] ? '1 : quotient;
  assign factor_sum = FactorSumW'({factor_high, RatioHalfW'(0)}) + FactorSumW'(factor_low)
                      + FactorSumW'(1 << (CAL_GAIN_FRAC - 1));

  // FACTOR SEQUENCE
  // The gain is copied during the test steps, which follow the start that
  // loads it, so the factor multiplies start from a local register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state       <= ScaleIdle;
      core_sel    <= '0;
      gain        <= '0;
      factor_high <= '0;
      factor_low  <= '0;
      factor_o    <= '0;
      ready_o     <= '0;
    end else if (flush_i) begin
      state   <= ScaleIdle;
      ready_o <= '0;
    end else if (start_i) begin
      state    <= ScaleTest;
      core_sel <= '0;
      ready_o  <= '0;
    end else begin
      unique case (state)
        ScaleIdle: begin
          state <= ScaleIdle;
        end
        ScaleTest: begin
          gain <= gain_i;
          if (test_step == '0) begin
            state <= ScaleLaunch;
          end
        end
        ScaleLaunch: begin
          state <= ScaleWait;
        end
        ScaleWait: begin
          if (divide_done || saturate[core_sel]) begin
            factor_high <= gain * ratio[RatioW-1:RatioHalfW];
            factor_low  <= gain * ratio[RatioHalfW-1:0];
            state       <= ScaleFactor;
          end
        end
        ScaleFactor: begin
          if (cap_limited_o[core_sel]) begin
            factor_o[core_sel] <= factor_sum[CAL_GAIN_FRAC+:FACTOR_W];
          end else begin
            factor_o[core_sel] <= FACTOR_W'({gain, GainToFactor'(0)});
          end
          ready_o[core_sel] <= 1'b1;
          core_sel          <= core_sel + 1'b1;
          state             <= (core_sel == 2'(CORES_PER_CLUSTER - 1)) ? ScaleIdle : ScaleLaunch;
        end
        default: begin
          state <= ScaleIdle;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // FACTOR ORDER
  assert property (@(posedge clk_i) disable iff (!rst_ni) state == ScaleFactor |-> test_step == '0);

  // DIVIDER USE
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start |-> avail_i[core_sel] != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state == ScaleWait && !saturate[core_sel] |-> divide_busy || divide_done);
`endif

endmodule
