// Formal harness for the sequential divider at reduced widths.
module hrt_formal_divider #(
    parameter int unsigned DividendWidth = 12,
    parameter int unsigned DivisorWidth  = 6,
    parameter int unsigned QuotientWidth = 8
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     start_i,
    input logic [DividendWidth-1:0] dividend_i,
    input logic [ DivisorWidth-1:0] divisor_i
);

  localparam int unsigned Steps = QuotientWidth / 2;
  localparam int unsigned Latency = Steps + 1;  // start to done
  localparam int unsigned AgeW = $clog2(Latency + 2);
  localparam int unsigned StepW = $clog2(Steps + 1);
  localparam int unsigned ProductW = QuotientWidth + DivisorWidth + 1;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [ProductW-1:0] product_t;

  logic                     busy;
  logic                     done;
  logic [QuotientWidth-1:0] quotient;
  logic [ DivisorWidth-1:0] remainder;

  hrt_divider #(
      .DividendWidth(DividendWidth),
      .DivisorWidth (DivisorWidth),
      .QuotientWidth(QuotientWidth)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .dividend_i (dividend_i),
      .divisor_i  (divisor_i),
      .busy_o     (busy),
      .done_o     (done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // SHADOW STATE
  logic [DividendWidth-1:0] dividend_q;  // operands of the last start
  logic [ DivisorWidth-1:0] divisor_q;
  age_t                     age_q;  // cycles since the last start, 0 before any
  logic                     result_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q <= '0;
      divisor_q  <= '0;
      age_q      <= '0;
    end else begin
      if (start_i) begin
        dividend_q <= dividend_i;
        divisor_q  <= divisor_i;
        age_q      <= age_t'(1);
      end else if (age_q != '0 && age_q != age_t'(Latency + 1)) begin
        age_q <= age_q + age_t'(1);
      end
    end
  end

  assign result_ok = (product_t'(quotient) * product_t'(divisor_q) + product_t'(remainder)
                      == product_t'(dividend_q)) && (remainder < divisor_q);

`ifdef FORMAL
  // INPUT CONSTRAINTS
  // The caller never divides by zero and keeps the quotient in range.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (start_i) begin
      assume (divisor_i != '0);
      assume (dividend_i[DividendWidth-1:QuotientWidth] < divisor_i);
    end
  end

  // INDUCTION LEMMAS
  always_comb begin
    if (rst_ni) begin
      busy_age_l : assert (busy == (age_q >= age_t'(1) && age_q <= age_t'(Steps)));
      steps_age_l : assert (!busy || (u_divider.steps_q == StepW'(Latency - age_q)));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      done_on_time_a : assert (done == (age_q == age_t'(Latency)));
      done_idle_a : assert (!done || !busy);
      result_a : assert (!done || result_ok);
    end
  end
`else
  // SIMULATION CHECKS
  done_on_time_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i ##1 !start_i [* Steps] |=> done)
  else $error("divider done late");

  done_once_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> $past(
      start_i, Latency
  ) && age_q == age_t'(Latency))
  else $error("divider done without its start");

  result_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i ##1 !start_i [* Steps] |=> result_ok)
  else $error("divider result wrong");
`endif

endmodule
