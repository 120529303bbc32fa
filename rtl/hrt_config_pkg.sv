// Reset values of the configuration, shared by its registers and layout slices.
package hrt_config_pkg;
  import hrt_pkg::*;

  // RESET VALUES
  localparam int unsigned WdReset[NUM_STAGES] = '{96, 20, 16, 200, 40, 80};

  function automatic hrt_cfg_t reset_config();
    hrt_cfg_t settings;
    settings                    = '0;
    settings.sequencer.interval = interval_t'(INTERVAL_MIN);
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      settings.sequencer.wd_limit[s] = WD_LIMIT_W'(WdReset[s]);
    end
    settings.droop.droop_th1        = 8'd96;
    settings.droop.droop_th2        = 8'd64;
    settings.droop.droop_hyst1      = 8'd8;
    settings.droop.droop_hyst2      = 8'd8;
    settings.droop.droop_hold       = 8'd255;
    settings.actuator.droop_level   = 4'd8;
    settings.droop.code_valid_min   = 8'd16;
    settings.droop.code_valid_max   = 8'd250;
    settings.droop.fault_time       = 16'd1024;
    settings.droop.stuck_time       = 16'd4096;
    settings.droop.fault_clear_time = 16'd1024;
    settings.actuator.fault_level   = 4'd12;

    // 16 / (3 x 512) with 20 fraction bits, rounded
    settings.ramp.rate_scale            = 16'd10923;
    settings.estimator.cap_tol_shift    = 3'd3;
    settings.estimator.fill_runs        = FILL_RUNS_W'(4);
    // Nominal die: each event's power in tenths of a watt at 0.85 V
    settings.estimator.blame_weight[0]  = 4'd11;
    settings.estimator.blame_weight[1]  = 4'd3;
    settings.estimator.blame_weight[2]  = 4'd6;
    settings.estimator.blame_weight[3]  = 4'd5;
    settings.estimator.blame_weight[4]  = 4'd9;
    settings.estimator.blame_weight[5]  = 4'd9;
    settings.estimator.blame_weight[6]  = 4'd9;
    settings.estimator.blame_weight[7]  = 4'd9;
    settings.estimator.blame_weight[8]  = 4'd2;
    settings.estimator.blame_weight[9]  = 4'd7;
    settings.estimator.blame_weight[10] = 4'd13;
    settings.estimator.blame_weight[11] = 4'd8;
    settings.estimator.blame_weight[12] = 4'd6;
    settings.estimator.blame_weight[13] = 4'd10;
    settings.estimator.blame_weight[14] = 4'd3;
    settings.estimator.blame_weight[15] = 4'd1;
    settings.estimator.leak_v_shift     = 4'd8;
    settings.estimator.leak_t_shift     = 4'd8;

    settings.calibration.cal_gain_min    = 16'h2000;
    settings.calibration.cal_gain_max    = 16'h8000;
    settings.calibration.cal_gain_step   = 16'h0040;
    settings.calibration.cal_offset_max  = 20'h01000;
    settings.calibration.cal_offset_step = 20'h00010;
    settings.calibration.cal_settle      = 4'd5;

    settings.limit.pl1_limit            = POWER_MAX;
    settings.limit.pl2_limit            = POWER_MAX;
    settings.limit.pl1_shift            = 4'd8;
    settings.limit.pl2_shift            = 4'd5;
    settings.limit.pl1_kp               = 16'h0000;
    settings.limit.pl1_ki               = 16'h0400;
    settings.limit.pl2_kp               = 16'h0000;
    settings.limit.pl2_ki               = 16'h0400;
    settings.limit.rail_current_limit   = {NUM_RAILS{CURRENT_W'(8000)}};  // 125 A
    settings.rail.rail_kp               = 16'h0100;
    settings.rail.rail_ki               = 16'h0080;
    settings.rail.rail_budget_max       = power_t'(27203);  // 125 A at 0.85 V
    settings.rail.trip_level            = 4'd10;
    settings.rail.trip_step             = 4'd2;
    settings.limit.dropout_timeout      = 8'd192;
    settings.rail.rail_margin           = CURRENT_W'(800);  // 12.5 A
    settings.limit.rail_nominal_voltage = VOLTAGE_W'(12'h6CD);  // 0.85 V
    // Nominal rail: a 2,000-cycle ring with damping 0.3, 0.1 W at 0.85 V per
    // unit of activity and 5.65 A of leakage
    settings.rail.rail_model_a = 16'd662;
    settings.rail.rail_model_b = 16'd3953;
    settings.rail.rail_ahead_a = 16'd10597;
    settings.rail.rail_ahead_b = 16'd15812;
    settings.rail.rail_ahead_shift = 2'd2;
    settings.rail.rail_load_gain = 16'd1928;
    settings.rail.rail_load_offset = CURRENT_W'(361);
    settings.rail.rail_correct_shift = 3'd0;
    settings.rail.rail_bias_shift = 3'd2;
    settings.rail.rail_rise = power_t'(6800);

    for (int unsigned i = 0; i < NUM_SENSORS; i++) begin
      settings.thermal.sensor_hotspot[i] = HOTSPOT_IDX_W'(i / 5);
    end
    settings.thermal.sensor_enable      = '1;
    settings.thermal.temp_valid_min     = 12'h010;
    settings.thermal.temp_valid_max     = 12'hFF0;
    settings.thermal.temp_stale_time    = 16'd4096;
    settings.thermal.thermal_limit      = 12'h5F0;
    settings.thermal.thermal_margin     = 12'h050;
    settings.thermal.critical_limit     = 12'h6E0;
    settings.thermal.thermal_kp         = 16'h0400;
    settings.thermal.thermal_ki         = 16'h0100;
    settings.thermal.hotspot_safe_level = 4'd8;
    settings.actuator.emergency_level   = 4'd15;

    settings.partition.part_enable = 8'h01;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      settings.partition.part_weight[p] = 8'd16;
      settings.partition.part_cap[p]    = POWER_MAX;
      settings.ramp.part_allowance[p]   = 8'd128;
    end

    settings.ramp.ramp_step                 = 10'd128;
    settings.ramp.ramp_headroom             = 4'd1;
    settings.ramp.core_rate_limit           = 4'd4;
    settings.actuator.stagger               = 8'd1;
    settings.ramp.blame_count               = 4'd4;
    settings.ramp.blame_intervals           = 4'd8;
    settings.ramp.penalty_shift             = 2'd1;
    settings.ramp.penalty_intervals         = 8'd16;
    settings.actuator.pstate_level          = 4'd12;
    settings.actuator.pstate_down_intervals = 4'd4;
    settings.actuator.pstate_up_intervals   = 4'd4;
    settings.actuator.pstate_timeout        = 16'd1024;
    return settings;
  endfunction

endpackage
