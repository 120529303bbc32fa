// Ramp limiter: cap reclaim, step-limited grants, boundary clamp and droop blame.
module hrt_ramp_limiter
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_cfg_t,
    parameter type win_t = hrt_win_t
) (
    input  logic                                            clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the ramp and partition fields are used here, and only the scale of the window set
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                            cfg_i,
    input  win_t                                            win_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hrt_seq_t                                        seq_i,
    input  hrt_core_est_t  [ NUM_CORES-1:0]                 est_i,
    input  count_t         [ NUM_CORES-1:0]                 issue_live_i,
    input  logic           [ NUM_CORES-1:0][ACTIVITY_W-1:0] activity_i,
    input  hrt_droop_rsp_t [ NUM_CORES-1:0]                 droop_i,
    input  level_t         [ NUM_CORES-1:0]                 slow_level_i,
    input  level_t         [ NUM_CORES-1:0]                 target_level_i,
    input  pstate_t        [ NUM_CORES-1:0]                 pstate_i,
    input  level_t         [ NUM_CORES-1:0]                 trip_level_i,
    output logic                                            raise_valid_o,
    output level_t         [ NUM_CORES-1:0]                 raise_level_o,
    output logic                                            grant_valid_o,
    output grant_t         [ NUM_CORES-1:0]                 grant_o,
    output logic                                            withheld_o,
    output logic                                            charge_valid_o,
    output logic           [PART_IDX_W-1:0]                 charge_part_o,
    output logic           [ NUM_CORES-1:0][PART_IDX_W-1:0] blamed_part_o,
    output logic           [ NUM_PARTS-1:0]                 penalized_o,
    output logic           [ NUM_PARTS-1:0]                 penalty_o,
    output logic                                            done_o
);

  localparam int unsigned Lanes = NUM_CLUSTERS;
  localparam int unsigned Groups = CORES_PER_CLUSTER;
  localparam int unsigned GroupW = $clog2(Groups) + 1;
  localparam int unsigned ProductW = COUNT_W + RATE_SCALE_W;
  localparam int unsigned WholeW = ProductW - RATE_SCALE_FRAC;
  localparam int unsigned ExcessFrac = 4;
  localparam int unsigned ChargeW = CAP_W + ExcessFrac;
  localparam int unsigned SlackW = ChargeW + CORE_IDX_W + 1;
  localparam int unsigned PoolW = ALLOWANCE_W + PART_IDX_W;
  localparam int unsigned PairCount = NUM_CORES / 2;
  localparam int unsigned PairW = $clog2(PairCount);
  localparam int unsigned ClampSteps = 8;
  localparam int unsigned TimerW = $clog2(WC_RAMP) + 2;
  localparam int unsigned SlotFrac = $clog2(PSTATE_STEPS);
  localparam int unsigned SlotsW = $clog2(AVAIL_UNIT + 1);

  typedef logic [ALLOWANCE_W-1:0] allowance_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [ChargeW-1:0] charge_t;
  typedef logic [SlackW-1:0] slack_t;
  typedef logic [PoolW-1:0] pool_t;
  typedef logic [PART_IDX_W-1:0] part_t;
  typedef logic [CORE_IDX_W-1:0] core_idx_t;
  typedef logic [SlotsW-1:0] slots_t;

  typedef enum logic [2:0] {
    RAMP_IDLE,
    RAMP_USAGE,
    RAMP_CAPS,
    RAMP_PASS1,
    RAMP_POOL,
    RAMP_PASS2,
    RAMP_DRAIN
  } ramp_state_e;

  // Usage in sixteenths: ceil(count * scale >> 20), at most one full core
  function automatic cap_t usage_of(input logic [WholeW-1:0] whole, input logic sticky);
    logic [WholeW:0] rounded;
    rounded = {1'b0, whole} + (WholeW + 1)'(sticky);
    return (rounded > (WholeW + 1)'(CAP_FULL)) ? cap_t'(CAP_FULL) : cap_t'(rounded);
  endfunction

  // Rounding excess of the usage, ceil(usage) - usage, rounded up to 1/16
  function automatic logic [ExcessFrac:0] excess_of(
      input logic [WholeW-1:0] whole, input logic [ExcessFrac-1:0] fraction, input logic sticky);
    if (!sticky || whole >= WholeW'(CAP_FULL)) return '0;
    return (ExcessFrac + 1)'(1 << ExcessFrac) - (ExcessFrac + 1)'(fraction);
  endfunction

  // Slots per cycle of a level at a P-state, eight to a sixteenth
  function automatic slots_t slots_of(input level_t level, input pstate_t pstate);
    return slots_t'(CAP_FULL - 32'(level)) * slots_t'(PSTATE_STEPS - 32'(pstate));
  endfunction

  // Charge of a core against the step, in 1/16 of a sixteenth. The slots
  // are in eighths of a sixteenth, so their gap to the usage counts twice.
  function automatic charge_t charge_of(input level_t level, input pstate_t pstate,
                                        input cap_t usage, input logic [ExcessFrac:0] excess);
    slots_t  slots;
    slots_t  used;
    charge_t slack;
    slots = slots_of(level, pstate);
    used  = slots_t'(usage) << SlotFrac;
    slack = (slots > used) ? charge_t'(slots - used) << (ExcessFrac - SlotFrac) : '0;
    return slack + charge_t'(excess);
  endfunction

  // Step less the charges, with the charge sum rounded up to whole sixteenths
  function automatic step_t budget_of(input step_t step, input slack_t charges);
    slack_t whole;
    whole = (charges + slack_t'((1 << ExcessFrac) - 1)) >> ExcessFrac;
    return (slack_t'(step) > whole) ? step_t'(slack_t'(step) - whole) : '0;
  endfunction

  // Reclaim limit: usage plus headroom, at least one sixteenth, at most a full core
  function automatic cap_t reclaim_of(input cap_t usage, input logic [3:0] headroom);
    logic [CAP_W:0] sum;
    sum = {1'b0, usage} + (CAP_W + 1)'(headroom);
    if (sum > (CAP_W + 1)'(CAP_FULL)) return cap_t'(CAP_FULL);
    if (sum == '0) return cap_t'(1);
    return cap_t'(sum);
  endfunction

  function automatic cap_t cap_of(input level_t level);
    return cap_t'(CAP_FULL) - cap_t'(level);
  endfunction

  // Lowest level whose slots at the P-state fit in the reclaim limit
  function automatic level_t reclaim_level(input cap_t usage, input logic [3:0] headroom,
                                           input pstate_t pstate);
    slots_t limit;
    level_t result;
    limit  = slots_t'(reclaim_of(usage, headroom)) << SlotFrac;
    result = level_t'(LEVEL_MAX);
    for (int candidate = LEVEL_MAX; candidate >= 0; candidate--) begin
      if (slots_of(level_t'(candidate), pstate) <= limit) begin
        result = level_t'(candidate);
      end
    end
    return result;
  endfunction

  function automatic level_t level_max(input level_t a, input level_t b);
    return (a > b) ? a : b;
  endfunction

  // STATE
  ramp_state_e                  state;
  logic        [    GroupW-1:0] ramp_group;
  logic                         ramp_product;  // R product in the multiplier registers
  logic        [CORE_IDX_W-1:0] pass_step;
  logic        [     PairW-1:0] pair_step;
  logic                         pair_busy;  // pass 2 result waiting for the trim
  logic        [     PairW-1:0] trim_pair;
  logic        [    TimerW-1:0] ramp_timer;
  logic                         pending;  // grants of the last R ready for delivery
  logic                         use_grants;
  logic        [ClampSteps-1:0] clamp_step;

  // Boundary clamp timing, relative to the pre_t0 cycle (step 0)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_step <= '0;
    end else begin
      clamp_step <= {clamp_step[ClampSteps-2:0], seq_i.pre_t0};
    end
  end

  logic clamp_multiply;
  logic [1:0] clamp_group;

  always_comb begin
    clamp_multiply = seq_i.pre_t0 || (|clamp_step[2:0]);
    clamp_group    = '0;
    for (int step = 0; step < 3; step++) begin
      if (clamp_step[step]) clamp_group = 2'(step + 1);
    end
  end

  // SHARED MULTIPLIERS
  // One multiplier per cluster serves both R (est_i.issued with the window
  // set's scale) and the clamp (issue_live_i with the active scale). The
  // clamp has priority, and R waits while it runs.
  count_t [NUM_CORES-1:0] live_count;
  logic [Lanes-1:0][WholeW-1:0] product_whole;
  logic [Lanes-1:0] product_sticky;
  logic [Lanes-1:0][ExcessFrac-1:0] product_fraction;
  logic ramp_multiply;

  assign ramp_multiply = (state == RAMP_USAGE) && (ramp_group < GroupW'(Groups)) && !clamp_multiply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count       <= '0;
      product_whole    <= '0;
      product_sticky   <= '0;
      product_fraction <= '0;
    end else begin
      if (seq_i.pre_t0) begin
        live_count <= issue_live_i;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic count_t                    count;
        automatic logic   [RATE_SCALE_W-1:0] scale;
        automatic logic   [    ProductW-1:0] product;
        if (clamp_multiply) begin
          count = seq_i.pre_t0 ? issue_live_i[lane*Groups]
                               : live_count[lane*Groups+int'(clamp_group)];
          scale = cfg_i.rate_scale;
        end else begin
          count = est_i[lane*Groups+int'(ramp_group[1:0])].issued;
          scale = win_i.rate_scale;
        end
        product = ProductW'(count) * ProductW'(scale);
        if (clamp_multiply || ramp_multiply) begin
          product_whole[lane] <= product[ProductW-1:RATE_SCALE_FRAC];
          product_sticky[lane] <= |product[RATE_SCALE_FRAC-1:0];
          product_fraction[lane] <= product[RATE_SCALE_FRAC-1-:ExcessFrac];
        end
      end
    end
  end

  // STAGE R CONTROL
  logic ramp_caps;
  logic ramp_finish;

  assign ramp_caps   = (state == RAMP_CAPS);
  assign ramp_finish = (state == RAMP_DRAIN) && !pair_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state        <= RAMP_IDLE;
      ramp_group   <= '0;
      ramp_product <= 1'b0;
      pass_step    <= '0;
      pair_step    <= '0;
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
            state     <= RAMP_PASS1;
            pass_step <= '0;
          end
          RAMP_PASS1: begin
            pass_step <= pass_step + 1'b1;
            if (&pass_step) begin
              state <= RAMP_POOL;
            end
          end
          RAMP_POOL: begin
            state     <= RAMP_PASS2;
            pair_step <= '0;
          end
          RAMP_PASS2: begin
            pair_step <= pair_step + 1'b1;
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

  // USAGE
  cap_t [NUM_CORES-1:0]               usage;
  logic [NUM_CORES-1:0][ExcessFrac:0] excess;
  logic [          1:0]               product_group;

  assign product_group = ramp_group[1:0] - 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usage  <= '0;
      excess <= '0;
    end else if (ramp_product) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        excess[lane*Groups+int'(product_group)] <= excess_of(
            product_whole[lane], product_fraction[lane], product_sticky[lane]
        );
        usage[lane*Groups+int'(product_group)] <= usage_of(
            product_whole[lane], product_sticky[lane]
        );
      end
    end
  end

  // CAP DECREASES AND ROOM
  // Room is what a core may still be granted: zero unless it was cap-limited
  // and below its target cap, and never above the per-core rate limit.
  level_t  [NUM_CORES-1:0] ramp_level;
  charge_t [NUM_CORES-1:0] ramp_slack;
  level_t  [NUM_CORES-1:0] room_start;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      automatic level_t new_level = level_max(slow_level_i[core], target_level_i[core]);
      automatic cap_t target_cap = cap_of(target_level_i[core]);
      automatic cap_t new_cap;
      if (!est_i[core].cap_limited) begin
        new_level = level_max(new_level,
                              reclaim_level(usage[core], cfg_i.ramp_headroom, pstate_i[core]));
      end
      new_cap = cap_of(new_level);
      ramp_level[core] = new_level;
      ramp_slack[core] = charge_of(new_level, pstate_i[core], usage[core], excess[core]);
      if (est_i[core].cap_limited && new_cap < target_cap) begin
        automatic cap_t gap = target_cap - new_cap;
        room_start[core] = (gap > cap_t'(cfg_i.core_rate_limit)) ? cfg_i.core_rate_limit
                                                                 : level_t'(gap);
      end else begin
        room_start[core] = '0;
      end
    end
  end

  // SLACK SUM
  // The slack terms are stable through pass 1, so the sum settles long
  // before pass 2 needs it.
  charge_t [NUM_CORES-1:0] slack_term;
  slack_t  [   Groups-1:0] slack_part;
  slack_t                  ramp_slack_sum;
  step_t                   ramp_budget;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_term     <= '0;
      slack_part     <= '0;
      ramp_slack_sum <= '0;
    end else begin
      if (ramp_caps) begin
        slack_term <= ramp_slack;
      end
      for (int part = 0; part < Groups; part++) begin
        automatic slack_t sum = '0;
        for (int lane = 0; lane < NUM_CORES / Groups; lane++) begin
          sum += slack_t'(slack_term[part*(NUM_CORES/Groups)+lane]);
        end
        slack_part[part] <= sum;
      end
      ramp_slack_sum <= slack_part[0] + slack_part[1] + slack_part[2] + slack_part[3];
    end
  end

  assign ramp_budget = budget_of(cfg_i.ramp_step, ramp_slack_sum);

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
      pass_owned[part] = cfg_i.core_part[pass_index[part]] == part_t'(part);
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
      automatic part_t part = cfg_i.core_part[core];
      pass2_extra[slot] = '0;
      if (!penalized_o[part] && cfg_i.part_enable[part]) begin
        pass2_extra[slot] = (pool_t'(room[core]) > pool_after) ? level_t'(pool_after) : room[core];
      end
      pool_after = pool_after - pool_t'(pass2_extra[slot]);
    end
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
      if (ramp_caps) begin
        room  <= room_start;
        grant <= '0;
        for (int part = 0; part < NUM_PARTS; part++) begin
          allowance_left[part] <= penalized_o[part]
                                ? cfg_i.part_allowance[part] >> cfg_i.penalty_shift
                                : cfg_i.part_allowance[part];
        end
        pointer_next <= pointer;
      end

      if (state == RAMP_PASS1) begin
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

      if (state == RAMP_POOL) begin
        automatic pool_t sum = '0;
        for (int part = 0; part < NUM_PARTS; part++) begin
          if (cfg_i.part_enable[part]) begin
            sum += pool_t'(allowance_left[part]);
          end
        end
        pool_left   <= sum;
        budget_left <= ramp_budget;
        granted_sum <= '0;
        ramp_cut    <= 1'b0;
      end

      // Pass 2 stage
      pair_busy <= (state == RAMP_PASS2);
      trim_pair <= pass_pair;
      if (state == RAMP_PASS2) begin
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

      if (ramp_finish && !seq_i.abort) begin
        pointer <= pointer_next;
        rotate  <= (ramp_cut && first_cut != rotate) ? first_cut : rotate + 1'b1;
      end
    end
  end

  // BOUNDARY CLAMP
  // Group g multiplies at step g and is clamped at step g + 1, so the last
  // levels are registered at step 4 and the raise reaches the actuator at t0 - 3.
  level_t  [NUM_CORES-1:0] clamp_level;
  charge_t [NUM_CORES-1:0] clamp_slack;
  level_t  [NUM_CORES-1:0] clamp_level_next;
  charge_t [NUM_CORES-1:0] clamp_slack_next;
  logic                    clamp_compute;
  logic    [          1:0] compute_group;
  slack_t  [   Groups-2:0] clamp_part;
  slack_t                  clamp_slack_sum;
  step_t                   clamp_budget;

  always_comb begin
    clamp_compute = |clamp_step[3:0];
    compute_group = '0;
    for (int step = 0; step < 4; step++) begin
      if (clamp_step[step]) compute_group = 2'(step);
    end
    clamp_level_next = clamp_level;
    clamp_slack_next = clamp_slack;
    if (clamp_compute) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic int core = lane * Groups + int'(compute_group);
        automatic cap_t used = usage_of(product_whole[lane], product_sticky[lane]);
        automatic level_t level = level_max(
            slow_level_i[core], reclaim_level(used, cfg_i.ramp_headroom, pstate_i[core])
        );
        clamp_level_next[core] = level;
        clamp_slack_next[core] = charge_of(
            level,
            pstate_i[core],
            used,
            excess_of(product_whole[lane], product_fraction[lane], product_sticky[lane])
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_level     <= '0;
      clamp_slack     <= '0;
      clamp_part      <= '0;
      clamp_slack_sum <= '0;
    end else begin
      clamp_level <= clamp_level_next;
      clamp_slack <= clamp_slack_next;
      for (int group = 0; group < Groups - 1; group++) begin
        automatic slack_t sum = '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          sum += slack_t'(clamp_slack[lane*Groups+group]);
        end
        clamp_part[group] <= sum;
      end
      // The last group is summed straight from its terms to save a cycle
      begin
        automatic slack_t last = '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          last += slack_t'(clamp_slack[lane*Groups+Groups-1]);
        end
        clamp_slack_sum <= clamp_part[0] + clamp_part[1] + clamp_part[2] + last;
      end
    end
  end

  assign clamp_budget = budget_of(cfg_i.ramp_step, clamp_slack_sum);

  // TRIP HOLD
  // A core that carried a rail trip level in the window gets no grant at the
  // boundary that closes it. The regulator current still rises for a while
  // after the load that tripped the rail, and a release at once adds to it.
  logic [NUM_CORES-1:0] tripped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tripped <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        tripped[core] <= (tripped[core] && !seq_i.t0) || trip_level_i[core] != '0;
      end
    end
  end

  // DELIVERY
  // Grants are usable only when R ended before pre_t0, and an abort or a
  // boundary throws them away. Every boundary still gets its clamp and one
  // grant_valid_o, with zero grants when there is nothing to deliver.
  logic clamp_raise;
  logic grant_deliver;

  assign clamp_raise   = clamp_step[3];
  assign grant_deliver = clamp_step[5];

  // Boundary trim, then each kept grant in slots at the core's slot P-state
  level_t [NUM_CORES-1:0] grant_kept;
  grant_t [NUM_CORES-1:0] grant_slots;
  logic                   grant_cut;

  always_comb begin
    grant_cut = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      step_t room_left;
      room_left = (clamp_budget > prefix[core]) ? clamp_budget - prefix[core] : '0;
      if (!use_grants || tripped[core]) begin
        grant_kept[core] = '0;
      end else if (step_t'(grant[core]) > room_left) begin
        grant_kept[core] = level_t'(room_left);
        grant_cut = 1'b1;
      end else begin
        grant_kept[core] = grant[core];
      end
      grant_slots[core] = grant_t'(grant_kept[core]) * grant_t'(PSTATE_STEPS - 32'(pstate_i[core]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending       <= 1'b0;
      use_grants    <= 1'b0;
      raise_valid_o <= 1'b0;
      raise_level_o <= '0;
      grant_valid_o <= 1'b0;
      grant_o       <= '0;
      withheld_o    <= 1'b0;
    end else begin
      raise_valid_o <= ramp_caps || clamp_raise;
      if (ramp_caps || clamp_raise) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          automatic level_t from_ramp = ramp_caps ? ramp_level[core] : '0;
          automatic level_t from_clamp = clamp_raise ? clamp_level_next[core] : '0;
          raise_level_o[core] <= (from_ramp > from_clamp) ? from_ramp : from_clamp;
        end
      end

      if (seq_i.abort || seq_i.t0) begin
        pending <= 1'b0;
      end else if (ramp_finish) begin
        pending <= 1'b1;
      end

      if (seq_i.pre_t0) begin
        use_grants <= pending;
      end else if (seq_i.abort) begin
        use_grants <= 1'b0;
      end

      grant_valid_o <= grant_deliver;
      if (grant_deliver) begin
        grant_o <= grant_slots;
        if (grant_cut) begin
          withheld_o <= 1'b1;
        end
      end

      if (ramp_finish && !seq_i.abort) begin
        withheld_o <= ramp_cut;
      end
    end
  end

  // DROOP BLAME
  hrt_ramp_blame #(
      .cfg_t(cfg_t)
  ) u_blame (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .seq_i         (seq_i),
      .activity_i    (activity_i),
      .droop_i       (droop_i),
      .charge_valid_o(charge_valid_o),
      .charge_part_o (charge_part_o),
      .blamed_part_o (blamed_part_o),
      .penalized_o   (penalized_o),
      .penalty_o     (penalty_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  step_t grant_sum;
  int    delivered_sum;  // slots

  always_comb begin
    grant_sum     = '0;
    delivered_sum = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      grant_sum += step_t'(grant[core]);
      delivered_sum += int'(grant_o[core]);
    end
  end

  a_ramp_worst_case :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state != RAMP_IDLE |-> ramp_timer < TimerW'(WC_RAMP));

  // Budget the trim started from, kept apart from the trim's own books
  step_t pool_budget;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_budget <= '0;
    end else if (state == RAMP_POOL) begin
      pool_budget <= ramp_budget;
    end
  end

  a_ramp_grants_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ramp_finish |-> grant_sum <= ramp_budget);

  a_ramp_grants_in_pool_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ramp_finish |-> grant_sum <= pool_budget);

  a_delivered_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_valid_o |-> delivered_sum <= int'(PSTATE_STEPS) * int'($past(clamp_budget)));

  a_no_grants_unless_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> grant_o == '0 || $past(
      use_grants
  ));

  a_clamp_raise_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (raise_valid_o && $past(
      clamp_raise
  )) |-> ##3 seq_i.t0);

  a_grant_before_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |=> seq_i.t0);

  a_no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.start[STAGE_RAMP] |-> state == RAMP_IDLE);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_checks
    a_grant_within_rate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ramp_finish |-> grant[core] <= cfg_i.core_rate_limit);

    a_raise_not_below_slow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ramp_caps |=> raise_level_o[core] >= $past(
        slow_level_i[core]
    ));
  end
`endif

endmodule
