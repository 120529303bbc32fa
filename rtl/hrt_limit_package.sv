// Package averages and stage L: the PL1 and PL2 loops and the package budget.
module hrt_limit_package
  import hrt_pkg::*;
(
    input  logic                            clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            start_i,             // stage L start
    input  logic                            abort_i,
    input  power_t                          pl1_limit_i,
    input  power_t                          pl2_limit_i,
    input  power_t                          reserve_i,
    input  logic           [           3:0] pl1_shift_i,
    input  logic           [           3:0] pl2_shift_i,
    input  gain_t                           pl1_kp_i,
    input  gain_t                           pl1_ki_i,
    input  gain_t                           pl2_kp_i,
    input  gain_t                           pl2_ki_i,
    input  logic           [NUM_RAILS-1:0] rail_power_valid_i,  // power registered this cycle
    input  power_t         [NUM_RAILS-1:0] rail_power_i,
    input  logic           [NUM_RAILS-1:0] dropout_i,
    input  power_t         [NUM_RAILS-1:0] rail_estimate_i,
    input  spower_t        [NUM_RAILS-1:0] cal_step_i,
    input  power_t         [NUM_RAILS-1:0] rail_budget_i,
    input  logic                            withheld_i,
    output power_t                          package_budget_o,
    output power_t                          pl1_budget_o,
    output power_t                          pl2_budget_o,
    output power_t                          pl1_power_o,
    output power_t                          pl2_power_o,
    output logic           [           1:0] binding_o,
    output logic                            done_o
);

  // FORMATS
  localparam int unsigned ErrorWidth = POWER_W + 1;
  localparam int unsigned PackageWidth = POWER_W + $clog2(NUM_RAILS);
  localparam int unsigned EmaFrac = 16;
  localparam int unsigned EmaWidth = PackageWidth + EmaFrac + 1;
  localparam int unsigned StageCountWidth = 4;

  localparam logic [1:0] BindPl1 = 2'd0;
  localparam logic [1:0] BindPl2 = 2'd1;
  localparam logic [1:0] BindRailSum = 2'd2;

  typedef logic [PackageWidth-1:0] package_t;
  typedef logic [EmaWidth-1:0] ema_t;
  typedef logic signed [ErrorWidth-1:0] error_t;

  typedef enum logic [2:0] {
    LimIdle,
    LimCeiling,
    LimStart,
    LimLoops,
    LimCompare,
    LimSelect
  } lim_state_e;

  logic [1:0] binding_q;

  // PACKAGE AVERAGES
  logic     package_valid_q;
  package_t package_power_q;
  ema_t     pl1_state_q;
  ema_t     pl2_state_q;
  package_t package_sum;
  logic [3:0] pl1_shift_q;  // shifts of the cycle that registers the sum
  logic [3:0] pl2_shift_q;

  always_comb begin
    package_sum = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      package_sum += dropout_i[r] ? package_t'(rail_estimate_i[r]) : package_t'(rail_power_i[r]);
    end
  end

  // One update per cycle that registers any rail sample. The average keeps
  // EmaFrac fraction bits and moves by state - state/2^k + power/2^k. The
  // shifts are registered with the sum, because the path from the shift
  // inputs through the shifter and the adder was the slowest of the block.
  function automatic ema_t ema_step(ema_t state, package_t power, logic [3:0] shift);
    ema_t scaled_power;
    scaled_power = ema_t'(power) << (EmaFrac - 32'(shift));
    return state - (state >> shift) + scaled_power;
  endfunction

  function automatic power_t ema_output(logic [EmaWidth-EmaFrac-1:0] whole);
    if (|whole[EmaWidth-EmaFrac-1:POWER_W]) begin
      return POWER_MAX;
    end
    return whole[POWER_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      package_valid_q <= 1'b0;
      package_power_q <= '0;
      pl1_shift_q     <= '0;
      pl2_shift_q     <= '0;
      pl1_state_q     <= '0;
      pl2_state_q     <= '0;
    end else begin
      package_valid_q <= |rail_power_valid_i;
      if (|rail_power_valid_i) begin
        package_power_q <= package_sum;
        pl1_shift_q     <= pl1_shift_i;
        pl2_shift_q     <= pl2_shift_i;
      end
      if (package_valid_q) begin
        pl1_state_q <= ema_step(pl1_state_q, package_power_q, pl1_shift_q);
        pl2_state_q <= ema_step(pl2_state_q, package_power_q, pl2_shift_q);
      end
    end
  end

  assign pl1_power_o = ema_output(pl1_state_q[EmaWidth-1:EmaFrac]);
  assign pl2_power_o = ema_output(pl2_state_q[EmaWidth-1:EmaFrac]);

  // STAGE L
  // Both package loops add a bounded PI trim to a target and work on the
  // short-window average. The long-window average only picks the PL1 target.
  localparam int unsigned TrimShift = 2;  // trim within a quarter of the target
  localparam int unsigned RiseShift = 2;  // permitted rise, a quarter of the target
  localparam int unsigned SlewShift = 3;  // budget step, an eighth of the target
  localparam int unsigned ReleaseShift = 4;  // PL1 target released a sixteenth below
  localparam int unsigned SteadyShift = 4;  // trim learns while P moves a sixteenth at most

  lim_state_e                   state_q;
  package_t                     rail_sum_q;
  logic                         pl1_le_pl2_q;
  logic                         pl2_le_pl1_q;
  logic                         pl1_le_rail_q;
  logic                         pl2_le_rail_q;
  logic                         pl1_min_q;  // PL1 budget was a minimum at the last stage L
  power_t                       pl1_target_q;  // PL1 target of the last stage L
  power_t                       pl2_target_q;
  logic                         pl1_change_q;  // target changed at this stage L
  logic                         pl2_change_q;
  power_t                       pl1_ceiling_q;
  power_t                       pl2_ceiling_q;
  logic        [           1:0] pl1_forced_q;  // last two budgets not set by the trim
  logic        [           1:0] pl2_forced_q;
  power_t                       power_q;  // short-window average at the start
  logic                         dropout_q;  // a rail was dropped out at the start
  logic signed [   POWER_W+2:0] cal_shift_q;  // prediction moved by the last calibration
  logic signed [   POWER_W+2:0] cal_shift;
  logic                         pl1_steady_q;  // P moved little since the last stage L
  logic                         pl2_steady_q;
  power_t                       power_moved;
  logic                         pl1_up_en_q;
  logic                         pl2_up_en_q;
  logic                         pl1_settled;  // error belongs to the present budget
  logic                         pl2_settled;
  gain_t                        pl1_ki;
  gain_t                        pl2_ki;
  logic                         pl2_min_q;
  logic                         stage_start;
  logic                         loops_start;
  logic                         pl1_up_en;
  logic                         pl2_up_en;
  logic                         pl1_busy;
  logic                         pl2_busy;
  power_t                       pl1_loop_out;
  power_t                       pl2_loop_out;
  power_t                       pl1_target;
  logic                         pl1_reached;
  logic                         pl1_reached_q;  // PL1 target held since the average reached it
  error_t                       pl1_error;
  error_t                       pl2_error;
  package_t                     rail_sum;
  package_t                     minimum;
  logic        [           1:0] minimum_term;
  logic signed [PackageWidth:0] reserve_left;

  // Measured power plus one permitted rise, saturated
  function automatic power_t add_saturated(power_t value, power_t step);
    logic [POWER_W:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[POWER_W] ? POWER_MAX : sum[POWER_W-1:0];
  endfunction

  // Measured power plus the permitted rise, and no more than an eighth of the
  // target above the last budget. The second term keeps each step of an
  // approach small against the ring of the power delivery network.
  function automatic power_t ceiling_of(power_t power, power_t budget, power_t target);
    power_t rise_limit;
    power_t slew_limit;
    rise_limit = add_saturated(power, target >> RiseShift);
    slew_limit = add_saturated(budget, target >> SlewShift);
    return (rise_limit < slew_limit) ? rise_limit : slew_limit;
  endfunction

  assign stage_start = start_i && !abort_i && (state_q == LimIdle);
  assign loops_start = (state_q == LimStart);

  // Inputs are sampled in the start cycle, the ceilings are registered in
  // the next one and both loops start in the third. Target, ceiling and the
  // loops' output clamp do not fit one cycle together.

  // The PL1 target holds once the average has reached PL1 and lets go only a
  // sixteenth below it. Without the hold, power under a steady load swings
  // between the two limits as the average crosses PL1 back and forth.
  assign pl1_reached = (pl1_power_o >= pl1_limit_i)
                     || (pl1_reached_q
                         && pl1_power_o >= pl1_limit_i - (pl1_limit_i >> ReleaseShift));
  assign pl1_target  = (pl1_reached && pl1_limit_i <= pl2_limit_i)
                     ? pl1_limit_i : pl2_limit_i;
  assign pl1_error   = $signed({1'b0, pl1_target_q}) - $signed({1'b0, power_q});
  assign pl2_error   = $signed({1'b0, pl2_target_q}) - $signed({1'b0, power_q});
  // A withheld increase stops a trim from winding up, but a loop held below
  // the power the die draws may still climb back to it.
  assign pl1_up_en   = pl1_min_q && (!withheld_i || (pl1_budget_o < pl2_power_o));
  assign pl2_up_en   = pl2_min_q && (!withheld_i || (pl2_budget_o < pl2_power_o));

  // Measured power lags the budget by two intervals. After a budget set by a
  // new target or by the ceiling, the error still belongs to the budget before
  // it for two stage L, and the trim skips them, which a zero integral gain
  // does. It also holds while a rail is dropped out, because the frozen
  // estimate that stands in for the rail would otherwise steer the real power
  // by its own error. Nor does it integrate when P moved by more than a
  // sixteenth of the target since the last stage L, because until P comes to
  // rest after a load step its error is the ring of the network and the lag
  // of the estimate, not the gain. The last target stands in for the new one,
  // since a new target holds the trim anyway.
  assign power_moved = (pl2_power_o > power_q) ? pl2_power_o - power_q : power_q - pl2_power_o;
  assign pl1_settled = (pl1_forced_q == '0) && !pl1_change_q && pl1_steady_q && !dropout_q;
  assign pl2_settled = (pl2_forced_q == '0) && !pl2_change_q && pl2_steady_q && !dropout_q;
  assign pl1_ki      = pl1_settled ? pl1_ki_i : '0;
  assign pl2_ki      = pl2_settled ? pl2_ki_i : '0;

  // Stage X spends a budget by the calibrated estimate, so when stage C moves
  // the prediction at the present load the drawn power moves the other way by
  // about as much. Both trims take the sum of that move over the rails as it
  // comes, in any stage L. Otherwise the trim would learn the error that the
  // calibration is still removing, and give it back at the calibration's
  // step rate (a sixteenth of a watt a rail per interval at reset) while
  // lagging behind it.
  always_comb begin
    cal_shift = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      cal_shift += (POWER_W + 3)'(cal_step_i[r]);
    end
  end

  always_comb begin
    rail_sum = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_sum += package_t'(rail_budget_i[r]);
    end
  end

  hrt_pi_loop #(
      .ErrorWidth (ErrorWidth),
      .OutWidth   (POWER_W),
      .ResetOut   (POWER_MAX),
      .Feedforward(1'b1)
  ) u_pl1_loop (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (loops_start),
      .abort_i   (abort_i),
      .error_i   (pl1_error),
      .kp_i      (pl1_kp_i),
      .ki_i      (pl1_ki),
      .up_en_i   (pl1_up_en_q),
      .out_max_i (POWER_MAX),
      .base_i    (pl1_target_q),
      .trim_max_i(pl1_target_q >> TrimShift),
      .ceiling_i (pl1_ceiling_q),
      .shift_i   (cal_shift_q),
      .out_o     (pl1_loop_out),
      .busy_o    (pl1_busy)
  );

  hrt_pi_loop #(
      .ErrorWidth (ErrorWidth),
      .OutWidth   (POWER_W),
      .ResetOut   (POWER_MAX),
      .Feedforward(1'b1)
  ) u_pl2_loop (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (loops_start),
      .abort_i   (abort_i),
      .error_i   (pl2_error),
      .kp_i      (pl2_kp_i),
      .ki_i      (pl2_ki),
      .up_en_i   (pl2_up_en_q),
      .out_max_i (POWER_MAX),
      .base_i    (pl2_target_q),
      .trim_max_i(pl2_target_q >> TrimShift),
      .ceiling_i (pl2_ceiling_q),
      .shift_i   (cal_shift_q),
      .out_o     (pl2_loop_out),
      .busy_o    (pl2_busy)
  );

  // Minimum of the three terms, ties to the lower index
  always_comb begin
    if (pl1_le_pl2_q && pl1_le_rail_q) begin
      minimum      = package_t'(pl1_loop_out);
      minimum_term = BindPl1;
    end else if (pl2_le_rail_q) begin
      minimum      = package_t'(pl2_loop_out);
      minimum_term = BindPl2;
    end else begin
      minimum      = rail_sum_q;
      minimum_term = BindRailSum;
    end
    reserve_left = $signed({1'b0, minimum}) - $signed({1'b0, package_t'(reserve_i)});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= LimIdle;
      pl1_reached_q    <= 1'b0;
      rail_sum_q       <= '0;
      pl1_le_pl2_q     <= 1'b0;
      pl2_le_pl1_q     <= 1'b0;
      pl1_le_rail_q    <= 1'b0;
      pl2_le_rail_q    <= 1'b0;
      binding_q        <= BindPl1;
      pl1_min_q        <= 1'b1;
      pl1_target_q     <= POWER_MAX;
      pl2_target_q     <= POWER_MAX;
      pl1_change_q     <= 1'b1;
      pl2_change_q     <= 1'b1;
      pl1_ceiling_q    <= POWER_MAX;
      pl2_ceiling_q    <= POWER_MAX;
      pl1_forced_q     <= '1;
      pl2_forced_q     <= '1;
      power_q          <= '0;
      dropout_q        <= 1'b0;
      cal_shift_q      <= '0;
      pl1_steady_q     <= 1'b0;
      pl2_steady_q     <= 1'b0;
      pl1_up_en_q      <= 1'b0;
      pl2_up_en_q      <= 1'b0;
      pl2_min_q        <= 1'b1;
      pl1_budget_o     <= POWER_MAX;
      pl2_budget_o     <= POWER_MAX;
      package_budget_o <= POWER_MAX;
      done_o           <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        LimIdle: begin
          if (stage_start) begin
            rail_sum_q    <= rail_sum;
            pl1_reached_q <= pl1_reached;
            pl1_target_q  <= pl1_target;
            pl2_target_q  <= pl2_limit_i;
            pl1_change_q  <= pl1_target != pl1_target_q;
            pl2_change_q  <= pl2_limit_i != pl2_target_q;
            power_q       <= pl2_power_o;
            pl1_steady_q  <= power_moved <= (pl1_target_q >> SteadyShift);
            pl2_steady_q  <= power_moved <= (pl2_target_q >> SteadyShift);
            dropout_q     <= |dropout_i;
            cal_shift_q   <= cal_shift;
            pl1_up_en_q   <= pl1_up_en;
            pl2_up_en_q   <= pl2_up_en;
            state_q       <= LimCeiling;
          end
        end

        LimCeiling: begin
          pl1_ceiling_q <= ceiling_of(power_q, pl1_budget_o, pl1_target_q);
          pl2_ceiling_q <= ceiling_of(power_q, pl2_budget_o, pl2_target_q);
          state_q       <= LimStart;
        end

        LimStart: begin
          state_q <= LimLoops;
        end

        LimLoops: begin
          if (!pl1_busy && !pl2_busy) begin
            state_q <= LimCompare;
          end
        end

        LimCompare: begin
          pl1_le_pl2_q  <= (pl1_loop_out <= pl2_loop_out);
          pl2_le_pl1_q  <= (pl2_loop_out <= pl1_loop_out);
          pl1_le_rail_q <= (package_t'(pl1_loop_out) <= rail_sum_q);
          pl2_le_rail_q <= (package_t'(pl2_loop_out) <= rail_sum_q);
          state_q       <= LimSelect;
        end

        LimSelect: begin
          pl1_budget_o     <= pl1_loop_out;
          pl2_budget_o     <= pl2_loop_out;
          binding_q        <= minimum_term;
          pl1_min_q        <= pl1_le_pl2_q && pl1_le_rail_q;
          pl1_forced_q     <= {pl1_forced_q[0], pl1_change_q || (pl1_loop_out >= pl1_ceiling_q)};
          pl2_forced_q     <= {pl2_forced_q[0], pl2_change_q || (pl2_loop_out >= pl2_ceiling_q)};
          pl2_min_q        <= pl2_le_pl1_q && pl2_le_rail_q;
          package_budget_o <= reserve_left[PackageWidth] ? '0 : power_t'(reserve_left);
          done_o           <= 1'b1;
          state_q          <= LimIdle;
        end

        default: state_q <= LimIdle;
      endcase

      if (abort_i) begin
        state_q <= LimIdle;
        done_o  <= 1'b0;
      end
    end
  end

  assign binding_o = binding_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [StageCountWidth-1:0] stage_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_cycles_q <= '0;
    end else if (state_q == LimIdle) begin
      stage_cycles_q <= '0;
    end else if (!(&stage_cycles_q)) begin
      stage_cycles_q <= stage_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_cycles_q < StageCountWidth'(WC_LIMITS))
  else $error("hrt_limit_package: stage L over WC_LIMITS");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> state_q == LimIdle)
  else $error("hrt_limit_package: start while stage L is busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> $past(state_q) == LimSelect)
  else $error("hrt_limit_package: done without a stage");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    package_budget_o <= pl1_budget_o && package_budget_o <= pl2_budget_o)
  else $error("hrt_limit_package: package budget above a package loop");

  assert property (@(posedge clk_i) disable iff (!rst_ni) binding_q != 2'd3)
  else $error("hrt_limit_package: binding code out of range");
`endif

endmodule
