// Unsigned radix-4 sequential divider, two quotient bits per cycle.
module hrt_divider #(
    parameter int unsigned DividendWidth = 40,
    parameter int unsigned DivisorWidth  = 24,
    parameter int unsigned QuotientWidth = 20   // even
) (
    input  logic                     clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     start_i,
    input  logic [DividendWidth-1:0] dividend_i,
    input  logic [ DivisorWidth-1:0] divisor_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [QuotientWidth-1:0] quotient_o,
    output logic [ DivisorWidth-1:0] remainder_o
);

  // WIDTHS
  localparam int unsigned Steps = QuotientWidth / 2;
  localparam int unsigned StepW = $clog2(Steps + 1);
  localparam int unsigned RemWidth = DivisorWidth + 2;

  typedef logic [RemWidth-1:0] rem_t;
  typedef logic [DivisorWidth-1:0] divisor_t;

  // STATE
  divisor_t                     rem_q;
  logic     [QuotientWidth-1:0] shift_q;  // dividend bits out at the top, quotient digits in below
  rem_t                         divisor_q;
  rem_t                         divisor3_q;
  logic     [        StepW-1:0] steps_q;
  logic                         busy_q;
  logic                         done_q;

  // DIGIT SELECTION
  // Each difference carries one extra bit for the borrow. A difference that is
  // taken is below the divisor, so only its low DivisorWidth bits are kept.
  typedef logic [RemWidth:0] diff_t;

  rem_t           partial;
  rem_t           divisor2;
  /* verilator lint_off UNUSEDSIGNAL */
  diff_t          diff1;
  diff_t          diff2;
  diff_t          diff3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [1:0] digit;
  divisor_t       rem_next;

  assign partial = {rem_q, shift_q[QuotientWidth-1-:2]};
  assign divisor2 = {divisor_q[RemWidth-2:0], 1'b0};

  assign diff1 = {1'b0, partial} - {1'b0, divisor_q};
  assign diff2 = {1'b0, partial} - {1'b0, divisor2};
  assign diff3 = {1'b0, partial} - {1'b0, divisor3_q};

  always_comb begin
    if (!diff3[RemWidth]) begin
      digit    = 2'd3;
      rem_next = diff3[DivisorWidth-1:0];
    end else if (!diff2[RemWidth]) begin
      digit    = 2'd2;
      rem_next = diff2[DivisorWidth-1:0];
    end else if (!diff1[RemWidth]) begin
      digit    = 2'd1;
      rem_next = diff1[DivisorWidth-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = partial[DivisorWidth-1:0];
    end
  end

  // ITERATION
  // A start while busy restarts the division with the new operands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q      <= '0;
      shift_q    <= '0;
      divisor_q  <= '0;
      divisor3_q <= '0;
      steps_q    <= '0;
      busy_q     <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        rem_q      <= divisor_t'(dividend_i[DividendWidth-1:QuotientWidth]);
        shift_q    <= dividend_i[QuotientWidth-1:0];
        divisor_q  <= rem_t'(divisor_i);
        divisor3_q <= rem_t'(divisor_i) + {1'b0, divisor_i, 1'b0};
        steps_q    <= StepW'(Steps);
        busy_q     <= 1'b1;
      end else if (busy_q) begin
        rem_q   <= rem_next;
        shift_q <= {shift_q[QuotientWidth-3:0], digit};
        steps_q <= steps_q - 1'b1;
        if (steps_q == StepW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign quotient_o  = shift_q;
  assign remainder_o = rem_q;

`ifndef SYNTHESIS
  // PARAMETER CHECKS
  initial begin
    assert (QuotientWidth % 2 == 0 && QuotientWidth >= 4)
    else $fatal(1, "hrt_divider: QuotientWidth must be even and at least 4");
    assert (DividendWidth - QuotientWidth <= DivisorWidth)
    else $fatal(1, "hrt_divider: dividend too wide for the quotient");
  end

  // HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !busy_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> busy_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i ##1 !start_i [* Steps] |=> done_o);

  // Caller keeps the quotient within QuotientWidth bits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> rem_t'(dividend_i[DividendWidth-1:QuotientWidth]) < rem_t'(divisor_i)
                || divisor_i == '0);

  // Remainder stays below the divisor
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_o && divisor_q != '0 |-> rem_t'(rem_q) < divisor_q);
`endif

endmodule
