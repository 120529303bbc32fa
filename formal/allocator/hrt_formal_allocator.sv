// Formal harness for the budget sum of the allocator at a reduced size.
module hrt_formal_allocator
  import hrt_pkg::*;
#(
    parameter  int unsigned NumRails = 2,
    parameter  int unsigned PowerW   = 4,
    localparam int unsigned NumParts = 2 * NumRails,
    localparam int unsigned NumCores = NumRails * NumParts,
    localparam int unsigned PartIdxW = $clog2(NumParts)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input hrt_seq_t                                   seq_i,
    input logic     [NumCores-1:0][     PartIdxW-1:0] core_part_i,
    input logic     [NumParts-1:0]                    part_enable_i,
    input logic     [NumParts-1:0][PART_WEIGHT_W-1:0] part_weight_i,
    input logic     [NumParts-1:0][       PowerW-1:0] part_min_i,
    input logic     [NumParts-1:0][       PowerW-1:0] part_cap_i,
    input logic     [NumCores-1:0][       PowerW-1:0] demand_i,
    input logic     [  PowerW-1:0]                    package_budget_i,
    input logic     [NumRails-1:0][       PowerW-1:0] rail_budget_i
);

  // SIZES AND FORMATS OF THE UNIT
  localparam int unsigned CoresPerRail = NumCores / NumRails;
  localparam int unsigned DemandW = PowerW + $clog2(NumCores);
  localparam int unsigned TotalW = PowerW + $clog2(NumParts);
  localparam int unsigned QuotientW = PowerW;
  localparam int unsigned FactorFrac = QuotientW - 2;
  localparam int unsigned FactorW = FactorFrac + 1;
  localparam int unsigned RatioFrac = QuotientW;
  localparam int unsigned DividendW = DemandW + QuotientW;
  localparam int unsigned ProductW = 2 * PowerW;
  localparam int unsigned WideW = 2 * DemandW + PowerW;  // room for every product below
  localparam int unsigned SumW = PowerW + $clog2(NumCores);

  localparam logic [DividendW-1:0] RecipDividend = (DividendW'(1) << (DemandW + FactorFrac)) - 1'b1;

  // Encodings of alloc_state_e, in the order the states are passed
  localparam logic [4:0] StIdle = 5'd0;
  localparam logic [4:0] StAccum = 5'd1;
  localparam logic [4:0] StCombine = 5'd2;
  localparam logic [4:0] StBounds = 5'd3;
  localparam logic [4:0] StRecip = 5'd4;
  localparam logic [4:0] StMode = 5'd5;
  localparam logic [4:0] StScaleDiv = 5'd6;
  localparam logic [4:0] StScaleMul = 5'd7;
  localparam logic [4:0] StGuardMul = 5'd8;
  localparam logic [4:0] StGuardCore = 5'd9;
  localparam logic [4:0] StWaitSearch = 5'd10;
  localparam logic [4:0] StShareMul = 5'd11;
  localparam logic [4:0] StBudgetCore = 5'd12;
  localparam logic [4:0] StRailPrep = 5'd13;
  localparam logic [4:0] StRailDiv = 5'd14;
  localparam logic [4:0] StRailCut = 5'd15;
  localparam logic [4:0] StCommit = 5'd16;

  typedef logic [PowerW-1:0] power_t;
  typedef logic [DemandW-1:0] demand_t;
  typedef logic [TotalW-1:0] total_t;
  typedef logic [FactorW-1:0] factor_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [WideW-1:0] wide_t;
  typedef logic [SumW-1:0] sum_t;

  typedef struct packed {
    logic [NumCores-1:0][PartIdxW-1:0]      core_part;
    logic [NumParts-1:0]                    part_enable;
    logic [NumParts-1:0][PART_WEIGHT_W-1:0] part_weight;
    logic [NumParts-1:0][PowerW-1:0]        part_min;
    logic [NumParts-1:0][PowerW-1:0]        part_cap;
  } cfg_t;

  typedef struct packed {power_t demand;} est_t;

  typedef struct packed {
    power_t budget;
    power_t guaranteed;
    logic   above;
  } alloc_t;

  cfg_t                  cfg;
  est_t   [NumCores-1:0] est;
  alloc_t [NumCores-1:0] core_alloc;
  power_t [NumParts-1:0] share;
  logic   [NumRails-1:0] rail_limited;
  logic                  min_scaled;
  logic                  min_scaled_flag;
  logic                  done;

  always_comb begin
    cfg.core_part   = core_part_i;
    cfg.part_enable = part_enable_i;
    cfg.part_weight = part_weight_i;
    cfg.part_min    = part_min_i;
    cfg.part_cap    = part_cap_i;
    for (int c = 0; c < NumCores; c++) begin
      est[c].demand = demand_i[c];
    end
  end

  hrt_allocator #(
      .cfg_t   (cfg_t),
      .est_t   (est_t),
      .alloc_t (alloc_t),
      .NumCores(NumCores),
      .NumParts(NumParts),
      .NumRails(NumRails),
      .PowerW  (PowerW)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .seq_i            (seq_i),
      .est_i            (est),
      .package_budget_i (package_budget_i),
      .rail_budget_i    (rail_budget_i),
      .core_alloc_o     (core_alloc),
      .share_o          (share),
      .rail_limited_o   (rail_limited),
      .min_scaled_o     (min_scaled),
      .min_scaled_flag_o(min_scaled_flag),
      .done_o           (done)
  );

  // UNIT STATE
  logic   [4:0] state;
  logic   [2:0] count;
  power_t       package_q;

  assign state     = u_alloc.state_q;
  assign count     = u_alloc.count_q;
  assign package_q = u_alloc.package_q;

  // EXPECTED VALUES
  // Core c belongs to partition p when it is mapped there and p is enabled
  logic    [NumCores-1:0][NumParts-1:0] member;
  demand_t [NumParts-1:0]               demand;
  demand_t [NumRails-1:0][NumParts-1:0] lane_part;  // cores of a rail before the count
  demand_t [NumRails-1:0][NumParts-1:0] lane_full;
  factor_t [NumParts-1:0]               guard_factor;
  factor_t [NumParts-1:0]               share_factor;
  power_t  [NumCores-1:0]               guard;
  power_t  [NumCores-1:0]               budget;
  total_t                               lo_total;
  total_t                               lo_eff_total;
  total_t                               share_total;
  sum_t                                 budget_total;
  sum_t    [NumParts-1:0]               part_total;  // by mapping, enabled or not
  sum_t                                 out_total;

  always_comb begin
    member    = '0;
    demand    = '0;
    lane_part = '0;
    lane_full = '0;
    for (int c = 0; c < NumCores; c++) begin
      for (int p = 0; p < NumParts; p++) begin
        member[c][p] = core_part_i[c] == PartIdxW'(p) && part_enable_i[p];
        if (member[c][p]) begin
          demand[p] = demand[p] + demand_t'(demand_i[c]);
          lane_full[c/CoresPerRail][p] = lane_full[c/CoresPerRail][p] + demand_t'(demand_i[c]);
          if (c % CoresPerRail < int'(count)) begin
            lane_part[c/CoresPerRail][p] = lane_part[c/CoresPerRail][p] + demand_t'(demand_i[c]);
          end
        end
      end
    end

    for (int p = 0; p < NumParts; p++) begin
      guard_factor[p] = factor_t'((product_t'(u_alloc.lo_eff_q[p]) * product_t'(u_alloc.recip_q[p]))
                                  >> (DemandW - int'(u_alloc.zeros_q[p])));
      share_factor[p] = factor_t'((product_t'(u_alloc.share_q[p]) * product_t'(u_alloc.recip_q[p]))
                                  >> (DemandW - int'(u_alloc.zeros_q[p])));
    end

    for (int c = 0; c < NumCores; c++) begin
      guard[c] = power_t'((product_t'(demand_i[c]) *
                           product_t'(u_alloc.guard_factor_q[core_part_i[c]])) >> FactorFrac);
      budget[c] = power_t'((product_t'(demand_i[c]) *
                            product_t'(u_alloc.share_factor_q[core_part_i[c]])) >> FactorFrac);
    end

    lo_total     = '0;
    lo_eff_total = '0;
    share_total  = '0;
    for (int p = 0; p < NumParts; p++) begin
      lo_total     = lo_total + total_t'(u_alloc.lo_q[p]);
      lo_eff_total = lo_eff_total + total_t'(u_alloc.lo_eff_q[p]);
      share_total  = share_total + total_t'(u_alloc.share_q[p]);
    end

    budget_total = '0;
    part_total   = '0;
    out_total    = '0;
    for (int c = 0; c < NumCores; c++) begin
      budget_total = budget_total + sum_t'(u_alloc.budget_q[c]);
      part_total[core_part_i[c]] = part_total[core_part_i[c]] + sum_t'(u_alloc.budget_q[c]);
      out_total    = out_total + sum_t'(core_alloc[c].budget);
    end
  end

  // Search phases: started in the first recip cycle, mode taken in the mode state
  logic after_search;
  logic before_search;

  assign after_search = state > StRecip || (state == StRecip && count != '0);
  assign before_search = (state >= StAccum && state <= StBounds) || (state == StRecip && count == '0);

`ifdef FORMAL
  // INPUT CONSTRAINTS
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Partition fields and demands hold while the stage runs, as the sequencer
  // keeps them until the next boundary, which aborts the stage
  cfg_t                            cfg_q;
  logic [NumCores-1:0][PowerW-1:0] demand_q;

  always_ff @(posedge clk_i) begin
    cfg_q    <= cfg;
    demand_q <= demand_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (started_q && state != StIdle) begin
      assume (cfg == cfg_q);
      assume (demand_i == demand_q);
    end
    assume (!seq_i.start[STAGE_ALLOCATE] || (state == StIdle && !seq_i.abort));
  end

  // PROPERTY
  always_comb begin
    if (rst_ni) begin
      budget_sum_a : assert (!done || out_total <= sum_t'(package_q));
    end
  end

  // INDUCTION LEMMAS
  // Sequence and counts
  always_comb begin
    if (rst_ni) begin
      state_l : assert (state <= StCommit);
      count_l :
      assert ((state == StAccum && count < 3'(CoresPerRail)) ||
              ((state == StCombine || state == StScaleDiv || state == StScaleMul ||
                state == StGuardMul || state == StShareMul || state == StRailDiv) && count <= 3'd1) ||
              (state == StRecip && count <= 3'd2) ||
              ((state == StGuardCore || state == StBudgetCore || state == StRailCut) &&
               count <= 3'(NumRails)) ||
              count == '0);
      done_l : assert (!done || state == StIdle);
    end
  end

  // Demand lanes and partition demand
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        for (int r = NumRails; r < 4; r++) begin
          if (state == StAccum || state == StCombine) begin
            assert (u_alloc.lane_sum_q[r][p] == '0);
          end
        end
        for (int r = 0; r < NumRails; r++) begin
          if (state == StAccum) begin
            assert (u_alloc.lane_sum_q[r][p] == lane_part[r][p]);
          end
          if (state == StCombine && count == '0) begin
            assert (u_alloc.lane_sum_q[r][p] == lane_full[r][p]);
          end
        end
        if (state == StCombine && count != '0) begin
          assert (u_alloc.lane_sum_q[0][p] == demand[p]);
        end
        if (state >= StBounds) begin
          assert (u_alloc.demand_q[p] == demand[p]);
        end
      end
    end
  end

  // Bounds, normalized demand and reciprocals
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        if (state >= StRecip) begin
          assert (u_alloc.lo_q[p] <= u_alloc.hi_q[p]);
          assert (demand_t'(u_alloc.hi_q[p]) <= u_alloc.demand_q[p]);
          assert (u_alloc.norm_q[p] == u_alloc.demand_q[p] << u_alloc.zeros_q[p] &&
                           (u_alloc.norm_q[p] >> u_alloc.zeros_q[p]) == u_alloc.demand_q[p] &&
                           u_alloc.zeros_q[p] <= DemandW);
        end
        if (state > StRecip || (state == StRecip && count == 3'd2 && p < NumRails)) begin
          assert (wide_t'(u_alloc.norm_q[p]) * wide_t'(u_alloc.recip_q[p]) <=
                            wide_t'(RecipDividend));
        end
      end
    end
  end

  // Divider lanes in the reciprocal and scale states
  for (genvar l = 0; l < NumRails; l++) begin : g_lane
    always_comb begin
      if (rst_ni && state == StRecip && count != '0) begin
        lane_sync_l :
        assert (u_alloc.g_divider[l].u_divider.steps_q ==
                              u_alloc.g_divider[0].u_divider.steps_q &&
                              u_alloc.g_divider[l].u_divider.done_q ==
                              u_alloc.g_divider[0].u_divider.done_q);
        lane_dividend_l : assert (u_alloc.g_divider[l].u_divider.dividend_q == RecipDividend);
        lane_busy_l :
        assert (u_alloc.g_divider[l].u_divider.busy_q || u_alloc.g_divider[l].u_divider.done_q);
        if (count == 3'd1) begin
          lane_first_l : assert (u_alloc.g_divider[l].u_divider.divisor_q == u_alloc.norm_q[l]);
        end else begin
          lane_second_l :
          assert (u_alloc.g_divider[l].u_divider.divisor_q == u_alloc.norm_q[l+NumRails]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && state == StScaleDiv && count != '0) begin
      scale_lane_l :
      assert ((u_alloc.g_divider[0].u_divider.busy_q ||
                              u_alloc.g_divider[0].u_divider.done_q) &&
                             u_alloc.g_divider[0].u_divider.divisor_q ==
                             DemandW'(u_alloc.u_search.sum_lo_q) &&
                             u_alloc.g_divider[0].u_divider.dividend_q ==
                             DividendW'(package_q) << RatioFrac);
    end
  end

  // Search answers
  always_comb begin
    if (rst_ni) begin
      if (state == StIdle || before_search || state >= StShareMul) begin
        search_idle_l :
        assert (!u_alloc.u_search.bounds_q && !u_alloc.u_search.running_q &&
                                !u_alloc.u_search.done_q);
      end
      if (before_search) begin
        search_clear_l : assert (!u_alloc.search_done_q);
      end
      if (after_search && u_alloc.u_search.mode_valid_q) begin
        search_mode_l :
        assert (u_alloc.u_search.sum_lo_q == lo_total &&
                                !u_alloc.u_search.bounds_q &&
                                u_alloc.u_search.scaled_q == (lo_total > total_t'(package_q)) &&
                                (!u_alloc.u_search.saturated_q || !u_alloc.u_search.scaled_q));
      end
      if (after_search && u_alloc.u_search.bounds_q) begin
        search_fresh_l :
        assert (!u_alloc.u_search.mode_valid_q && !u_alloc.u_search.running_q &&
                                 !u_alloc.u_search.shares_q && !u_alloc.u_search.done_q &&
                                 !u_alloc.search_done_q);
      end
      if (after_search && (u_alloc.u_search.running_q || u_alloc.u_search.shares_q)) begin
        search_run_l :
        assert (u_alloc.u_search.mode_valid_q && !u_alloc.u_search.scaled_q &&
                               !u_alloc.u_search.saturated_q);
      end
      if (after_search && (u_alloc.u_search.done_q || u_alloc.search_done_q)) begin
        search_done_l :
        assert (u_alloc.u_search.mode_valid_q && !u_alloc.u_search.running_q &&
                                (u_alloc.u_search.scaled_q || u_alloc.u_search.saturated_q ||
                                 u_alloc.u_search.shares_q));
      end
      if (after_search && u_alloc.u_search.mode_valid_q && u_alloc.u_search.saturated_q) begin
        search_saturated_l : assert (lo_total <= total_t'(package_q));
      end
      if (state > StMode) begin
        search_scaled_l :
        assert (u_alloc.u_search.mode_valid_q && u_alloc.scaled_q == u_alloc.u_search.scaled_q);
      end
    end
  end

  logic   [NumParts-1:0] pick_in_bounds;
  total_t                hi_total;
  total_t                search_total;

  always_comb begin
    hi_total     = '0;
    search_total = '0;
    for (int p = 0; p < NumParts; p++) begin
      hi_total = hi_total + total_t'(u_alloc.hi_q[p]);
      search_total = search_total + total_t'(u_alloc.u_search.share_q[p]);
      pick_in_bounds[p] = u_alloc.u_search.share_q[p] >= u_alloc.lo_q[p] &&
                          u_alloc.u_search.share_q[p] <= u_alloc.hi_q[p];
    end
    if (rst_ni && after_search && u_alloc.u_search.mode_valid_q && u_alloc.u_search.saturated_q) begin
      search_hi_l : assert (hi_total <= total_t'(package_q));
    end
    if (rst_ni && after_search && u_alloc.u_search.shares_q) begin
      search_shares_l : assert (&pick_in_bounds && search_total <= total_t'(package_q));
    end
  end

  // Minimum scale and scaled minimums
  always_comb begin
    if (rst_ni) begin
      if (state == StScaleDiv || state == StScaleMul) begin
        scaled_path_l : assert (u_alloc.scaled_q);
      end
      if (state >= StScaleMul && u_alloc.scaled_q) begin
        scale_l :
        assert (wide_t'(u_alloc.scale_q) * wide_t'(lo_total) <= wide_t'(package_q) << RatioFrac);
      end
      for (int p = 0; p < NumParts; p++) begin
        if (state >= StGuardMul && u_alloc.scaled_q) begin
          assert (u_alloc.lo_eff_q[p] <= u_alloc.lo_q[p]);
        end
        if (state >= StGuardMul && !u_alloc.scaled_q) begin
          assert (u_alloc.lo_eff_q[p] == u_alloc.lo_q[p]);
        end
      end
      if (state >= StGuardMul && u_alloc.scaled_q) begin
        lo_eff_total_l : assert (lo_eff_total <= total_t'(package_q));
      end
    end
  end

  // Factors and shares
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        if (state >= StGuardCore) begin
          assert (u_alloc.guard_factor_q[p] == guard_factor[p]);
        end
        if (state >= StShareMul) begin
          assert (u_alloc.share_q[p] >= u_alloc.lo_eff_q[p] &&
                                   u_alloc.share_q[p] <= u_alloc.hi_q[p]);
        end
        if (state >= StBudgetCore) begin
          assert (u_alloc.share_factor_q[p] == share_factor[p]);
          assert (u_alloc.guard_factor_q[p] <= u_alloc.share_factor_q[p]);
          assert (wide_t'(u_alloc.demand_q[p]) * wide_t'(u_alloc.share_factor_q[p]) <=
                                   wide_t'(u_alloc.share_q[p]) << FactorFrac);
        end
      end
      if (state >= StShareMul) begin
        share_total_l : assert (share_total <= total_t'(package_q));
      end
    end
  end

  // Core budgets and guaranteed portions
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NumCores; c++) begin
        if (state >= StWaitSearch && state <= StRailDiv) begin
          assert (u_alloc.guard_q[c] == guard[c]);
        end
        if (state >= StRailPrep && state <= StRailDiv) begin
          assert (u_alloc.budget_q[c] == budget[c]);
        end
        if (state >= StRailPrep) begin
          assert (u_alloc.guard_q[c] <= u_alloc.budget_q[c]);
        end
      end
      // The split is checked one state after the budgets are written, so the
      // solver sees them as fixed products of the demands and factors
      for (int p = 0; p < NumParts; p++) begin
        if (state == StRailDiv) begin
          assert (part_total[p] <= sum_t'(u_alloc.share_q[p]));
        end
      end
      if (state >= StRailCut) begin
        budget_total_l : assert (budget_total <= sum_t'(package_q));
      end
    end
  end

  // Multiplier bank
  // Every job in flight belongs to the state that issued it, and its operands
  // are still the registers it was issued from.
  localparam int unsigned RailIdxW = $clog2(NumRails);
  localparam int unsigned TagW = 3 + RailIdxW;

  logic [2:0] state_job;
  logic       state_issues;

  always_comb begin
    state_issues = 1'b1;
    unique case (state)
      StScaleMul:   state_job = 3'd0;
      StGuardMul:   state_job = 3'd1;
      StShareMul:   state_job = 3'd2;
      StGuardCore:  state_job = 3'd3;
      StBudgetCore: state_job = 3'd4;
      StRailCut:    state_job = 3'd5;
      default: begin
        state_job    = 3'd0;
        state_issues = 1'b0;
      end
    endcase
  end

  function automatic logic [NumCores/NumRails-1:0][1:0][PowerW-1:0] operands(
      input logic [2:0] job, input logic [RailIdxW-1:0] rail);
    for (int k = 0; k < CoresPerRail; k++) begin
      automatic int unsigned core = int'(rail) * CoresPerRail + k;
      automatic logic [PartIdxW-1:0] part = core_part_i[core];
      unique case (job)
        3'd0: operands[k] = {u_alloc.lo_q[k], u_alloc.scale_q};
        3'd1: operands[k] = {u_alloc.lo_eff_q[k], u_alloc.recip_q[k]};
        3'd2: operands[k] = {u_alloc.share_q[k], u_alloc.recip_q[k]};
        3'd3: operands[k] = {demand_i[core], PowerW'(u_alloc.guard_factor_q[part])};
        3'd4: operands[k] = {demand_i[core], PowerW'(u_alloc.share_factor_q[part])};
        default:
        operands[k] = {
          u_alloc.deep_q[rail] ? u_alloc.guard_q[core]
                                            : u_alloc.budget_q[core] - u_alloc.guard_q[core],
          u_alloc.rail_ratio_q[rail]
        };
      endcase
    end
  endfunction

  logic                                     mul_valid;
  logic                                     product_valid;
  logic [    RailIdxW-1:0]                  mul_rail;
  logic [    RailIdxW-1:0]                  product_rail;
  logic [CoresPerRail-1:0][1:0][PowerW-1:0] mul_expected;
  logic [CoresPerRail-1:0][1:0][PowerW-1:0] product_expected;
  logic [CoresPerRail-1:0]                  mul_match;
  logic [CoresPerRail-1:0]                  product_match;
  logic [    NumRails-1:0]                  rail_pending;

  assign mul_valid     = u_alloc.u_bank.mul_valid_q;
  assign product_valid = u_alloc.u_bank.product_valid_q;
  assign mul_rail      = u_alloc.u_bank.mul_tag_q[RailIdxW-1:0];
  assign product_rail  = u_alloc.u_bank.product_tag_q[RailIdxW-1:0];

  always_comb begin
    mul_expected     = operands(state_job, mul_rail);
    product_expected = operands(state_job, product_rail);
    for (int k = 0; k < CoresPerRail; k++) begin
      mul_match[k] = u_alloc.u_bank.mul_a_q[k] == mul_expected[k][1] &&
                     u_alloc.u_bank.mul_b_q[k] == mul_expected[k][0];
      product_match[k] = u_alloc.u_bank.product_q[k] ==
                         product_t'(product_expected[k][1]) * product_t'(product_expected[k][0]);
    end
    for (int r = 0; r < NumRails; r++) begin
      rail_pending[r] = (mul_valid && mul_rail == RailIdxW'(r)) ||
                        (product_valid && product_rail == RailIdxW'(r)) || 3'(r) >= count;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (!state_issues) begin
        bank_idle_l :
        assert (!mul_valid && !product_valid && !u_alloc.u_bank.pair_valid_q &&
                              !u_alloc.u_bank.quad_valid_q && !u_alloc.u_bank.sum_valid_q);
      end
      if (state_issues && mul_valid) begin
        mul_job_l :
        assert (u_alloc.u_bank.mul_tag_q[TagW-1:RailIdxW] == state_job &&
                            3'(mul_rail) < count && &mul_match);
      end
      if (state_issues && product_valid) begin
        product_job_l :
        assert (u_alloc.u_bank.product_tag_q[TagW-1:RailIdxW] == state_job &&
                                3'(product_rail) < count && &product_match &&
                                (!mul_valid || product_rail < mul_rail));
      end
    end
  end

  // Results written by the bank within a state
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumParts; p++) begin
        if (state == StScaleMul && !rail_pending[0] && u_alloc.scaled_q) begin
          assert (u_alloc.lo_eff_q[p] ==
                  power_t'((product_t'(u_alloc.lo_q[p]) * product_t'(u_alloc.scale_q)) >> RatioFrac));
        end
        if (state == StGuardMul && !rail_pending[0]) begin
          assert (u_alloc.guard_factor_q[p] == guard_factor[p]);
        end
        if (state == StShareMul && !rail_pending[0]) begin
          assert (u_alloc.share_factor_q[p] == share_factor[p]);
        end
      end
      for (int c = 0; c < NumCores; c++) begin
        if (state == StGuardCore && !rail_pending[c/CoresPerRail]) begin
          assert (u_alloc.guard_q[c] == guard[c]);
        end
        if (state == StBudgetCore && !rail_pending[c/CoresPerRail]) begin
          assert (u_alloc.budget_q[c] == budget[c]);
        end
      end
    end
  end
`endif

endmodule
