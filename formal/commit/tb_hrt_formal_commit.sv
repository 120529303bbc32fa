// Random APB traffic and boundaries around the commit harness in simulation.
module tb_hrt_formal_commit;
  import hrt_pkg::*;

  localparam int Transfers = 50_000;
  localparam logic [APB_ADDR_W-1:0] AddrCommit = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] AddrCommitStatus = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] AddrDroopHold = 16'h012C;

  logic            clk;
  logic            rst_n;
  hrt_apb_req_t    apb_req;
  logic            t0;
  hrt_status_t     status;
  hrt_regbus_rsp_t mon_rsp;
  int              commits;
  int              rejects;
  int              applies;
  int              late_boundaries;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_formal_commit u_harness (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .t0_i     (t0),
      .status_i (status),
      .mon_rsp_i(mon_rsp)
  );

  // APB MASTER
  // Requests change at the falling edge, so every transfer has its setup
  // cycle and pready is read in the middle of an access cycle.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    apb_req        = '0;
    apb_req.psel   = 1'b1;
    apb_req.pwrite = write;
    apb_req.paddr  = addr;
    apb_req.pwdata = data;
    apb_req.pstrb  = write ? '1 : '0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    while (!u_harness.apb_rsp.pready) @(negedge clk);
    @(negedge clk);
    apb_req = '0;
  endtask

  initial begin
    int unsigned seed;
    int unsigned pick;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    apb_req = '0;
    status  = '0;
    t0      = 1'b0;
    mon_rsp = '0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // A write of 1 to COMMIT, a write to DROOP_HOLD that makes the next check
    // pass or fail, a random shadow write, a monitor read, a COMMIT_STATUS
    // read or a pause
    for (int n = 0; n < Transfers; n++) begin
      pick = $urandom_range(99);
      if (pick < 20) begin
        transfer(1'b1, AddrCommit, 32'h1);
      end else if (pick < 40) begin
        transfer(1'b1, AddrDroopHold, ($urandom_range(1) == 1) ? 32'd255 : 32'd7);
      end else if (pick < 44) begin
        transfer(1'b1, 16'h0100 + 16'($urandom_range('h0580) & 'hFFFC), $urandom());
      end else if (pick < 54) begin
        transfer(1'b0, 16'h1000 + 16'($urandom_range('h0FFF) & 'hFFFC), '0);
      end else if (pick < 70) begin
        transfer(1'b0, AddrCommitStatus, '0);
      end else begin
        repeat ($urandom_range(60)) @(posedge clk);
      end
    end

    if (commits > 20 && rejects > 0 && applies > 0 && late_boundaries > 0) begin
      $display(
          "RESULT formal_commit_sim PASS (%0d commits, %0d rejected, %0d applied, %0d boundaries inside a check)",
          commits, rejects, applies, late_boundaries);
    end else begin
      $display(
          "RESULT formal_commit_sim FAIL (%0d commits, %0d rejected, %0d applied, %0d boundaries inside a check)",
          commits, rejects, applies, late_boundaries);
    end
    $finish;
  end

  // BOUNDARIES AND MONITOR
  // Boundaries come every 200 to 400 cycles, so some fall inside a check
  int unsigned gap = 300;

  always @(posedge clk) begin
    t0 <= 1'b0;
    if (gap == 0) begin
      t0  <= 1'b1;
      gap <= $urandom_range(200, 400);
    end else begin
      gap <= gap - 1;
    end
    mon_rsp.ready <= u_harness.mon_req.valid && !mon_rsp.ready && ($urandom_range(3) == 0);
    mon_rsp.rdata <= $urandom();
    mon_rsp.error <= $urandom_range(7) == 0;
  end

  // COUNTS
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.u_config.commit_request) commits++;
      if (u_harness.commit_reject) rejects++;
      if (u_harness.commit_applied) applies++;
      if (t0 && u_harness.u_config.pending && !u_harness.u_config.u_port.accepted) begin
        late_boundaries++;
      end
    end
  end

endmodule
