// Interval timer, stage sequencing and watchdog.
module hrt_sequencer
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_sequencer_cfg_t
) (
    input  logic                                      clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                                      cfg_i,
    input  logic     [NUM_STAGES-1:0]                 done_i,
    input  logic                                      thermal_done_i,
    output hrt_seq_t                                  seq_o,
    output logic                                      watchdog_o,
    output logic     [           2:0]                 watchdog_stage_o,
    output logic     [NUM_STAGES-1:0][WD_LIMIT_W-1:0] stage_cycles_o,
    output logic     [          31:0]                 interval_count_o
);

  localparam int unsigned TimerW = WD_LIMIT_W + 1;
  localparam logic [WD_LIMIT_W-1:0] CyclesMax = '1;

  typedef enum logic {
    SEQ_IDLE,
    SEQ_RUN
  } seq_state_e;

  // INTERVAL TIMER
  interval_t elapsed;
  interval_t end_mark;  // interval - 1
  interval_t pre_mark;  // interval - 1 - PRE_T0_LEAD
  logic      boundary_next;
  logic      pre_next;

  // The marks are registered to keep the subtract off the compare path. They
  // lag a new interval by one cycle, which is harmless because the active set
  // only changes at t0, when the elapsed count restarts far below either mark.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_mark <= interval_t'(INTERVAL_MIN - 1);
      pre_mark <= interval_t'(INTERVAL_MIN - 1 - PRE_T0_LEAD);
    end else begin
      end_mark <= cfg_i.interval - interval_t'(1);
      pre_mark <= cfg_i.interval - interval_t'(1 + PRE_T0_LEAD);
    end
  end

  assign boundary_next = (elapsed == end_mark);
  assign pre_next      = (elapsed == pre_mark);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed          <= '0;
      seq_o.t0         <= 1'b0;
      seq_o.pre_t0     <= 1'b0;
      interval_count_o <= '0;
    end else begin
      seq_o.t0     <= boundary_next;
      seq_o.pre_t0 <= pre_next;
      if (boundary_next) begin
        elapsed <= '0;
      end else begin
        elapsed <= elapsed + interval_t'(1);
      end
      if (seq_o.t0) begin
        interval_count_o <= interval_count_o + 32'd1;
      end
    end
  end

  // STAGE CHAIN
  seq_state_e                  state;
  stage_e                      stage;
  logic                        estimate_seen;
  logic                        thermal_seen;
  logic       [    TimerW-1:0] timer;
  logic                        stage_done;
  logic                        timed_out;
  logic       [WD_LIMIT_W-1:0] limit;
  logic       [WD_LIMIT_W-1:0] cycles_done;
  logic       [WD_LIMIT_W-1:0] cycles_cut;
  stage_e                      stage_after;

  assign limit = cfg_i.wd_limit[stage];
  assign stage_after = stage_e'(stage + 3'd1);

  always_comb begin
    if (stage == STAGE_ESTIMATE) begin
      stage_done = (estimate_seen || done_i[STAGE_ESTIMATE]) && (thermal_seen || thermal_done_i);
    end else begin
      stage_done = done_i[stage];
    end
  end

  assign timed_out   = (timer == TimerW'(limit)) && !stage_done;

  // A stage cut at the largest limit has run 512 cycles, which saturates
  assign cycles_done = timer[WD_LIMIT_W-1:0];
  assign cycles_cut  = (timer >= TimerW'(CyclesMax)) ? CyclesMax : cycles_done + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state            <= SEQ_IDLE;
      stage            <= STAGE_ESTIMATE;
      estimate_seen    <= 1'b0;
      thermal_seen     <= 1'b0;
      timer            <= '0;
      seq_o.start      <= '0;
      seq_o.abort      <= 1'b0;
      watchdog_o       <= 1'b0;
      watchdog_stage_o <= '0;
      stage_cycles_o   <= '0;
    end else begin
      seq_o.start <= '0;
      seq_o.abort <= 1'b0;
      watchdog_o  <= 1'b0;

      if (seq_o.t0) begin
        // New sequence
        state                       <= SEQ_RUN;
        stage                       <= STAGE_ESTIMATE;
        estimate_seen               <= 1'b0;
        thermal_seen                <= 1'b0;
        timer                       <= '0;
        seq_o.start[STAGE_ESTIMATE] <= 1'b1;
      end else if (state == SEQ_RUN) begin
        if (stage == STAGE_ESTIMATE) begin
          estimate_seen <= estimate_seen || done_i[STAGE_ESTIMATE];
          thermal_seen  <= thermal_seen || thermal_done_i;
        end

        timer <= timer + TimerW'(1);
        if (stage_done) begin
          stage_cycles_o[stage] <= cycles_done;
        end else if (timed_out || boundary_next) begin
          stage_cycles_o[stage] <= cycles_cut;
        end

        if (boundary_next && !(stage_done && stage == STAGE_RAMP)) begin
          // Boundary before the sequence ends. A stage that has just answered
          // hands the blame to the one that would have started at t0.
          state            <= SEQ_IDLE;
          seq_o.abort      <= 1'b1;
          watchdog_o       <= 1'b1;
          watchdog_stage_o <= stage_done ? stage_after : stage;
        end else if (timed_out) begin
          state            <= SEQ_IDLE;
          seq_o.abort      <= 1'b1;
          watchdog_o       <= 1'b1;
          watchdog_stage_o <= stage;
        end else if (stage_done) begin
          if (stage == STAGE_RAMP) begin
            state <= SEQ_IDLE;
          end else begin
            stage                    <= stage_after;
            timer                    <= '0;
            seq_o.start[stage_after] <= 1'b1;
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Order reference for the start checks
  stage_e last_started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_started <= STAGE_RAMP;
    end else begin
      for (int unsigned s = 0; s < NUM_STAGES; s++) begin
        if (seq_o.start[s]) begin
          last_started <= stage_e'(s);
        end
      end
    end
  end

  a_interval_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_i.interval >= interval_t'(INTERVAL_MIN));

  a_pre_t0_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_o.pre_t0 |-> ##PRE_T0_LEAD seq_o.t0);

  a_t0_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_o.t0 |=> !seq_o.t0 [* INTERVAL_MIN - 1]);

  a_start_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seq_o.start));

  a_start_estimate_after_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_o.start[STAGE_ESTIMATE] |-> $past(
      seq_o.t0
  ));

  for (genvar s = 1; s < NUM_STAGES; s++) begin : g_order
    a_start_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_o.start[s] |-> last_started == stage_e'(s - 1));
  end

  a_no_start_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|seq_o.start) |-> $past(
      state == SEQ_IDLE || stage_done
  ));

  a_abort_only_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_o.abort |-> $past(state == SEQ_RUN));

  a_no_start_with_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_o.abort |-> !(|seq_o.start));

  a_watchdog_with_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watchdog_o == seq_o.abort);

  a_stage_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state == SEQ_RUN |-> timer <= TimerW'(limit));

  a_idle_at_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_o.t0 |-> state == SEQ_IDLE);
`endif

endmodule
