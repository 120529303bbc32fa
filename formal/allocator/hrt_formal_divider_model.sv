// Divider lane of the allocator proof, replaced by the contract of the divider proof.
module hrt_divider #(
    parameter int unsigned DividendWidth = 40,
    parameter int unsigned DivisorWidth  = 24,
    parameter int unsigned QuotientWidth = 20
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [DividendWidth-1:0] dividend_i,
    input  logic [ DivisorWidth-1:0] divisor_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [QuotientWidth-1:0] quotient_o,
    output logic [ DivisorWidth-1:0] remainder_o
);

  localparam int unsigned Steps = QuotientWidth / 2;
  localparam int unsigned StepW = $clog2(Steps + 1);
  localparam int unsigned ProductW = QuotientWidth + DivisorWidth;

  typedef logic [ProductW-1:0] product_t;

  logic [DividendWidth-1:0] dividend_q;
  logic [ DivisorWidth-1:0] divisor_q;
  logic [        StepW-1:0] steps_q;
  logic                     busy_q;
  logic                     done_q;
  logic [QuotientWidth-1:0] quotient_q;

  // The proof script cuts this to a free value
  logic [QuotientWidth-1:0] pick;
  logic                     pick_fits;
  logic                     held_fits;

  assign pick = '0;
  assign pick_fits = divisor_q == '0 ||
                     product_t'(pick) * product_t'(divisor_q) <= product_t'(dividend_q);
  assign held_fits = divisor_q == '0 ||
                     product_t'(quotient_q) * product_t'(divisor_q) <= product_t'(dividend_q);

  // Same timing as the RTL lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q <= '0;
      divisor_q  <= '0;
      steps_q    <= '0;
      busy_q     <= 1'b0;
      done_q     <= 1'b0;
      quotient_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        dividend_q <= dividend_i;
        divisor_q  <= divisor_i;
        steps_q    <= StepW'(Steps);
        busy_q     <= 1'b1;
      end else if (busy_q) begin
        steps_q <= steps_q - 1'b1;
        if (steps_q == StepW'(1)) begin
          busy_q     <= 1'b0;
          done_q     <= 1'b1;
          quotient_q <= pick;
        end
      end
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = '0;

`ifdef FORMAL
  always_comb begin
    if (rst_ni && busy_q && !start_i && steps_q == StepW'(1)) begin
      assume (pick_fits);
    end
    if (rst_ni) begin
      steps_l : assert (steps_q <= StepW'(Steps));
      busy_l : assert (busy_q == (steps_q != '0));
      quotient_l : assert (!done_q || held_fits);
    end
  end
`endif

endmodule
