// Cap-limited test, demand rate and calibrated full-rate factor for the four cores of a cluster.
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
    input  logic      [     RATE_SCALE_W-1:0]               rate_scale_i,
    input  logic      [                  2:0]               tol_shift_i,
    input  gain_t                                           gain_i,
    input  avail_t    [CORES_PER_CLUSTER-1:0]               avail_i,
    input  count_t    [CORES_PER_CLUSTER-1:0]               issued_i,
    input  rate_t     [CORES_PER_CLUSTER-1:0]               memory_i,
    output logic      [CORES_PER_CLUSTER-1:0]               cap_limited_o,
    output logic      [CORES_PER_CLUSTER-1:0][FACTOR_W-1:0] factor_o,
    output rate_t     [CORES_PER_CLUSTER-1:0]               rate_o,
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
  localparam int unsigned IssueProductW = COUNT_W + RATE_SCALE_W;
  localparam int unsigned IssueShift = RATE_SCALE_FRAC - RATE_FRAC - $clog2(PSTATE_STEPS);
  localparam int unsigned IssueRateW = IssueProductW - IssueShift + 1;
  localparam int unsigned CapW = AVAIL_W + RATE_FRAC;
  localparam int unsigned MemoryProductW = RATE_W + INTERVAL_W;
  localparam rate_t RateFloor = rate_t'(1 << RATE_FRAC);  // one slot in 128
  // Full rate over the issue rate: 2^15 * 2^16 / issue_rate
  localparam int unsigned RateDividend = $clog2(AVAIL_UNIT) + RATE_FRAC + RatioFrac;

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
  logic [                  2:0]              test_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tol_shift     <= '0;
      triple        <= '0;
      threshold     <= '0;
      cap_limited_o <= '0;
      test_step     <= '0;
    end else begin
      test_step <= {test_step[1:0], start_i} & {3{~flush_i}};
      if (start_i) begin
        tol_shift <= tol_shift_i;
      end
      for (int core = 0; core < CORES_PER_CLUSTER; core++) begin
        if (start_i) begin
          triple[core] <= TripleW'(avail_i[core]) + TripleW'({avail_i[core], 1'b0});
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

  // ISSUE RATE AND CAP AGAINST THE REMEMBERED RATE
  // One core a cycle from the cycle after start, in three registered steps:
  // operand select, the two products, then rounding, limits and the compare.
  // Core 0 is known a cycle ahead of its launch.
  logic      [     RATE_SCALE_W-1:0] rate_scale;
  interval_t                         interval;
  logic      [                  1:0] rate_core;
  logic                              rate_walk;
  logic                              product_step;
  logic      [                  1:0] product_core;
  count_t                            issued_sel;
  rate_t                             memory_sel;
  avail_t                            avail_sel;
  logic                              rate_step;
  logic      [                  1:0] rate_step_core;
  logic      [    IssueProductW-1:0] issue_product;
  logic      [   MemoryProductW-1:0] memory_product;
  logic      [             CapW-1:0] cap_scaled;
  logic      [       IssueRateW-1:0] issue_rounded;
  rate_t     [CORES_PER_CLUSTER-1:0] issue_rate;
  logic      [CORES_PER_CLUSTER-1:0] cap_high;
  logic      [CORES_PER_CLUSTER-1:0] rate_known;

  assign issue_rounded = IssueRateW'((issue_product + IssueProductW'(1 << (IssueShift - 1)))
                                     >> IssueShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_scale     <= '0;
      interval       <= '0;
      rate_core      <= '0;
      rate_walk      <= 1'b0;
      product_step   <= 1'b0;
      product_core   <= '0;
      issued_sel     <= '0;
      memory_sel     <= '0;
      avail_sel      <= '0;
      rate_step      <= 1'b0;
      rate_step_core <= '0;
      issue_product  <= '0;
      memory_product <= '0;
      cap_scaled     <= '0;
      issue_rate     <= '0;
      cap_high       <= '0;
      rate_known     <= '0;
    end else if (flush_i) begin
      rate_walk    <= 1'b0;
      product_step <= 1'b0;
      rate_step    <= 1'b0;
      rate_known   <= '0;
    end else if (start_i) begin
      rate_scale   <= rate_scale_i;
      interval     <= interval_i;
      rate_core    <= '0;
      rate_walk    <= 1'b1;
      product_step <= 1'b0;
      rate_step    <= 1'b0;
      rate_known   <= '0;
    end else begin
      // Operand select
      product_step <= rate_walk;
      product_core <= rate_core;
      if (rate_walk) begin
        issued_sel <= issued_i[rate_core];
        memory_sel <= memory_i[rate_core];
        avail_sel  <= avail_i[rate_core];
        rate_core  <= rate_core + 1'b1;
        rate_walk  <= (rate_core != 2'(CORES_PER_CLUSTER - 1));
      end

      // Products
      rate_step      <= product_step;
      rate_step_core <= product_core;
      if (product_step) begin
        issue_product  <= issued_sel * rate_scale;
        memory_product <= memory_sel * interval;
        cap_scaled     <= {avail_sel, RATE_FRAC'(0)};
      end

      // Rounding, limits and compare
      if (rate_step) begin
        if (issue_rounded < IssueRateW'(RateFloor)) begin
          issue_rate[rate_step_core] <= RateFloor;
        end else if (issue_rounded > IssueRateW'(RATE_FULL)) begin
          issue_rate[rate_step_core] <= RATE_FULL;
        end else begin
          issue_rate[rate_step_core] <= rate_t'(issue_rounded);
        end
        cap_high[rate_step_core]   <= (CapW + 1)'(cap_scaled) >= (CapW + 1)'(memory_product);
        rate_known[rate_step_core] <= 1'b1;
      end
    end
  end

  // RATIO
  // One division per core, the full rate over the issue rate. A cap-limited
  // core is scaled from the slots it issued too, not from its cap, because
  // the tolerance lets it issue up to an eighth below the cap.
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
  logic         [ DividendW-1:0] dividend;
  avail_t                        divisor;

  assign divide_start = (state == ScaleLaunch);
  assign dividend = DividendW'(64'(1) << RateDividend);
  assign divisor = AVAIL_W'(issue_rate[core_sel]);

  hrt_divider #(
      .DividendWidth(DividendW),
      .DivisorWidth (AVAIL_W),
      .QuotientWidth(RatioW)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (divide_start),
      .dividend_i (dividend),
      .divisor_i  (divisor),
      .busy_o     (divide_busy),
      .done_o     (divide_done),
      .quotient_o (quotient),
      .remainder_o(unused_remainder)
  );

  assign ratio = quotient;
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
      rate_o      <= '0;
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
          if (divide_done) begin
            factor_high <= gain * ratio[RatioW-1:RatioHalfW];
            factor_low  <= gain * ratio[RatioHalfW-1:0];
            state       <= ScaleFactor;
          end
        end
        ScaleFactor: begin
          factor_o[core_sel] <= factor_sum[CAL_GAIN_FRAC+:FACTOR_W];
          if (!cap_limited_o[core_sel]) begin
            rate_o[core_sel] <= issue_rate[core_sel];
          end else if (cap_high[core_sel]) begin
            rate_o[core_sel] <= RATE_FULL;
          end else begin
            rate_o[core_sel] <= memory_i[core_sel];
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start |-> divisor != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state == ScaleWait |-> divide_busy || divide_done);

  // RATE BEFORE ITS DIVISION
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state == ScaleLaunch |-> rate_known[core_sel]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rate_known[core_sel] |-> issue_rate[core_sel] >= RateFloor
                             && issue_rate[core_sel] <= RATE_FULL);
`endif

endmodule
