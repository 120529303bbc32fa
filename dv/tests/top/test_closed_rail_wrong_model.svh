// The rail model is programmed from the plant's figures except for its load
// gain, which is a third of the plant's, so the model sees a third of every
// change of load until the samples correct it. The layout is that of
// closed_rail_mix_neighbor: a virus partition (cores 0 and 1) at 0.4 of the
// virus mix, a neighbour (cores 2 and 3) with an 8 W minimum and heavy work
// on cores 4 to 7, under a 40 A limit on rail 0. In the middle of a window
// the virus moves to the full mix at the same issue rate.
//
// A wrong model cannot hold the two-sample target, so the samples over the
// limit and the neighbour's plant power are reported. The test checks that
// the neighbour keeps its minimum in every window, that a core raised by a
// trip stays at its raised level while the last sample is over the limit,
// and that no escalation is logged without a forecast of the testbench copy
// of the model within 1% of the limit or over it, or a first sample over the
// limit just before it.
localparam int unsigned WrongModelSettle = 14;
localparam int unsigned WrongModelBefore = 4;
localparam int unsigned WrongModelAfter = 24;
localparam real WrongModelLowMix = 0.4;
localparam real WrongModelMinimum = 8.0;
localparam int unsigned WrongModelLimit = 40 * 64;
localparam int unsigned WrongModelGainDivisor = 3;

task automatic test_closed_rail_wrong_model();
  int unsigned worst;
  int unsigned windows;
  int unsigned below;
  int unsigned escalations;
  int unsigned unexplained;
  int unsigned hold_cycles;
  int unsigned hold_falls;
  int unsigned raises;
  int unsigned gain;
  real         lowest;

  set_watchdog(140_000);
  set_workloads(0, 1, WorkVirus);
  set_workloads(2, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);
  core_mix_scale[0] = WrongModelLowMix;
  core_mix_scale[1] = WrongModelLowMix;

  // SETUP
  write_plant_model(512);
  write_rail_guard(5.0, 24.0);
  gain = int'(256.0 * 64.0 / (BlameScale * PlantVoltage * real'(WrongModelGainDivisor)) + 0.5);
  reg_write(REG_RAIL_LOAD_GAIN, gain);
  write_partition(0, 4, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 1, 16, 0.0, 0.0);
  write_partition(2, 2, 3, 16, WrongModelMinimum, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, WrongModelLimit);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < WrongModelSettle; window++) wait_boundary();
  drain_rail_log();
  clear_rail_guard_figures();
  rail_trace_start(0);

  // RUN
  windows = 0;
  below = 0;
  lowest = 1.0e9;
  for (int window = 0; window < WrongModelBefore + WrongModelAfter; window++) begin
    real neighbour;
    if (window == WrongModelBefore) begin
      wait_until_cycle(boundary_cycle + longint'(active_cfg.interval) / 2);
      core_mix_scale[0] = 1.0;
      core_mix_scale[1] = 1.0;
    end
    wait_boundary();
    drain_rail_log();
    neighbour = window_core_power[2] + window_core_power[3];
    $display("WRONG_MODEL window %0d neighbour %0.3f W virus %0.3f W rail 0 %0.2f W",
             boundary_index, neighbour, window_core_power[0] + window_core_power[1],
             window_rail_power[0]);
    windows++;
    if (neighbour < WrongModelMinimum) below++;
    if (neighbour < lowest) lowest = neighbour;
  end
  rail_trace_rail = -1;

  escalations = rail_check_escalations(unexplained);
  hold_cycles = rail_check_holds(hold_falls, raises);
  worst = report_rail_guard();
  measure("rail0_load_gain", real'(gain), "UQ8.8");
  measure("neighbour_power_min", lowest, "W");
  measure("neighbour_below_minimum_windows", real'(below), "windows");
  measure("escalations_checked", real'(escalations), "entries");
  measure("escalations_without_forecast", real'(unexplained), "entries");
  measure("raises_checked", real'(raises), "raises");
  measure("hold_cycles_checked", real'(hold_cycles), "cycles");
  measure("hold_falls", real'(hold_falls), "falls");
  test_check(windows >= 20, "fewer than 20 windows measured");
  test_check(rail_trip_pulses[0] > 0 && raises > 0,
             "no trip raised a core of rail 0, so the case was not set up");
  test_check(rail_guard_pulses[0] == escalations, $sformatf(
             "%0d of %0d EV_RAIL_GUARD entries of rail 0 matched no traced evaluation",
             rail_guard_pulses[0] - escalations, rail_guard_pulses[0]));
  test_check(below == 0, $sformatf(
             "neighbour drew %0.3f W, below its %0.1f W minimum, in %0d windows", lowest,
             WrongModelMinimum, below));
  test_check(hold_falls == 0, $sformatf(
             "%0d raised cores fell below their raised level while the last sample was over the limit",
             hold_falls));
  test_check(unexplained == 0, $sformatf(
             "%0d escalations with no forecast over the limit", unexplained));
  report_invariants();
endtask
