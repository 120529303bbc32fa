// Stage unit models around the sequencer harness in simulation.
module tb_hrt_formal_sequencer;
  import hrt_pkg::*;

  localparam int Intervals = 60;

  logic                                       clk;
  logic                                       rst_n;
  interval_t                                  interval;
  logic      [NUM_STAGES-1:0][WD_LIMIT_W-1:0] wd_limit;
  logic      [NUM_STAGES-1:0]                 done;
  logic                                       thermal_done;
  int                                         sequences;
  int                                         aborts;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_formal_sequencer u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .interval_i    (interval),
      .wd_limit_i    (wd_limit),
      .done_i        (done),
      .thermal_done_i(thermal_done)
  );

  // CONFIGURATION
  // A new interval and new limits take effect in the cycle after t0, as a
  // commit does.
  function automatic void draw_config();
    interval <= interval_t'($urandom_range(INTERVAL_MIN, INTERVAL_MIN + 96));
    for (int s = 0; s < NUM_STAGES; s++) begin
      wd_limit[s] <= WD_LIMIT_W'($urandom_range(8, 120));
    end
  endfunction

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    interval = interval_t'(INTERVAL_MIN);
    wd_limit = '{default: WD_LIMIT_W'(100)};
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int boundary = 0; boundary < Intervals; boundary++) begin
      do @(posedge clk); while (!u_harness.seq.t0);
      draw_config();
    end
    repeat (4) @(posedge clk);

    if (sequences > 0 && aborts > 0) begin
      $display("RESULT formal_sequencer_sim PASS (%0d sequences, %0d aborts)", sequences, aborts);
    end else begin
      $display("RESULT formal_sequencer_sim FAIL (%0d sequences, %0d aborts)", sequences, aborts);
    end
    $finish;
  end

  // STAGE UNITS
  // Every stage answers after a random delay, mostly within its limit and now
  // and then past it. The thermal limiter answers stage E on its own delay.
  logic   busy;
  stage_e stage;
  int     remaining;
  logic   thermal_busy;
  int     thermal_remaining;

  function automatic int draw_delay(stage_e s);
    int limit;
    limit = int'(wd_limit[s]);
    if ($urandom_range(0, 19) == 0) return limit + int'($urandom_range(1, 4));
    return int'($urandom_range(2, limit));
  endfunction

  always_ff @(posedge clk) begin
    done         <= '0;
    thermal_done <= 1'b0;
    if (!rst_n) begin
      busy         <= 1'b0;
      thermal_busy <= 1'b0;
      stage        <= STAGE_ESTIMATE;
    end else if (|u_harness.seq.start) begin
      busy      <= 1'b1;
      stage     <= u_harness.start_stage;
      remaining <= draw_delay(u_harness.start_stage) - 1;
      if (u_harness.seq.start[STAGE_ESTIMATE]) begin
        thermal_busy      <= 1'b1;
        thermal_remaining <= draw_delay(STAGE_ESTIMATE) - 1;
      end
    end else if (u_harness.seq.abort) begin
      busy         <= 1'b0;
      thermal_busy <= 1'b0;
    end else begin
      if (busy) begin
        remaining <= remaining - 1;
        if (remaining == 1) begin
          busy        <= 1'b0;
          done[stage] <= 1'b1;
        end
      end
      if (thermal_busy) begin
        thermal_remaining <= thermal_remaining - 1;
        if (thermal_remaining == 1) begin
          thermal_busy <= 1'b0;
          thermal_done <= 1'b1;
        end
      end
    end
  end

  // COVERAGE COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequences <= 0;
      aborts    <= 0;
    end else begin
      if (u_harness.complete && u_harness.active_stage_q == STAGE_RAMP) sequences <= sequences + 1;
      if (u_harness.seq.abort) aborts <= aborts + 1;
    end
  end

endmodule
