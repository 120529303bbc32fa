// Formal harness for stage ordering, abort and watchdog bounds of the sequencer.
module hrt_formal_sequencer
  import hrt_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input interval_t                                  interval_i,
    input logic      [NUM_STAGES-1:0][WD_LIMIT_W-1:0] wd_limit_i,
    input logic      [NUM_STAGES-1:0]                 done_i,
    input logic                                       thermal_done_i
);

  localparam int unsigned AgeW = WD_LIMIT_W + 2;

  typedef logic [AgeW-1:0] age_t;

  // Encoding of the sequencer's running state, named by value because the
  // formal front end cannot reach a member of a local enum through the hierarchy.
  localparam logic SeqRun = 1'b1;

  hrt_sequencer_cfg_t                                  cfg;
  hrt_seq_t                                            seq;
  logic                                                watchdog;
  logic               [           2:0]                 watchdog_stage;
  logic               [NUM_STAGES-1:0][WD_LIMIT_W-1:0] stage_cycles;
  logic               [          31:0]                 interval_count;

  always_comb begin
    cfg          = '0;
    cfg.interval = interval_i;
    cfg.wd_limit = wd_limit_i;
  end

  hrt_sequencer #(
      .cfg_t(hrt_sequencer_cfg_t)
  ) u_sequencer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .done_i          (done_i),
      .thermal_done_i  (thermal_done_i),
      .seq_o           (seq),
      .watchdog_o      (watchdog),
      .watchdog_stage_o(watchdog_stage),
      .stage_cycles_o  (stage_cycles),
      .interval_count_o(interval_count)
  );

  // SHADOW STATE
  interval_t                                  interval_q;  // active set of the previous cycle
  logic      [NUM_STAGES-1:0][WD_LIMIT_W-1:0] wd_limit_q;
  logic                                       t0_prev_q;
  logic                                       in_seq_q;  // between t0 and the end or abort
  logic                                       active_q;  // a started stage has not answered
  stage_e                                     active_stage_q;
  age_t                                       age_q;  // cycles since that start
  logic                                       estimate_done_q;
  logic                                       thermal_done_q;
  logic                                       finished_q;  // a stage answered last cycle
  stage_e                                     finished_stage_q;
  logic                                       any_start;
  stage_e                                     start_stage;
  logic                                       complete;
  logic      [WD_LIMIT_W-1:0]                 active_limit;

  assign any_start = |seq.start;
  assign active_limit = wd_limit_i[active_stage_q];

  always_comb begin
    start_stage = STAGE_ESTIMATE;
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      if (seq.start[s]) begin
        start_stage = stage_e'(s);
      end
    end
  end

  // A stage completes once its own done (and the thermal done for stage E) is in
  always_comb begin
    if (active_stage_q == STAGE_ESTIMATE) begin
      complete = (estimate_done_q || done_i[STAGE_ESTIMATE]) && (thermal_done_q || thermal_done_i);
    end else begin
      complete = done_i[active_stage_q];
    end
    complete = complete && active_q && !seq.abort;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q       <= interval_t'(INTERVAL_MIN);
      wd_limit_q       <= '0;
      t0_prev_q        <= 1'b0;
      in_seq_q         <= 1'b0;
      active_q         <= 1'b0;
      active_stage_q   <= STAGE_ESTIMATE;
      age_q            <= '0;
      estimate_done_q  <= 1'b0;
      thermal_done_q   <= 1'b0;
      finished_q       <= 1'b0;
      finished_stage_q <= STAGE_ESTIMATE;
    end else begin
      interval_q       <= interval_i;
      wd_limit_q       <= wd_limit_i;
      t0_prev_q        <= seq.t0;
      finished_q       <= complete;
      finished_stage_q <= active_stage_q;

      if (seq.t0) begin
        in_seq_q <= 1'b1;
      end else if (seq.abort || (complete && active_stage_q == STAGE_RAMP)) begin
        in_seq_q <= 1'b0;
      end

      if (any_start) begin
        active_q        <= 1'b1;
        active_stage_q  <= start_stage;
        age_q           <= age_t'(1);
        estimate_done_q <= 1'b0;
        thermal_done_q  <= 1'b0;
      end else begin
        if (complete || seq.abort) begin
          active_q <= 1'b0;
        end
        if (age_q != '1) begin
          age_q <= age_q + age_t'(1);
        end
        estimate_done_q <= estimate_done_q || done_i[STAGE_ESTIMATE];
        thermal_done_q  <= thermal_done_q || thermal_done_i;
      end
    end
  end

`ifdef FORMAL
  // INPUT CONSTRAINTS
  // The configuration changes only at the end of a t0 cycle. A stage unit
  // answers once, and only in the cycles after its own start.
  logic started_q = 1'b0;
  logic settled_q;  // configuration seen for one cycle after reset

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (interval_i >= interval_t'(INTERVAL_MIN));
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      assume (wd_limit_i[s] != '0);
    end
    if (rst_ni && settled_q && !t0_prev_q) begin
      assume (interval_i == interval_q);
      assume (wd_limit_i == wd_limit_q);
    end
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      if (done_i[s]) begin
        assume (active_q && active_stage_q == stage_e'(s));
      end
    end
    if (done_i[STAGE_ESTIMATE]) begin
      assume (!estimate_done_q);
    end
    if (thermal_done_i) begin
      assume (active_q && active_stage_q == STAGE_ESTIMATE && !thermal_done_q);
    end
  end

  // INDUCTION LEMMAS
  always_comb begin
    if (rst_ni) begin
      end_mark_l : assert (u_sequencer.end_mark == interval_q - interval_t'(1));
      pre_mark_l : assert (u_sequencer.pre_mark == interval_q - interval_t'(1 + PRE_T0_LEAD));
      elapsed_l : assert (u_sequencer.elapsed <= u_sequencer.end_mark);
      t0_elapsed_l : assert (!seq.t0 || u_sequencer.elapsed == '0);
      run_l : assert ((u_sequencer.state == SeqRun) == (in_seq_q && !seq.abort));
      run_start_l :
      assert (u_sequencer.state != SeqRun || !any_start
              || (u_sequencer.stage == start_stage && u_sequencer.timer == '0
                  && (start_stage != STAGE_ESTIMATE
                      || (!u_sequencer.estimate_seen && !u_sequencer.thermal_seen))));
      run_stage_l :
      assert (u_sequencer.state != SeqRun || any_start
              || (active_q && u_sequencer.stage == active_stage_q
                  && age_t'(u_sequencer.timer) == age_q));
      run_seen_l :
      assert (u_sequencer.state != SeqRun || any_start
              || active_stage_q != STAGE_ESTIMATE
              || (u_sequencer.estimate_seen == estimate_done_q
                  && u_sequencer.thermal_seen == thermal_done_q));
      stage_range_l : assert (u_sequencer.stage <= STAGE_RAMP && active_stage_q <= STAGE_RAMP);
      timer_l :
      assert (u_sequencer.state != SeqRun
              || u_sequencer.timer <= {1'b0, wd_limit_i[u_sequencer.stage]});
      idle_l : assert (in_seq_q || !active_q || seq.abort);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      start_onehot_a : assert ((seq.start & (seq.start - 1'b1)) == '0);
      start_estimate_a : assert (!seq.start[STAGE_ESTIMATE] || t0_prev_q);
      start_order_a :
      assert (!any_start || start_stage == STAGE_ESTIMATE
                              || (finished_q && finished_stage_q == stage_e'(start_stage - 3'd1)));
      start_idle_a : assert (!any_start || !active_q);
      abort_in_sequence_a : assert (!seq.abort || in_seq_q);
      abort_no_start_a : assert (!seq.abort || !any_start);
      stage_bound_a : assert (!active_q || age_q <= age_t'(active_limit) + age_t'(1));
      t0_idle_a : assert (!seq.t0 || !active_q || seq.abort);
    end
  end
`else
  // SIMULATION CHECKS
  start_onehot_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seq.start))
  else $error("two starts at once");

  start_estimate_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq.start[STAGE_ESTIMATE] |-> t0_prev_q)
  else $error("stage E started without a boundary");

  for (genvar s = 1; s < NUM_STAGES; s++) begin : g_order
    start_order_c :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq.start[s] |-> finished_q && finished_stage_q == stage_e'(s - 1))
    else $error("stage started out of order");
  end

  start_idle_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|seq.start) |-> !active_q)
  else $error("stage started while another runs");

  abort_in_sequence_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq.abort |-> in_seq_q)
  else $error("abort outside a sequence");

  stage_bound_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && age_q == age_t'(active_limit) + age_t'(1) |-> seq.abort)
  else $error("stage ran past its watchdog limit");
`endif

endmodule
