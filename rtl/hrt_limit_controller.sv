// Rail and package limit loops with the rail current trip.
module hrt_limit_controller
  import hrt_pkg::*;
#(
    parameter type rail_cfg_t  = hrt_rail_cfg_t,
    parameter type vr_sample_t = hrt_vr_sample_t
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  power_t                                              pl1_limit_i,
    input  power_t                                              pl2_limit_i,
    input  power_t                                              reserve_i,
    input  logic            [          3:0]                     pl1_shift_i,
    input  logic            [          3:0]                     pl2_shift_i,
    input  gain_t                                               pl1_kp_i,
    input  gain_t                                               pl1_ki_i,
    input  gain_t                                               pl2_kp_i,
    input  gain_t                                               pl2_ki_i,
    input  logic            [NUM_RAILS-1:0][     CURRENT_W-1:0] rail_current_limit_i,
    input  logic            [          7:0]                     dropout_timeout_i,
    input  logic            [VOLTAGE_W-1:0]                     rail_nominal_voltage_i,
    input  rail_cfg_t                                           rail_cfg_i,
    // pre_t0 is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                                            seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vr_sample_t      [NUM_RAILS-1:0]                     vr_i,
    input  power_t          [NUM_RAILS-1:0]                     rail_estimate_i,
    input  spower_t         [NUM_RAILS-1:0]                     cal_step_i,
    input  logic                                                withheld_i,
    input  logic            [NUM_RAILS-1:0]                     rail_limited_i,
    input  hrt_core_alloc_t [NUM_CORES-1:0]                     core_alloc_i,
    input  level_t          [NUM_CORES-1:0]                     guard_level_i,
    input  level_t          [NUM_CORES-1:0]                     slow_level_i,
    input  logic            [NUM_CORES-1:0][    ACTIVITY_W-1:0] activity_i,
    output level_t          [NUM_CORES-1:0]                     trip_level_o,
    output logic            [NUM_CORES-1:0]                     live_above_o,
    output power_t                                              package_budget_o,
    output power_t                                              pl1_budget_o,
    output power_t                                              pl2_budget_o,
    output power_t          [NUM_RAILS-1:0]                     rail_budget_o,
    output power_t                                              pl1_power_o,
    output power_t                                              pl2_power_o,
    output power_t          [NUM_RAILS-1:0]                     rail_power_o,
    output logic            [NUM_RAILS-1:0][     VOLTAGE_W-1:0] rail_voltage_o,
    output logic            [NUM_RAILS-1:0][ RAIL_ENERGY_W-1:0] rail_energy_o,
    output logic            [NUM_RAILS-1:0][SAMPLE_COUNT_W-1:0] rail_samples_o,
    output logic            [NUM_RAILS-1:0]                     rail_dropped_o,
    output logic            [NUM_RAILS-1:0]                     dropout_o,
    output logic            [NUM_RAILS-1:0]                     rail_trip_o,
    output logic            [NUM_RAILS-1:0]                     rail_guard_o,
    output logic            [          1:0]                     binding_o,
    output logic                                                done_o
);

  logic       [NUM_RAILS-1:0] rail_power_valid;
  vr_sample_t [NUM_RAILS-1:0] sample;  // port registers

  // PER-RAIL SAMPLE PATH AND RAIL GUARDS
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    localparam int unsigned FirstCore = r * CORES_PER_RAIL;

    hrt_limit_sample #(
        .vr_sample_t(vr_sample_t)
    ) u_sample (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .t0_i             (seq_i.t0),
        .dropout_timeout_i(dropout_timeout_i),
        .vr_i             (vr_i[r]),
        .sample_o         (sample[r]),
        .power_valid_o    (rail_power_valid[r]),
        .rail_power_o     (rail_power_o[r]),
        .rail_voltage_o   (rail_voltage_o[r]),
        .rail_energy_o    (rail_energy_o[r]),
        .rail_samples_o   (rail_samples_o[r]),
        .rail_dropped_o   (rail_dropped_o[r]),
        .dropout_o        (dropout_o[r])
    );

    /* verilator lint_off PINCONNECTEMPTY */
    hrt_rail_guard #(
        .cfg_t(rail_cfg_t)
    ) u_rail_guard (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cfg_i            (rail_cfg_i),
        .current_limit_i  (rail_current_limit_i[r]),
        .nominal_voltage_i(rail_nominal_voltage_i),
        .core_alloc_i     (core_alloc_i[FirstCore+:CORES_PER_RAIL]),
        .t0_i             (seq_i.t0),
        .sample_valid_i   (sample[r].valid),
        .sample_current_i (sample[r].current),
        .sample_voltage_i (sample[r].voltage),
        .dropout_i        (dropout_o[r]),
        .rail_power_i     (rail_power_o[r]),
        .withheld_i       (withheld_i),
        .rail_limited_i   (rail_limited_i[r]),
        .activity_i       (activity_i[FirstCore+:CORES_PER_RAIL]),
        .guard_level_i    (guard_level_i[FirstCore+:CORES_PER_RAIL]),
        .slow_level_i     (slow_level_i[FirstCore+:CORES_PER_RAIL]),
        .trip_level_o     (trip_level_o[FirstCore+:CORES_PER_RAIL]),
        .live_above_o     (live_above_o[FirstCore+:CORES_PER_RAIL]),
        .trip_o           (rail_trip_o[r]),
        .guard_o          (rail_guard_o[r]),
        .peak_o           (),
        .budget_o         (rail_budget_o[r])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // PACKAGE AVERAGES AND STAGE L
  hrt_limit_package u_package (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (seq_i.start[STAGE_LIMITS]),
      .abort_i           (seq_i.abort),
      .pl1_limit_i       (pl1_limit_i),
      .pl2_limit_i       (pl2_limit_i),
      .reserve_i         (reserve_i),
      .pl1_shift_i       (pl1_shift_i),
      .pl2_shift_i       (pl2_shift_i),
      .pl1_kp_i          (pl1_kp_i),
      .pl1_ki_i          (pl1_ki_i),
      .pl2_kp_i          (pl2_kp_i),
      .pl2_ki_i          (pl2_ki_i),
      .rail_power_valid_i(rail_power_valid),
      .rail_power_i      (rail_power_o),
      .dropout_i         (dropout_o),
      .rail_estimate_i   (rail_estimate_i),
      .cal_step_i        (cal_step_i),
      .rail_budget_i     (rail_budget_o),
      .withheld_i        (withheld_i),
      .package_budget_o  (package_budget_o),
      .pl1_budget_o      (pl1_budget_o),
      .pl2_budget_o      (pl2_budget_o),
      .pl1_power_o       (pl1_power_o),
      .pl2_power_o       (pl2_power_o),
      .binding_o         (binding_o),
      .done_o            (done_o)
  );

endmodule
