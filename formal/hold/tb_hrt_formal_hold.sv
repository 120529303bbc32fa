// Random stimulus for the droop agent hold harness in simulation.
module tb_hrt_formal_hold;
  import hrt_pkg::*;

  localparam int Cycles = 200_000;

  logic                                   clk;
  logic                                   rst_n;
  hrt_droop_cfg_t                         cfg;
  logic           [           CODE_W-1:0] code;
  logic           [CORES_PER_CLUSTER-2:0] sib_deep;
  logic           [CORES_PER_CLUSTER-2:0] sib_shallow;
  logic           [CORES_PER_CLUSTER-2:0] sib_changed;
  int                                     releases;
  int                                     deep_codes;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_formal_hold u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .code_i       (code),
      .sib_deep_i   (sib_deep),
      .sib_shallow_i(sib_shallow),
      .sib_changed_i(sib_changed)
  );

  // STIMULUS
  // Codes sit well above threshold 2 and dip below it in short bursts, so
  // that stretches are raised, held and released many times.
  initial begin
    int unsigned seed;
    int          dip;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg                  = '0;
    cfg.droop_th1        = 8'd96;
    cfg.droop_th2        = 8'd64;
    cfg.droop_hyst1      = 8'd8;
    cfg.droop_hyst2      = 8'd8;
    cfg.droop_hold       = 8'd8;
    cfg.code_valid_min   = 8'd16;
    cfg.code_valid_max   = 8'd250;
    cfg.fault_time       = 16'd300;
    cfg.stuck_time       = 16'd2000;
    cfg.fault_clear_time = 16'd100;
    code                 = 8'd200;
    sib_deep             = '0;
    sib_shallow          = '0;
    sib_changed          = '0;
    dip                  = 0;
    rst_n                = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (dip > 0) begin
        dip--;
        code <= 8'($urandom_range(0, 80));
      end else begin
        code <= 8'($urandom_range(120, 240));
        if ($urandom_range(0, 199) == 0) dip = int'($urandom_range(1, 6));
      end
      sib_deep    <= ($urandom_range(0, 399) == 0) ? 3'($urandom) : '0;
      sib_shallow <= 3'($urandom);
      sib_changed <= 3'($urandom);

      // Commits change the hold between raises
      if ($urandom_range(0, 999) == 0) cfg.droop_hold <= 8'($urandom_range(8, 40));
    end

    if (releases > 0 && deep_codes > 0) begin
      $display("RESULT formal_hold_sim PASS (%0d releases, %0d deep codes)", releases, deep_codes);
    end else begin
      $display("RESULT formal_hold_sim FAIL (%0d releases, %0d deep codes)", releases, deep_codes);
    end
    $finish;
  end

  // COVERAGE COUNTS
  logic stretch_prev;

  always_ff @(posedge clk) begin
    stretch_prev <= u_harness.rsp.stretch;
    if (!rst_n) begin
      releases   <= 0;
      deep_codes <= 0;
    end else begin
      if (stretch_prev && !u_harness.rsp.stretch) releases <= releases + 1;
      if (code < cfg.droop_th2) deep_codes <= deep_codes + 1;
    end
  end

endmodule
