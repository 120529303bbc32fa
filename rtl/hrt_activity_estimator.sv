// Per-core activity and power estimator with window event counters.
module hrt_activity_estimator
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_pkg::hrt_cfg_t,
    parameter type win_t = hrt_pkg::hrt_win_t,
    parameter type est_t = hrt_pkg::hrt_core_est_t
) (
    input  logic                                                     clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the estimator fields of the shared structs are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                     cfg_i,
    input  win_t                                                     win_i,
    input  hrt_seq_t                                                 seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [   NUM_CORES-1:0][NUM_EVENTS-1:0][EVENT_W-1:0] events_i,
    input  avail_t   [   NUM_CORES-1:0]                              avail_i,
    input  level_t   [   NUM_CORES-1:0]                              nonbudget_level_i,
    input  logic     [   NUM_RAILS-1:0][ VOLTAGE_W-1:0]              rail_voltage_i,
    input  temp_t    [NUM_HOTSPOTS-1:0]                              hotspot_temp_i,
    input  gain_t    [   NUM_RAILS-1:0]                              cal_gain_i,
    input  spower_t  [   NUM_RAILS-1:0]                              cal_offset_i,
    output est_t     [   NUM_CORES-1:0]                              est_o,
    output count_t   [   NUM_CORES-1:0]                              issue_live_o,
    output logic     [   NUM_CORES-1:0][ACTIVITY_W-1:0]              activity_o,
    output logic                                                     done_o
);

  localparam int unsigned FactorW = 26;
  localparam int unsigned WalkSteps = CORES_PER_CLUSTER * NUM_EVENTS;
  localparam int unsigned WalkW = $clog2(WalkSteps);
  localparam int unsigned BlameProductW = EVENT_W + BLAME_WEIGHT_W;

  typedef enum logic [1:0] {
    EstIdle,
    EstRun,
    EstCommit
  } est_state_e;

  // EVENT COUNTERS
  // Counters saturate rather than wrap, which only matters if boundaries
  // stop arriving, because a legal window cannot reach the top.
  count_t [NUM_CORES-1:0][NUM_EVENTS-1:0] count_live;
  count_t [NUM_CORES-1:0][NUM_EVENTS-1:0] count_next;
  count_t [NUM_CORES-1:0][NUM_EVENTS-1:0] count_window;
  count_t [NUM_CORES-1:0]                 issued_window;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int event_idx = 0; event_idx < NUM_EVENTS; event_idx++) begin
        logic [COUNT_W:0] sum;
        sum = {1'b0, count_live[core][event_idx]} + (COUNT_W + 1)'(events_i[core][event_idx]);
        if (seq_i.t0) begin
          count_next[core][event_idx] = count_t'(events_i[core][event_idx]);
        end else if (sum[COUNT_W]) begin
          count_next[core][event_idx] = '1;
        end else begin
          count_next[core][event_idx] = sum[COUNT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        count_live[core]   <= '0;
        count_window[core] <= '0;
      end
      issued_window <= '0;
      issue_live_o  <= '0;
    end else begin
      count_live <= count_next;
      for (int core = 0; core < NUM_CORES; core++) begin
        issue_live_o[core] <= count_next[core][cfg_i.issue_event];
      end
      if (seq_i.t0) begin
        count_window  <= count_live;
        issued_window <= issue_live_o;
      end
    end
  end

  // BLAME ACTIVITY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      activity_o <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        logic [ACTIVITY_W-1:0] total;
        total = '0;
        for (int event_idx = 0; event_idx < NUM_EVENTS; event_idx++) begin
          total += ACTIVITY_W'(BlameProductW'(events_i[core][event_idx])
                               * BlameProductW'(cfg_i.blame_weight[event_idx]));
        end
        activity_o[core] <= total;
      end
    end
  end

  // STAGE CONTROL
  est_state_e                         state;
  logic                               start;
  logic                               flush;
  logic                               walk_valid;
  logic       [       WalkW-1:0]      walk_step;
  logic                               commit;

  logic       [NUM_CLUSTERS-1:0]      mac_valid;
  logic       [NUM_CLUSTERS-1:0][1:0] mac_core;
  power_t     [NUM_CLUSTERS-1:0]      mac_estimate;
  dpower_t    [NUM_CLUSTERS-1:0]      mac_dyn_full;
  power_t     [NUM_CLUSTERS-1:0]      mac_demand;

  assign start  = seq_i.start[STAGE_ESTIMATE] & ~seq_i.abort;
  assign flush  = seq_i.abort;
  assign commit = mac_valid[0] && (mac_core[0] == 2'(CORES_PER_CLUSTER - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state      <= EstIdle;
      walk_valid <= 1'b0;
      walk_step  <= '0;
    end else if (flush) begin
      state      <= EstIdle;
      walk_valid <= 1'b0;
      walk_step  <= '0;
    end else if (start) begin
      state      <= EstRun;
      walk_valid <= 1'b1;
      walk_step  <= '0;
    end else begin
      if (walk_valid) begin
        walk_step  <= walk_step + 1'b1;
        walk_valid <= (walk_step != WalkW'(WalkSteps - 1));
      end
      unique case (state)
        EstIdle:   state <= EstIdle;
        EstRun: begin
          if (commit) begin
            state <= EstCommit;
          end
        end
        EstCommit: state <= EstIdle;
        default:   state <= EstIdle;
      endcase
    end
  end

  // SAMPLED INPUTS
  // Rail and hotspot figures move during the stage, so they are taken once
  // at start and every cluster sees the same snapshot.
  logic    [NUM_CLUSTERS-1:0][VOLTAGE_W-1:0] cluster_voltage;
  temp_t   [NUM_CLUSTERS-1:0]                cluster_temp;
  gain_t   [NUM_CLUSTERS-1:0]                cluster_gain;
  spower_t [NUM_CLUSTERS-1:0]                cluster_offset;
  logic    [   NUM_CORES-1:0][    CAP_W-1:0] headroom;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cluster_voltage <= '0;
      cluster_temp    <= '0;
      cluster_gain    <= '0;
      cluster_offset  <= '0;
      headroom        <= '0;
    end else if (start) begin
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        cluster_voltage[cluster] <= rail_voltage_i[cluster / CLUSTERS_PER_RAIL];
        cluster_temp[cluster]    <= hotspot_temp_i[cluster];
        cluster_gain[cluster]    <= cal_gain_i[cluster / CLUSTERS_PER_RAIL];
        cluster_offset[cluster]  <= cal_offset_i[cluster / CLUSTERS_PER_RAIL];
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        headroom[core] <= CAP_W'(CAP_FULL) - CAP_W'(nonbudget_level_i[core]);
      end
    end
  end

  // COEFFICIENT SELECT
  logic        [ EVENT_IDX_W-1:0] walk_event;
  logic        [             1:0] walk_core;
  count_t                         offset_sel;
  logic        [ EST_SCALE_W-1:0] scale_sel;
  logic signed [EST_WEIGHT_W-1:0] weight_sel;

  assign walk_event = walk_step[EVENT_IDX_W-1:0];
  assign walk_core  = walk_step[WalkW-1:EVENT_IDX_W];
  assign offset_sel = win_i.est_offset[walk_event];
  assign scale_sel  = win_i.est_scale[walk_event];
  assign weight_sel = $signed(win_i.est_weight[walk_event]);

  // LEAKAGE
  power_t [NUM_CLUSTERS-1:0] leak;
  power_t [NUM_CLUSTERS-1:0] leak_cal;
  logic                      leak_ready;

  hrt_estimator_leakage u_leakage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start),
      .flush_i   (flush),
      .voltage_i (cluster_voltage),
      .temp_i    (cluster_temp),
      .gain_i    (cluster_gain),
      .offset_i  (cluster_offset),
      .table_i   (cfg_i.leak_table),
      .v_base_i  (cfg_i.leak_v_base),
      .v_shift_i (cfg_i.leak_v_shift),
      .t_base_i  (cfg_i.leak_t_base),
      .t_shift_i (cfg_i.leak_t_shift),
      .leak_o    (leak),
      .leak_cal_o(leak_cal),
      .valid_o   (leak_ready)
  );

  // CLUSTER PIPELINES
  logic [NUM_CORES-1:0] cap_limited;
  logic [NUM_CORES-1:0] factor_ready;

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster
    localparam int unsigned Base = cluster * CORES_PER_CLUSTER;

    logic [CORES_PER_CLUSTER-1:0][FactorW-1:0] factor;

    hrt_estimator_scale #(
        .FACTOR_W(FactorW)
    ) u_scale (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start),
        .flush_i      (flush),
        .interval_i   (win_i.interval),
        .tol_shift_i  (cfg_i.cap_tol_shift),
        .gain_i       (cluster_gain[cluster]),
        .avail_i      (avail_i[Base+:CORES_PER_CLUSTER]),
        .issued_i     (issued_window[Base+:CORES_PER_CLUSTER]),
        .cap_limited_o(cap_limited[Base+:CORES_PER_CLUSTER]),
        .factor_o     (factor),
        .ready_o      (factor_ready[Base+:CORES_PER_CLUSTER])
    );

    hrt_estimator_mac #(
        .FACTOR_W(FactorW)
    ) u_mac (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (flush),
        .walk_valid_i  (walk_valid),
        .walk_core_i   (walk_core),
        .walk_event_i  (walk_event),
        .count_i       (count_window[Base+:CORES_PER_CLUSTER]),
        .offset_i      (offset_sel),
        .scale_i       (scale_sel),
        .weight_i      (weight_sel),
        .bias_i        ($signed(win_i.est_bias)),
        .leak_i        (leak[cluster]),
        .leak_cal_i    (leak_cal[cluster]),
        .leak_ready_i  (leak_ready),
        .factor_i      (factor),
        .factor_ready_i(factor_ready[Base+:CORES_PER_CLUSTER]),
        .headroom_i    (headroom[Base+:CORES_PER_CLUSTER]),
        .result_valid_o(mac_valid[cluster]),
        .result_core_o (mac_core[cluster]),
        .estimate_o    (mac_estimate[cluster]),
        .dyn_full_o    (mac_dyn_full[cluster]),
        .demand_o      (mac_demand[cluster])
    );
  end

  // RESULT STAGING
  // Results land here core by core and reach est_o together at done, so an
  // aborted stage leaves the previous figures in place.
  est_t [NUM_CORES-1:0] staged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged <= '0;
    end else begin
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        if (mac_valid[cluster]) begin
          staged[cluster*CORES_PER_CLUSTER+int'(mac_core[cluster])].estimate <= mac_estimate[cluster];
          staged[cluster*CORES_PER_CLUSTER+int'(mac_core[cluster])].dyn_full <= mac_dyn_full[cluster];
          staged[cluster*CORES_PER_CLUSTER+int'(mac_core[cluster])].demand <= mac_demand[cluster];
          staged[cluster*CORES_PER_CLUSTER+int'(mac_core[cluster])].leak <= leak_cal[cluster];
        end
      end
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_o  <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (state == EstCommit && !flush) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          est_o[core]             <= staged[core];
          est_o[core].issued      <= issued_window[core];
          est_o[core].cap_limited <= cap_limited[core];
        end
        done_o <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.start[STAGE_ESTIMATE] |-> state == EstIdle);

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> ##[1:WC_ESTIMATE] (done_o || seq_i.abort));

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> state == EstIdle);

  // CLUSTER LOCKSTEP
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mac_valid[0] |-> (&mac_valid) && mac_core == {NUM_CLUSTERS{mac_core[0]}});

  assert property (@(posedge clk_i) disable iff (!rst_ni) mac_valid != '0 |-> state == EstRun);

  // STABLE WINDOW
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state != EstIdle && seq_i.t0 |-> seq_i.abort);
`endif

endmodule
