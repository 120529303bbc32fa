// Partition allocator: weighted max-min shares, core split and rail cut.
module hrt_allocator
  import hrt_pkg::*;
#(
    parameter type         cfg_t    = hrt_cfg_t,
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
    // Only the partition fields of the configuration and the demand of the estimate are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                cfg_i,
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
  localparam int unsigned RailIdxW = $clog2(NumRails);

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

  // PARTITION DEMAND AND BOUNDS
  power_t    [NumCores-1:0]             core_demand;
  power_t    [NumParts-1:0]             lo;
  power_t    [NumParts-1:0]             hi;
  demand_t   [NumParts-1:0]             norm;
  logic      [NumParts-1:0][ShiftW-1:0] zeros;
  quotient_t [NumParts-1:0]             recip;
  quotient_t [NumRails-1:0]             div_quotient;
  logic      [NumRails-1:0]             div_done;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      core_demand[c] = est_i[c].demand;
    end
  end

  hrt_allocator_demand #(
      .NumCores(NumCores),
      .NumParts(NumParts),
      .NumRails(NumRails),
      .PowerW  (PowerW)
  ) u_demand (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (start),
      .accumulate_i (state_q == AllocAccum),
      .combine_i    (state_q == AllocCombine),
      .bounds_i     (state_q == AllocBounds),
      .recip_write_i(state_q == AllocRecip && div_done[0]),
      .count_i      (count_q),
      .core_part_i  (cfg_i.core_part),
      .part_enable_i(cfg_i.part_enable),
      .part_min_i   (cfg_i.part_min),
      .part_cap_i   (cfg_i.part_cap),
      .demand_i     (core_demand),
      .quotient_i   (div_quotient),
      .lo_o         (lo),
      .hi_o         (hi),
      .norm_o       (norm),
      .zeros_o      (zeros),
      .recip_o      (recip)
  );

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
      .lo_i        (lo),
      .hi_i        (hi),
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
  logic [NumRails-1:0]                div_start;
  logic [NumRails-1:0][DividendW-1:0] div_dividend;
  logic [NumRails-1:0][  DemandW-1:0] div_divisor;
  // The other lanes finish with lane 0, so only the assertions read their done and busy
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumRails-1:0]                div_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NumRails-1:0][DividendW-1:0] rail_dividend;
  logic [NumRails-1:0][  DemandW-1:0] rail_divisor;

  always_comb begin
    div_start    = '0;
    div_dividend = '0;
    div_divisor  = '0;
    unique case (state_q)
      AllocRecip: begin
        for (int l = 0; l < NumRails; l++) begin
          div_dividend[l] = RecipDividend;
          div_divisor[l]  = (count_q == '0) ? norm[l] : norm[l+NumRails];
          div_start[l]    = (count_q == '0) || (count_q == count_t'(1) && div_done[0]);
        end
      end
      AllocScaleDiv: begin
        div_dividend[0] = DividendW'(package_q) << RatioFrac;
        div_divisor[0]  = DemandW'(search_sum_lo);
        div_start[0]    = count_q == '0;
      end
      AllocRailDiv: begin
        div_dividend = rail_dividend;
        div_divisor  = rail_divisor;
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

  // MULTIPLIER BANK
  logic                     issue_valid;
  job_e                     issue_job;
  count_t                   issue_count;

  logic                     product_valid;
  logic      [    TagW-1:0] product_tag;
  job_e                     product_job;
  rail_idx_t                product_index;
  product_t  [   Lanes-1:0] product;
  logic                     sum_valid;
  logic      [    TagW-1:0] sum_tag;
  job_e                     sum_job;
  rail_sum_t                sum;
  logic                     bank_busy;

  quotient_t                scale;
  power_t    [NumParts-1:0] lo_eff;
  power_t    [NumParts-1:0] share;
  factor_t   [NumParts-1:0] guard_factor;
  factor_t   [NumParts-1:0] share_factor;
  power_t    [NumCores-1:0] guard;
  power_t    [NumCores-1:0] budget;
  logic      [NumRails-1:0] deep;
  quotient_t [NumRails-1:0] rail_ratio;

  always_comb begin
    issue_valid = 1'b0;
    issue_job   = JobScale;
    issue_count = '0;
    unique case (state_q)
      AllocScaleMul, AllocGuardMul, AllocShareMul: begin
        issue_valid = count_q == '0;
        issue_count = count_t'(1);
        if (state_q == AllocGuardMul) begin
          issue_job = JobGuardFactor;
        end else if (state_q == AllocShareMul) begin
          issue_job = JobShareFactor;
        end
      end
      AllocGuardCore, AllocBudgetCore: begin
        issue_valid = count_q < count_t'(NumRails);
        issue_job   = (state_q == AllocGuardCore) ? JobGuardCore : JobBudgetCore;
        issue_count = count_t'(NumRails);
      end
      AllocRailCut: begin
        issue_valid = count_q < count_t'(NumRails);
        issue_job   = JobRailCut;
        issue_count = count_t'(NumRails);
      end
      default: ;
    endcase
  end

  hrt_allocator_multiply #(
      .NumCores(NumCores),
      .NumParts(NumParts),
      .NumRails(NumRails),
      .PowerW  (PowerW)
  ) u_multiply (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_i           (abort),
      .issue_valid_i     (issue_valid),
      .issue_tag_i       ({issue_job, count_q[RailIdxW-1:0]}),
      .issue_sum_i       (issue_job == JobGuardCore || issue_job == JobBudgetCore),
      .issue_rail_i      (count_q[RailIdxW-1:0]),
      .scale_job_i       (state_q == AllocScaleMul),
      .guard_factor_job_i(state_q == AllocGuardMul),
      .share_factor_job_i(state_q == AllocShareMul),
      .guard_core_job_i  (state_q == AllocGuardCore),
      .budget_core_job_i (state_q == AllocBudgetCore),
      .rail_cut_job_i    (state_q == AllocRailCut),
      .core_part_i       (cfg_i.core_part),
      .demand_i          (core_demand),
      .lo_i              (lo),
      .recip_i           (recip),
      .scale_i           (scale),
      .lo_eff_i          (lo_eff),
      .share_i           (share),
      .guard_factor_i    (guard_factor),
      .share_factor_i    (share_factor),
      .guard_i           (guard),
      .budget_i          (budget),
      .deep_i            (deep),
      .rail_ratio_i      (rail_ratio),
      .product_valid_o   (product_valid),
      .product_tag_o     (product_tag),
      .product_o         (product),
      .sum_valid_o       (sum_valid),
      .sum_tag_o         (sum_tag),
      .sum_o             (sum),
      .busy_o            (bank_busy)
  );

  assign product_job   = job_e'(product_tag[TagW-1:RailIdxW]);
  assign product_index = product_tag[RailIdxW-1:0];
  assign sum_job       = job_e'(sum_tag[TagW-1:RailIdxW]);

  // RESULT COLLECTION
  hrt_allocator_collect #(
      .alloc_t (alloc_t),
      .NumCores(NumCores),
      .NumParts(NumParts),
      .NumRails(NumRails),
      .PowerW  (PowerW)
  ) u_collect (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .mode_i                (state_q == AllocMode && search_mode_valid),
      .scaled_i              (search_scaled),
      .shares_i              (state_q == AllocWaitSearch && search_done_q),
      .saturated_i           (search_saturated),
      .scale_write_i         (state_q == AllocScaleDiv && div_done[0]),
      .ratio_write_i         (state_q == AllocRailDiv && div_done[0]),
      .rail_prep_i           (state_q == AllocRailPrep),
      .commit_i              (state_q == AllocCommit && !abort),
      .core_part_i           (cfg_i.core_part),
      .lo_i                  (lo),
      .hi_i                  (hi),
      .zeros_i               (zeros),
      .search_share_i        (search_share),
      .rail_budget_i         (rail_budget_q),
      .quotient_i            (div_quotient),
      .scale_product_i       (product_valid && product_job == JobScale),
      .guard_factor_product_i(product_valid && product_job == JobGuardFactor),
      .share_factor_product_i(product_valid && product_job == JobShareFactor),
      .guard_core_product_i  (product_valid && product_job == JobGuardCore),
      .budget_core_product_i (product_valid && product_job == JobBudgetCore),
      .rail_cut_product_i    (product_valid && product_job == JobRailCut),
      .product_rail_i        (product_index),
      .product_i             (product),
      .guard_sum_i           (sum_valid && sum_job == JobGuardCore),
      .budget_sum_i          (sum_valid && sum_job != JobGuardCore),
      .sum_rail_i            (sum_tag[RailIdxW-1:0]),
      .sum_i                 (sum),
      .scale_o               (scale),
      .lo_eff_o              (lo_eff),
      .share_o               (share),
      .guard_factor_o        (guard_factor),
      .share_factor_o        (share_factor),
      .guard_o               (guard),
      .budget_o              (budget),
      .deep_o                (deep),
      .rail_ratio_o          (rail_ratio),
      .rail_dividend_o       (rail_dividend),
      .rail_divisor_o        (rail_divisor),
      .core_alloc_o          (core_alloc_o),
      .alloc_share_o         (share_o),
      .rail_limited_o        (rail_limited_o),
      .min_scaled_o          (min_scaled_o),
      .min_scaled_flag_o     (min_scaled_flag_o)
  );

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

  // DONE
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= state_q == AllocCommit && !abort;
    end
  end

  assign done_o = done_q;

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
