// Rail power loop: setpoint error, budget ceiling and the trip hold on upward integration.
module hrt_rail_loop
  import hrt_pkg::*;
(
    input  logic                   clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   t0_i,
    input  logic                   sample_valid_i,    // port register
    input  logic   [CURRENT_W-1:0] sample_current_i,
    input  logic   [VOLTAGE_W-1:0] sample_voltage_i,
    input  logic                   dropout_i,
    input  power_t                 rail_power_i,
    input  logic                   withheld_i,
    input  logic                   rail_limited_i,
    input  logic                   raise_i,           // the cycle after the raise
    input  logic   [CURRENT_W-1:0] current_limit_i,
    input  logic   [CURRENT_W-1:0] margin_i,
    input  power_t                 rise_i,
    input  power_t                 budget_max_i,
    input  gain_t                  kp_i,
    input  gain_t                  ki_i,
    output power_t                 budget_o
);

  localparam int unsigned MarginWidth = CURRENT_W + 1;
  localparam int unsigned ErrorWidth = POWER_W + 1;
  localparam int unsigned CeilingWidth = POWER_W + 2;
  localparam int unsigned ErrorProductWidth = MarginWidth + VOLTAGE_W + 1;

  // Intervals from a trip raise until the loop may integrate upward again: a
  // core raised to 15 gets no grant at the next boundary and then comes down
  // CORE_RATE_LIMIT levels an interval, four intervals at the reset value.
  localparam int unsigned TripHoldIntervals = 5;
  localparam int unsigned TripAgeWidth = $clog2(TripHoldIntervals + 1);

  // ERROR
  // The setpoint sits RAIL_MARGIN under the limit. The error is the margin
  // to it in power terms, (setpoint - current) x voltage shifted into the
  // power format, and fits 21 bits.
  logic signed [      MarginWidth-1:0] margin_q;
  logic        [        VOLTAGE_W-1:0] voltage_q;
  logic                                margin_valid_q;
  logic signed [ErrorProductWidth-1:0] error_product_q;
  logic                                error_valid_q;
  logic                                start_q;
  logic signed [       ErrorWidth-1:0] loop_error_q;
  logic        [        CURRENT_W-1:0] setpoint_q;
  power_t                              clamp_q;
  logic        [     TripAgeWidth-1:0] trip_age_q;  // intervals since the last raise
  power_t                              rise_q;
  power_t                              budget_max_q;
  logic signed [       ErrorWidth-1:0] loop_error;
  logic signed [       ErrorWidth-1:0] rise_wide;
  logic signed [       ErrorWidth-1:0] ceiling_step;  // error when negative, else RAIL_RISE
  logic signed [     CeilingWidth-1:0] step_wide;
  logic signed [     CeilingWidth-1:0] headroom;  // RAIL_BUDGET_MAX - ceiling_step
  logic signed [     CeilingWidth-1:0] power_floor;  // -ceiling_step
  logic                                loop_busy;
  logic                                loop_start;
  logic                                loop_up_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setpoint_q      <= '0;
      clamp_q         <= '0;
      margin_q        <= '0;
      voltage_q       <= '0;
      margin_valid_q  <= 1'b0;
      error_product_q <= '0;
      error_valid_q   <= 1'b0;
      start_q         <= 1'b0;
      loop_error_q    <= '0;
      rise_q          <= '0;
      budget_max_q    <= '0;
    end else begin
      setpoint_q   <= (current_limit_i > margin_i) ? current_limit_i - margin_i : '0;

      // The clamp min(RAIL_BUDGET_MAX, P + ceiling_step) compares P with the
      // headroom and the floor instead of summing first, so the add and the
      // compares on the late rail power run side by side. Only the cycle
      // before the loop starts holds the power and the error of one sample.
      rise_q       <= rise_i;
      budget_max_q <= budget_max_i;
      if ($signed({2'b00, rail_power_i}) <= power_floor) begin
        clamp_q <= '0;
      end else if ($signed({2'b00, rail_power_i}) < headroom) begin
        clamp_q <= power_t'($signed({2'b00, rail_power_i}) + step_wide);
      end else begin
        clamp_q <= budget_max_q;
      end

      margin_valid_q <= sample_valid_i;
      if (sample_valid_i) begin
        margin_q  <= $signed({1'b0, setpoint_q}) - $signed({1'b0, sample_current_i});
        voltage_q <= sample_voltage_i;
      end

      error_valid_q <= margin_valid_q;
      if (margin_valid_q) begin
        error_product_q <= margin_q * $signed({1'b0, voltage_q});
      end

      start_q <= error_valid_q;
      if (error_valid_q) begin
        loop_error_q <= loop_error;
      end
    end
  end

  // CEILING
  // Over the setpoint, P plus the error is the setpoint power at the
  // sample's voltage, and the budget is clamped there at once. Integrating
  // down from full scale took the loop over a thousand intervals after reset.
  assign loop_error = ErrorWidth'(error_product_q >>> RAIL_POWER_SHIFT);
  assign rise_wide = $signed({1'b0, rise_q});
  assign ceiling_step = loop_error[ErrorWidth-1] ? loop_error : rise_wide;
  assign step_wide = $signed({ceiling_step[ErrorWidth-1], ceiling_step});
  assign headroom = $signed({2'b00, budget_max_q}) - step_wide;
  assign power_floor = -step_wide;

  // TRIP HOLD
  // Upward integration needs a rail cut by the last allocation with no
  // trip raise in this interval or the four before it. The raise arrives a
  // cycle late, so one that comes with a boundary belongs to the interval
  // before it and already counts one interval of age.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_age_q <= TripAgeWidth'(TripHoldIntervals);
    end else if (raise_i) begin
      trip_age_q <= t0_i ? TripAgeWidth'(1) : '0;
    end else if (t0_i && (trip_age_q != TripAgeWidth'(TripHoldIntervals))) begin
      trip_age_q <= trip_age_q + 1'b1;
    end
  end

  assign loop_start = start_q && !dropout_i && !loop_busy;
  assign loop_up_en = rail_limited_i && !withheld_i && !raise_i &&
                      (trip_age_q == TripAgeWidth'(TripHoldIntervals));

  hrt_pi_loop #(
      .ErrorWidth(ErrorWidth),
      .OutWidth  (POWER_W),
      .ResetOut  (POWER_MAX)
  ) u_rail_loop (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (loop_start),
      .abort_i  (1'b0),
      .error_i  (loop_error_q),
      .kp_i     (kp_i),
      .ki_i     (ki_i),
      .up_en_i  (loop_up_en),
      .out_max_i(clamp_q),
      .out_o    (budget_o),
      .busy_o   (loop_busy)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // A raise holds upward integration for the rest of the hold
  assert property (@(posedge clk_i) disable iff (!rst_ni) raise_i |=> !loop_up_en)
  else $error("hrt_rail_loop: upward integration enabled right after a trip raise");

  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_age_q <= TripAgeWidth'(
      TripHoldIntervals
  ))
  else $error("hrt_rail_loop: trip age past the hold");
`endif

endmodule
