// Partition allocator: weighted max-min shares, core split and rail cut.
module hrt_allocator
  import hrt_pkg::*;
#(
    parameter type         cfg_t    = hrt_partition_cfg_t,
    parameter type         est_t    = hrt_core_est_t,
    parameter type         alloc_t  = hrt_core_alloc_t,
    parameter int unsigned NumCores = NUM_CORES,
    parameter int unsigned NumParts = NUM_PARTS,
    parameter int unsigned NumRails = NUM_RAILS,
    parameter int unsigned PowerW   = POWER_W
) (
    input  logic                                clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                                cfg_i,
    // Only the stage A start and the abort of the sequence and the demand of the estimate are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                            seq_i,
    input  est_t     [NumCores-1:0]             est_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [  PowerW-1:0]             package_budget_i,
    input  logic     [NumRails-1:0][PowerW-1:0] rail_budget_i,
    output alloc_t   [NumCores-1:0]             core_alloc_o,
    output logic     [NumParts-1:0][PowerW-1:0] share_o,
    output logic     [NumRails-1:0]             rail_limited_o,
    output logic                                min_scaled_o,
    output logic                                min_scaled_flag_o,
    output logic                                done_o
);

  // SIZES
  localparam int unsigned CoresPerRail = NumCores / NumRails;
  localparam int unsigned PartIdxW = $clog2(NumParts);
  localparam int unsigned RailIdxW = $clog2(NumRails);
  localparam int unsigned SumLanes = 4;  // inputs of the lane combine, unused ones stay at zero

  typedef logic [PowerW-1:0] power_t;

  // WIDTHS AND FORMATS
  localparam int unsigned DemandW = PowerW + $clog2(NumCores);  // partition demand
  localparam int unsigned TotalW = PowerW + $clog2(NumParts);
  localparam int unsigned RailSumW = PowerW + $clog2(CoresPerRail);
  localparam int unsigned ShiftW = $clog2(DemandW + 1);
  // Quotients go through the bank as operands, so they are as wide as a power
  localparam int unsigned QuotientW = PowerW;
  localparam int unsigned FactorFrac = QuotientW - 2;  // core split factors
  localparam int unsigned FactorW = FactorFrac + 1;
  localparam int unsigned RatioFrac = QuotientW;  // minimum scale and rail cut ratios
  localparam int unsigned DividendW = DemandW + QuotientW;
  localparam int unsigned OperandW = PowerW;
  localparam int unsigned ProductW = 2 * OperandW;
  localparam int unsigned Lanes = CoresPerRail;  // multiplier lanes
  localparam int unsigned CountW = 3;
  localparam int unsigned TagW = 3 + RailIdxW;  // job and rail

  // Reciprocal of a normalized demand, 2^43 - 1 over a value in [2^24, 2^25) at
  // the default size
  localparam logic [DividendW-1:0] RecipDividend = (DividendW'(1) << (DemandW + FactorFrac)) - 1'b1;

  typedef logic [DemandW-1:0] demand_t;
  typedef logic [QuotientW-1:0] quotient_t;
  typedef logic [FactorW-1:0] factor_t;
  typedef logic [RailSumW-1:0] rail_sum_t;
  typedef logic [OperandW-1:0] operand_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [RailIdxW-1:0] rail_idx_t;

  typedef enum logic [4:0] {
    AllocIdle,
    AllocAccum,
    AllocCombine,
    AllocBounds,
    AllocRecip,
    AllocMode,
    AllocScaleDiv,
    AllocScaleMul,
    AllocGuardMul,
    AllocGuardCore,
    AllocWaitSearch,
    AllocShareMul,
    AllocBudgetCore,
    AllocRailPrep,
    AllocRailDiv,
    AllocRailCut,
    AllocCommit
  } alloc_state_e;

  typedef enum logic [2:0] {
    JobScale,
    JobGuardFactor,
    JobShareFactor,
    JobGuardCore,
    JobBudgetCore,
    JobRailCut
  } job_e;

  // CONTROL STATE
  alloc_state_e state_q;
  alloc_state_e state_d;
  count_t       count_q;
  logic         start;
  logic         abort;

  assign start = seq_i.start[STAGE_ALLOCATE];
  assign abort = seq_i.abort;

  // INPUT CAPTURE
  // Rail budgets move with every regulator sample, so both budgets are held
  // for the whole stage.
  power_t                package_q;
  power_t [NumRails-1:0] rail_budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      package_q     <= '0;
      rail_budget_q <= '0;
    end else if (start) begin
      package_q     <= package_budget_i;
      rail_budget_q <= rail_budget_i;
    end
  end

  // PARTITION DEMAND
  // One accumulator set per rail takes one core of that rail each cycle, and
  // the four sets are added in two further cycles.
  demand_t [SumLanes-1:0][NumParts-1:0] lane_sum_q;
  demand_t [NumParts-1:0]               demand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_sum_q <= '0;
      demand_q   <= '0;
    end else if (start) begin
      lane_sum_q <= '0;
    end else if (state_q == AllocAccum) begin
      for (int r = 0; r < NumRails; r++) begin
        automatic int unsigned core = r * CoresPerRail + int'(count_q);
        automatic logic [PartIdxW-1:0] part = cfg_i.core_part[core];
        if (cfg_i.part_enable[part]) begin
          lane_sum_q[r][part] <= lane_sum_q[r][part] + demand_t'(est_i[core].demand);
        end
      end
    end else if (state_q == AllocCombine) begin
      for (int p = 0; p < NumParts; p++) begin
        if (count_q == '0) begin
          lane_sum_q[0][p] <= lane_sum_q[0][p] + lane_sum_q[1][p];
          lane_sum_q[2][p] <= lane_sum_q[2][p] + lane_sum_q[3][p];
        end else begin
          demand_q[p] <= lane_sum_q[0][p] + lane_sum_q[2][p];
        end
      end
    end
  end

  // BOUNDS AND NORMALIZED DEMAND
  power_t  [NumParts-1:0]             lo_q;
  power_t  [NumParts-1:0]             hi_q;
  demand_t [NumParts-1:0]             norm_q;
  logic    [NumParts-1:0][ShiftW-1:0] zeros_q;  // leading zeros of the demand

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_q    <= '0;
      hi_q    <= '0;
      norm_q  <= '0;
      zeros_q <= '0;
    end else if (state_q == AllocBounds) begin
      for (int p = 0; p < NumParts; p++) begin
        automatic demand_t minimum = demand_t'(cfg_i.part_min[p]);
        automatic demand_t cap = demand_t'(cfg_i.part_cap[p]);
        automatic demand_t demand = demand_q[p];
        automatic logic [ShiftW-1:0] zeros = ShiftW'(DemandW);

        // lo is also held at or below hi when the minimum sits above the cap
        hi_q[p] <= power_t'((cap < demand) ? cap : demand);
        if (minimum <= cap && minimum <= demand) begin
          lo_q[p] <= power_t'(minimum);
        end else if (cap <= demand) begin
          lo_q[p] <= power_t'(cap);
        end else begin
          lo_q[p] <= power_t'(demand);
        end

        for (int b = 0; b < DemandW; b++) begin
          if (demand[b]) begin
            zeros = ShiftW'(DemandW - 1 - b);
          end
        end
        zeros_q[p] <= zeros;
        norm_q[p]  <= demand << zeros;
      end
    end
  end

  // LAMBDA SEARCH
  logic                  search_start;
  logic                  search_mode_valid;
  logic                  search_scaled;
  logic                  search_saturated;
  logic   [  TotalW-1:0] search_sum_lo;
  power_t [NumParts-1:0] search_share;
  logic                  search_done;
  logic                  search_done_q;

  assign search_start = state_q == AllocRecip && count_q == '0;

  hrt_allocator_search #(
      .NumParts(NumParts),
      .PowerW  (PowerW)
  ) u_search (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (search_start),
      .abort_i     (abort),
      .weight_i    (cfg_i.part_weight),
      .lo_i        (lo_q),
      .hi_i        (hi_q),
      .budget_i    (package_q),
      .mode_valid_o(search_mode_valid),
      .scaled_o    (search_scaled),
      .saturated_o (search_saturated),
      .sum_lo_o    (search_sum_lo),
      .share_o     (search_share),
      .done_o      (search_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_done_q <= 1'b0;
    end else if (start) begin
      search_done_q <= 1'b0;
    end else if (search_done) begin
      search_done_q <= 1'b1;
    end
  end

  // DIVIDER LANES
  // Lane l takes the reciprocals of partitions l and l + NumRails, lane 0 also
  // the minimum scale, and lane r the cut ratio of rail r.
  logic      [NumRails-1:0]                div_start;
  logic      [NumRails-1:0][DividendW-1:0] div_dividend;
  logic      [NumRails-1:0][  DemandW-1:0] div_divisor;
  // The other lanes finish with lane 0, so only the assertions read their done and busy
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumRails-1:0]                div_busy;
  logic      [NumRails-1:0]                div_done;
  /* verilator lint_on UNUSEDSIGNAL */
  quotient_t [NumRails-1:0]                div_quotient;

  logic      [NumRails-1:0][DividendW-1:0] rail_dividend_q;
  logic      [NumRails-1:0][  DemandW-1:0] rail_divisor_q;

  always_comb begin
    div_start    = '0;
    div_dividend = '0;
    div_divisor  = '0;
    unique case (state_q)
      AllocRecip: begin
        for (int l = 0; l < NumRails; l++) begin
          div_dividend[l] = RecipDividend;
          div_divisor[l]  = (count_q == '0) ? norm_q[l] : norm_q[l+NumRails];
          div_start[l]    = (count_q == '0) || (count_q == count_t'(1) && div_done[0]);
        end
      end
      AllocScaleDiv: begin
        div_dividend[0] = DividendW'(package_q) << RatioFrac;
        div_divisor[0]  = DemandW'(search_sum_lo);
        div_start[0]    = count_q == '0;
      end
      AllocRailDiv: begin
        div_dividend = rail_dividend_q;
        div_divisor  = rail_divisor_q;
        div_start    = {NumRails{count_q == '0}};
      end
      default: ;
    endcase
  end

  for (genvar l = 0; l < NumRails; l++) begin : g_divider
    // The remainder is not needed because every quotient rounds down
    /* verilator lint_off PINCONNECTEMPTY */
    hrt_divider #(
        .DividendWidth(DividendW),
        .DivisorWidth (DemandW),
        .QuotientWidth(QuotientW)
    ) u_divider (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (div_start[l]),
        .dividend_i (div_dividend[l]),
        .divisor_i  (div_divisor[l]),
        .busy_o     (div_busy[l]),
        .done_o     (div_done[l]),
        .quotient_o (div_quotient[l]),
        .remainder_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Reciprocals and ratios
  quotient_t [NumParts-1:0] recip_q;
  quotient_t                scale_q;
  quotient_t [NumRails-1:0] rail_ratio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_q      <= '0;
      scale_q      <= '0;
      rail_ratio_q <= '0;
    end else if (div_done[0]) begin
      unique case (state_q)
        AllocRecip: begin
          for (int l = 0; l < NumRails; l++) begin
            automatic int unsigned part = (count_q == count_t'(1)) ? l : l + NumRails;
            recip_q[part] <= (demand_q[part] == '0) ? '0 : div_quotient[l];
          end
        end
        AllocScaleDiv: scale_q <= div_quotient[0];
        AllocRailDiv: rail_ratio_q <= div_quotient;
        default: ;
      endcase
    end
  end

  // MULTIPLIER BANK
  logic                     issue_valid;
  job_e                     issue_job;
  operand_t  [   Lanes-1:0] issue_a;
  operand_t  [   Lanes-1:0] issue_b;
  count_t                   issue_count;

  logic                     product_valid;
  logic      [    TagW-1:0] product_tag;
  job_e                     product_job;
  rail_idx_t                product_index;
  product_t  [   Lanes-1:0] product;
  logic                     sum_valid;
  logic      [    TagW-1:0] sum_tag;
  rail_sum_t                sum;
  logic                     bank_busy;

  // Working values
  power_t    [NumParts-1:0] lo_eff_q;  // lo, or lo scaled to the budget
  factor_t   [NumParts-1:0] guard_factor_q;
  factor_t   [NumParts-1:0] share_factor_q;
  power_t    [NumParts-1:0] share_q;
  logic      [NumParts-1:0] above_part_q;
  power_t    [NumCores-1:0] budget_q;
  power_t    [NumCores-1:0] guard_q;
  logic      [NumCores-1:0] cut_q;
  logic      [NumRails-1:0] over_q;
  logic      [NumRails-1:0] deep_q;  // rail budget below the guaranteed sum
  logic                     scaled_q;

  always_comb begin
    issue_valid = 1'b0;
    issue_job   = JobScale;
    issue_count = '0;
    issue_a     = '0;
    issue_b     = '0;
    unique case (state_q)
      AllocScaleMul: begin
        issue_valid = count_q == '0;
        issue_job   = JobScale;
        issue_count = count_t'(1);
        for (int p = 0; p < NumParts; p++) begin
          issue_a[p] = lo_q[p];
          issue_b[p] = scale_q;
        end
      end
      AllocGuardMul: begin
        issue_valid = count_q == '0;
        issue_job   = JobGuardFactor;
        issue_count = count_t'(1);
        for (int p = 0; p < NumParts; p++) begin
          issue_a[p] = lo_eff_q[p];
          issue_b[p] = recip_q[p];
        end
      end
      AllocShareMul: begin
        issue_valid = count_q == '0;
        issue_job   = JobShareFactor;
        issue_count = count_t'(1);
        for (int p = 0; p < NumParts; p++) begin
          issue_a[p] = share_q[p];
          issue_b[p] = recip_q[p];
        end
      end
      AllocGuardCore, AllocBudgetCore: begin
        issue_valid = count_q < count_t'(NumRails);
        issue_job   = (state_q == AllocGuardCore) ? JobGuardCore : JobBudgetCore;
        issue_count = count_t'(NumRails);
        for (int k = 0; k < Lanes; k++) begin
          automatic int unsigned core = int'(count_q[RailIdxW-1:0]) * CoresPerRail + k;
          automatic logic [PartIdxW-1:0] part = cfg_i.core_part[core];
          issue_a[k] = est_i[core].demand;
          issue_b[k] = (state_q == AllocGuardCore) ? operand_t'(guard_factor_q[part])
                                                   : operand_t'(share_factor_q[part]);
        end
      end
      AllocRailCut: begin
        issue_valid = count_q < count_t'(NumRails);
        issue_job   = JobRailCut;
        issue_count = count_t'(NumRails);
        for (int k = 0; k < Lanes; k++) begin
          automatic int unsigned rail = int'(count_q[RailIdxW-1:0]);
          automatic int unsigned core = rail * CoresPerRail + k;
          issue_a[k] = deep_q[rail] ? guard_q[core] : budget_q[core] - guard_q[core];
          issue_b[k] = rail_ratio_q[rail];
        end
      end
      default: ;
    endcase
  end

  hrt_allocator_bank #(
      .Lanes   (Lanes),
      .OperandW(OperandW),
      .TagW    (TagW),
      .SumShift(FactorFrac)
  ) u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort),
      .issue_valid_i  (issue_valid),
      .issue_tag_i    ({issue_job, count_q[RailIdxW-1:0]}),
      .issue_sum_i    (issue_job == JobGuardCore || issue_job == JobBudgetCore),
      .issue_a_i      (issue_a),
      .issue_b_i      (issue_b),
      .product_valid_o(product_valid),
      .product_tag_o  (product_tag),
      .product_o      (product),
      .sum_valid_o    (sum_valid),
      .sum_tag_o      (sum_tag),
      .sum_o          (sum),
      .busy_o         (bank_busy)
  );

  assign product_job   = job_e'(product_tag[TagW-1:RailIdxW]);
  assign product_index = product_tag[RailIdxW-1:0];

  // Rounded-down products
  power_t  [Lanes-1:0] product_ratio;  // RatioFrac fraction bits dropped
  power_t  [Lanes-1:0] product_core;  // FactorFrac fraction bits dropped
  factor_t [Lanes-1:0] product_factor;  // scaled back by the demand normalization

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      product_ratio[k]  = power_t'(product[k] >> RatioFrac);
      product_core[k]   = power_t'(product[k] >> FactorFrac);
      product_factor[k] = factor_t'(product[k] >> (ShiftW'(DemandW) - zeros_q[k]));
    end
  end

  // Rail sums of the guaranteed portions and the budgets
  rail_sum_t [NumRails-1:0] rail_guard_sum_q;
  rail_sum_t [NumRails-1:0] rail_budget_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_guard_sum_q  <= '0;
      rail_budget_sum_q <= '0;
    end else if (sum_valid) begin
      if (job_e'(sum_tag[TagW-1:RailIdxW]) == JobGuardCore) begin
        rail_guard_sum_q[sum_tag[RailIdxW-1:0]] <= sum;
      end else begin
        rail_budget_sum_q[sum_tag[RailIdxW-1:0]] <= sum;
      end
    end
  end

  // RESULT COLLECTION
  power_t [NumParts-1:0] share_select;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      if (scaled_q) begin
        share_select[p] = lo_eff_q[p];
      end else if (search_saturated) begin
        share_select[p] = hi_q[p];
      end else begin
        share_select[p] = search_share[p];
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
      if (state_q == AllocMode && search_mode_valid) begin
        scaled_q <= search_scaled;
        if (!search_scaled) begin
          lo_eff_q <= lo_q;
        end
      end

      // Shares and the above-lo flag
      if (state_q == AllocWaitSearch && search_done_q) begin
        share_q <= share_select;
        for (int p = 0; p < NumParts; p++) begin
          above_part_q[p] <= share_select[p] > lo_q[p];
        end
      end

      // Rail cases
      if (state_q == AllocRailPrep) begin
        for (int r = 0; r < NumRails; r++) begin
          over_q[r] <= rail_budget_sum_q[r] > rail_sum_t'(rail_budget_q[r]);
          deep_q[r] <= rail_guard_sum_q[r] > rail_sum_t'(rail_budget_q[r]);
        end
      end

      if (product_valid) begin
        unique case (product_job)
          JobScale: lo_eff_q <= product_ratio;
          JobGuardFactor: guard_factor_q <= product_factor;
          JobShareFactor: share_factor_q <= product_factor;
          JobGuardCore: begin
            for (int k = 0; k < Lanes; k++) begin
              guard_q[int'(product_index)*CoresPerRail+k] <= product_core[k];
            end
          end
          JobBudgetCore: begin
            for (int k = 0; k < Lanes; k++) begin
              budget_q[int'(product_index)*CoresPerRail+k] <= product_core[k];
            end
          end
          JobRailCut: begin
            for (int k = 0; k < Lanes; k++) begin
              automatic int unsigned rail = int'(product_index);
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
          default: ;
        endcase
      end
    end
  end

  // Rail division operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_dividend_q <= '0;
      rail_divisor_q  <= '0;
    end else if (state_q == AllocRailPrep) begin
      for (int r = 0; r < NumRails; r++) begin
        automatic rail_sum_t rail = rail_sum_t'(rail_budget_q[r]);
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

  // SEQUENCE
  logic bank_idle;

  assign bank_idle = !bank_busy && !sum_valid;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AllocIdle:       if (start) state_d = AllocAccum;
      AllocAccum:      if (count_q == count_t'(CoresPerRail - 1)) state_d = AllocCombine;
      AllocCombine:    if (count_q == count_t'(1)) state_d = AllocBounds;
      AllocBounds:     state_d = AllocRecip;
      AllocRecip:      if (count_q == count_t'(2) && div_done[0]) state_d = AllocMode;
      AllocMode: begin
        if (search_mode_valid) begin
          state_d = search_scaled ? AllocScaleDiv : AllocGuardMul;
        end
      end
      AllocScaleDiv:   if (count_q == count_t'(1) && div_done[0]) state_d = AllocScaleMul;
      AllocScaleMul, AllocGuardMul, AllocGuardCore, AllocShareMul, AllocBudgetCore,
      AllocRailCut: begin
        if (count_q == issue_count && bank_idle) begin
          unique case (state_q)
            AllocScaleMul:   state_d = AllocGuardMul;
            AllocGuardMul:   state_d = AllocGuardCore;
            AllocGuardCore:  state_d = AllocWaitSearch;
            AllocShareMul:   state_d = AllocBudgetCore;
            AllocBudgetCore: state_d = AllocRailPrep;
            default:         state_d = AllocCommit;
          endcase
        end
      end
      AllocWaitSearch: if (search_done_q) state_d = AllocShareMul;
      AllocRailPrep:   state_d = AllocRailDiv;
      AllocRailDiv:    if (count_q == count_t'(1) && div_done[0]) state_d = AllocRailCut;
      AllocCommit:     state_d = AllocIdle;
      default:         state_d = AllocIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AllocIdle;
      count_q <= '0;
    end else if (abort) begin
      state_q <= AllocIdle;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_d != state_q) begin
        count_q <= '0;
      end else if (issue_valid || state_q == AllocAccum || state_q == AllocCombine) begin
        count_q <= count_q + 1'b1;
      end else if (div_start[0] || (state_q == AllocRecip && div_done[0])) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  alloc_t [NumCores-1:0] core_alloc_q;
  power_t [NumParts-1:0] share_out_q;
  logic   [NumRails-1:0] rail_limited_q;
  logic                  min_scaled_q;
  logic                  min_scaled_flag_q;
  logic                  done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_alloc_q      <= '0;
      share_out_q       <= '0;
      rail_limited_q    <= '0;
      min_scaled_q      <= 1'b0;
      min_scaled_flag_q <= 1'b0;
      done_q            <= 1'b0;
    end else begin
      min_scaled_q <= 1'b0;
      done_q       <= 1'b0;
      if (state_q == AllocCommit && !abort) begin
        for (int c = 0; c < NumCores; c++) begin
          core_alloc_q[c].budget     <= budget_q[c];
          core_alloc_q[c].guaranteed <= guard_q[c];
          core_alloc_q[c].above      <= above_part_q[cfg_i.core_part[c]] || cut_q[c];
        end
        share_out_q       <= share_q;
        rail_limited_q    <= over_q;
        min_scaled_q      <= scaled_q;
        min_scaled_flag_q <= scaled_q;
        done_q            <= 1'b1;
      end
    end
  end

  assign core_alloc_o      = core_alloc_q;
  assign share_o           = share_out_q;
  assign rail_limited_o    = rail_limited_q;
  assign min_scaled_o      = min_scaled_q;
  assign min_scaled_flag_o = min_scaled_flag_q;
  assign done_o            = done_q;

`ifndef SYNTHESIS
  // SIZE CHECK
  // Rails, partitions and cores share the divider and multiplier lanes
  initial begin
    assert (NumRails inside {2, 4} && NumParts == 2 * NumRails && CoresPerRail == NumParts &&
            NumCores == NumRails * CoresPerRail)
    else
      $fatal(1, "hrt_allocator: NumParts and the cores per rail must be twice NumRails (2 or 4)");
  end

  // CYCLE BOUND
  logic [$clog2(WC_ALLOCATE+2)-1:0] elapsed_q;
  logic                             running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      running_q <= 1'b0;
    end else if (start) begin
      elapsed_q <= '0;
      running_q <= 1'b1;
    end else if (done_o || abort) begin
      running_q <= 1'b0;
    end else if (running_q) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // Done comes at most WC_ALLOCATE cycles after start
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && !done_o |-> elapsed_q < ($bits(
      elapsed_q
  ))'(WC_ALLOCATE - 1));

  // HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> running_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> state_q == AllocIdle);

  assert property (@(posedge clk_i) disable iff (!rst_ni) min_scaled_o |-> done_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |=> !done_o);

  // Outputs only move with done
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_o |-> $stable(
      core_alloc_o
  ) && $stable(
      share_o
  ) && $stable(
      rail_limited_o
  ));

  // INVARIANTS AT DONE
  logic      [ DemandW-1:0]              budget_total;
  logic      [  TotalW-1:0]              share_total;
  rail_sum_t [NumRails-1:0]              rail_total;
  logic      [NumParts-1:0][DemandW-1:0] part_total;

  always_comb begin
    budget_total = '0;
    share_total  = '0;
    rail_total   = '0;
    part_total   = '0;
    for (int c = 0; c < NumCores; c++) begin
      budget_total = budget_total + DemandW'(core_alloc_o[c].budget);
      rail_total[c/CoresPerRail] = rail_total[c/CoresPerRail] + rail_sum_t'(core_alloc_o[c].budget);
      part_total[cfg_i.core_part[c]] = part_total[cfg_i.core_part[c]] + DemandW'(core_alloc_o[c].budget);
    end
    for (int p = 0; p < NumParts; p++) begin
      share_total = share_total + TotalW'(share_o[p]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> budget_total <= DemandW'(package_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> share_total <= TotalW'(package_q));

  for (genvar r = 0; r < NumRails; r++) begin : g_rail_invariant
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> rail_total[r] <= rail_sum_t'(rail_budget_q[r]));
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_share_invariant
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> part_total[p] <= DemandW'(share_o[p]));
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_core_invariant
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> core_alloc_o[c].guaranteed <= core_alloc_o[c].budget);
  end

  // Lanes finish together, so lane 0 stands for all of them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_done[0] && state_q != AllocScaleDiv |-> &div_done);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == AllocWaitSearch |-> !(|div_busy));
`endif

endmodule
