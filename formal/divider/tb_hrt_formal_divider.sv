// Random stimulus for the divider harness in simulation.
module tb_hrt_formal_divider;

  localparam int Cycles = 100_000;
  localparam int DividendWidth = 12;
  localparam int DivisorWidth = 6;
  localparam int QuotientWidth = 8;

  logic                     clk;
  logic                     rst_n;
  logic                     start;
  logic [DividendWidth-1:0] dividend;
  logic [ DivisorWidth-1:0] divisor;
  int                       results;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_formal_divider #(
      .DividendWidth(DividendWidth),
      .DivisorWidth (DivisorWidth),
      .QuotientWidth(QuotientWidth)
  ) u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .dividend_i(dividend),
      .divisor_i (divisor)
  );

  // STIMULUS
  // Operands keep the quotient in range. About one start in eight lands on
  // a busy divider and restarts it.
  initial begin
    int unsigned                                   seed;
    logic        [DividendWidth-QuotientWidth-1:0] high;
    logic        [               DivisorWidth-1:0] next_divisor;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    start    = 1'b0;
    dividend = '0;
    divisor  = '1;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if ((!u_harness.busy || $urandom_range(0, 7) == 0) && $urandom_range(0, 1) == 0) begin
        next_divisor = DivisorWidth'($urandom_range(1, (1 << DivisorWidth) - 1));
        high         = (DividendWidth - QuotientWidth)'($urandom_range(0, int'(next_divisor) - 1));
        start    <= 1'b1;
        divisor  <= next_divisor;
        dividend <= {high, QuotientWidth'($urandom)};
      end else begin
        start <= 1'b0;
      end
    end

    if (results > 1000) begin
      $display("RESULT formal_divider_sim PASS (%0d results)", results);
    end else begin
      $display("RESULT formal_divider_sim FAIL (%0d results)", results);
    end
    $finish;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results <= 0;
    end else if (u_harness.done) begin
      results <= results + 1;
    end
  end

endmodule
