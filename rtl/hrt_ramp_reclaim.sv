// Ramp reclaim: stage R usage, cap decreases and the slack budget.
module hrt_ramp_reclaim
  import hrt_pkg::*;
  import hrt_ramp_pkg::*;
(
    input  logic                      clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  settings_t                 settings_i,      // scale of the window set
    input  logic      [          2:0] tol_shift_i,
    input  count_t    [NUM_CORES-1:0] issued_i,
    input  logic      [NUM_CORES-1:0] under_i,
    input  level_t    [NUM_CORES-1:0] slow_level_i,
    input  level_t    [NUM_CORES-1:0] target_level_i,
    input  pstate_t   [NUM_CORES-1:0] pstate_i,
    input  logic                      multiply_i,
    input  logic      [          1:0] group_i,
    input  logic                      caps_i,
    input  logic                      clamp_raise_i,
    output level_t    [NUM_CORES-1:0] raise_level_o,   // zero unless raised by caps_i
    output step_t                     budget_o
);

  localparam int unsigned Lanes = NUM_CLUSTERS;
  localparam int unsigned Groups = CORES_PER_CLUSTER;

  // CONFIGURATION
  // The fields are registered on entry to keep the port out of the reclaim
  // compare. This is exact because the active and window sets change only at
  // a boundary, and stage R never starts within a cycle of one.
  settings_t                 settings;
  logic      [          2:0] tol_shift;

  // USAGE AND BAND FLOOR
  // The counts are registered ahead of the multiply, so the usage of the
  // last group lands in the idle cycle before the caps step.
  count_t    [    Lanes-1:0] count;
  logic      [          1:0] count_group;
  logic                      count_valid;
  product_t  [    Lanes-1:0] product;
  logic      [          1:0] product_group;
  logic                      product_valid;
  cap_t      [    Lanes-1:0] lane_usage;
  floor_t    [    Lanes-1:0] lane_floor;
  cap_t      [NUM_CORES-1:0] usage;
  excess_t   [NUM_CORES-1:0] excess;
  floor_t    [NUM_CORES-1:0] band_floor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings      <= '0;
      tol_shift     <= '0;
      count         <= '0;
      count_group   <= '0;
      count_valid   <= 1'b0;
      product       <= '0;
      product_group <= '0;
      product_valid <= 1'b0;
    end else begin
      settings      <= settings_i;
      tol_shift     <= tol_shift_i;
      count_valid   <= multiply_i;
      product_valid <= count_valid;
      if (multiply_i) begin
        count_group <= group_i;
        for (int lane = 0; lane < Lanes; lane++) begin
          count[lane] <= issued_i[lane*Groups+int'(group_i)];
        end
      end
      if (count_valid) begin
        product_group <= count_group;
        for (int lane = 0; lane < Lanes; lane++) begin
          product[lane] <= product_of(count[lane], settings.scale);
        end
      end
    end
  end

  // The band floor of a core is taken with its usage, so the caps step only
  // compares it with the slots at the P-state of that cycle. The P-state may
  // still change after the usage step, but the headroom and the shift hold
  // for the whole of stage R.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_usage[lane] = usage_of(product[lane].whole, product[lane].sticky);
      lane_floor[lane] = band_floor_of(lane_usage[lane], settings.headroom, tol_shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usage      <= '0;
      excess     <= '0;
      band_floor <= '0;
    end else if (product_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        usage[lane*Groups+int'(product_group)]      <= lane_usage[lane];
        excess[lane*Groups+int'(product_group)]     <= excess_of(product[lane]);
        band_floor[lane*Groups+int'(product_group)] <= lane_floor[lane];
      end
    end
  end

  // CAP DECREASES
  // Only an under core is reclaimed, and only down to the level whose filled
  // band sits above its usage plus headroom. Held and filled cores keep the
  // higher of their slow and target levels.
  level_t [NUM_CORES-1:0] ramp_level;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      ramp_level[core] = level_max(slow_level_i[core], target_level_i[core]);
      if (under_i[core]) begin
        ramp_level[core] = level_max(ramp_level[core],
                                     floor_level(band_floor[core], pstate_i[core]));
      end
    end
  end

  // The clamp may raise in the same cycle, and the unit takes the higher of
  // the two, so this side holds zero for a raise of the clamp alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_level_o <= '0;
    end else if (caps_i || clamp_raise_i) begin
      raise_level_o <= caps_i ? ramp_level : '0;
    end
  end

  // SLACK SUM
  // The levels and P-states of the caps step are charged one cycle later.
  // The sum is first read in the pool step, 33 cycles after the caps step.
  level_t  [NUM_CORES-1:0] caps_level;
  pstate_t [NUM_CORES-1:0] caps_pstate;
  logic                    caps_charge;
  charge_t [NUM_CORES-1:0] slack_term;
  slack_t  [   Groups-1:0] slack_part;
  slack_t                  ramp_slack_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      caps_level  <= '0;
      caps_pstate <= '0;
      caps_charge <= 1'b0;
    end else begin
      caps_charge <= caps_i;
      if (caps_i) begin
        caps_level  <= ramp_level;
        caps_pstate <= pstate_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_term     <= '0;
      slack_part     <= '0;
      ramp_slack_sum <= '0;
      budget_o       <= '0;
    end else begin
      if (caps_charge) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          slack_term[core] <=
              charge_of(caps_level[core], caps_pstate[core], usage[core], excess[core]);
        end
      end
      for (int part = 0; part < Groups; part++) begin
        automatic slack_t sum = '0;
        for (int lane = 0; lane < NUM_CORES / Groups; lane++) begin
          sum += slack_t'(slack_term[part*(NUM_CORES/Groups)+lane]);
        end
        slack_part[part] <= sum;
      end
      ramp_slack_sum <= slack_part[0] + slack_part[1] + slack_part[2] + slack_part[3];
      budget_o       <= budget_of(settings.step, ramp_slack_sum);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_checks
    a_raise_not_below_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni) caps_i |=> raise_level_o[core] >= $past(
        target_level_i[core]
    ));

    a_only_under_reclaimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) caps_i && !under_i[core] |=>
      raise_level_o[core] == level_max(
        $past(slow_level_i[core]), $past(target_level_i[core])
    ));
  end

  // BAND LEVEL
  // The band floors are taken a few cycles ahead of the caps step, and the
  // proof drives the headroom and the shift freely, so these checks run in
  // simulation only.
`ifndef FORMAL
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_band_checks
    a_band_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni) caps_i && under_i[core] |=>
      raise_level_o[core] == level_max(
        level_max($past(slow_level_i[core]), $past(target_level_i[core])),
        band_level($past(usage[core]), $past(settings.headroom), $past(pstate_i[core]),
                   $past(tol_shift))
    ));
  end

  // Every usage, headroom, P-state and shift
  initial begin
    for (int usage_case = 0; usage_case <= CAP_FULL; usage_case++) begin
      for (int headroom_case = 0; headroom_case < 16; headroom_case++) begin
        for (int pstate_case = 0; pstate_case < PSTATE_STEPS; pstate_case++) begin
          for (int shift_case = 0; shift_case < ShiftSteps; shift_case++) begin
            assert (floor_level(band_floor_of(cap_t'(usage_case), 4'(headroom_case),
                                              3'(shift_case)), pstate_t'(pstate_case))
                    == band_level(cap_t'(usage_case), 4'(headroom_case), pstate_t'(pstate_case),
                                  3'(shift_case)))
            else $fatal(1, "hrt_ramp_reclaim: band floor table disagrees with the band level");
          end
        end
      end
    end
  end
`endif

  a_no_caps_while_multiplying :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    caps_i |-> !multiply_i && !count_valid && !product_valid);
`endif

endmodule
