// Droop blame: rise in activity per rail, per-partition charge counts and allowance penalties.
module hrt_ramp_blame
  import hrt_pkg::*;
(
    input  logic                                               clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [NUM_CORES-1:0][    PART_IDX_W-1:0] core_part_i,
    input  logic           [          3:0]                     blame_count_i,
    input  logic           [          3:0]                     blame_intervals_i,
    input  logic           [          7:0]                     penalty_intervals_i,
    // Only t0 of the sequence is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                                           seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [NUM_CORES-1:0][    ACTIVITY_W-1:0] activity_i,
    input  hrt_droop_rsp_t [NUM_CORES-1:0]                     droop_i,
    output logic           [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count_o,
    output logic           [NUM_CORES-1:0][    PART_IDX_W-1:0] blamed_part_o,
    output logic           [NUM_PARTS-1:0]                     penalized_o,
    output logic           [NUM_PARTS-1:0]                     penalty_o
);

  localparam int unsigned SpanLog = 6;
  localparam int unsigned SpanSumW = ACTIVITY_W + SpanLog;
  localparam int unsigned RiseW = SpanSumW + 1;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned HistoryW = 4;
  // One bit above a full window, so a count can be added on top
  localparam int unsigned WindowSumW = HistoryW + $clog2(HistoryDepth) + 1;
  localparam int unsigned HeldMax = 2 * NUM_CORES;
  localparam int unsigned RailIdxW = $clog2(CORES_PER_RAIL);
  localparam logic [HistoryW-1:0] HistoryMax = '1;

  typedef logic [SpanSumW-1:0] span_sum_t;
  typedef logic signed [RiseW-1:0] rise_t;
  typedef logic [PART_IDX_W-1:0] part_t;
  typedef logic [CHARGE_COUNT_W-1:0] charge_t;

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

  // CHARGE COUNTS
  // Counts that come due in a t0 cycle or in the cycle after it are held and
  // added to the next one. The registered window counts miss the boundary
  // shift and a new BLAME_INTERVALS for those two cycles.
  charge_t [NUM_PARTS-1:0] arrived;
  charge_t [NUM_PARTS-1:0] arrived_q;
  charge_t [NUM_PARTS-1:0] held;
  logic                    t0_q;
  logic                    hold;

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      arrived[part] = '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        arrived[part] += charge_t'(droop_seen[core] && droop_part[core] == part_t'(part));
      end
    end
  end

  assign hold = seq_i.t0 || t0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q      <= '0;
      held           <= '0;
      t0_q           <= 1'b0;
      charge_count_o <= '0;
    end else begin
      arrived_q <= arrived;
      t0_q      <= seq_i.t0;
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (hold) begin
          held[part]           <= held[part] + arrived_q[part];
          charge_count_o[part] <= '0;
        end else begin
          held[part]           <= '0;
          charge_count_o[part] <= held[part] + arrived_q[part];
        end
      end
    end
  end

  // PENALTY WINDOW
  // history[p][0] counts the charges of the present interval, saturating at
  // 15, and shifts at t0, so a window of n intervals is the present one and
  // the n - 1 before. The older intervals of every partition are summed a
  // cycle ahead, with the window length registered. They change only at t0,
  // when no count follows for two cycles, and at a cut, which cut_q marks.
  // A t0 cycle belongs to the new interval, so its count is judged against
  // depths 0 to n - 2 of the history before the shift, which has its own
  // registered sum of depths 1 to n - 2.
  logic [ NUM_PARTS-1:0][HistoryDepth-1:0][HistoryW-1:0] history;
  logic [ NUM_PARTS-1:0][             7:0]               penalty_left;
  logic [ NUM_PARTS-1:0][  WindowSumW-1:0]               older_sum;
  logic [ NUM_PARTS-1:0][  WindowSumW-1:0]               older_sum_q;
  logic [ NUM_PARTS-1:0][  WindowSumW-1:0]               shifted_sum;
  logic [ NUM_PARTS-1:0][  WindowSumW-1:0]               shifted_sum_q;  // window after t0, less depth 0
  logic                                                  keep_present;  // depth 0 stays in at t0
  logic [ NUM_PARTS-1:0]                                 cut_q;  // history cleared last cycle
  logic [$bits(blame_intervals_i)-1:0]                   intervals_q;
  logic [ NUM_PARTS-1:0][  WindowSumW-1:0]               window_sum;
  logic [ NUM_PARTS-1:0][  WindowSumW-1:0]               reach;  // with this cycle's count
  logic [ NUM_PARTS-1:0]                                 threshold_hit;
  logic [ NUM_PARTS-1:0]                                 penalized_now;  // in the interval of this cycle
  logic [ NUM_PARTS-1:0]                                 cut_starts;
  logic [ NUM_PARTS-1:0][    HistoryW-1:0]               fresh;  // count alone, saturated
  logic [ NUM_PARTS-1:0][    HistoryW-1:0]               present;
  logic [ NUM_PARTS-1:0][  WindowSumW-1:0]               present_sum;

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      older_sum[part]   = '0;
      shifted_sum[part] = '0;
      for (int depth = 1; depth < HistoryDepth; depth++) begin
        if (depth < int'(intervals_q)) begin
          older_sum[part] += WindowSumW'(history[part][depth]);
        end
        if (depth + 1 < int'(intervals_q)) begin
          shifted_sum[part] += WindowSumW'(history[part][depth]);
        end
      end
    end
  end

  assign keep_present = intervals_q > 4'd1;

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      window_sum[part] = '0;
      if (!seq_i.t0 || keep_present) begin
        window_sum[part] = WindowSumW'(history[part][0]);
      end
      if (!cut_q[part]) begin
        window_sum[part] += seq_i.t0 ? shifted_sum_q[part] : older_sum_q[part];
      end
      reach[part] = window_sum[part] + WindowSumW'(charge_count_o[part]);
      threshold_hit[part] = charge_count_o[part] != '0
                         && reach[part] >= WindowSumW'(blame_count_i)
                         && penalty_intervals_i != '0;

      // A cut whose last interval ends at t0 is over in the t0 cycle
      penalized_now[part] = seq_i.t0 ? penalty_left[part] > 8'd1 : penalized_o[part];
      cut_starts[part] = threshold_hit[part] && !penalized_now[part];

      present_sum[part] = WindowSumW'(history[part][0]) + WindowSumW'(charge_count_o[part]);
      present[part] = present_sum[part] > WindowSumW'(HistoryMax)
                    ? HistoryMax : HistoryW'(present_sum[part]);
      fresh[part] = charge_count_o[part] > charge_t'(HistoryMax)
                  ? HistoryMax : HistoryW'(charge_count_o[part]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_sum_q   <= '0;
      shifted_sum_q <= '0;
      cut_q         <= '0;
      intervals_q   <= '0;
    end else begin
      intervals_q   <= blame_intervals_i;
      older_sum_q   <= older_sum;
      shifted_sum_q <= shifted_sum;
      cut_q         <= threshold_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history      <= '0;
      penalty_left <= '0;
      penalty_o    <= '0;
    end else begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        // A cut drops the whole count of its cycle, so a further cut needs fresh droops
        if (threshold_hit[part]) begin
          history[part] <= '0;
        end else if (seq_i.t0) begin
          history[part] <= {history[part][HistoryDepth-2:0], fresh[part]};
        end else begin
          history[part][0] <= present[part];
        end

        penalty_o[part] <= cut_starts[part];
        if (threshold_hit[part]) begin
          penalty_left[part] <= penalty_intervals_i;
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
  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_part_checks
    a_held_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held[part] <= charge_t'(HeldMax) && charge_count_o[part] <= charge_t'(HeldMax + NUM_CORES));

    a_reach_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reach[part] >= window_sum[part] && reach[part] >= WindowSumW'(charge_count_o[part]));

    a_history_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      present[part] >= history[part][0]
      && (present[part] == HistoryMax || WindowSumW'(present[part]) == present_sum[part]));

    // The registered window count agrees with a sum over the history, which
    // in a t0 cycle is the window of the new interval before the shift
    logic [WindowSumW-1:0] window_direct;

    always_comb begin
      window_direct = '0;
      for (int depth = 0; depth < HistoryDepth; depth++) begin
        if (seq_i.t0 ? depth + 1 < int'(blame_intervals_i)
                     : depth == 0 || depth < int'(blame_intervals_i)) begin
          window_direct += WindowSumW'(history[part][depth]);
        end
      end
    end

    a_window_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      charge_count_o[part] != '0 |-> window_sum[part] == window_direct);
  end

  a_no_charge_after_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(seq_i.t0) || $past(seq_i.t0, 2) |-> charge_count_o == '0);

  a_penalty_sets_penalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|penalty_o) |-> (penalty_o & ~penalized_o) == '0);
`endif

endmodule
