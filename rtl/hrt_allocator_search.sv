// Radix-4 bisection for the weighted max-min level of the allocator.
module hrt_allocator_search
  import hrt_pkg::*;
#(
    parameter int unsigned NumParts   = NUM_PARTS,
    parameter int unsigned PowerW     = POWER_W,
    parameter int unsigned LambdaFrac = 8
) (
    input  logic                                                  clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                  start_i,
    input  logic                                                  abort_i,
    input  logic [               NumParts-1:0][PART_WEIGHT_W-1:0] weight_i,
    input  logic [               NumParts-1:0][       PowerW-1:0] lo_i,
    input  logic [               NumParts-1:0][       PowerW-1:0] hi_i,
    input  logic [                 PowerW-1:0]                    budget_i,
    output logic                                                  mode_valid_o,
    output logic                                                  scaled_o,
    output logic                                                  saturated_o,
    output logic [PowerW+$clog2(NumParts)-1:0]                    sum_lo_o,
    output logic [               NumParts-1:0][       PowerW-1:0] share_o,
    output logic                                                  done_o
);

  // WIDTHS
  localparam int unsigned LambdaW = PowerW + LambdaFrac;
  localparam int unsigned Digits = LambdaW / 2;
  localparam int unsigned DigitIdxW = $clog2(Digits);
  localparam int unsigned ProductW = PART_WEIGHT_W + LambdaW;
  localparam int unsigned PairW = PowerW + 1;
  localparam int unsigned QuadW = PowerW + 2;
  localparam int unsigned TotalW = PowerW + $clog2(NumParts);
  localparam int unsigned CompareW = TotalW + 1;
  localparam int unsigned TreeParts = 8;  // adder tree inputs, unused ones held at zero

  // Latency from a trial register to its registered fit bit
  localparam int unsigned Depth = 5;

  typedef logic [PowerW-1:0] power_t;
  typedef logic [LambdaW-1:0] lambda_t;
  typedef logic [2:0] phase_t;
  typedef logic [DigitIdxW-1:0] digit_idx_t;

  typedef enum logic [1:0] {
    SearchIdle,
    SearchBounds,
    SearchStep,
    SearchFinal
  } search_state_e;

  // TRIAL REGISTER
  lambda_t                                trial_q;
  logic                                   trial_force_hi_q;  // clamp every partition to hi

  // PIPELINE
  logic    [   NumParts-1:0][PART_WEIGHT_W-1:0] weight_q;
  logic    [   NumParts-1:0][LambdaW-1:0] product_q;
  logic                                   product_force_hi_q;
  power_t  [   NumParts-1:0]              clamp_q;
  power_t  [  TreeParts-1:0]              tree_in;
  logic    [TreeParts/2-1:0][  PairW-1:0] pair_q;
  logic    [TreeParts/4-1:0][  QuadW-1:0] quad_q;
  logic                                   fit_q;
  logic    [     TotalW-1:0]              total_q;

  // Weighted products, keeping the whole-LSB part
  // The weights are registered at the port, because a port input cannot also
  // feed the multiplier in one cycle. They are a configuration field, so they
  // are steady long before a search starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q           <= '0;
      product_q          <= '0;
      product_force_hi_q <= 1'b0;
    end else begin
      weight_q <= weight_i;
      for (int p = 0; p < NumParts; p++) begin
        product_q[p] <= LambdaW'((ProductW'(weight_q[p]) * ProductW'(trial_q)) >> LambdaFrac);
      end
      product_force_hi_q <= trial_force_hi_q;
    end
  end

  // Clamp to lo and hi
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        if (product_force_hi_q || product_q[p] > LambdaW'(hi_i[p])) begin
          clamp_q[p] <= hi_i[p];
        end else if (product_q[p] < LambdaW'(lo_i[p])) begin
          clamp_q[p] <= lo_i[p];
        end else begin
          clamp_q[p] <= product_q[p][PowerW-1:0];
        end
      end
    end
  end

  // Adder tree
  always_comb begin
    tree_in = '0;
    tree_in[NumParts-1:0] = clamp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      quad_q <= '0;
    end else begin
      for (int i = 0; i < TreeParts / 2; i++) begin
        pair_q[i] <= PairW'(tree_in[2*i]) + PairW'(tree_in[2*i+1]);
      end
      for (int i = 0; i < TreeParts / 4; i++) begin
        quad_q[i] <= QuadW'(pair_q[2*i]) + QuadW'(pair_q[2*i+1]);
      end
    end
  end

  // Budget compare
  // The last pair and the negated budget go through one carry-save row, so the
  // fit bit costs a single carry chain. The top bit is clear when the pair
  // sums to at most the budget.
  logic [CompareW-1:0] addend_a;
  logic [CompareW-1:0] addend_b;
  logic [CompareW-1:0] addend_c;
  logic [CompareW-1:0] csa_sum;
  logic [CompareW-1:0] csa_carry;
  logic [  CompareW:0] compare_total;

  assign addend_a = CompareW'(quad_q[0]);
  assign addend_b = CompareW'(quad_q[1]);
  assign addend_c = ~CompareW'(budget_i);
  assign csa_sum = addend_a ^ addend_b ^ addend_c;
  assign csa_carry = (addend_a & addend_b) | (addend_a & addend_c) | (addend_b & addend_c);
  assign compare_total = {1'b0, csa_sum} + {csa_carry, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q   <= 1'b0;
      total_q <= '0;
    end else begin
      fit_q   <= !compare_total[CompareW];
      total_q <= TotalW'(quad_q[0]) + TotalW'(quad_q[1]);
    end
  end

  // CONTROL
  search_state_e                state_q;
  phase_t                       phase_q;
  digit_idx_t                   digit_q;
  lambda_t                      base_q;
  logic          [         1:0] fits_q;  // first two trials of a step
  logic                         fit_lo_q;
  logic                         mode_valid_q;
  logic                         scaled_q;
  logic                         saturated_q;
  logic          [  TotalW-1:0] sum_lo_q;
  power_t        [NumParts-1:0] share_q;
  logic                         done_q;

  // Step decision, taken when the third fit arrives
  logic          [         1:0] step_digit;
  lambda_t                      step_base;
  lambda_t                      digit_unit;
  lambda_t                      next_unit;

  always_comb begin
    if (fit_q) begin
      step_digit = 2'd3;
    end else if (fits_q[1]) begin
      step_digit = 2'd2;
    end else if (fits_q[0]) begin
      step_digit = 2'd1;
    end else begin
      step_digit = 2'd0;
    end
  end

  assign digit_unit = lambda_t'(1) << (2 * digit_q);
  assign next_unit  = digit_unit >> 2;
  assign step_base  = base_q | (lambda_t'(step_digit) << (2 * digit_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= SearchIdle;
      phase_q          <= '0;
      digit_q          <= '0;
      base_q           <= '0;
      fits_q           <= '0;
      fit_lo_q         <= 1'b0;
      mode_valid_q     <= 1'b0;
      scaled_q         <= 1'b0;
      saturated_q      <= 1'b0;
      sum_lo_q         <= '0;
      share_q          <= '0;
      done_q           <= 1'b0;
      trial_q          <= '0;
      trial_force_hi_q <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      phase_q <= phase_q + 1'b1;

      if (abort_i) begin
        state_q      <= SearchIdle;
        mode_valid_q <= 1'b0;
      end else if (start_i) begin
        state_q          <= SearchBounds;
        phase_q          <= '0;
        mode_valid_q     <= 1'b0;
        trial_q          <= '0;
        trial_force_hi_q <= 1'b0;
      end else begin
        unique case (state_q)
          SearchIdle: begin
            phase_q <= '0;
          end

          // Sum of lo at lambda 0, then sum of hi
          SearchBounds: begin
            if (phase_q == phase_t'(0)) begin
              trial_force_hi_q <= 1'b1;
            end
            if (phase_q == phase_t'(Depth)) begin
              fit_lo_q <= fit_q;
              sum_lo_q <= total_q;
            end
            if (phase_q == phase_t'(Depth + 1)) begin
              trial_force_hi_q <= 1'b0;
              mode_valid_q     <= 1'b1;
              scaled_q         <= !fit_lo_q;
              saturated_q      <= fit_lo_q && fit_q;
              if (!fit_lo_q || fit_q) begin
                state_q <= SearchIdle;
                done_q  <= 1'b1;
              end else begin
                state_q <= SearchStep;
                phase_q <= '0;
                digit_q <= digit_idx_t'(Digits - 1);
                base_q  <= '0;
                trial_q <= lambda_t'(1) << (2 * (Digits - 1));
              end
            end
          end

          // Three trials issued back to back, decided on the third fit
          SearchStep: begin
            if (phase_q < phase_t'(2)) begin
              trial_q <= trial_q + digit_unit;
            end
            if (phase_q == phase_t'(Depth)) begin
              fits_q[0] <= fit_q;
            end
            if (phase_q == phase_t'(Depth + 1)) begin
              fits_q[1] <= fit_q;
            end
            if (phase_q == phase_t'(Depth + 2)) begin
              base_q  <= step_base;
              phase_q <= '0;
              if (digit_q == '0) begin
                state_q <= SearchFinal;
                trial_q <= step_base;
              end else begin
                digit_q <= digit_q - 1'b1;
                trial_q <= step_base + next_unit;
              end
            end
          end

          // One more pass at the chosen lambda for the shares
          SearchFinal: begin
            if (phase_q == phase_t'(2)) begin
              share_q <= clamp_q;
              state_q <= SearchIdle;
              done_q  <= 1'b1;
            end
          end

          default: state_q <= SearchIdle;
        endcase
      end
    end
  end

  assign mode_valid_o = mode_valid_q;
  assign scaled_o     = scaled_q;
  assign saturated_o  = saturated_q;
  assign sum_lo_o     = sum_lo_q;
  assign share_o      = share_q;
  assign done_o       = done_q;

`ifndef SYNTHESIS
  // The tree takes at most eight partitions
  initial begin
    assert (NumParts >= 2 && NumParts <= TreeParts)
    else $fatal(1, "hrt_allocator_search: NumParts must be from 2 to 8");
  end

  logic [TotalW-1:0] share_sum;

  always_comb begin
    share_sum = '0;
    for (int p = 0; p < NumParts; p++) begin
      share_sum = share_sum + TotalW'(share_q[p]);
    end
  end

  // Every share of the chosen lambda lies between lo and hi
  for (genvar p = 0; p < NumParts; p++) begin : g_share_bounds
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && !scaled_o && !saturated_o |-> share_o[p] >= lo_i[p] && share_o[p] <= hi_i[p]);
  end

  // The shares of the chosen lambda fit the budget
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && !scaled_o && !saturated_o |-> share_sum <= TotalW'(budget_i));

  // Fit bits of one step are monotonic in lambda
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SearchStep && phase_q == phase_t'(Depth + 2) |-> fits_q[0] || !fits_q[1]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SearchStep && phase_q == phase_t'(Depth + 2) |-> fits_q[1] || !fit_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
`endif

endmodule
