// Formal harness for the grant bound of the ramp limiter's stage R trim.
module hrt_formal_ramp
  import hrt_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input hrt_ramp_cfg_t                                     cfg_i,
    input logic           [   NUM_CORES-1:0][PART_IDX_W-1:0] core_part_i,
    input logic           [   NUM_PARTS-1:0]                 part_enable_i,
    input logic           [             2:0]                 cap_tol_shift_i,
    input logic           [RATE_SCALE_W-1:0]                 win_rate_scale_i,
    input hrt_seq_t                                          seq_i,
    input hrt_core_est_t  [   NUM_CORES-1:0]                 est_i,
    input count_t         [   NUM_CORES-1:0]                 issue_live_i,
    input logic           [   NUM_CORES-1:0][ACTIVITY_W-1:0] activity_i,
    input hrt_droop_rsp_t [   NUM_CORES-1:0]                 droop_i,
    input level_t         [   NUM_CORES-1:0]                 slow_level_i,
    input level_t         [   NUM_CORES-1:0]                 target_level_i,
    input pstate_t        [   NUM_CORES-1:0]                 pstate_i,
    input level_t         [   NUM_CORES-1:0]                 trip_level_i
);

  localparam int unsigned Pairs = NUM_CORES / 2;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned SumW = STEP_W + 1;

  // Encodings of ramp_state_e in the unit
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StatePool = 3'd4;
  localparam logic [2:0] StatePass2 = 3'd5;
  localparam logic [2:0] StateDrain = 3'd6;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [PairW-1:0] pair_t;

  logic                                  raise_valid;
  level_t    [NUM_CORES-1:0]             raise_level;
  logic                                  grant_valid;
  grant_t    [NUM_CORES-1:0]             grant;
  logic                                  withheld;
  logic      [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count;
  logic      [NUM_CORES-1:0][PART_IDX_W-1:0] blamed_part;
  logic      [NUM_PARTS-1:0]             penalized;
  logic      [NUM_PARTS-1:0]             penalty;
  logic                                  done;

  hrt_ramp_limiter #(
      .cfg_t(hrt_ramp_cfg_t)
  ) u_ramp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .core_part_i     (core_part_i),
      .part_enable_i   (part_enable_i),
      .cap_tol_shift_i (cap_tol_shift_i),
      .win_rate_scale_i(win_rate_scale_i),
      .seq_i           (seq_i),
      .est_i           (est_i),
      .issue_live_i    (issue_live_i),
      .activity_i      (activity_i),
      .droop_i         (droop_i),
      .slow_level_i    (slow_level_i),
      .target_level_i  (target_level_i),
      .pstate_i        (pstate_i),
      .trip_level_i    (trip_level_i),
      .raise_valid_o   (raise_valid),
      .raise_level_o   (raise_level),
      .grant_valid_o   (grant_valid),
      .grant_o         (grant),
      .withheld_o      (withheld),
      .charge_count_o  (charge_count),
      .blamed_part_o   (blamed_part),
      .penalized_o     (penalized),
      .penalty_o       (penalty),
      .done_o          (done)
  );

  // SHADOW STATE
  logic  [2:0] state;
  step_t       pool_budget_q;  // step less the charged slack, taken by the trim

  assign state = u_ramp.state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_budget_q <= '0;
    end else if (state == StatePool) begin
      pool_budget_q <= u_ramp.ramp_budget;
    end
  end

  // Pairs that have left the trim, counted from the rotation pointer
  logic           trimming;
  logic [PairW:0] trimmed_pairs;

  always_comb begin
    trimming = (state == StatePass2) || (state == StateDrain);
    if (state == StateDrain) begin
      trimmed_pairs = u_ramp.u_grant.pair_busy ? (PairW + 1)'(Pairs - 1) : (PairW + 1)'(Pairs);
    end else begin
      trimmed_pairs = {1'b0, u_ramp.u_grant.pair_step} - (PairW + 1)'(u_ramp.u_grant.pair_busy);
    end
  end

  // Trim order of every core, counted from the first core of pair P
  typedef logic [CORE_IDX_W:0] order_t;

  logic   [CORE_IDX_W-1:0] first_core;
  logic   [CORE_IDX_W-1:0] last_core;
  order_t [ NUM_CORES-1:0] order;
  logic   [ NUM_CORES-1:0] trimmed;
  sum_t   [ NUM_CORES-1:0] reach;  // prefix plus own grant

  always_comb begin
    first_core = {u_ramp.u_grant.rotate, 1'b0};
    last_core  = first_core - CORE_IDX_W'(1);
    for (int core = 0; core < NUM_CORES; core++) begin
      order[core]   = {1'b0, CORE_IDX_W'(core) - first_core};
      trimmed[core] = order[core] < order_t'({trimmed_pairs, 1'b0});
      reach[core]   = sum_t'(u_ramp.u_grant.prefix[core]) + sum_t'(u_ramp.u_grant.grant[core]);
    end
  end

`ifdef FORMAL
  // INPUT CONSTRAINTS
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // INDUCTION LEMMAS
  // The trim walks the pairs from the rotation pointer one a cycle, one
  // cycle behind pass 2, and keeps a running total and the budget left.
  always_comb begin
    if (rst_ni) begin
      busy_state_l : assert (!u_ramp.u_grant.pair_busy || trimming || state == StateIdle);
    end
    if (rst_ni && trimming) begin
      drain_step_l : assert (state != StateDrain || u_ramp.u_grant.pair_step == '0);
      busy_l :
      assert (state != StatePass2 || u_ramp.u_grant.pair_busy == (u_ramp.u_grant.pair_step != '0));
      trim_pair_l :
      assert (!u_ramp.u_grant.pair_busy
              || u_ramp.u_grant.trim_pair == u_ramp.u_grant.rotate + pair_t'(trimmed_pairs));
      books_l :
      assert (sum_t'(u_ramp.u_grant.budget_left) + sum_t'(u_ramp.u_grant.granted_sum)
              == sum_t'(pool_budget_q));
      none_trimmed_l : assert (trimmed_pairs != '0 || u_ramp.u_grant.granted_sum == '0);
    end
  end

  // Every trimmed core starts where the core before it in trim order ends,
  // and the last one ends at the running total.
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_chain
    localparam int Before = (core + NUM_CORES - 1) % NUM_CORES;

    always_comb begin
      if (rst_ni && trimming && trimmed[core]) begin
        if (core == first_core) begin
          first_prefix_l : assert (u_ramp.u_grant.prefix[core] == '0);
        end else begin
          chain_l : assert (sum_t'(u_ramp.u_grant.prefix[core]) == reach[Before]);
        end
        reach_l : assert (reach[core] <= sum_t'(u_ramp.u_grant.granted_sum));
        if (order[core] + order_t'(1) == order_t'({trimmed_pairs, 1'b0})) begin
          last_l : assert (reach[core] == sum_t'(u_ramp.u_grant.granted_sum));
        end
      end
    end
  end

  // PROPERTIES
  // With the chain above, the grants of all cores sum to the reach of the
  // last core in trim order.
  always_comb begin
    if (rst_ni && u_ramp.ramp_finish) begin
      all_trimmed_a : assert (&trimmed);
      grants_in_budget_a : assert (reach[last_core] <= sum_t'(pool_budget_q));
    end
  end
`endif

endmodule
