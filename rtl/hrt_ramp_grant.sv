// Ramp grants: room, pass 1 per partition, the pooled pass 2 and the trim.
module hrt_ramp_grant
  import hrt_pkg::*;
  import hrt_ramp_pkg::*;
(
    input  logic                                              clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic   [          NUM_CORES-1:0][ PART_IDX_W-1:0] core_part_i,
    input  logic   [          NUM_PARTS-1:0]                  part_enable_i,
    input  logic   [                    3:0]                  core_rate_limit_i,
    input  logic   [          NUM_PARTS-1:0][ALLOWANCE_W-1:0] part_allowance_i,
    input  logic   [                    1:0]                  penalty_shift_i,
    input  logic                                              abort_i,
    input  level_t [          NUM_CORES-1:0]                  slow_level_i,
    input  level_t [          NUM_CORES-1:0]                  target_level_i,
    input  logic   [          NUM_CORES-1:0]                  filled_i,
    input  logic   [          NUM_PARTS-1:0]                  penalized_i,
    input  step_t                                             budget_i,
    input  logic                                              caps_i,
    input  logic                                              pass1_i,
    input  logic                                              pool_i,
    input  logic                                              pass2_i,
    input  logic                                              finish_i,
    output logic   [         CORE_IDX_W-1:0]                  pass_step_o,
    output logic   [$clog2(NUM_CORES/2)-1:0]                  pair_step_o,
    output logic                                              pair_busy_o,
    output level_t [          NUM_CORES-1:0]                  grant_o,
    output step_t  [          NUM_CORES-1:0]                  prefix_o,
    output logic                                              cut_o
);

  localparam int unsigned PoolW = ALLOWANCE_W + PART_IDX_W;
  localparam int unsigned PairCount = NUM_CORES / 2;
  localparam int unsigned PairW = $clog2(PairCount);

  typedef logic [ALLOWANCE_W-1:0] allowance_t;
  typedef logic [PoolW-1:0] pool_t;
  typedef logic [PART_IDX_W-1:0] part_t;
  typedef logic [CORE_IDX_W-1:0] core_idx_t;

  // PARTITION MAP
  // The map and the enables are registered on entry for the passes, which
  // select from them by position. This is exact because the active set
  // changes only at a boundary, and stage R never starts within a cycle of one.
  part_t [NUM_CORES-1:0] core_part;
  logic  [NUM_PARTS-1:0] part_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_part   <= '0;
      part_enable <= '0;
    end else begin
      core_part   <= core_part_i;
      part_enable <= part_enable_i;
    end
  end

  // STEPS
  logic [CORE_IDX_W-1:0] pass_step;
  logic [     PairW-1:0] pair_step;
  logic                  pair_busy;  // pass 2 result waiting for the trim

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_step <= '0;
      pair_step <= '0;
    end else if (!abort_i) begin
      if (caps_i) begin
        pass_step <= '0;
      end else if (pass1_i) begin
        pass_step <= pass_step + 1'b1;
      end
      if (pool_i) begin
        pair_step <= '0;
      end else if (pass2_i) begin
        pair_step <= pair_step + 1'b1;
      end
    end
  end

  // ROOM
  // Room is what a core may still be granted: zero unless its window was
  // filled and it sits below its target cap, and never above the per-core
  // rate limit. A filled core is never reclaimed and keeps the higher of its
  // slow and target levels, so its room is taken from those two alone.
  level_t [NUM_CORES-1:0] room_start;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      room_start[core] = '0;
      if (filled_i[core] && slow_level_i[core] > target_level_i[core]) begin
        automatic level_t gap = slow_level_i[core] - target_level_i[core];
        room_start[core] = (gap > core_rate_limit_i) ? core_rate_limit_i : gap;
      end
    end
  end

  // PASS 1: ROUND ROBIN PER PARTITION
  // Every partition walks all 32 positions from its pointer in parallel and
  // acts only on its own cores, so no two partitions write one core.
  level_t     [NUM_CORES-1:0] room;
  level_t     [NUM_CORES-1:0] grant;
  allowance_t [NUM_PARTS-1:0] allowance_left;
  core_idx_t  [NUM_PARTS-1:0] pointer;
  core_idx_t  [NUM_PARTS-1:0] pointer_next;
  core_idx_t  [NUM_PARTS-1:0] pass_index;
  logic       [NUM_PARTS-1:0] pass_owned;
  level_t     [NUM_PARTS-1:0] pass_grant;

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      automatic level_t wanted;
      pass_index[part] = pointer[part] + pass_step;
      pass_owned[part] = core_part[pass_index[part]] == part_t'(part);
      wanted           = room[pass_index[part]];
      if (!pass_owned[part]) begin
        pass_grant[part] = '0;
      end else if (allowance_t'(wanted) > allowance_left[part]) begin
        pass_grant[part] = level_t'(allowance_left[part]);
      end else begin
        pass_grant[part] = wanted;
      end
    end
  end

  // PASS 2 AND TRIM
  // Pass 2 hands the pooled leftovers to unpenalized partitions pair by pair
  // from a rotating start, and the trim keeps the running total within the
  // budget in the same order. The start moves to the first pair cut, so the
  // cores cut come first next time, or one pair on when nothing was cut or the
  // start pair itself was cut. It therefore moves at every stage R.
  logic   [    PairW-1:0] rotate;
  logic   [    PairW-1:0] first_cut;
  logic   [    PairW-1:0] pass_pair;
  logic   [    PairW-1:0] trim_pair;
  pool_t                  pool_left;
  step_t                  budget_left;
  step_t                  granted_sum;
  logic                   ramp_cut;
  level_t [          1:0] pair_request;
  step_t  [NUM_CORES-1:0] prefix;
  level_t [          1:0] pass2_extra;
  pool_t                  pool_after;

  assign pass_pair = pair_step + rotate;

  always_comb begin
    pool_after = pool_left;
    for (int slot = 0; slot < 2; slot++) begin
      automatic int core = 2 * int'(pass_pair) + slot;
      automatic part_t part = core_part[core];
      pass2_extra[slot] = '0;
      if (!penalized_i[part] && part_enable[part]) begin
        pass2_extra[slot] = (pool_t'(room[core]) > pool_after) ? level_t'(pool_after) : room[core];
      end
      pool_after = pool_after - pool_t'(pass2_extra[slot]);
    end
  end

  // The pool is added as a tree to keep the enables from the port short
  pool_t pool_sum;

  always_comb begin
    pool_t [NUM_PARTS-1:0] term;
    term = '0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (part_enable_i[part]) begin
        term[part] = pool_t'(allowance_left[part]);
      end
    end
    pool_sum = ((term[0] + term[1]) + (term[2] + term[3]))
             + ((term[4] + term[5]) + (term[6] + term[7]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room           <= '0;
      grant          <= '0;
      allowance_left <= '0;
      pointer        <= '0;
      pointer_next   <= '0;
      pool_left      <= '0;
      budget_left    <= '0;
      granted_sum    <= '0;
      ramp_cut       <= 1'b0;
      pair_busy      <= 1'b0;
      trim_pair      <= '0;
      rotate         <= '0;
      first_cut      <= '0;
      pair_request   <= '0;
      prefix         <= '0;
    end else begin
      if (caps_i) begin
        room  <= room_start;
        grant <= '0;
        for (int part = 0; part < NUM_PARTS; part++) begin
          allowance_left[part] <= penalized_i[part]
                                ? part_allowance_i[part] >> penalty_shift_i
                                : part_allowance_i[part];
        end
        pointer_next <= pointer;
      end

      if (pass1_i) begin
        for (int part = 0; part < NUM_PARTS; part++) begin
          if (pass_owned[part]) begin
            room[pass_index[part]]  <= room[pass_index[part]] - pass_grant[part];
            grant[pass_index[part]] <= pass_grant[part];
          end
          allowance_left[part] <= allowance_left[part] - allowance_t'(pass_grant[part]);
          if (pass_grant[part] != '0) begin
            pointer_next[part] <= pass_index[part] + 1'b1;
          end
        end
      end

      if (pool_i) begin
        pool_left   <= pool_sum;
        budget_left <= budget_i;
        granted_sum <= '0;
        ramp_cut    <= 1'b0;
      end

      // Pass 2 stage
      pair_busy <= pass2_i;
      trim_pair <= pass_pair;
      if (pass2_i) begin
        pool_left <= pool_after;
        for (int slot = 0; slot < 2; slot++) begin
          pair_request[slot] <= grant[2*int'(pass_pair)+slot] + pass2_extra[slot];
        end
      end

      // Trim stage, one pair behind
      if (pair_busy) begin
        automatic step_t left = budget_left;
        automatic step_t total = granted_sum;
        for (int slot = 0; slot < 2; slot++) begin
          automatic int     core = 2 * int'(trim_pair) + slot;
          automatic level_t given;
          given = (step_t'(pair_request[slot]) > left) ? level_t'(left) : pair_request[slot];
          if (given != pair_request[slot]) begin
            ramp_cut <= 1'b1;
            if (!ramp_cut) begin
              first_cut <= trim_pair;
            end
          end
          grant[core]  <= given;
          prefix[core] <= total;
          left  = left - step_t'(given);
          total = total + step_t'(given);
        end
        budget_left <= left;
        granted_sum <= total;
      end

      if (finish_i && !abort_i) begin
        pointer <= pointer_next;
        rotate  <= (ramp_cut && first_cut != rotate) ? first_cut : rotate + 1'b1;
      end
    end
  end

  assign pass_step_o = pass_step;
  assign pair_step_o = pair_step;
  assign pair_busy_o = pair_busy;
  assign grant_o     = grant;
  assign prefix_o    = prefix;
  assign cut_o       = ramp_cut;

  // ASSERTIONS
`ifndef SYNTHESIS
  step_t grant_sum;

  always_comb begin
    grant_sum = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      grant_sum += step_t'(grant[core]);
    end
  end

  // Budget the trim started from, kept apart from the trim's own books
  step_t pool_budget;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_budget <= '0;
    end else if (pool_i) begin
      pool_budget <= budget_i;
    end
  end

  a_ramp_grants_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_i |-> grant_sum <= budget_i);

  a_ramp_grants_in_pool_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_i |-> grant_sum <= pool_budget);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_checks
    a_grant_within_rate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_i |-> grant[core] <= core_rate_limit_i);
  end
`endif

endmodule
