// Stage X search from core budget to throttle level, one core a cycle.
module hrt_actuator_search
  import hrt_pkg::*;
(
    input  logic                            clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            start_i,
    input  logic                            abort_i,
    // Only the leakage and full-rate dynamic figures are searched
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_core_est_t   [NUM_CORES-1:0] est_i,
    input  hrt_core_alloc_t [NUM_CORES-1:0] core_alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  level_t          [NUM_CORES-1:0] nonbudget_level_i,
    output level_t          [NUM_CORES-1:0] target_level_o,
    output level_t          [NUM_CORES-1:0] guard_level_o,
    output logic                            done_o
);

  // Candidate power at level L is leak + dyn_full * k / 16 with k = 16 - L.
  // Scaled by 2^16 this is (leak << 8) + dyn_full * k, exact in integers, so
  // the search compares dyn_full * k against max(budget - leak, 0) << 8.
  localparam int unsigned Steps = CAP_FULL;
  localparam int unsigned ProductW = DPOWER_W + 4;
  localparam int unsigned HeadroomW = POWER_W + 1;

  typedef logic [CORE_IDX_W-1:0] core_idx_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic signed [HeadroomW-1:0] headroom_t;
  typedef logic [Steps:1] fit_t;  // bit k set when dyn_full * k fits

  localparam core_idx_t LastCore = core_idx_t'(NUM_CORES - 1);

  // ISSUE
  logic      issuing_q;
  core_idx_t next_core_q;
  logic      issue_valid;
  core_idx_t issue_core;

  assign issue_valid = start_i || issuing_q;
  assign issue_core  = start_i ? '0 : next_core_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q   <= 1'b0;
      next_core_q <= '0;
    end else if (abort_i) begin
      issuing_q   <= 1'b0;
      next_core_q <= '0;
    end else if (issue_valid) begin
      issuing_q   <= issue_core != LastCore;
      next_core_q <= issue_core + core_idx_t'(1);
    end
  end

  // STAGE 1: odd multiples and headroom
  product_t  dyn;
  headroom_t budget_room;
  headroom_t guard_room;

  assign dyn = product_t'(est_i[issue_core].dyn_full);
  assign budget_room = headroom_t'({1'b0, core_alloc_i[issue_core].budget}) -
                       headroom_t'({1'b0, est_i[issue_core].leak});
  assign guard_room  = headroom_t'({1'b0, core_alloc_i[issue_core].guaranteed}) -
                       headroom_t'({1'b0, est_i[issue_core].leak});

  logic      s1_valid_q;
  core_idx_t s1_core_q;
  headroom_t s1_budget_room_q;
  headroom_t s1_guard_room_q;
  product_t  s1_x1_q;
  product_t  s1_x3_q;
  product_t  s1_x5_q;
  product_t  s1_x7_q;
  product_t  s1_x9_q;
  product_t  s1_x15_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_core_q  <= '0;
    end else begin
      s1_valid_q <= issue_valid && !abort_i;
      if (issue_valid) begin
        s1_core_q <= issue_core;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      s1_budget_room_q <= budget_room;
      s1_guard_room_q  <= guard_room;
      s1_x1_q          <= dyn;
      s1_x3_q          <= (dyn << 1) + dyn;
      s1_x5_q          <= (dyn << 2) + dyn;
      s1_x7_q          <= (dyn << 3) - dyn;
      s1_x9_q          <= (dyn << 3) + dyn;
      s1_x15_q         <= (dyn << 4) - dyn;
    end
  end

  // STAGE 2: compares of the shifted multiples, and the two that need a second add
  // Leakage cannot be throttled, so a budget below it leaves no room for the
  // dynamic part but still lets a core with no dynamic figure run at level 0.
  function automatic logic fits(product_t power, headroom_t room);
    product_t limit;
    limit = room[HeadroomW-1] ? '0 : {room[POWER_W-1:0], 8'b0};
    return power <= limit;
  endfunction

  product_t multiple[Steps+1];

  always_comb begin
    multiple     = '{default: '0};
    multiple[1]  = s1_x1_q;
    multiple[2]  = s1_x1_q << 1;
    multiple[3]  = s1_x3_q;
    multiple[4]  = s1_x1_q << 2;
    multiple[5]  = s1_x5_q;
    multiple[6]  = s1_x3_q << 1;
    multiple[7]  = s1_x7_q;
    multiple[8]  = s1_x1_q << 3;
    multiple[9]  = s1_x9_q;
    multiple[10] = s1_x5_q << 1;
    multiple[12] = s1_x3_q << 2;
    multiple[14] = s1_x7_q << 1;
    multiple[15] = s1_x15_q;
    multiple[16] = s1_x1_q << 4;
  end

  fit_t budget_fit;
  fit_t guard_fit;

  always_comb begin
    budget_fit = '0;
    guard_fit  = '0;
    for (int k = 1; k <= Steps; k++) begin
      if (k != 11 && k != 13) begin
        budget_fit[k] = fits(multiple[k], s1_budget_room_q);
        guard_fit[k]  = fits(multiple[k], s1_guard_room_q);
      end
    end
  end

  logic      s2_valid_q;
  core_idx_t s2_core_q;
  headroom_t s2_budget_room_q;
  headroom_t s2_guard_room_q;
  product_t  s2_x11_q;
  product_t  s2_x13_q;
  fit_t      s2_budget_fit_q;
  fit_t      s2_guard_fit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_core_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !abort_i;
      if (s1_valid_q) begin
        s2_core_q <= s1_core_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_budget_room_q <= s1_budget_room_q;
      s2_guard_room_q  <= s1_guard_room_q;
      s2_x11_q         <= s1_x9_q + (s1_x1_q << 1);
      s2_x13_q         <= s1_x9_q + (s1_x1_q << 2);
      s2_budget_fit_q  <= budget_fit;
      s2_guard_fit_q   <= guard_fit;
    end
  end

  // STAGE 3: last compares, smallest fitting level and the target
  function automatic level_t lowest_level(fit_t fit);
    level_t level;
    level = level_t'(LEVEL_MAX);
    for (int l = LEVEL_MAX; l >= 0; l--) begin
      if (fit[Steps-l]) begin
        level = level_t'(l);
      end
    end
    return level;
  endfunction

  fit_t   budget_fit_all;
  fit_t   guard_fit_all;
  level_t budget_level;
  level_t guard_level;
  level_t target_level;

  always_comb begin
    budget_fit_all = s2_budget_fit_q;
    guard_fit_all = s2_guard_fit_q;
    budget_fit_all[11] = fits(s2_x11_q, s2_budget_room_q);
    budget_fit_all[13] = fits(s2_x13_q, s2_budget_room_q);
    guard_fit_all[11] = fits(s2_x11_q, s2_guard_room_q);
    guard_fit_all[13] = fits(s2_x13_q, s2_guard_room_q);

    budget_level = lowest_level(budget_fit_all);
    guard_level = lowest_level(guard_fit_all);
    target_level = (nonbudget_level_i[s2_core_q] > budget_level) ?
                   nonbudget_level_i[s2_core_q] : budget_level;
  end

  // RESULTS
  // Results collect in a shadow and reach the outputs together with done, so
  // the outputs change in one cycle and an aborted search leaves them alone.
  level_t [NUM_CORES-1:0] target_shadow_q;
  level_t [NUM_CORES-1:0] guard_shadow_q;
  level_t [NUM_CORES-1:0] target_shadow_d;
  level_t [NUM_CORES-1:0] guard_shadow_d;
  logic                   finish;

  always_comb begin
    target_shadow_d            = target_shadow_q;
    guard_shadow_d             = guard_shadow_q;
    target_shadow_d[s2_core_q] = target_level;
    guard_shadow_d[s2_core_q]  = guard_level;
  end

  assign finish = s2_valid_q && !abort_i && (s2_core_q == LastCore);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_shadow_q <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      guard_shadow_q  <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      target_level_o  <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      guard_level_o   <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      done_o          <= 1'b0;
    end else begin
      done_o <= finish;
      if (s2_valid_q) begin
        target_shadow_q <= target_shadow_d;
        guard_shadow_q  <= guard_shadow_d;
      end
      if (finish) begin
        target_level_o <= target_shadow_d;
        guard_level_o  <= guard_shadow_d;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic busy;
  assign busy = issuing_q || s1_valid_q || s2_valid_q;

  no_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy)
  else $error("stage X started while busy");

  // Candidate powers rise with k, so the fitting steps form a run from k = 1
  logic [Steps-1:0] budget_run;
  assign budget_run = budget_fit_all[Steps:1];

  fits_prefix_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q |-> (budget_run & (budget_run + 1'b1)) == '0)
  else $error("budget fit vector not a prefix");
`endif

endmodule
