// Ramp limiter: cap reclaim, step-limited grants, boundary clamp and droop blame.
module hrt_ramp_limiter
  import hrt_pkg::*;
  import hrt_ramp_pkg::*;
#(
    parameter type cfg_t = hrt_ramp_cfg_t
) (
    input  logic                                                  clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                                                  cfg_i,
    input  logic           [   NUM_CORES-1:0][    PART_IDX_W-1:0] core_part_i,
    input  logic           [   NUM_PARTS-1:0]                     part_enable_i,
    input  logic           [             2:0]                     cap_tol_shift_i,
    input  logic           [RATE_SCALE_W-1:0]                     win_rate_scale_i,
    input  hrt_seq_t                                              seq_i,
    input  hrt_core_est_t  [   NUM_CORES-1:0]                     est_i,
    input  count_t         [   NUM_CORES-1:0]                     issue_live_i,
    input  logic           [   NUM_CORES-1:0][    ACTIVITY_W-1:0] activity_i,
    input  hrt_droop_rsp_t [   NUM_CORES-1:0]                     droop_i,
    input  level_t         [   NUM_CORES-1:0]                     slow_level_i,
    input  level_t         [   NUM_CORES-1:0]                     target_level_i,
    input  pstate_t        [   NUM_CORES-1:0]                     pstate_i,
    input  level_t         [   NUM_CORES-1:0]                     trip_level_i,
    output logic                                                  raise_valid_o,
    output level_t         [   NUM_CORES-1:0]                     raise_level_o,
    output logic                                                  grant_valid_o,
    output grant_t         [   NUM_CORES-1:0]                     grant_o,
    output logic                                                  withheld_o,
    output logic           [   NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count_o,
    output logic           [   NUM_CORES-1:0][    PART_IDX_W-1:0] blamed_part_o,
    output logic           [   NUM_PARTS-1:0]                     penalized_o,
    output logic           [   NUM_PARTS-1:0]                     penalty_o,
    output logic                                                  done_o
);

  localparam int unsigned Groups = CORES_PER_CLUSTER;
  localparam int unsigned GroupW = $clog2(Groups) + 1;
  localparam int unsigned PairW = $clog2(NUM_CORES / 2);
  localparam int unsigned TimerW = $clog2(WC_RAMP) + 2;

  typedef enum logic [2:0] {
    RAMP_IDLE,
    RAMP_USAGE,
    RAMP_CAPS,
    RAMP_PASS1,
    RAMP_POOL,
    RAMP_PASS2,
    RAMP_DRAIN
  } ramp_state_e;

  // STATE
  ramp_state_e                  state;
  logic        [    GroupW-1:0] ramp_group;
  logic                         ramp_product;  // R product in the multiplier registers
  logic        [CORE_IDX_W-1:0] pass_step;
  logic        [     PairW-1:0] pair_step;
  logic                         pair_busy;  // pass 2 result waiting for the trim
  logic        [    TimerW-1:0] ramp_timer;
  logic                         clamp_busy;
  logic                         clamp_multiply;
  logic                         ramp_multiply;
  logic                         ramp_caps;
  logic                         ramp_finish;

  // The clamp has priority over R for the multiply slots, and R waits while
  // it runs. Each side has its own multipliers.
  assign clamp_multiply = seq_i.pre_t0 || clamp_busy;
  assign ramp_multiply = (state == RAMP_USAGE) && (ramp_group < GroupW'(Groups)) && !clamp_multiply;
  assign ramp_caps = (state == RAMP_CAPS);
  assign ramp_finish = (state == RAMP_DRAIN) && !pair_busy;

  // STAGE R CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state        <= RAMP_IDLE;
      ramp_group   <= '0;
      ramp_product <= 1'b0;
      ramp_timer   <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o       <= 1'b0;
      ramp_product <= ramp_multiply;
      if (state != RAMP_IDLE) begin
        ramp_timer <= ramp_timer + 1'b1;
      end

      if (seq_i.abort) begin
        state <= RAMP_IDLE;
      end else begin
        unique case (state)
          RAMP_IDLE: begin
            if (seq_i.start[STAGE_RAMP]) begin
              state      <= RAMP_USAGE;
              ramp_group <= '0;
              ramp_timer <= '0;
            end
          end
          RAMP_USAGE: begin
            if (ramp_multiply) begin
              ramp_group <= ramp_group + 1'b1;
            end
            if (ramp_group == GroupW'(Groups) && !ramp_product) begin
              state <= RAMP_CAPS;
            end
          end
          RAMP_CAPS: begin
            state <= RAMP_PASS1;
          end
          RAMP_PASS1: begin
            if (&pass_step) begin
              state <= RAMP_POOL;
            end
          end
          RAMP_POOL: begin
            state <= RAMP_PASS2;
          end
          RAMP_PASS2: begin
            if (&pair_step) begin
              state <= RAMP_DRAIN;
            end
          end
          RAMP_DRAIN: begin
            if (!pair_busy) begin
              state  <= RAMP_IDLE;
              done_o <= 1'b1;
            end
          end
          default: state <= RAMP_IDLE;
        endcase
      end
    end
  end

  // SETTINGS
  // Stage R takes the window set's scale, and the clamp the active one
  settings_t ramp_settings;
  settings_t clamp_settings;

  assign ramp_settings = '{
          headroom: cfg_i.ramp_headroom,
          step: cfg_i.ramp_step,
          scale: win_rate_scale_i
      };
  assign clamp_settings = '{
          headroom: cfg_i.ramp_headroom,
          step: cfg_i.ramp_step,
          scale: cfg_i.rate_scale
      };

  // RECLAIM AND SLACK
  count_t [NUM_CORES-1:0] issued;
  logic   [NUM_CORES-1:0] under;
  logic   [NUM_CORES-1:0] filled;
  level_t [NUM_CORES-1:0] ramp_raise_level;
  step_t                  ramp_budget;
  logic                   clamp_raise;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      issued[core] = est_i[core].issued;
      under[core]  = est_i[core].band == BAND_UNDER;
      filled[core] = est_i[core].band == BAND_FILLED;
    end
  end

  hrt_ramp_reclaim u_reclaim (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .settings_i    (ramp_settings),
      .tol_shift_i   (cap_tol_shift_i),
      .issued_i      (issued),
      .under_i       (under),
      .slow_level_i  (slow_level_i),
      .target_level_i(target_level_i),
      .pstate_i      (pstate_i),
      .multiply_i    (ramp_multiply),
      .group_i       (ramp_group[1:0]),
      .caps_i        (ramp_caps),
      .clamp_raise_i (clamp_raise),
      .raise_level_o (ramp_raise_level),
      .budget_o      (ramp_budget)
  );

  // GRANT PASSES AND TRIM
  level_t [NUM_CORES-1:0] grant;
  step_t  [NUM_CORES-1:0] prefix;
  logic                   ramp_cut;

  hrt_ramp_grant u_grant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_part_i      (core_part_i),
      .part_enable_i    (part_enable_i),
      .core_rate_limit_i(cfg_i.core_rate_limit),
      .part_allowance_i (cfg_i.part_allowance),
      .penalty_shift_i  (cfg_i.penalty_shift),
      .abort_i          (seq_i.abort),
      .slow_level_i     (slow_level_i),
      .target_level_i   (target_level_i),
      .filled_i         (filled),
      .penalized_i      (penalized_o),
      .budget_i         (ramp_budget),
      .caps_i           (ramp_caps),
      .pass1_i          (state == RAMP_PASS1),
      .pool_i           (state == RAMP_POOL),
      .pass2_i          (state == RAMP_PASS2),
      .finish_i         (ramp_finish),
      .pass_step_o      (pass_step),
      .pair_step_o      (pair_step),
      .pair_busy_o      (pair_busy),
      .grant_o          (grant),
      .prefix_o         (prefix),
      .cut_o            (ramp_cut)
  );

  // BOUNDARY CLAMP AND DELIVERY
  level_t [NUM_CORES-1:0] clamp_raise_level;

  hrt_ramp_clamp u_clamp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .settings_i   (clamp_settings),
      .tol_shift_i  (cap_tol_shift_i),
      .seq_i        (seq_i),
      .issue_live_i (issue_live_i),
      .slow_level_i (slow_level_i),
      .pstate_i     (pstate_i),
      .trip_level_i (trip_level_i),
      .grant_i      (grant),
      .prefix_i     (prefix),
      .cut_i        (ramp_cut),
      .finish_i     (ramp_finish),
      .caps_i       (ramp_caps),
      .busy_o       (clamp_busy),
      .raise_o      (clamp_raise),
      .raise_level_o(clamp_raise_level),
      .grant_valid_o(grant_valid_o),
      .grant_o      (grant_o),
      .withheld_o   (withheld_o)
  );

  // RAISE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_valid_o <= 1'b0;
    end else begin
      raise_valid_o <= ramp_caps || clamp_raise;
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      raise_level_o[core] = level_max(ramp_raise_level[core], clamp_raise_level[core]);
    end
  end

  // DROOP BLAME
  hrt_ramp_blame u_blame (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .core_part_i        (core_part_i),
      .blame_count_i      (cfg_i.blame_count),
      .blame_intervals_i  (cfg_i.blame_intervals),
      .penalty_intervals_i(cfg_i.penalty_intervals),
      .seq_i              (seq_i),
      .activity_i         (activity_i),
      .droop_i            (droop_i),
      .charge_count_o     (charge_count_o),
      .blamed_part_o      (blamed_part_o),
      .penalized_o        (penalized_o),
      .penalty_o          (penalty_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ramp_worst_case :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state != RAMP_IDLE |-> ramp_timer < TimerW'(WC_RAMP));

  a_clamp_raise_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (raise_valid_o && $past(
      clamp_raise
  )) |-> ##3 seq_i.t0);

  a_no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.start[STAGE_RAMP] |-> state == RAMP_IDLE);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_checks
    a_raise_not_below_slow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ramp_caps |=> raise_level_o[core] >= $past(
        slow_level_i[core]
    ));
  end
`endif

endmodule
