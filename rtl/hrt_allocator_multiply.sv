// Operand select of the allocator jobs in front of the multiplier bank.
module hrt_allocator_multiply
  import hrt_pkg::*;
#(
    parameter  int unsigned NumCores  = NUM_CORES,
    parameter  int unsigned NumParts  = NUM_PARTS,
    parameter  int unsigned NumRails  = NUM_RAILS,
    parameter  int unsigned PowerW    = POWER_W,
    localparam int unsigned PartIdxW  = $clog2(NumParts),
    localparam int unsigned RailIdxW  = $clog2(NumRails),
    localparam int unsigned Lanes     = NumCores / NumRails,
    localparam int unsigned QuotientW = PowerW,
    localparam int unsigned FactorW   = QuotientW - 1,
    localparam int unsigned TagW      = 3 + RailIdxW,
    localparam int unsigned ProductW  = 2 * PowerW,
    localparam int unsigned RailSumW  = PowerW + $clog2(Lanes)
) (
    input  logic                                clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                abort_i,
    // Issue
    input  logic                                issue_valid_i,
    input  logic [     TagW-1:0]                issue_tag_i,
    input  logic                                issue_sum_i,
    input  logic [ RailIdxW-1:0]                issue_rail_i,
    input  logic                                scale_job_i,
    input  logic                                guard_factor_job_i,
    input  logic                                share_factor_job_i,
    input  logic                                guard_core_job_i,
    input  logic                                budget_core_job_i,
    input  logic                                rail_cut_job_i,
    // Operand sources
    input  logic [ NumCores-1:0][ PartIdxW-1:0] core_part_i,
    input  logic [ NumCores-1:0][   PowerW-1:0] demand_i,
    input  logic [ NumParts-1:0][   PowerW-1:0] lo_i,
    input  logic [ NumParts-1:0][QuotientW-1:0] recip_i,
    input  logic [QuotientW-1:0]                scale_i,
    input  logic [ NumParts-1:0][   PowerW-1:0] lo_eff_i,
    input  logic [ NumParts-1:0][   PowerW-1:0] share_i,
    input  logic [ NumParts-1:0][  FactorW-1:0] guard_factor_i,
    input  logic [ NumParts-1:0][  FactorW-1:0] share_factor_i,
    input  logic [ NumCores-1:0][   PowerW-1:0] guard_i,
    input  logic [ NumCores-1:0][   PowerW-1:0] budget_i,
    input  logic [ NumRails-1:0]                deep_i,
    input  logic [ NumRails-1:0][QuotientW-1:0] rail_ratio_i,
    // Bank results
    output logic                                product_valid_o,
    output logic [     TagW-1:0]                product_tag_o,
    output logic [    Lanes-1:0][ ProductW-1:0] product_o,
    output logic                                sum_valid_o,
    output logic [     TagW-1:0]                sum_tag_o,
    output logic [ RailSumW-1:0]                sum_o,
    output logic                                busy_o
);

  localparam int unsigned CoresPerRail = Lanes;
  localparam int unsigned FactorFrac = QuotientW - 2;

  typedef logic [PowerW-1:0] operand_t;

  // OPERAND SELECT
  // The select sits in front of the bank's operand registers, because a path
  // from a block input through the select to a block output cannot meet the
  // unit port budgets.
  operand_t [Lanes-1:0] issue_a;
  operand_t [Lanes-1:0] issue_b;

  always_comb begin
    issue_a = '0;
    issue_b = '0;
    if (scale_job_i) begin
      for (int p = 0; p < NumParts; p++) begin
        issue_a[p] = lo_i[p];
        issue_b[p] = scale_i;
      end
    end else if (guard_factor_job_i) begin
      for (int p = 0; p < NumParts; p++) begin
        issue_a[p] = lo_eff_i[p];
        issue_b[p] = recip_i[p];
      end
    end else if (share_factor_job_i) begin
      for (int p = 0; p < NumParts; p++) begin
        issue_a[p] = share_i[p];
        issue_b[p] = recip_i[p];
      end
    end else if (guard_core_job_i || budget_core_job_i) begin
      for (int k = 0; k < Lanes; k++) begin
        automatic int unsigned core = int'(issue_rail_i) * CoresPerRail + k;
        automatic logic [PartIdxW-1:0] part = core_part_i[core];
        issue_a[k] = demand_i[core];
        issue_b[k] = guard_core_job_i ? operand_t'(guard_factor_i[part])
                                      : operand_t'(share_factor_i[part]);
      end
    end else if (rail_cut_job_i) begin
      for (int k = 0; k < Lanes; k++) begin
        automatic int unsigned rail = int'(issue_rail_i);
        automatic int unsigned core = rail * CoresPerRail + k;
        issue_a[k] = deep_i[rail] ? guard_i[core] : budget_i[core] - guard_i[core];
        issue_b[k] = rail_ratio_i[rail];
      end
    end
  end

  // MULTIPLIER BANK
  hrt_allocator_bank #(
      .Lanes   (Lanes),
      .OperandW(PowerW),
      .TagW    (TagW),
      .SumShift(FactorFrac)
  ) u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .issue_valid_i  (issue_valid_i),
      .issue_tag_i    (issue_tag_i),
      .issue_sum_i    (issue_sum_i),
      .issue_a_i      (issue_a),
      .issue_b_i      (issue_b),
      .product_valid_o(product_valid_o),
      .product_tag_o  (product_tag_o),
      .product_o      (product_o),
      .sum_valid_o    (sum_valid_o),
      .sum_tag_o      (sum_tag_o),
      .sum_o          (sum_o),
      .busy_o         (busy_o)
  );

`ifndef SYNTHESIS
  // The partition jobs use one lane per partition
  initial begin
    assert (Lanes == NumParts && NumCores == NumRails * Lanes)
    else $fatal(1, "hrt_allocator_multiply: the cores per rail must equal NumParts");
  end

  logic [5:0] job_select;

  assign job_select = {
    scale_job_i,
    guard_factor_job_i,
    share_factor_job_i,
    guard_core_job_i,
    budget_core_job_i,
    rail_cut_job_i
  };

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(job_select));

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> job_select != '0);

  // Only the core jobs are summed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i && issue_sum_i |-> guard_core_job_i || budget_core_job_i);
`endif

endmodule
