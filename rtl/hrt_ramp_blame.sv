// Droop blame: rise in activity per rail, serialized charges and allowance penalties.
module hrt_ramp_blame
  import hrt_pkg::*;
(
    input  logic                                            clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [ NUM_CORES-1:0][PART_IDX_W-1:0] core_part_i,
    input  logic           [           3:0]                 blame_count_i,
    input  logic           [           3:0]                 blame_intervals_i,
    input  logic           [           7:0]                 penalty_intervals_i,
    // Only t0 of the sequence is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                                        seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ NUM_CORES-1:0][ACTIVITY_W-1:0] activity_i,
    input  hrt_droop_rsp_t [ NUM_CORES-1:0]                 droop_i,
    output logic                                            charge_valid_o,
    output logic           [PART_IDX_W-1:0]                 charge_part_o,
    output logic           [ NUM_CORES-1:0][PART_IDX_W-1:0] blamed_part_o,
    output logic           [ NUM_PARTS-1:0]                 penalized_o,
    output logic           [ NUM_PARTS-1:0]                 penalty_o
);

  localparam int unsigned SpanLog = 6;
  localparam int unsigned SpanSumW = ACTIVITY_W + SpanLog;
  localparam int unsigned RiseW = SpanSumW + 1;
  localparam int unsigned PendingW = 8;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned HistoryW = 4;
  localparam int unsigned WindowSumW = HistoryW + $clog2(HistoryDepth) + 1;
  localparam int unsigned RailIdxW = $clog2(CORES_PER_RAIL);
  localparam logic [HistoryW-1:0] HistoryMax = '1;

  typedef logic [SpanSumW-1:0] span_sum_t;
  typedef logic signed [RiseW-1:0] rise_t;
  typedef logic [PART_IDX_W-1:0] part_t;

  // SPAN SUMS
  // Activity is summed over aligned 64-cycle spans. A droop compares the two
  // most recent complete spans, so the figures it sees are up to 66 cycles old.
  logic      [  SpanLog-1:0] span_cycle;
  span_sum_t [NUM_CORES-1:0] span_sum;
  span_sum_t [NUM_CORES-1:0] last_sum;
  span_sum_t [NUM_CORES-1:0] prev_sum;
  rise_t     [NUM_CORES-1:0] rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_cycle <= '0;
      span_sum   <= '0;
      last_sum   <= '0;
      prev_sum   <= '0;
      rise       <= '0;
    end else begin
      span_cycle <= span_cycle + 1'b1;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (&span_cycle) begin
          span_sum[core] <= '0;
          last_sum[core] <= span_sum[core] + span_sum_t'(activity_i[core]);
          prev_sum[core] <= last_sum[core];
        end else begin
          span_sum[core] <= span_sum[core] + span_sum_t'(activity_i[core]);
        end
        rise[core] <= rise_t'(last_sum[core]) - rise_t'(prev_sum[core]);
      end
    end
  end

  // RAIL LEADERS
  // Pairwise tree per rail. The left entry wins a tie, so the lowest core
  // index is taken.
  logic  [NUM_RAILS-1:0][    CORE_IDX_W-1:0]               leader;
  logic  [NUM_RAILS-1:0]                                   leader_rose;
  rise_t [NUM_RAILS-1:0][CORES_PER_RAIL-1:0]               best_rise;
  logic  [NUM_RAILS-1:0][CORES_PER_RAIL-1:0][RailIdxW-1:0] best_index;

  always_comb begin
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      for (int lane = 0; lane < CORES_PER_RAIL; lane++) begin
        best_rise[rail][lane]  = rise[rail*CORES_PER_RAIL+lane];
        best_index[rail][lane] = RailIdxW'(lane);
      end
      for (int width = CORES_PER_RAIL / 2; width >= 1; width = width / 2) begin
        for (int lane = 0; lane < width; lane++) begin
          if (best_rise[rail][2*lane+1] > best_rise[rail][2*lane]) begin
            best_rise[rail][lane]  = best_rise[rail][2*lane+1];
            best_index[rail][lane] = best_index[rail][2*lane+1];
          end else begin
            best_rise[rail][lane]  = best_rise[rail][2*lane];
            best_index[rail][lane] = best_index[rail][2*lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leader      <= '0;
      leader_rose <= '0;
    end else begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        leader[rail]      <= CORE_IDX_W'(rail * CORES_PER_RAIL) + CORE_IDX_W'(best_index[rail][0]);
        leader_rose[rail] <= best_rise[rail][0] > 0;
      end
    end
  end

  // DROOP CAPTURE
  logic  [NUM_CORES-1:0] droop_seen;
  part_t [NUM_CORES-1:0] droop_part;
  part_t [NUM_CORES-1:0] blame_part;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      blame_part[core] = leader_rose[core/CORES_PER_RAIL]
                       ? core_part_i[leader[core/CORES_PER_RAIL]] : core_part_i[core];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_seen    <= '0;
      droop_part    <= '0;
      blamed_part_o <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        droop_seen[core] <= droop_i[core].droop_event;
        if (droop_i[core].droop_event) begin
          droop_part[core]    <= blame_part[core];
          blamed_part_o[core] <= blame_part[core];
        end
      end
    end
  end

  // PENDING CHARGES
  logic  [ NUM_PARTS-1:0][PendingW-1:0] pending;
  logic  [ NUM_PARTS-1:0]               pending_any;
  logic  [ NUM_PARTS-1:0][PendingW-1:0] arrived;
  logic  [PART_IDX_W-1:0]               drain_pointer;
  logic                                 drain_valid;
  logic                                 drain_go;
  logic                                 t0_q;
  part_t                                drain_part;

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_pending_any
    assign pending_any[part] = pending[part] != '0;
  end

  // Round robin from the partition after the last one drained
  always_comb begin
    drain_valid = 1'b0;
    drain_part  = '0;
    for (int offset = NUM_PARTS; offset >= 1; offset--) begin
      if (pending_any[drain_pointer+part_t'(offset)]) begin
        drain_valid = 1'b1;
        drain_part  = drain_pointer + part_t'(offset);
      end
    end
  end

  // Nothing is drained at t0 or in the cycle after it. The registered window
  // counts miss the boundary shift and a new BLAME_INTERVALS for two cycles,
  // so no charge may come out then.
  assign drain_go = drain_valid && !seq_i.t0 && !t0_q;

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      arrived[part] = '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        arrived[part] += PendingW'(droop_seen[core] && droop_part[core] == part_t'(part));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending        <= '0;
      t0_q           <= 1'b0;
      drain_pointer  <= '1;
      charge_valid_o <= 1'b0;
      charge_part_o  <= '0;
    end else begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        pending[part] <= pending[part] + arrived[part]
                       - PendingW'(drain_go && drain_part == part_t'(part));
      end
      t0_q           <= seq_i.t0;
      charge_valid_o <= drain_go;
      if (drain_go) begin
        charge_part_o <= drain_part;
        drain_pointer <= drain_part;
      end
    end
  end

  // PENALTY WINDOW
  // history[p][0] counts the charges of the present interval and shifts at
  // t0, so a window of n intervals is the present one and the n - 1 before.
  // The older intervals of every partition are summed a cycle ahead, with the
  // window length registered. They change only at t0, when no charge follows
  // for two cycles, and at a cut, which cut_q marks.
  logic  [ NUM_PARTS-1:0][HistoryDepth-1:0][HistoryW-1:0] history;
  logic  [ NUM_PARTS-1:0][             7:0]               penalty_left;
  logic  [ NUM_PARTS-1:0][  WindowSumW-1:0]               older_sum;
  logic  [ NUM_PARTS-1:0][  WindowSumW-1:0]               older_sum_q;
  logic  [ NUM_PARTS-1:0]                                 cut_q;  // history cleared last cycle
  logic  [$bits(blame_intervals_i)-1:0]                   intervals_q;
  logic  [ NUM_PARTS-1:0]                                 charged;
  logic  [ NUM_PARTS-1:0][    HistoryW-1:0]               present;
  logic  [WindowSumW-1:0]                                 window_older;
  logic  [WindowSumW-1:0]                                 window_sum;
  logic                                                   threshold_hit;
  logic                                                   cut_starts;

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      older_sum[part] = '0;
      for (int depth = 1; depth < HistoryDepth; depth++) begin
        if (depth < int'(intervals_q)) begin
          older_sum[part] += WindowSumW'(history[part][depth]);
        end
      end
    end
  end

  assign window_older  = cut_q[charge_part_o] ? '0 : older_sum_q[charge_part_o];
  assign window_sum    = window_older + WindowSumW'(history[charge_part_o][0]);
  assign threshold_hit = charge_valid_o
                      && (window_sum + 1'b1 >= WindowSumW'(blame_count_i))
                      && penalty_intervals_i != '0;
  assign cut_starts = threshold_hit && !penalized_o[charge_part_o];

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      charged[part] = charge_valid_o && charge_part_o == part_t'(part);
      present[part] = history[part][0];
      if (charged[part] && history[part][0] != HistoryMax) begin
        present[part] = history[part][0] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_sum_q <= '0;
      cut_q       <= '0;
      intervals_q <= '0;
    end else begin
      intervals_q <= blame_intervals_i;
      older_sum_q <= older_sum;
      cut_q       <= charged & {NUM_PARTS{threshold_hit}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history      <= '0;
      penalty_left <= '0;
      penalty_o    <= '0;
    end else begin
      penalty_o <= '0;
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (charged[part] && threshold_hit) begin
          // A cut restarts the count, so a further cut needs fresh droops
          history[part] <= '0;
        end else if (seq_i.t0) begin
          history[part] <= {history[part][HistoryDepth-2:0], HistoryW'(charged[part])};
        end else begin
          history[part][0] <= present[part];
        end

        if (charged[part] && threshold_hit) begin
          penalty_left[part] <= penalty_intervals_i;
          penalty_o[part]    <= cut_starts;
        end else if (seq_i.t0 && penalty_left[part] != '0) begin
          penalty_left[part] <= penalty_left[part] - 1'b1;
        end
      end
    end
  end

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_penalized
    assign penalized_o[part] = penalty_left[part] != '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_PARTS-1:0] pending_full;

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_pending_full
    assign pending_full[part] = pending[part] > PendingW'((1 << PendingW) - 1 - NUM_CORES);
  end

  a_pending_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_full == '0);

  a_charge_from_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_valid |-> pending[drain_part] != '0);

  a_penalty_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(penalty_o));

  // The registered window count agrees with a sum over the history
  logic [WindowSumW-1:0] window_direct;

  always_comb begin
    window_direct = '0;
    for (int depth = 0; depth < HistoryDepth; depth++) begin
      if (depth == 0 || depth < int'(blame_intervals_i)) begin
        window_direct += WindowSumW'(history[charge_part_o][depth]);
      end
    end
  end

  a_window_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    charge_valid_o |-> window_sum == window_direct);

  a_no_charge_after_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(seq_i.t0) || $past(seq_i.t0, 2) |-> !charge_valid_o);

  a_penalty_sets_penalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|penalty_o) |-> (penalty_o & ~penalized_o) == '0);
`endif

endmodule
