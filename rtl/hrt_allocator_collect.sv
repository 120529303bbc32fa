// Result collection of the allocator: minimums, shares, core budgets, rail cut and outputs.
module hrt_allocator_collect
  import hrt_pkg::*;
#(
    parameter  type         alloc_t   = hrt_core_alloc_t,
    parameter  int unsigned NumCores  = NUM_CORES,
    parameter  int unsigned NumParts  = NUM_PARTS,
    parameter  int unsigned NumRails  = NUM_RAILS,
    parameter  int unsigned PowerW    = POWER_W,
    localparam int unsigned PartIdxW  = $clog2(NumParts),
    localparam int unsigned RailIdxW  = $clog2(NumRails),
    localparam int unsigned Lanes     = NumCores / NumRails,
    localparam int unsigned DemandW   = PowerW + $clog2(NumCores),
    localparam int unsigned ShiftW    = $clog2(DemandW + 1),
    localparam int unsigned QuotientW = PowerW,
    localparam int unsigned FactorW   = QuotientW - 1,
    localparam int unsigned DividendW = DemandW + QuotientW,
    localparam int unsigned ProductW  = 2 * PowerW,
    localparam int unsigned RailSumW  = PowerW + $clog2(Lanes)
) (
    input  logic                                  clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Sequence
    input  logic                                  mode_i,                  // search mode taken
    input  logic                                  scaled_i,
    input  logic                                  shares_i,                // search shares taken
    input  logic                                  saturated_i,
    input  logic                                  scale_write_i,
    input  logic                                  ratio_write_i,
    input  logic                                  rail_prep_i,
    input  logic                                  commit_i,
    // Operands
    input  logic   [ NumCores-1:0][ PartIdxW-1:0] core_part_i,
    input  logic   [ NumParts-1:0][   PowerW-1:0] lo_i,
    input  logic   [ NumParts-1:0][   PowerW-1:0] hi_i,
    input  logic   [ NumParts-1:0][   ShiftW-1:0] zeros_i,
    input  logic   [ NumParts-1:0][   PowerW-1:0] search_share_i,
    input  logic   [ NumRails-1:0][   PowerW-1:0] rail_budget_i,
    input  logic   [ NumRails-1:0][QuotientW-1:0] quotient_i,
    // Bank results
    input  logic                                  scale_product_i,
    input  logic                                  guard_factor_product_i,
    input  logic                                  share_factor_product_i,
    input  logic                                  guard_core_product_i,
    input  logic                                  budget_core_product_i,
    input  logic                                  rail_cut_product_i,
    input  logic   [ RailIdxW-1:0]                product_rail_i,
    input  logic   [    Lanes-1:0][ ProductW-1:0] product_i,
    input  logic                                  guard_sum_i,
    input  logic                                  budget_sum_i,
    input  logic   [ RailIdxW-1:0]                sum_rail_i,
    input  logic   [ RailSumW-1:0]                sum_i,
    // Working values to the bank and the dividers
    output logic   [QuotientW-1:0]                scale_o,
    output logic   [ NumParts-1:0][   PowerW-1:0] lo_eff_o,
    output logic   [ NumParts-1:0][   PowerW-1:0] share_o,
    output logic   [ NumParts-1:0][  FactorW-1:0] guard_factor_o,
    output logic   [ NumParts-1:0][  FactorW-1:0] share_factor_o,
    output logic   [ NumCores-1:0][   PowerW-1:0] guard_o,
    output logic   [ NumCores-1:0][   PowerW-1:0] budget_o,
    output logic   [ NumRails-1:0]                deep_o,
    output logic   [ NumRails-1:0][QuotientW-1:0] rail_ratio_o,
    output logic   [ NumRails-1:0][DividendW-1:0] rail_dividend_o,
    output logic   [ NumRails-1:0][  DemandW-1:0] rail_divisor_o,
    // Allocation
    output alloc_t [ NumCores-1:0]                core_alloc_o,
    output logic   [ NumParts-1:0][   PowerW-1:0] alloc_share_o,
    output logic   [ NumRails-1:0]                rail_limited_o,
    output logic                                  min_scaled_o,
    output logic                                  min_scaled_flag_o
);

  localparam int unsigned CoresPerRail = Lanes;
  localparam int unsigned FactorFrac = QuotientW - 2;  // core split factors
  localparam int unsigned RatioFrac = QuotientW;  // minimum scale and rail cut ratios

  typedef logic [PowerW-1:0] power_t;
  typedef logic [QuotientW-1:0] quotient_t;
  typedef logic [FactorW-1:0] factor_t;
  typedef logic [RailSumW-1:0] rail_sum_t;

  // RATIOS
  quotient_t                scale_q;
  quotient_t [NumRails-1:0] rail_ratio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q      <= '0;
      rail_ratio_q <= '0;
    end else begin
      if (scale_write_i) begin
        scale_q <= quotient_i[0];
      end
      if (ratio_write_i) begin
        rail_ratio_q <= quotient_i;
      end
    end
  end

  // ROUNDED PRODUCTS
  power_t  [Lanes-1:0] product_ratio;  // RatioFrac fraction bits dropped
  power_t  [Lanes-1:0] product_core;  // FactorFrac fraction bits dropped
  factor_t [Lanes-1:0] product_factor;  // scaled back by the demand normalization

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      product_ratio[k]  = power_t'(product_i[k] >> RatioFrac);
      product_core[k]   = power_t'(product_i[k] >> FactorFrac);
      product_factor[k] = factor_t'(product_i[k] >> (ShiftW'(DemandW) - zeros_i[k]));
    end
  end

  // RAIL SUMS
  rail_sum_t [NumRails-1:0] rail_guard_sum_q;
  rail_sum_t [NumRails-1:0] rail_budget_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_guard_sum_q  <= '0;
      rail_budget_sum_q <= '0;
    end else if (guard_sum_i) begin
      rail_guard_sum_q[sum_rail_i] <= sum_i;
    end else if (budget_sum_i) begin
      rail_budget_sum_q[sum_rail_i] <= sum_i;
    end
  end

  // WORKING VALUES
  power_t  [NumParts-1:0] lo_eff_q;  // lo, or lo scaled to the budget
  factor_t [NumParts-1:0] guard_factor_q;
  factor_t [NumParts-1:0] share_factor_q;
  power_t  [NumParts-1:0] share_q;
  logic    [NumParts-1:0] above_part_q;
  power_t  [NumCores-1:0] budget_q;
  power_t  [NumCores-1:0] guard_q;
  logic    [NumCores-1:0] cut_q;
  logic    [NumRails-1:0] over_q;
  logic    [NumRails-1:0] deep_q;  // rail budget below the guaranteed sum
  logic                   scaled_q;

  power_t  [NumParts-1:0] share_select;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      if (scaled_q) begin
        share_select[p] = lo_eff_q[p];
      end else if (saturated_i) begin
        share_select[p] = hi_i[p];
      end else begin
        share_select[p] = search_share_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_eff_q       <= '0;
      guard_factor_q <= '0;
      share_factor_q <= '0;
      share_q        <= '0;
      above_part_q   <= '0;
      budget_q       <= '0;
      guard_q        <= '0;
      cut_q          <= '0;
      over_q         <= '0;
      deep_q         <= '0;
      scaled_q       <= 1'b0;
    end else begin
      // Mode from the lo and hi sums
      if (mode_i) begin
        scaled_q <= scaled_i;
        if (!scaled_i) begin
          lo_eff_q <= lo_i;
        end
      end

      // Shares and the above-lo flag
      if (shares_i) begin
        share_q <= share_select;
        for (int p = 0; p < NumParts; p++) begin
          above_part_q[p] <= share_select[p] > lo_i[p];
        end
      end

      // Rail cases
      if (rail_prep_i) begin
        for (int r = 0; r < NumRails; r++) begin
          over_q[r] <= rail_budget_sum_q[r] > rail_sum_t'(rail_budget_i[r]);
          deep_q[r] <= rail_guard_sum_q[r] > rail_sum_t'(rail_budget_i[r]);
        end
      end

      // Bank products
      if (scale_product_i) begin
        lo_eff_q <= product_ratio;
      end else if (guard_factor_product_i) begin
        guard_factor_q <= product_factor;
      end else if (share_factor_product_i) begin
        share_factor_q <= product_factor;
      end else if (guard_core_product_i) begin
        for (int k = 0; k < Lanes; k++) begin
          guard_q[int'(product_rail_i)*CoresPerRail+k] <= product_core[k];
        end
      end else if (budget_core_product_i) begin
        for (int k = 0; k < Lanes; k++) begin
          budget_q[int'(product_rail_i)*CoresPerRail+k] <= product_core[k];
        end
      end else if (rail_cut_product_i) begin
        for (int k = 0; k < Lanes; k++) begin
          automatic int unsigned rail = int'(product_rail_i);
          automatic int unsigned core = rail * CoresPerRail + k;
          // Every nonzero part shrinks because the ratio stays below one
          if (!over_q[rail]) begin
            cut_q[core] <= 1'b0;
          end else if (deep_q[rail]) begin
            budget_q[core] <= product_ratio[k];
            guard_q[core]  <= product_ratio[k];
            cut_q[core]    <= budget_q[core] != '0;
          end else begin
            budget_q[core] <= guard_q[core] + product_ratio[k];
            cut_q[core]    <= budget_q[core] != guard_q[core];
          end
        end
      end
    end
  end

  // RAIL DIVISION OPERANDS
  logic [NumRails-1:0][DividendW-1:0] rail_dividend_q;
  logic [NumRails-1:0][  DemandW-1:0] rail_divisor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_dividend_q <= '0;
      rail_divisor_q  <= '0;
    end else if (rail_prep_i) begin
      for (int r = 0; r < NumRails; r++) begin
        automatic rail_sum_t rail = rail_sum_t'(rail_budget_i[r]);
        // A rail within its budget gets a zero dividend to keep the divider in range
        if (rail_budget_sum_q[r] <= rail) begin
          rail_dividend_q[r] <= '0;
          rail_divisor_q[r]  <= DemandW'(rail_budget_sum_q[r]);
        end else if (rail_guard_sum_q[r] > rail) begin
          rail_dividend_q[r] <= DividendW'(rail) << RatioFrac;
          rail_divisor_q[r]  <= DemandW'(rail_guard_sum_q[r]);
        end else begin
          rail_dividend_q[r] <= DividendW'(rail - rail_guard_sum_q[r]) << RatioFrac;
          rail_divisor_q[r]  <= DemandW'(rail_budget_sum_q[r] - rail_guard_sum_q[r]);
        end
      end
    end
  end

  // OUTPUTS
  alloc_t [NumCores-1:0] core_alloc_q;
  power_t [NumParts-1:0] share_out_q;
  logic   [NumRails-1:0] rail_limited_q;
  logic                  min_scaled_q;
  logic                  min_scaled_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_alloc_q      <= '0;
      share_out_q       <= '0;
      rail_limited_q    <= '0;
      min_scaled_q      <= 1'b0;
      min_scaled_flag_q <= 1'b0;
    end else begin
      min_scaled_q <= 1'b0;
      if (commit_i) begin
        for (int c = 0; c < NumCores; c++) begin
          core_alloc_q[c].budget     <= budget_q[c];
          core_alloc_q[c].guaranteed <= guard_q[c];
          core_alloc_q[c].above      <= above_part_q[core_part_i[c]] || cut_q[c];
        end
        share_out_q       <= share_q;
        rail_limited_q    <= over_q;
        min_scaled_q      <= scaled_q;
        min_scaled_flag_q <= scaled_q;
      end
    end
  end

  assign scale_o           = scale_q;
  assign lo_eff_o          = lo_eff_q;
  assign share_o           = share_q;
  assign guard_factor_o    = guard_factor_q;
  assign share_factor_o    = share_factor_q;
  assign guard_o           = guard_q;
  assign budget_o          = budget_q;
  assign deep_o            = deep_q;
  assign rail_ratio_o      = rail_ratio_q;
  assign rail_dividend_o   = rail_dividend_q;
  assign rail_divisor_o    = rail_divisor_q;
  assign core_alloc_o      = core_alloc_q;
  assign alloc_share_o     = share_out_q;
  assign rail_limited_o    = rail_limited_q;
  assign min_scaled_o      = min_scaled_q;
  assign min_scaled_flag_o = min_scaled_flag_q;

`ifndef SYNTHESIS
  // The product lanes carry one partition each
  initial begin
    assert (Lanes == NumParts && NumCores == NumRails * Lanes)
    else $fatal(1, "hrt_allocator_collect: the cores per rail must equal NumParts");
  end

  // One bank result and one rail sum at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        scale_product_i,
        guard_factor_product_i,
        share_factor_product_i,
        guard_core_product_i,
        budget_core_product_i,
        rail_cut_product_i
      }
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(guard_sum_i && budget_sum_i));

  // A rail short of its guaranteed sum is also over its budget
  for (genvar r = 0; r < NumRails; r++) begin : g_rail_case
    assert property (@(posedge clk_i) disable iff (!rst_ni) deep_q[r] |-> over_q[r]);
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_commit
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> guard_q[c] <= budget_q[c]);
  end
`endif

endmodule
