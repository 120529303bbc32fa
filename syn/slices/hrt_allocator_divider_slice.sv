// Layout slice, not product RTL: the four divider lanes of hrt_allocator with its widths.
module hrt_allocator_divider_slice
  import hrt_pkg::*;
#(
    localparam int unsigned DemandW   = POWER_W + $clog2(NUM_CORES),
    localparam int unsigned QuotientW = 20,
    localparam int unsigned DividendW = DemandW + QuotientW
) (
    input  logic                                clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [NUM_RAILS-1:0]                start_i,
    input  logic [NUM_RAILS-1:0][DividendW-1:0] dividend_i,
    input  logic [NUM_RAILS-1:0][  DemandW-1:0] divisor_i,
    output logic [NUM_RAILS-1:0]                busy_o,
    output logic [NUM_RAILS-1:0]                done_o,
    output logic [NUM_RAILS-1:0][QuotientW-1:0] quotient_o
);

  for (genvar l = 0; l < NUM_RAILS; l++) begin : g_divider
    // The remainder is not needed because every quotient rounds down
    /* verilator lint_off PINCONNECTEMPTY */
    hrt_divider #(
        .DividendWidth(DividendW),
        .DivisorWidth (DemandW),
        .QuotientWidth(QuotientW)
    ) u_divider (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (start_i[l]),
        .dividend_i (dividend_i[l]),
        .divisor_i  (divisor_i[l]),
        .busy_o     (busy_o[l]),
        .done_o     (done_o[l]),
        .quotient_o (quotient_o[l]),
        .remainder_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule
