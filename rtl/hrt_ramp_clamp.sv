// Ramp clamp: boundary clamp, trip hold and delivery of the trimmed grants.
module hrt_ramp_clamp
  import hrt_pkg::*;
  import hrt_ramp_pkg::*;
(
    input  logic                      clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  settings_t                 settings_i,     // scale of the active set
    input  logic      [          2:0] tol_shift_i,
    // Only the boundary fields of the sequence are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                  seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  count_t    [NUM_CORES-1:0] issue_live_i,
    input  level_t    [NUM_CORES-1:0] slow_level_i,
    input  pstate_t   [NUM_CORES-1:0] pstate_i,
    input  level_t    [NUM_CORES-1:0] trip_level_i,
    input  level_t    [NUM_CORES-1:0] grant_i,        // stage R grants in levels
    input  step_t     [NUM_CORES-1:0] prefix_i,
    input  logic                      cut_i,          // the stage R trim cut a grant
    input  logic                      finish_i,
    input  logic                      caps_i,
    output logic                      busy_o,         // multipliers taken
    output logic                      raise_o,
    output level_t    [NUM_CORES-1:0] raise_level_o,  // zero unless raised by raise_o
    output logic                      grant_valid_o,
    output grant_t    [NUM_CORES-1:0] grant_o,
    output logic                      withheld_o
);

  localparam int unsigned Lanes = NUM_CLUSTERS;
  localparam int unsigned Groups = CORES_PER_CLUSTER;
  localparam int unsigned ClampSteps = 8;
  localparam int unsigned Digit = 4;
  localparam int unsigned DigitValues = 1 << Digit;
  localparam int unsigned Digits = (COUNT_W + Digit - 1) / Digit;

  // CONFIGURATION
  // The fields are registered on entry to keep the port out of the band
  // compare. This is exact because the active set changes only at a
  // boundary, and the clamp runs in the eight cycles before one.
  settings_t                  settings;
  logic      [           2:0] tol_shift;

  // CLAMP STEPS
  // Timing relative to the pre_t0 cycle (step 0)
  logic      [ClampSteps-1:0] clamp_step;
  logic      [           1:0] clamp_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings   <= '0;
      tol_shift  <= '0;
      clamp_step <= '0;
    end else begin
      settings   <= settings_i;
      tol_shift  <= tol_shift_i;
      clamp_step <= {clamp_step[ClampSteps-2:0], seq_i.pre_t0};
    end
  end

  always_comb begin
    clamp_group = '0;
    for (int step = 0; step < 3; step++) begin
      if (clamp_step[step]) clamp_group = 2'(step + 1);
    end
  end

  assign busy_o = |clamp_step[2:0];

  // SCALE MULTIPLES
  // Every digit multiple of the scale is registered, so the multiply is a
  // table look-up per 4-bit digit of the count and an add of five terms.
  typedef logic [RATE_SCALE_W+Digit-1:0] multiple_t;

  multiple_t [DigitValues-1:0] multiple;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiple <= '0;
    end else begin
      for (int value = 0; value < DigitValues; value++) begin
        multiple[value] <= multiple_t'(settings.scale) * multiple_t'(value);
      end
    end
  end

  // USAGE
  // Group 0 is looked up at step 0, and groups 1 to 3 from the copy of the
  // counts taken there. Boundaries are far more than three cycles apart, so
  // the step register alone picks the operand. The looked-up terms are
  // registered and added after the register, because group 0 takes its count
  // straight from the port and the add does not fit behind the port budget.
  count_t    [NUM_CORES-1:0]             live_count;
  multiple_t [    Lanes-1:0][Digits-1:0] digit_term;
  product_t  [    Lanes-1:0]             product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count <= '0;
      digit_term <= '0;
    end else begin
      if (seq_i.pre_t0) begin
        live_count <= issue_live_i;
      end
      if (seq_i.pre_t0 || busy_o) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          automatic logic [Digits*Digit-1:0] digits;
          digits = (Digits * Digit)'(busy_o ? live_count[lane*Groups+int'(clamp_group)]
                                            : issue_live_i[lane*Groups]);
          for (int digit = 0; digit < Digits; digit++) begin
            digit_term[lane][digit] <= multiple[digits[Digit*digit+:Digit]];
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic logic [ProductW-1:0] full = '0;
      for (int digit = 0; digit < Digits; digit++) begin
        full += ProductW'(digit_term[lane][digit]) << (Digit * digit);
      end
      product[lane].whole    = full[ProductW-1:RATE_SCALE_FRAC];
      product[lane].sticky   = |full[RATE_SCALE_FRAC-1:0];
      product[lane].fraction = full[RATE_SCALE_FRAC-1-:ExcessFrac];
    end
  end

  // CLAMP
  // Group g multiplies at step g and is clamped at step g + 1, so the last
  // levels are registered at step 4 and the raise reaches the actuator at t0 - 3.
  // Every core is lowered to its band reclaim level, the level stage R gives
  // an under core, so a core that keeps its rate so far reads held or under
  // in the next window.
  level_t [NUM_CORES-1:0] clamp_level;
  level_t [NUM_CORES-1:0] clamp_level_next;
  logic                   clamp_compute;
  logic   [          1:0] compute_group;
  cap_t   [    Lanes-1:0] lane_usage;
  floor_t [    Lanes-1:0] lane_floor;

  always_comb begin
    clamp_compute = |clamp_step[3:0];
    compute_group = '0;
    for (int step = 0; step < 4; step++) begin
      if (clamp_step[step]) compute_group = 2'(step);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_usage[lane] = usage_of(product[lane].whole, product[lane].sticky);
      lane_floor[lane] = band_floor_of(lane_usage[lane], settings.headroom, tol_shift);
    end
    clamp_level_next = clamp_level;
    if (clamp_compute) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic int core = lane * Groups + int'(compute_group);
        clamp_level_next[core] = level_max(slow_level_i[core],
                                           floor_level(lane_floor[lane], pstate_i[core]));
      end
    end
  end

  // CLAMP SLACK
  // A group is charged in the cycle after its clamp, from its registered
  // levels, P-states and usage. The last group goes straight into the total
  // at step 5, in time for the delivery at step 6.
  pstate_t [ Lanes-1:0] charge_pstate;
  cap_t    [ Lanes-1:0] charge_usage;
  excess_t [ Lanes-1:0] charge_excess;
  logic    [       1:0] charge_group;
  logic                 charge_valid;
  slack_t               group_slack;
  slack_t  [Groups-2:0] clamp_part;
  slack_t               clamp_slack_sum;
  step_t                clamp_budget;

  always_comb begin
    slack_t [Lanes-1:0] term;
    for (int lane = 0; lane < Lanes; lane++) begin
      term[lane] = slack_t'(charge_of(
        clamp_level[lane*Groups+int'(charge_group)],
        charge_pstate[lane],
        charge_usage[lane],
        charge_excess[lane]
      ));
    end
    group_slack = ((term[0] + term[1]) + (term[2] + term[3]))
                + ((term[4] + term[5]) + (term[6] + term[7]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_level     <= '0;
      charge_pstate   <= '0;
      charge_usage    <= '0;
      charge_excess   <= '0;
      charge_group    <= '0;
      charge_valid    <= 1'b0;
      clamp_part      <= '0;
      clamp_slack_sum <= '0;
    end else begin
      clamp_level  <= clamp_level_next;
      charge_valid <= clamp_compute;
      if (clamp_compute) begin
        charge_group <= compute_group;
        for (int lane = 0; lane < Lanes; lane++) begin
          charge_pstate[lane] <= pstate_i[lane*Groups+int'(compute_group)];
          charge_usage[lane]  <= lane_usage[lane];
          charge_excess[lane] <= excess_of(product[lane]);
        end
      end
      if (charge_valid) begin
        if (charge_group == 2'(Groups - 1)) begin
          clamp_slack_sum <= clamp_part[0] + clamp_part[1] + clamp_part[2] + group_slack;
        end else begin
          clamp_part[charge_group] <= group_slack;
        end
      end
    end
  end

  assign clamp_budget = budget_of(settings.step, clamp_slack_sum);

  // RAISE
  // Stage R may raise in the same cycle, and the unit takes the higher of
  // the two, so this side holds zero for a raise of stage R alone.
  logic clamp_raise;

  assign clamp_raise = clamp_step[3];
  assign raise_o     = clamp_raise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_level_o <= '0;
    end else if (caps_i || clamp_raise) begin
      raise_level_o <= clamp_raise ? clamp_level_next : '0;
    end
  end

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
  //
  // The trim reads copies of the stage R grants and prefixes taken a cycle
  // earlier, to keep both ports out of the trim and the slot multiply. This
  // is exact because grants are used only when stage R ended before pre_t0,
  // and no stage starts again before the boundary, so both hold still.
  logic                   pending;  // grants of the last R ready for delivery
  logic                   use_grants;
  logic                   grant_deliver;
  level_t [NUM_CORES-1:0] grant_held;
  step_t  [NUM_CORES-1:0] prefix_held;
  level_t [NUM_CORES-1:0] grant_kept;
  grant_t [NUM_CORES-1:0] grant_slots;
  logic                   grant_cut;

  assign grant_deliver = clamp_step[5];

  // Boundary trim, then each kept grant in slots at the core's slot P-state
  always_comb begin
    grant_cut = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      step_t room_left;
      room_left = (clamp_budget > prefix_held[core]) ? clamp_budget - prefix_held[core] : '0;
      if (!use_grants || tripped[core]) begin
        grant_kept[core] = '0;
      end else if (step_t'(grant_held[core]) > room_left) begin
        grant_kept[core] = level_t'(room_left);
        grant_cut = 1'b1;
      end else begin
        grant_kept[core] = grant_held[core];
      end
      grant_slots[core] = grant_t'(grant_kept[core]) * grant_t'(PSTATE_STEPS - 32'(pstate_i[core]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending       <= 1'b0;
      use_grants    <= 1'b0;
      grant_held    <= '0;
      prefix_held   <= '0;
      grant_valid_o <= 1'b0;
      grant_o       <= '0;
      withheld_o    <= 1'b0;
    end else begin
      grant_held  <= grant_i;
      prefix_held <= prefix_i;

      if (seq_i.abort || seq_i.t0) begin
        pending <= 1'b0;
      end else if (finish_i) begin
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

      if (finish_i && !seq_i.abort) begin
        withheld_o <= cut_i;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int delivered_sum;  // slots

  always_comb begin
    delivered_sum = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      delivered_sum += int'(grant_o[core]);
    end
  end

  a_delivered_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_valid_o |-> delivered_sum <= int'(PSTATE_STEPS) * int'($past(
      clamp_budget
  )));

  a_no_grants_unless_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> grant_o == '0 || $past(
      use_grants
  ));

  a_held_grants_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_deliver && use_grants |-> grant_held == grant_i && prefix_held == prefix_i);

  a_grant_before_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |=> seq_i.t0);

  // BAND LEVEL
  // The proof drives the headroom and the shift freely, and the floor table
  // is checked against the band level in stage R, so this runs in simulation
  // only.
`ifndef FORMAL
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_band_checks
    a_band_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      clamp_compute && compute_group == 2'(core % Groups) |=>
      clamp_level[core] == level_max(
        $past(slow_level_i[core]),
        band_level($past(lane_usage[core/Groups]), $past(settings.headroom),
                   $past(pstate_i[core]), $past(tol_shift))
    ));
  end
`endif
`endif

endmodule
