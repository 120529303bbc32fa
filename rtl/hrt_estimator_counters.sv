// Window event counters and blame activity of the four cores of a cluster.
module hrt_estimator_counters
  import hrt_pkg::*;
(
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            t0_i,
    input  logic   [CORES_PER_CLUSTER-1:0][    NUM_EVENTS-1:0][EVENT_W-1:0] events_i,
    input  logic   [      EVENT_IDX_W-1:0]                                  issue_event_i,
    input  logic   [       NUM_EVENTS-1:0][BLAME_WEIGHT_W-1:0]              blame_weight_i,
    output count_t [CORES_PER_CLUSTER-1:0][    NUM_EVENTS-1:0]              count_window_o,
    output count_t [CORES_PER_CLUSTER-1:0]                                  issued_window_o,
    output count_t [CORES_PER_CLUSTER-1:0]                                  issue_live_o,
    output logic   [CORES_PER_CLUSTER-1:0][    ACTIVITY_W-1:0]              activity_o
);

  localparam int unsigned BlameProductW = EVENT_W + BLAME_WEIGHT_W;

  // EVENT COUNTERS
  // Counters saturate rather than wrap, which only matters if boundaries
  // stop arriving, because a legal window cannot reach the top.
  count_t [CORES_PER_CLUSTER-1:0][NUM_EVENTS-1:0] count_live;
  count_t [CORES_PER_CLUSTER-1:0][NUM_EVENTS-1:0] count_next;

  always_comb begin
    for (int core = 0; core < CORES_PER_CLUSTER; core++) begin
      for (int event_idx = 0; event_idx < NUM_EVENTS; event_idx++) begin
        logic [COUNT_W:0] sum;
        sum = {1'b0, count_live[core][event_idx]} + (COUNT_W + 1)'(events_i[core][event_idx]);
        if (t0_i) begin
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
      for (int core = 0; core < CORES_PER_CLUSTER; core++) begin
        count_live[core]     <= '0;
        count_window_o[core] <= '0;
      end
      issued_window_o <= '0;
      issue_live_o    <= '0;
    end else begin
      count_live <= count_next;
      for (int core = 0; core < CORES_PER_CLUSTER; core++) begin
        issue_live_o[core] <= count_next[core][issue_event_i];
      end
      if (t0_i) begin
        count_window_o  <= count_live;
        issued_window_o <= issue_live_o;
      end
    end
  end

  // BLAME ACTIVITY
  logic [CORES_PER_CLUSTER-1:0][ACTIVITY_W-1:0] activity_next;

  always_comb begin
    for (int core = 0; core < CORES_PER_CLUSTER; core++) begin
      activity_next[core] = '0;
      for (int event_idx = 0; event_idx < NUM_EVENTS; event_idx++) begin
        activity_next[core] += ACTIVITY_W'(BlameProductW'(events_i[core][event_idx])
                                           * BlameProductW'(blame_weight_i[event_idx]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      activity_o <= '0;
    end else begin
      activity_o <= activity_next;
    end
  end

endmodule
