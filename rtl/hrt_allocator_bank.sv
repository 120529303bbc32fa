// Multiplier bank of the allocator with an eight-input lane adder tree.
module hrt_allocator_bank
  import hrt_pkg::*;
#(
    parameter int unsigned Lanes    = CORES_PER_RAIL,
    parameter int unsigned OperandW = POWER_W,
    parameter int unsigned TagW     = 5,
    parameter int unsigned SumShift = 18
) (
    input logic clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic abort_i,
    input logic issue_valid_i,
    input logic [TagW-1:0] issue_tag_i,
    input logic issue_sum_i,  // add up the rounded lanes
    input logic [Lanes-1:0][OperandW-1:0] issue_a_i,
    input logic [Lanes-1:0][OperandW-1:0] issue_b_i,
    output logic product_valid_o,
    output logic [TagW-1:0] product_tag_o,
    output logic [Lanes-1:0][2*OperandW-1:0] product_o,
    output logic sum_valid_o,
    output logic [TagW-1:0] sum_tag_o,
    output logic [OperandW+$clog2(Lanes)-1:0] sum_o,
    output logic busy_o
);

  localparam int unsigned ProductW = 2 * OperandW;
  localparam int unsigned SumW = OperandW + $clog2(Lanes);
  localparam int unsigned TreeLanes = 8;  // adder tree inputs, unused ones held at zero

  typedef logic [OperandW-1:0] operand_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [OperandW:0] pair_t;
  typedef logic [OperandW+1:0] quad_t;
  typedef logic [SumW-1:0] sum_t;

  // OPERAND AND PRODUCT REGISTERS
  logic                 mul_valid_q;
  logic                 mul_sum_q;
  logic     [ TagW-1:0] mul_tag_q;
  operand_t [Lanes-1:0] mul_a_q;
  operand_t [Lanes-1:0] mul_b_q;

  logic                 product_valid_q;
  logic                 product_sum_q;
  logic     [ TagW-1:0] product_tag_q;
  product_t [Lanes-1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q     <= 1'b0;
      mul_sum_q       <= 1'b0;
      mul_tag_q       <= '0;
      mul_a_q         <= '0;
      mul_b_q         <= '0;
      product_valid_q <= 1'b0;
      product_sum_q   <= 1'b0;
      product_tag_q   <= '0;
      product_q       <= '0;
    end else begin
      mul_valid_q     <= issue_valid_i && !abort_i;
      mul_sum_q       <= issue_sum_i;
      mul_tag_q       <= issue_tag_i;
      mul_a_q         <= issue_a_i;
      mul_b_q         <= issue_b_i;
      product_valid_q <= mul_valid_q && !abort_i;
      product_sum_q   <= mul_sum_q;
      product_tag_q   <= mul_tag_q;
      for (int k = 0; k < Lanes; k++) begin
        product_q[k] <= product_t'(mul_a_q[k]) * product_t'(mul_b_q[k]);
      end
    end
  end

  // LANE ADDER TREE
  operand_t [  TreeLanes-1:0] rounded;
  logic                       pair_valid_q;
  logic     [       TagW-1:0] pair_tag_q;
  pair_t    [TreeLanes/2-1:0] pair_q;
  logic                       quad_valid_q;
  logic     [       TagW-1:0] quad_tag_q;
  quad_t    [TreeLanes/4-1:0] quad_q;
  logic                       sum_valid_q;
  logic     [       TagW-1:0] sum_tag_q;
  sum_t                       sum_q;

  always_comb begin
    rounded = '0;
    for (int k = 0; k < Lanes; k++) begin
      rounded[k] = operand_t'(product_q[k] >> SumShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_tag_q   <= '0;
      pair_q       <= '0;
      quad_valid_q <= 1'b0;
      quad_tag_q   <= '0;
      quad_q       <= '0;
      sum_valid_q  <= 1'b0;
      sum_tag_q    <= '0;
      sum_q        <= '0;
    end else begin
      pair_valid_q <= product_valid_q && product_sum_q && !abort_i;
      pair_tag_q   <= product_tag_q;
      for (int i = 0; i < TreeLanes / 2; i++) begin
        pair_q[i] <= pair_t'(rounded[2*i]) + pair_t'(rounded[2*i+1]);
      end

      quad_valid_q <= pair_valid_q && !abort_i;
      quad_tag_q   <= pair_tag_q;
      for (int i = 0; i < TreeLanes / 4; i++) begin
        quad_q[i] <= quad_t'(pair_q[2*i]) + quad_t'(pair_q[2*i+1]);
      end

      sum_valid_q <= quad_valid_q && !abort_i;
      sum_tag_q   <= quad_tag_q;
      sum_q       <= sum_t'(quad_q[0]) + sum_t'(quad_q[1]);
    end
  end

  assign product_valid_o = product_valid_q;
  assign product_tag_o   = product_tag_q;
  assign product_o       = product_q;
  assign sum_valid_o     = sum_valid_q;
  assign sum_tag_o       = sum_tag_q;
  assign sum_o           = sum_q;
  assign busy_o          = mul_valid_q || product_valid_q || pair_valid_q || quad_valid_q;

`ifndef SYNTHESIS
  // The tree takes at most eight lanes
  initial begin
    assert (Lanes >= 2 && Lanes <= TreeLanes)
    else $fatal(1, "hrt_allocator_bank: Lanes must be from 2 to 8");
  end

  // A sum follows its issue by exactly five cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i && issue_sum_i && !abort_i ##1 !abort_i [* 4] |=> sum_valid_o);
`endif

endmodule
