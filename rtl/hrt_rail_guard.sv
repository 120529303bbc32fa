// Rail current guard: regulator current prediction, shared-resource trip and rail loop.
module hrt_rail_guard
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_rail_cfg_t
) (
    input logic clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input cfg_t cfg_i,
    input logic [CURRENT_W-1:0] current_limit_i,  // this rail's limit
    input logic [VOLTAGE_W-1:0] nominal_voltage_i,
    input hrt_core_alloc_t [CORES_PER_RAIL-1:0] core_alloc_i,
    input logic t0_i,
    input logic sample_valid_i,  // port register
    input logic [CURRENT_W-1:0] sample_current_i,
    input logic [VOLTAGE_W-1:0] sample_voltage_i,
    input logic dropout_i,
    input power_t rail_power_i,
    input logic withheld_i,
    input logic rail_limited_i,
    input logic [CORES_PER_RAIL-1:0][ACTIVITY_W-1:0] activity_i,
    input level_t [CORES_PER_RAIL-1:0] guard_level_i,
    input level_t [CORES_PER_RAIL-1:0] slow_level_i,
    output level_t [CORES_PER_RAIL-1:0] trip_level_o,
    output logic [CORES_PER_RAIL-1:0] live_above_o,
    output logic trip_o,
    output logic guard_o,
    output logic [CURRENT_W-1:0] peak_o,
    output power_t budget_o
);

  localparam int unsigned FrameCycles = 32;
  localparam int unsigned PhaseWidth = $clog2(FrameCycles);
  localparam int unsigned CoreLoadWidth = ACTIVITY_W + PhaseWidth;
  localparam int unsigned ExcessWidth = 24;

  // MODEL AND LOOK-AHEAD
  logic        [CORES_PER_RAIL-1:0][CoreLoadWidth-1:0] core_load;
  logic signed [     CURRENT_W+9:0]                    forecast_peak;
  logic signed [   ExcessWidth-1:0]                    forecast_excess;

  hrt_rail_model #(
      .FrameCycles(FrameCycles),
      .PhaseWidth (PhaseWidth),
      .ExcessWidth(ExcessWidth)
  ) u_model (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .activity_i       (activity_i),
      .sample_valid_i   (sample_valid_i),
      .sample_current_i (sample_current_i),
      .current_limit_i  (current_limit_i),
      .nominal_voltage_i(nominal_voltage_i),
      .load_gain_i      (cfg_i.rail_load_gain),
      .load_offset_i    (cfg_i.rail_load_offset),
      .model_a_i        (cfg_i.rail_model_a),
      .model_b_i        (cfg_i.rail_model_b),
      .ahead_a_i        (cfg_i.rail_ahead_a),
      .ahead_b_i        (cfg_i.rail_ahead_b),
      .ahead_shift_i    (cfg_i.rail_ahead_shift),
      .correct_shift_i  (cfg_i.rail_correct_shift),
      .bias_shift_i     (cfg_i.rail_bias_shift),
      .core_load_o      (core_load),
      .forecast_peak_o  (forecast_peak),
      .forecast_excess_o(forecast_excess),
      .peak_o           (peak_o)
  );

  // RANKING AND TRIP
  hrt_rail_rank #(
      .FrameCycles(FrameCycles),
      .PhaseWidth (PhaseWidth),
      .ExcessWidth(ExcessWidth)
  ) u_rank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_load_i      (core_load),
      .core_alloc_i     (core_alloc_i),
      .guard_level_i    (guard_level_i),
      .slow_level_i     (slow_level_i),
      .sample_valid_i   (sample_valid_i),
      .sample_current_i (sample_current_i),
      .current_limit_i  (current_limit_i),
      .nominal_voltage_i(nominal_voltage_i),
      .load_gain_i      (cfg_i.rail_load_gain),
      .load_offset_i    (cfg_i.rail_load_offset),
      .trip_level_i     (cfg_i.trip_level),
      .trip_step_i      (cfg_i.trip_step),
      .forecast_peak_i  (forecast_peak),
      .forecast_excess_i(forecast_excess),
      .trip_level_o     (trip_level_o),
      .live_above_o     (live_above_o),
      .trip_o           (trip_o),
      .guard_o          (guard_o)
  );

  // RAIL LOOP
  hrt_rail_loop u_loop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .t0_i            (t0_i),
      .sample_valid_i  (sample_valid_i),
      .sample_current_i(sample_current_i),
      .sample_voltage_i(sample_voltage_i),
      .dropout_i       (dropout_i),
      .rail_power_i    (rail_power_i),
      .withheld_i      (withheld_i),
      .rail_limited_i  (rail_limited_i),
      .raise_i         (trip_o),
      .current_limit_i (current_limit_i),
      .margin_i        (cfg_i.rail_margin),
      .rise_i          (cfg_i.rail_rise),
      .budget_max_i    (cfg_i.rail_budget_max),
      .kp_i            (cfg_i.rail_kp),
      .ki_i            (cfg_i.rail_ki),
      .budget_o        (budget_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_o |=> !trip_o)
  else $error("hrt_rail_guard: trip pulse longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_o |-> trip_o)
  else $error("hrt_rail_guard: guard break without a trip");
`endif

endmodule
