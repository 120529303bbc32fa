// Formal harness that registers every output of the allocator bank.
module bank_wrap
  import hrt_pkg::*;
#(
    parameter int unsigned Lanes    = CORES_PER_RAIL,
    parameter int unsigned OperandW = POWER_W,
    parameter int unsigned TagW     = 5
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     abort_i,
    input  logic                                     issue_valid_i,
    input  logic        [             TagW-1:0]      issue_tag_i,
    input  logic                                     issue_sum_i,
    input  logic        [            Lanes-1:0][OperandW-1:0] issue_a_i,
    input  logic        [            Lanes-1:0][OperandW-1:0] issue_b_i,
    output logic                                     product_valid_o = 1'b0,
    output logic        [             TagW-1:0]      product_tag_o = '0,
    output logic        [            Lanes-1:0][2*OperandW-1:0] product_o = '0,
    output logic                                     sum_valid_o = 1'b0,
    output logic        [             TagW-1:0]      sum_tag_o = '0,
    output logic        [OperandW+$clog2(Lanes)-1:0] sum_o = '0,
    output logic                                     busy_o = 1'b0
);

  // The bank's own outputs stay internal, so that the proof does not cut its
  // valid chain at an output port
  logic                                     product_valid;
  logic [             TagW-1:0]             product_tag;
  logic [            Lanes-1:0][2*OperandW-1:0] product;
  logic                                     sum_valid;
  logic [             TagW-1:0]             sum_tag;
  logic [OperandW+$clog2(Lanes)-1:0]        sum;
  logic                                     busy;
  logic                                     first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  hrt_allocator_bank u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni && !first_q),
      .abort_i        (abort_i),
      .issue_valid_i  (issue_valid_i),
      .issue_tag_i    (issue_tag_i),
      .issue_sum_i    (issue_sum_i),
      .issue_a_i      (issue_a_i),
      .issue_b_i      (issue_b_i),
      .product_valid_o(product_valid),
      .product_tag_o  (product_tag),
      .product_o      (product),
      .sum_valid_o    (sum_valid),
      .sum_tag_o      (sum_tag),
      .sum_o          (sum),
      .busy_o         (busy)
  );

  always_ff @(posedge clk_i) begin
    product_valid_o <= product_valid;
    product_tag_o   <= product_tag;
    product_o       <= product;
    sum_valid_o     <= sum_valid;
    sum_tag_o       <= sum_tag;
    sum_o           <= sum;
    busy_o          <= busy;
  end

endmodule
