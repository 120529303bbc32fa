// Cover points of the top-level tests, bound into the design under test.
module hrt_tb_cover
  import hrt_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input hrt_cfg_t                             cfg_i,
    input hrt_seq_t                             seq_i,
    input hrt_status_t                          status_i,
    input hrt_core_req_t   [NUM_CORES-1:0]      core_req_i,
    input hrt_core_rsp_t   [NUM_CORES-1:0]      core_rsp_i,
    input hrt_droop_rsp_t  [NUM_CORES-1:0]      droop_i,
    input logic            [NUM_RAILS-1:0]      dropout_i,
    input logic            [NUM_RAILS-1:0]      rail_trip_i,
    input logic            [NUM_RAILS-1:0]      rail_guard_i,
    input logic            [NUM_HOTSPOTS-1:0]   hotspot_over_i,
    input logic            [1:0]                binding_i,
    input logic                                 commit_applied_i,
    input logic                                 alloc_done_i,
    input logic            [NUM_STAGES-1:0]     stage_done_i,
    input power_t          [NUM_PARTS-1:0]      alloc_lo_i,
    input power_t          [NUM_PARTS-1:0]      alloc_hi_i,
    input power_t          [NUM_PARTS-1:0]      share_i
);

  localparam int unsigned CountMax = 3 * 65535;

  // PORT EVENT COUNTS
  // Counted from the ports the way the specification defines a window, with
  // the events of the boundary cycle opening the new window.
  // A core is idle in a window when it issues below an eighth of its peak,
  // and all cores wake together when every one was idle and every one
  // issued more in the next window.
  logic [NUM_CORES-1:0][NUM_EVENTS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_CORES-1:0][           COUNT_W-1:0]      issued_last_q;
  logic [NUM_CORES-1:0]                              idle_last_q;
  logic [NUM_CORES-1:0]                              rose;
  logic [NUM_CORES-1:0]                              idle_now;
  logic [           COUNT_W-1:0]                     idle_bound;
  logic                                              window_seen_q;
  logic                                              counter_at_max;

  assign idle_bound = COUNT_W'((3 * 32'(cfg_i.sequencer.interval)) >> 3);

  always_comb begin
    counter_at_max = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      rose[c]     = count_q[c][cfg_i.estimator.issue_event] > issued_last_q[c];
      idle_now[c] = count_q[c][cfg_i.estimator.issue_event] < idle_bound;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (count_q[c][e] == COUNT_W'(CountMax)) counter_at_max = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int e = 0; e < NUM_EVENTS; e++) count_q[c][e] <= '0;
        issued_last_q[c] <= '0;
      end
      idle_last_q   <= '0;
      window_seen_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          if (seq_i.t0) begin
            count_q[c][e] <= COUNT_W'(core_req_i[c].events[e]);
          end else begin
            count_q[c][e] <= count_q[c][e] + COUNT_W'(core_req_i[c].events[e]);
          end
        end
      end
      if (seq_i.t0) begin
        for (int c = 0; c < NUM_CORES; c++) issued_last_q[c] <= count_q[c][cfg_i.estimator.issue_event];
        idle_last_q   <= idle_now;
        window_seen_q <= 1'b1;
      end
    end
  end

  // COMMIT HISTORY
  hrt_cfg_t             cfg_last_q;
  logic [NUM_CORES-1:0] throttled_last_q;
  logic                 deleted_throttled;
  logic                 interval_and_weights;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_last_q       <= '0;
      throttled_last_q <= '0;
    end else begin
      cfg_last_q <= cfg_i;
      for (int c = 0; c < NUM_CORES; c++) begin
        throttled_last_q[c] <= core_rsp_i[c].throttle != '0;
      end
    end
  end

  always_comb begin
    deleted_throttled = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (cfg_last_q.partition.part_enable[cfg_last_q.partition.core_part[c]] && !cfg_i.partition.part_enable[cfg_i.partition.core_part[c]]
          && throttled_last_q[c]) begin
        deleted_throttled = 1'b1;
      end
    end
  end

  assign interval_and_weights = (cfg_i.sequencer.interval != cfg_last_q.sequencer.interval)
      && (cfg_i.model.est_weight != cfg_last_q.model.est_weight);

  // DROOP IN A BUDGET THROTTLE
  logic droop_in_throttle;

  always_comb begin
    droop_in_throttle = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (droop_i[c].droop_event && (status_i.slow_level[c] != '0)) droop_in_throttle = 1'b1;
    end
  end

  // DROPOUT EPISODES
  logic [NUM_RAILS-1:0] dropout_last_q;
  logic [NUM_RAILS-1:0] rose_mid_q;
  logic                 dropout_mid_to_mid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropout_last_q <= '0;
      rose_mid_q     <= '0;
    end else begin
      dropout_last_q <= dropout_i;
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (dropout_i[r] && !dropout_last_q[r]) rose_mid_q[r] <= !seq_i.t0;
      end
    end
  end

  always_comb begin
    dropout_mid_to_mid = 1'b0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!dropout_i[r] && dropout_last_q[r] && rose_mid_q[r] && !seq_i.t0) begin
        dropout_mid_to_mid = 1'b1;
      end
    end
  end

  // ALLOCATION CLAMPS
  logic at_floor;
  logic at_cap;
  logic on_lambda;

  always_comb begin
    at_floor  = 1'b0;
    at_cap    = 1'b0;
    on_lambda = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (cfg_i.partition.part_enable[p] && (alloc_lo_i[p] < alloc_hi_i[p])) begin
        if ((share_i[p] == alloc_lo_i[p]) && (alloc_lo_i[p] != '0)) at_floor = 1'b1;
        if (share_i[p] == alloc_hi_i[p]) at_cap = 1'b1;
        if ((share_i[p] > alloc_lo_i[p]) && (share_i[p] < alloc_hi_i[p])) on_lambda = 1'b1;
      end
    end
  end

  // STAGE WINDOWS
  // A stage is busy from its start to its done. The idle tail is every cycle
  // with no stage busy.
  logic [NUM_STAGES-1:0] stage_busy_q;
  logic [NUM_STAGES-1:0] trip_in_stage;
  logic                  trip_in_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_busy_q <= '0;
    end else if (seq_i.abort) begin
      stage_busy_q <= '0;
    end else begin
      stage_busy_q <= (stage_busy_q | seq_i.start) & ~stage_done_i;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) trip_in_stage[s] = (|rail_trip_i) && stage_busy_q[s];
  end

  assign trip_in_idle = (|rail_trip_i) && (stage_busy_q == '0);

  // COVER POINTS
  cover_wake_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.t0 && window_seen_q && (&idle_last_q) && (&rose));

  cover_partition_deleted_throttled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_applied_i && deleted_throttled);

  cover_interval_and_weights_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_applied_i && interval_and_weights);

  cover_droop_in_budget_throttle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) droop_in_throttle);

  cover_dropout_mid_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dropout_mid_to_mid);

  cover_counter_max_at_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_i.t0 && counter_at_max);

  cover_rail_trip_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rail_trip_i);

  cover_rail_trip_in_estimate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_in_stage[STAGE_ESTIMATE]);

  cover_rail_trip_in_calibrate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_in_stage[STAGE_CALIBRATE]);

  cover_rail_trip_in_limits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_in_stage[STAGE_LIMITS]);

  cover_rail_trip_in_allocate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_in_stage[STAGE_ALLOCATE]);

  cover_rail_trip_in_actuate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_in_stage[STAGE_ACTUATE]);

  cover_rail_trip_in_ramp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_in_stage[STAGE_RAMP]);

  cover_rail_trip_in_idle_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_in_idle);

  cover_rail_trip_guard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rail_guard_i);

  cover_binding_pl1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.t0 && (binding_i == 2'd0) && (status_i.package_budget < cfg_i.limit.pl1_limit));

  cover_binding_rail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_i.t0 && (binding_i == 2'd2));

  cover_hotspot_over :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |hotspot_over_i);

  cover_floor_cap_lambda :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_done_i && at_floor && at_cap && on_lambda);

endmodule

bind hrt_pmc hrt_tb_cover u_tb_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .seq_i           (seq),
    .status_i        (status),
    .core_req_i      (core_req_i),
    .core_rsp_i      (core_rsp_o),
    .droop_i         (droop),
    .dropout_i       (dropout),
    .rail_trip_i     (rail_trip),
    .rail_guard_i    (rail_guard),
    .hotspot_over_i  (hotspot_over),
    .binding_i       (binding),
    .commit_applied_i(commit_applied),
    .alloc_done_i    (u_allocator.done_o),
    .stage_done_i    (stage_done),
    .alloc_lo_i      (u_allocator.u_search.lo_i),
    .alloc_hi_i      (u_allocator.u_search.hi_i),
    .share_i         (u_allocator.share_o)
);
