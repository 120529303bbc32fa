// Shadow set of the configuration, written by the APB port and read back as words.
module hrt_config_shadow
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_cfg_t,
    parameter cfg_t Reset = cfg_t'('0),
    parameter int unsigned ShadowWords = 354,
    parameter int unsigned IndexW = $clog2(ShadowWords)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   write_i,   // accepted shadow write
    input  logic [     IndexW-1:0]                 index_i,   // word index from 0x0100
    input  logic [ APB_DATA_W-1:0]                 wdata_i,
    input  logic [ APB_STRB_W-1:0]                 strb_i,
    output cfg_t                                   shadow_o,
    output logic [ShadowWords-1:0][APB_DATA_W-1:0] words_o
);

  // REGISTER OFFSETS
  localparam int unsigned ShadowBase = 'h0100;

  function automatic int unsigned word_of(int unsigned offset);
    return (offset - ShadowBase) >> 2;
  endfunction

  localparam int unsigned Interval = word_of('h0100);
  localparam int unsigned WdLimit = word_of('h0104);
  localparam int unsigned DroopTh1 = word_of('h011C);
  localparam int unsigned DroopTh2 = word_of('h0120);
  localparam int unsigned DroopHyst1 = word_of('h0124);
  localparam int unsigned DroopHyst2 = word_of('h0128);
  localparam int unsigned DroopHold = word_of('h012C);
  localparam int unsigned DroopLevel = word_of('h0130);
  localparam int unsigned CodeValidMin = word_of('h0134);
  localparam int unsigned CodeValidMax = word_of('h0138);
  localparam int unsigned FaultTime = word_of('h013C);
  localparam int unsigned StuckTime = word_of('h0140);
  localparam int unsigned FaultClearTime = word_of('h0144);
  localparam int unsigned FaultLevel = word_of('h0148);
  localparam int unsigned EstOffset = word_of('h014C);
  localparam int unsigned EstScale = word_of('h018C);
  localparam int unsigned EstWeight = word_of('h01CC);
  localparam int unsigned EstBias = word_of('h020C);
  localparam int unsigned RateScale = word_of('h0210);
  localparam int unsigned IssueEvent = word_of('h0214);
  localparam int unsigned CapTolShift = word_of('h0218);
  localparam int unsigned BlameWeight = word_of('h021C);
  localparam int unsigned LeakTable = word_of('h025C);
  localparam int unsigned LeakVBase = word_of('h035C);
  localparam int unsigned LeakVShift = word_of('h0360);
  localparam int unsigned LeakTBase = word_of('h0364);
  localparam int unsigned LeakTShift = word_of('h0368);
  localparam int unsigned CalGainMin = word_of('h036C);
  localparam int unsigned CalGainMax = word_of('h0370);
  localparam int unsigned CalGainStep = word_of('h0374);
  localparam int unsigned CalOffsetMax = word_of('h0378);
  localparam int unsigned CalOffsetStep = word_of('h037C);
  localparam int unsigned Pl1Limit = word_of('h0380);
  localparam int unsigned Pl2Limit = word_of('h0384);
  localparam int unsigned Reserve = word_of('h0388);
  localparam int unsigned Pl1Shift = word_of('h038C);
  localparam int unsigned Pl2Shift = word_of('h0390);
  localparam int unsigned Pl1Kp = word_of('h0394);
  localparam int unsigned Pl1Ki = word_of('h0398);
  localparam int unsigned Pl2Kp = word_of('h039C);
  localparam int unsigned Pl2Ki = word_of('h03A0);
  localparam int unsigned RailCurrentLimit = word_of('h03A4);
  localparam int unsigned RailKp = word_of('h03B4);
  localparam int unsigned RailKi = word_of('h03B8);
  localparam int unsigned RailBudgetMax = word_of('h03BC);
  localparam int unsigned TripLevel = word_of('h03C0);
  localparam int unsigned TripStep = word_of('h03C4);
  localparam int unsigned DropoutTimeout = word_of('h03C8);
  localparam int unsigned SensorHotspot = word_of('h03CC);
  localparam int unsigned SensorEnable = word_of('h046C);
  localparam int unsigned TempValidMin = word_of('h0474);
  localparam int unsigned TempValidMax = word_of('h0478);
  localparam int unsigned TempStaleTime = word_of('h047C);
  localparam int unsigned ThermalLimit = word_of('h0480);
  localparam int unsigned ThermalMargin = word_of('h0484);
  localparam int unsigned CriticalLimit = word_of('h0488);
  localparam int unsigned ThermalKp = word_of('h048C);
  localparam int unsigned ThermalKi = word_of('h0490);
  localparam int unsigned HotspotSafeLevel = word_of('h0494);
  localparam int unsigned EmergencyLevel = word_of('h0498);
  localparam int unsigned CorePart = word_of('h049C);
  localparam int unsigned PartEnable = word_of('h051C);
  localparam int unsigned PartWeight = word_of('h0520);
  localparam int unsigned PartMin = word_of('h0540);
  localparam int unsigned PartCap = word_of('h0560);
  localparam int unsigned PartAllowance = word_of('h0580);
  localparam int unsigned RampStep = word_of('h05A0);
  localparam int unsigned RampHeadroom = word_of('h05A4);
  localparam int unsigned CoreRateLimit = word_of('h05A8);
  localparam int unsigned Stagger = word_of('h05AC);
  localparam int unsigned BlameCount = word_of('h05B0);
  localparam int unsigned BlameIntervals = word_of('h05B4);
  localparam int unsigned PenaltyShift = word_of('h05B8);
  localparam int unsigned PenaltyIntervals = word_of('h05BC);
  localparam int unsigned PstateTarget = word_of('h05C0);
  localparam int unsigned PstateLevel = word_of('h0640);
  localparam int unsigned PstateDownIntervals = word_of('h0644);
  localparam int unsigned PstateUpIntervals = word_of('h0648);
  localparam int unsigned PstateTimeout = word_of('h064C);
  localparam int unsigned RailMargin = word_of('h0650);
  localparam int unsigned RailNominalVoltage = word_of('h0654);
  localparam int unsigned RailModelA = word_of('h0658);
  localparam int unsigned RailModelB = word_of('h065C);
  localparam int unsigned RailAheadA = word_of('h0660);
  localparam int unsigned RailAheadB = word_of('h0664);
  localparam int unsigned RailAheadShift = word_of('h0668);
  localparam int unsigned RailLoadGain = word_of('h066C);
  localparam int unsigned RailLoadOffset = word_of('h0670);
  localparam int unsigned RailCorrectShift = word_of('h0674);
  localparam int unsigned RailBiasShift = word_of('h0678);
  localparam int unsigned RailRise = word_of('h067C);
  localparam int unsigned CalSettle = word_of('h0680);
  localparam int unsigned FillRuns = word_of('h0684);

  if (FillRuns != ShadowWords - 1) begin : g_map_size_check
    $error("hrt_config_shadow: ShadowWords does not match the register map");
  end

  localparam int unsigned LeakEntries = LEAK_POINTS * LEAK_POINTS;
  localparam int unsigned LowSensors = 32;
  localparam int unsigned HighSensors = NUM_SENSORS - LowSensors;

  // WRITE DECODE
  cfg_t shadow;

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] previous);
    logic [APB_DATA_W-1:0] result;
    result = previous;
    for (int unsigned b = 0; b < APB_STRB_W; b++) begin
      if (strb_i[b]) begin
        result[8*b+:8] = wdata_i[8*b+:8];
      end
    end
    return result;
  endfunction

  function automatic logic hit(int unsigned word);
    return write_i && (32'(index_i) == word);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow <= Reset;
    end else if (write_i) begin
      // Sequencer
      if (hit(Interval)) begin
        shadow.sequencer.interval <= interval_t'(merge(32'(shadow.sequencer.interval)));
      end
      for (int unsigned s = 0; s < NUM_STAGES; s++) begin
        if (hit(WdLimit + s)) begin
          shadow.sequencer.wd_limit[s] <= WD_LIMIT_W'(merge(32'(shadow.sequencer.wd_limit[s])));
        end
      end

      // Droop agents
      if (hit(DroopTh1)) shadow.droop.droop_th1 <= CODE_W'(merge(32'(shadow.droop.droop_th1)));
      if (hit(DroopTh2)) shadow.droop.droop_th2 <= CODE_W'(merge(32'(shadow.droop.droop_th2)));
      if (hit(DroopHyst1)) begin
        shadow.droop.droop_hyst1 <= CODE_W'(merge(32'(shadow.droop.droop_hyst1)));
      end
      if (hit(DroopHyst2)) begin
        shadow.droop.droop_hyst2 <= CODE_W'(merge(32'(shadow.droop.droop_hyst2)));
      end
      if (hit(DroopHold)) shadow.droop.droop_hold <= 8'(merge(32'(shadow.droop.droop_hold)));
      if (hit(DroopLevel)) begin
        shadow.actuator.droop_level <= level_t'(merge(32'(shadow.actuator.droop_level)));
      end
      if (hit(CodeValidMin)) begin
        shadow.droop.code_valid_min <= CODE_W'(merge(32'(shadow.droop.code_valid_min)));
      end
      if (hit(CodeValidMax)) begin
        shadow.droop.code_valid_max <= CODE_W'(merge(32'(shadow.droop.code_valid_max)));
      end
      if (hit(FaultTime)) shadow.droop.fault_time <= 16'(merge(32'(shadow.droop.fault_time)));
      if (hit(StuckTime)) shadow.droop.stuck_time <= 16'(merge(32'(shadow.droop.stuck_time)));
      if (hit(FaultClearTime)) begin
        shadow.droop.fault_clear_time <= 16'(merge(32'(shadow.droop.fault_clear_time)));
      end
      if (hit(FaultLevel)) begin
        shadow.actuator.fault_level <= level_t'(merge(32'(shadow.actuator.fault_level)));
      end

      // Estimator
      for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
        if (hit(EstOffset + e)) begin
          shadow.model.est_offset[e] <= COUNT_W'(merge(32'(shadow.model.est_offset[e])));
        end
        if (hit(EstScale + e)) begin
          shadow.model.est_scale[e] <= EST_SCALE_W'(merge(32'(shadow.model.est_scale[e])));
        end
        if (hit(EstWeight + e)) begin
          shadow.model.est_weight[e] <= EST_WEIGHT_W'(merge(32'(shadow.model.est_weight[e])));
        end
        if (hit(BlameWeight + e)) begin
          shadow.estimator.blame_weight[e] <=
              BLAME_WEIGHT_W'(merge(32'(shadow.estimator.blame_weight[e])));
        end
      end
      if (hit(EstBias)) shadow.model.est_bias <= EST_BIAS_W'(merge(32'(shadow.model.est_bias)));
      if (hit(RateScale)) begin
        shadow.ramp.rate_scale <= RATE_SCALE_W'(merge(32'(shadow.ramp.rate_scale)));
      end
      if (hit(IssueEvent)) begin
        shadow.estimator.issue_event <= EVENT_IDX_W'(merge(32'(shadow.estimator.issue_event)));
      end
      if (hit(CapTolShift)) begin
        shadow.estimator.cap_tol_shift <= 3'(merge(32'(shadow.estimator.cap_tol_shift)));
      end
      if (hit(FillRuns)) begin
        shadow.estimator.fill_runs <= FILL_RUNS_W'(merge(32'(shadow.estimator.fill_runs)));
      end
      for (int unsigned e = 0; e < LeakEntries; e++) begin
        if (hit(LeakTable + e)) begin
          shadow.estimator.leak_table[e/LEAK_POINTS][e%LEAK_POINTS] <=
              POWER_W'(merge(32'(shadow.estimator.leak_table[e/LEAK_POINTS][e%LEAK_POINTS])));
        end
      end
      if (hit(LeakVBase)) begin
        shadow.estimator.leak_v_base <= VOLTAGE_W'(merge(32'(shadow.estimator.leak_v_base)));
      end
      if (hit(LeakVShift)) begin
        shadow.estimator.leak_v_shift <= LEAK_SHIFT_W'(merge(32'(shadow.estimator.leak_v_shift)));
      end
      if (hit(LeakTBase)) begin
        shadow.estimator.leak_t_base <= temp_t'(merge(32'(shadow.estimator.leak_t_base)));
      end
      if (hit(LeakTShift)) begin
        shadow.estimator.leak_t_shift <= LEAK_SHIFT_W'(merge(32'(shadow.estimator.leak_t_shift)));
      end

      // Calibration
      if (hit(CalGainMin)) begin
        shadow.calibration.cal_gain_min <= gain_t'(merge(32'(shadow.calibration.cal_gain_min)));
      end
      if (hit(CalGainMax)) begin
        shadow.calibration.cal_gain_max <= gain_t'(merge(32'(shadow.calibration.cal_gain_max)));
      end
      if (hit(CalGainStep)) begin
        shadow.calibration.cal_gain_step <= gain_t'(merge(32'(shadow.calibration.cal_gain_step)));
      end
      if (hit(CalOffsetMax)) begin
        shadow.calibration.cal_offset_max <=
            power_t'(merge(32'(shadow.calibration.cal_offset_max)));
      end
      if (hit(CalOffsetStep)) begin
        shadow.calibration.cal_offset_step <=
            power_t'(merge(32'(shadow.calibration.cal_offset_step)));
      end
      if (hit(CalSettle)) begin
        shadow.calibration.cal_settle <= CAL_SETTLE_W'(merge(32'(shadow.calibration.cal_settle)));
      end

      // Limits
      if (hit(Pl1Limit)) shadow.limit.pl1_limit <= power_t'(merge(32'(shadow.limit.pl1_limit)));
      if (hit(Pl2Limit)) shadow.limit.pl2_limit <= power_t'(merge(32'(shadow.limit.pl2_limit)));
      if (hit(Reserve)) shadow.limit.reserve <= power_t'(merge(32'(shadow.limit.reserve)));
      if (hit(Pl1Shift)) shadow.limit.pl1_shift <= 4'(merge(32'(shadow.limit.pl1_shift)));
      if (hit(Pl2Shift)) shadow.limit.pl2_shift <= 4'(merge(32'(shadow.limit.pl2_shift)));
      if (hit(Pl1Kp)) shadow.limit.pl1_kp <= gain_t'(merge(32'(shadow.limit.pl1_kp)));
      if (hit(Pl1Ki)) shadow.limit.pl1_ki <= gain_t'(merge(32'(shadow.limit.pl1_ki)));
      if (hit(Pl2Kp)) shadow.limit.pl2_kp <= gain_t'(merge(32'(shadow.limit.pl2_kp)));
      if (hit(Pl2Ki)) shadow.limit.pl2_ki <= gain_t'(merge(32'(shadow.limit.pl2_ki)));
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        if (hit(RailCurrentLimit + r)) begin
          shadow.limit.rail_current_limit[r] <=
              CURRENT_W'(merge(32'(shadow.limit.rail_current_limit[r])));
        end
      end
      if (hit(RailKp)) shadow.rail.rail_kp <= gain_t'(merge(32'(shadow.rail.rail_kp)));
      if (hit(RailKi)) shadow.rail.rail_ki <= gain_t'(merge(32'(shadow.rail.rail_ki)));
      if (hit(RailBudgetMax)) begin
        shadow.rail.rail_budget_max <= power_t'(merge(32'(shadow.rail.rail_budget_max)));
      end
      if (hit(TripLevel)) shadow.rail.trip_level <= level_t'(merge(32'(shadow.rail.trip_level)));
      if (hit(TripStep)) shadow.rail.trip_step <= level_t'(merge(32'(shadow.rail.trip_step)));
      if (hit(DropoutTimeout)) begin
        shadow.limit.dropout_timeout <= 8'(merge(32'(shadow.limit.dropout_timeout)));
      end
      if (hit(RailMargin)) begin
        shadow.rail.rail_margin <= CURRENT_W'(merge(32'(shadow.rail.rail_margin)));
      end
      if (hit(RailNominalVoltage)) begin
        shadow.limit.rail_nominal_voltage <=
            VOLTAGE_W'(merge(32'(shadow.limit.rail_nominal_voltage)));
      end
      if (hit(RailModelA)) shadow.rail.rail_model_a <= 16'(merge(32'(shadow.rail.rail_model_a)));
      if (hit(RailModelB)) shadow.rail.rail_model_b <= 16'(merge(32'(shadow.rail.rail_model_b)));
      if (hit(RailAheadA)) shadow.rail.rail_ahead_a <= 16'(merge(32'(shadow.rail.rail_ahead_a)));
      if (hit(RailAheadB)) shadow.rail.rail_ahead_b <= 16'(merge(32'(shadow.rail.rail_ahead_b)));
      if (hit(RailAheadShift)) begin
        shadow.rail.rail_ahead_shift <= 2'(merge(32'(shadow.rail.rail_ahead_shift)));
      end
      if (hit(RailLoadGain)) begin
        shadow.rail.rail_load_gain <= 16'(merge(32'(shadow.rail.rail_load_gain)));
      end
      if (hit(RailLoadOffset)) begin
        shadow.rail.rail_load_offset <= 16'(merge(32'(shadow.rail.rail_load_offset)));
      end
      if (hit(RailCorrectShift)) begin
        shadow.rail.rail_correct_shift <= 3'(merge(32'(shadow.rail.rail_correct_shift)));
      end
      if (hit(RailBiasShift)) begin
        shadow.rail.rail_bias_shift <= 3'(merge(32'(shadow.rail.rail_bias_shift)));
      end
      if (hit(RailRise)) shadow.rail.rail_rise <= power_t'(merge(32'(shadow.rail.rail_rise)));

      // Thermal
      for (int unsigned i = 0; i < NUM_SENSORS; i++) begin
        if (hit(SensorHotspot + i)) begin
          shadow.thermal.sensor_hotspot[i] <=
              HOTSPOT_IDX_W'(merge(32'(shadow.thermal.sensor_hotspot[i])));
        end
      end
      if (hit(SensorEnable)) begin
        shadow.thermal.sensor_enable[LowSensors-1:0] <=
            merge(shadow.thermal.sensor_enable[LowSensors-1:0]);
      end
      if (hit(SensorEnable + 1)) begin
        shadow.thermal.sensor_enable[NUM_SENSORS-1:LowSensors] <=
            HighSensors'(merge(32'(shadow.thermal.sensor_enable[NUM_SENSORS-1:LowSensors])));
      end
      if (hit(TempValidMin)) begin
        shadow.thermal.temp_valid_min <= temp_t'(merge(32'(shadow.thermal.temp_valid_min)));
      end
      if (hit(TempValidMax)) begin
        shadow.thermal.temp_valid_max <= temp_t'(merge(32'(shadow.thermal.temp_valid_max)));
      end
      if (hit(TempStaleTime)) begin
        shadow.thermal.temp_stale_time <= 16'(merge(32'(shadow.thermal.temp_stale_time)));
      end
      if (hit(ThermalLimit)) begin
        shadow.thermal.thermal_limit <= temp_t'(merge(32'(shadow.thermal.thermal_limit)));
      end
      if (hit(ThermalMargin)) begin
        shadow.thermal.thermal_margin <= temp_t'(merge(32'(shadow.thermal.thermal_margin)));
      end
      if (hit(CriticalLimit)) begin
        shadow.thermal.critical_limit <= temp_t'(merge(32'(shadow.thermal.critical_limit)));
      end
      if (hit(ThermalKp)) begin
        shadow.thermal.thermal_kp <= gain_t'(merge(32'(shadow.thermal.thermal_kp)));
      end
      if (hit(ThermalKi)) begin
        shadow.thermal.thermal_ki <= gain_t'(merge(32'(shadow.thermal.thermal_ki)));
      end
      if (hit(HotspotSafeLevel)) begin
        shadow.thermal.hotspot_safe_level <=
            level_t'(merge(32'(shadow.thermal.hotspot_safe_level)));
      end
      if (hit(EmergencyLevel)) begin
        shadow.actuator.emergency_level <= level_t'(merge(32'(shadow.actuator.emergency_level)));
      end

      // Partitions
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (hit(CorePart + c)) begin
          shadow.partition.core_part[c] <= PART_IDX_W'(merge(32'(shadow.partition.core_part[c])));
        end
        if (hit(PstateTarget + c)) begin
          shadow.actuator.pstate_target[c] <=
              pstate_t'(merge(32'(shadow.actuator.pstate_target[c])));
        end
      end
      if (hit(PartEnable)) begin
        shadow.partition.part_enable <= NUM_PARTS'(merge(32'(shadow.partition.part_enable)));
      end
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        if (hit(PartWeight + p)) begin
          shadow.partition.part_weight[p] <=
              PART_WEIGHT_W'(merge(32'(shadow.partition.part_weight[p])));
        end
        if (hit(PartMin + p)) begin
          shadow.partition.part_min[p] <= power_t'(merge(32'(shadow.partition.part_min[p])));
        end
        if (hit(PartCap + p)) begin
          shadow.partition.part_cap[p] <= power_t'(merge(32'(shadow.partition.part_cap[p])));
        end
        if (hit(PartAllowance + p)) begin
          shadow.ramp.part_allowance[p] <= ALLOWANCE_W'(merge(32'(shadow.ramp.part_allowance[p])));
        end
      end

      // Ramp and droop blame
      if (hit(RampStep)) shadow.ramp.ramp_step <= STEP_W'(merge(32'(shadow.ramp.ramp_step)));
      if (hit(RampHeadroom)) shadow.ramp.ramp_headroom <= 4'(merge(32'(shadow.ramp.ramp_headroom)));
      if (hit(CoreRateLimit)) begin
        shadow.ramp.core_rate_limit <= 4'(merge(32'(shadow.ramp.core_rate_limit)));
      end
      if (hit(Stagger)) shadow.actuator.stagger <= 8'(merge(32'(shadow.actuator.stagger)));
      if (hit(BlameCount)) shadow.ramp.blame_count <= 4'(merge(32'(shadow.ramp.blame_count)));
      if (hit(BlameIntervals)) begin
        shadow.ramp.blame_intervals <= 4'(merge(32'(shadow.ramp.blame_intervals)));
      end
      if (hit(PenaltyShift)) shadow.ramp.penalty_shift <= 2'(merge(32'(shadow.ramp.penalty_shift)));
      if (hit(PenaltyIntervals)) begin
        shadow.ramp.penalty_intervals <= 8'(merge(32'(shadow.ramp.penalty_intervals)));
      end

      // P-state
      if (hit(PstateLevel)) begin
        shadow.actuator.pstate_level <= level_t'(merge(32'(shadow.actuator.pstate_level)));
      end
      if (hit(PstateDownIntervals)) begin
        shadow.actuator.pstate_down_intervals <=
            4'(merge(32'(shadow.actuator.pstate_down_intervals)));
      end
      if (hit(PstateUpIntervals)) begin
        shadow.actuator.pstate_up_intervals <= 4'(merge(32'(shadow.actuator.pstate_up_intervals)));
      end
      if (hit(PstateTimeout)) begin
        shadow.actuator.pstate_timeout <= 16'(merge(32'(shadow.actuator.pstate_timeout)));
      end
    end
  end

  // READ WORDS
  always_comb begin
    for (int unsigned i = 0; i < ShadowWords; i++) begin
      words_o[i] = '0;
    end

    words_o[Interval] = 32'(shadow.sequencer.interval);
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      words_o[WdLimit+s] = 32'(shadow.sequencer.wd_limit[s]);
    end

    words_o[DroopTh1]       = 32'(shadow.droop.droop_th1);
    words_o[DroopTh2]       = 32'(shadow.droop.droop_th2);
    words_o[DroopHyst1]     = 32'(shadow.droop.droop_hyst1);
    words_o[DroopHyst2]     = 32'(shadow.droop.droop_hyst2);
    words_o[DroopHold]      = 32'(shadow.droop.droop_hold);
    words_o[DroopLevel]     = 32'(shadow.actuator.droop_level);
    words_o[CodeValidMin]   = 32'(shadow.droop.code_valid_min);
    words_o[CodeValidMax]   = 32'(shadow.droop.code_valid_max);
    words_o[FaultTime]      = 32'(shadow.droop.fault_time);
    words_o[StuckTime]      = 32'(shadow.droop.stuck_time);
    words_o[FaultClearTime] = 32'(shadow.droop.fault_clear_time);
    words_o[FaultLevel]     = 32'(shadow.actuator.fault_level);

    for (int unsigned e = 0; e < NUM_EVENTS; e++) begin
      words_o[EstOffset+e]   = 32'(shadow.model.est_offset[e]);
      words_o[EstScale+e]    = 32'(shadow.model.est_scale[e]);
      words_o[EstWeight+e]   = 32'(shadow.model.est_weight[e]);
      words_o[BlameWeight+e] = 32'(shadow.estimator.blame_weight[e]);
    end
    words_o[EstBias]     = 32'(shadow.model.est_bias);
    words_o[RateScale]   = 32'(shadow.ramp.rate_scale);
    words_o[IssueEvent]  = 32'(shadow.estimator.issue_event);
    words_o[CapTolShift] = 32'(shadow.estimator.cap_tol_shift);
    words_o[FillRuns]    = 32'(shadow.estimator.fill_runs);
    for (int unsigned e = 0; e < LeakEntries; e++) begin
      words_o[LeakTable+e] = 32'(shadow.estimator.leak_table[e/LEAK_POINTS][e%LEAK_POINTS]);
    end
    words_o[LeakVBase]  = 32'(shadow.estimator.leak_v_base);
    words_o[LeakVShift] = 32'(shadow.estimator.leak_v_shift);
    words_o[LeakTBase]  = 32'(shadow.estimator.leak_t_base);
    words_o[LeakTShift] = 32'(shadow.estimator.leak_t_shift);

    words_o[CalGainMin]    = 32'(shadow.calibration.cal_gain_min);
    words_o[CalGainMax]    = 32'(shadow.calibration.cal_gain_max);
    words_o[CalGainStep]   = 32'(shadow.calibration.cal_gain_step);
    words_o[CalOffsetMax]  = 32'(shadow.calibration.cal_offset_max);
    words_o[CalOffsetStep] = 32'(shadow.calibration.cal_offset_step);
    words_o[CalSettle]     = 32'(shadow.calibration.cal_settle);

    words_o[Pl1Limit] = 32'(shadow.limit.pl1_limit);
    words_o[Pl2Limit] = 32'(shadow.limit.pl2_limit);
    words_o[Reserve]  = 32'(shadow.limit.reserve);
    words_o[Pl1Shift] = 32'(shadow.limit.pl1_shift);
    words_o[Pl2Shift] = 32'(shadow.limit.pl2_shift);
    words_o[Pl1Kp]    = 32'(shadow.limit.pl1_kp);
    words_o[Pl1Ki]    = 32'(shadow.limit.pl1_ki);
    words_o[Pl2Kp]    = 32'(shadow.limit.pl2_kp);
    words_o[Pl2Ki]    = 32'(shadow.limit.pl2_ki);
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      words_o[RailCurrentLimit+r] = 32'(shadow.limit.rail_current_limit[r]);
    end
    words_o[RailKp]             = 32'(shadow.rail.rail_kp);
    words_o[RailKi]             = 32'(shadow.rail.rail_ki);
    words_o[RailBudgetMax]      = 32'(shadow.rail.rail_budget_max);
    words_o[TripLevel]          = 32'(shadow.rail.trip_level);
    words_o[TripStep]           = 32'(shadow.rail.trip_step);
    words_o[DropoutTimeout]     = 32'(shadow.limit.dropout_timeout);
    words_o[RailMargin]         = 32'(shadow.rail.rail_margin);
    words_o[RailNominalVoltage] = 32'(shadow.limit.rail_nominal_voltage);
    words_o[RailModelA]         = 32'(shadow.rail.rail_model_a);
    words_o[RailModelB]         = 32'(shadow.rail.rail_model_b);
    words_o[RailAheadA]         = 32'(shadow.rail.rail_ahead_a);
    words_o[RailAheadB]         = 32'(shadow.rail.rail_ahead_b);
    words_o[RailAheadShift]     = 32'(shadow.rail.rail_ahead_shift);
    words_o[RailLoadGain]       = 32'(shadow.rail.rail_load_gain);
    words_o[RailLoadOffset]     = 32'(shadow.rail.rail_load_offset);
    words_o[RailCorrectShift]   = 32'(shadow.rail.rail_correct_shift);
    words_o[RailBiasShift]      = 32'(shadow.rail.rail_bias_shift);
    words_o[RailRise]           = 32'(shadow.rail.rail_rise);

    for (int unsigned i = 0; i < NUM_SENSORS; i++) begin
      words_o[SensorHotspot+i] = 32'(shadow.thermal.sensor_hotspot[i]);
    end
    words_o[SensorEnable]     = shadow.thermal.sensor_enable[LowSensors-1:0];
    words_o[SensorEnable+1]   = 32'(shadow.thermal.sensor_enable[NUM_SENSORS-1:LowSensors]);
    words_o[TempValidMin]     = 32'(shadow.thermal.temp_valid_min);
    words_o[TempValidMax]     = 32'(shadow.thermal.temp_valid_max);
    words_o[TempStaleTime]    = 32'(shadow.thermal.temp_stale_time);
    words_o[ThermalLimit]     = 32'(shadow.thermal.thermal_limit);
    words_o[ThermalMargin]    = 32'(shadow.thermal.thermal_margin);
    words_o[CriticalLimit]    = 32'(shadow.thermal.critical_limit);
    words_o[ThermalKp]        = 32'(shadow.thermal.thermal_kp);
    words_o[ThermalKi]        = 32'(shadow.thermal.thermal_ki);
    words_o[HotspotSafeLevel] = 32'(shadow.thermal.hotspot_safe_level);
    words_o[EmergencyLevel]   = 32'(shadow.actuator.emergency_level);

    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      words_o[CorePart+c]     = 32'(shadow.partition.core_part[c]);
      words_o[PstateTarget+c] = 32'(shadow.actuator.pstate_target[c]);
    end
    words_o[PartEnable] = 32'(shadow.partition.part_enable);
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      words_o[PartWeight+p]    = 32'(shadow.partition.part_weight[p]);
      words_o[PartMin+p]       = 32'(shadow.partition.part_min[p]);
      words_o[PartCap+p]       = 32'(shadow.partition.part_cap[p]);
      words_o[PartAllowance+p] = 32'(shadow.ramp.part_allowance[p]);
    end

    words_o[RampStep]         = 32'(shadow.ramp.ramp_step);
    words_o[RampHeadroom]     = 32'(shadow.ramp.ramp_headroom);
    words_o[CoreRateLimit]    = 32'(shadow.ramp.core_rate_limit);
    words_o[Stagger]          = 32'(shadow.actuator.stagger);
    words_o[BlameCount]       = 32'(shadow.ramp.blame_count);
    words_o[BlameIntervals]   = 32'(shadow.ramp.blame_intervals);
    words_o[PenaltyShift]     = 32'(shadow.ramp.penalty_shift);
    words_o[PenaltyIntervals] = 32'(shadow.ramp.penalty_intervals);

    words_o[PstateLevel]         = 32'(shadow.actuator.pstate_level);
    words_o[PstateDownIntervals] = 32'(shadow.actuator.pstate_down_intervals);
    words_o[PstateUpIntervals]   = 32'(shadow.actuator.pstate_up_intervals);
    words_o[PstateTimeout]       = 32'(shadow.actuator.pstate_timeout);
  end

  assign shadow_o = shadow;

endmodule
