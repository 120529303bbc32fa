// Random register traffic for the monitor latency harness in simulation.
module tb_hrt_formal_monitor
  import hrt_pkg::*;
;

  localparam int Cycles = 60_000;
  localparam int Interval = 600;
  localparam int CalibrateAt = 40;  // stage C start after t0

  logic                                                clk;
  logic                                                rst_n;
  hrt_win_t                                            win;
  hrt_seq_t                                            seq;
  hrt_regbus_req_t                                     req;
  hrt_mon_events_t                                     events;
  level_t          [NUM_CORES-1:0]                     throttle;
  logic            [NUM_CORES-1:0]                     stretch;
  hrt_core_est_t   [NUM_CORES-1:0]                     est;
  logic            [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count;
  logic            [NUM_CORES-1:0][    PART_IDX_W-1:0] blamed_part;
  int                                                  answered      [3];
  int                                                  slow_counter;
  int                                                  early_counter;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_formal_monitor u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .win_interval_i (win.interval),
      .win_core_part_i(win.core_part),
      .seq_i          (seq),
      .reg_req_i      (req),
      .events_i       (events),
      .throttle_i     (throttle),
      .stretch_i      (stretch),
      .est_i          (est),
      .charge_count_i (charge_count),
      .blamed_part_i  (blamed_part)
  );

  // A register address drawn from the monitor map, its counter range and a
  // few unmapped words
  function automatic logic [APB_ADDR_W-1:0] pick_addr();
    unique case ($urandom_range(
        0, 5
    ))
      0: return 16'h1000 + 16'(4 * $urandom_range(0, 6));
      1: return 16'h1010;
      2, 3: return 16'h1100 + 16'(4 * $urandom_range(0, 239));
      4: return 16'h1100 + 16'(8 * $urandom_range(0, 119));
      default: return 16'(16'h1000 + 16'(4 * $urandom_range(0, 1023)));
    endcase
  endfunction

  // STIMULUS
  // Requests follow the configuration unit: held until ready, valid dropped
  // in the cycle after ready, and at least one idle cycle in between.
  initial begin
    int unsigned seed;
    int          gap;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    win          = '0;
    win.interval = interval_t'(Interval);
    seq          = '0;
    req          = '0;
    events       = '0;
    throttle     = '0;
    stretch      = '0;
    est          = '0;
    charge_count = '0;
    blamed_part  = '0;
    rst_n        = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    gap = 0;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      seq <= '0;
      if (cycle % Interval == 0) seq.t0 <= 1'b1;
      if (cycle % Interval == CalibrateAt) seq.start[STAGE_CALIBRATE] <= 1'b1;
      for (int c = 0; c < NUM_CORES; c++) begin
        throttle[c]     <= level_t'($urandom_range(0, 3));
        stretch[c]      <= $urandom_range(0, 15) == 0;
        est[c].estimate <= power_t'($urandom);
        blamed_part[c]  <= PART_IDX_W'($urandom);
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        charge_count[p] <= ($urandom_range(0, 31) == 0) ? CHARGE_COUNT_W'($urandom_range(1, 96)) :
            '0;
      end
      events.droop <= ($urandom_range(0, 63) == 0) ? NUM_CORES'($urandom) : '0;

      if (req.valid && u_harness.reg_rsp.ready) begin
        req.valid <= 1'b0;
        gap = $urandom_range(1, 4);
      end else if (!req.valid && gap > 0) begin
        gap--;
      end else if (!req.valid) begin
        req.valid <= 1'b1;
        req.write <= $urandom_range(0, 4) == 0;
        req.addr  <= pick_addr();
        req.wdata <= '0;
        req.strb  <= '0;
      end
    end

    if (answered[0] > 1000 && answered[1] > 100 && answered[2] > 1000 && slow_counter > 10
        && early_counter > 0) begin
      $display(
          "RESULT formal_monitor_sim PASS (%0d, %0d, %0d answered; %0d counter reads in 3 cycles, %0d in the clearing walk)",
          answered[0], answered[1], answered[2], slow_counter, early_counter);
    end else begin
      $display(
          "RESULT formal_monitor_sim FAIL (%0d, %0d, %0d answered; %0d counter reads in 3 cycles, %0d in the clearing walk)",
          answered[0], answered[1], answered[2], slow_counter, early_counter);
    end
    $finish;
  end

  // Answers by kind, and the counter reads that waited for a write slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered      <= '{default: 0};
      slow_counter  <= 0;
      early_counter <= 0;
    end else if (req.valid && u_harness.reg_rsp.ready) begin
      answered[u_harness.kind_now] <= answered[u_harness.kind_now] + 1;
      if (u_harness.kind_now == 2 && u_harness.early) begin
        early_counter <= early_counter + 1;
      end else if (u_harness.kind_now == 2 && u_harness.age == 8'd3) begin
        slow_counter <= slow_counter + 1;
      end
    end
  end

endmodule
