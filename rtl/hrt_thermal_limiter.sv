// Thermal limiter: sensor capture, hotspot loops and the critical flag.
module hrt_thermal_limiter
  import hrt_pkg::*;
#(
    parameter type cfg_t   = hrt_thermal_cfg_t,
    parameter type therm_t = hrt_therm_sample_t
) (
    input  logic                               clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                               cfg_i,
    // pre_t0 and the other stage starts are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                           seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  therm_t                             therm_i,
    input  hrt_core_alloc_t [   NUM_CORES-1:0] core_alloc_i,
    input  level_t          [   NUM_CORES-1:0] guard_level_i,
    input  logic            [   NUM_CORES-1:0] live_above_i,
    output level_t          [   NUM_CORES-1:0] thermal_level_o,
    output logic                               critical_o,
    output temp_t           [NUM_HOTSPOTS-1:0] hotspot_temp_o,
    output logic            [NUM_HOTSPOTS-1:0] hotspot_invalid_o,
    output logic            [NUM_HOTSPOTS-1:0] hotspot_over_o,
    output logic            [NUM_HOTSPOTS-1:0] hotspot_guard_o,
    output logic                               done_o
);

  // FORMATS
  // The hotspot loop output is level headroom in sixteenths of a level, so
  // 240 means no throttling and 0 means level 15.
  localparam int unsigned HeadroomFrac = 4;
  localparam int unsigned HeadroomWidth = LEVEL_W + HeadroomFrac;

  typedef logic [HeadroomWidth-1:0] headroom_t;
  typedef logic signed [TEMP_W:0] temp_error_t;

  localparam headroom_t HeadroomFull = headroom_t'(LEVEL_MAX << HeadroomFrac);

  // SENSORS AND LEVELS
  logic                           idle;
  logic                           stage_start;
  logic        [NUM_HOTSPOTS-1:0] loop_start;
  temp_error_t [NUM_HOTSPOTS-1:0] loop_error;
  logic        [NUM_HOTSPOTS-1:0] loop_busy;
  headroom_t   [NUM_HOTSPOTS-1:0] headroom;

  hrt_thermal_levels #(
      .therm_t(therm_t)
  ) u_levels (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .t0_i                (seq_i.t0),
      .stage_start_i       (stage_start),
      .abort_i             (seq_i.abort),
      .sensor_enable_i     (cfg_i.sensor_enable),
      .sensor_hotspot_i    (cfg_i.sensor_hotspot),
      .temp_valid_min_i    (cfg_i.temp_valid_min),
      .temp_valid_max_i    (cfg_i.temp_valid_max),
      .temp_stale_time_i   (cfg_i.temp_stale_time),
      .critical_limit_i    (cfg_i.critical_limit),
      .thermal_limit_i     (cfg_i.thermal_limit),
      .thermal_margin_i    (cfg_i.thermal_margin),
      .hotspot_safe_level_i(cfg_i.hotspot_safe_level),
      .therm_i             (therm_i),
      .core_alloc_i        (core_alloc_i),
      .guard_level_i       (guard_level_i),
      .live_above_i        (live_above_i),
      .headroom_i          (headroom),
      .loop_busy_i         (loop_busy),
      .idle_o              (idle),
      .thermal_level_o     (thermal_level_o),
      .critical_o          (critical_o),
      .hotspot_temp_o      (hotspot_temp_o),
      .hotspot_invalid_o   (hotspot_invalid_o),
      .hotspot_over_o      (hotspot_over_o),
      .hotspot_guard_o     (hotspot_guard_o),
      .done_o              (done_o)
  );

  // HOTSPOT LOOPS
  // The start and the error are formed here rather than in u_levels, so that
  // neither block has a path from an input straight to an output.
  assign stage_start = seq_i.start[STAGE_ESTIMATE] && !seq_i.abort && idle;

  for (genvar h = 0; h < NUM_HOTSPOTS; h++) begin : g_hotspot
    assign loop_start[h] = stage_start && !hotspot_invalid_o[h];
    assign loop_error[h] = $signed({1'b0, cfg_i.thermal_limit}) - $signed({1'b0, hotspot_temp_o[h]});

    hrt_pi_loop #(
        .ErrorWidth(TEMP_W + 1),
        .OutWidth  (HeadroomWidth),
        .ResetOut  (HeadroomFull)
    ) u_hotspot_loop (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (loop_start[h]),
        .abort_i  (seq_i.abort),
        .error_i  (loop_error[h]),
        .kp_i     (cfg_i.thermal_kp),
        .ki_i     (cfg_i.thermal_ki),
        .up_en_i  (1'b1),
        .out_max_i(HeadroomFull),
        .out_o    (headroom[h]),
        .busy_o   (loop_busy[h])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_i.start[STAGE_ESTIMATE] |-> idle)
  else $error("hrt_thermal_limiter: start while the thermal stage is busy");
`endif

endmodule
