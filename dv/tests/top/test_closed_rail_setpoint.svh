// Rail 0 runs heavy work at an issue rate of 2.07 a cycle. Its limit is set
// from the measured load so that the load sits at 0.7 of it, and the margin
// is 15%. The eight cores then raise the events of each instruction at the
// same issue rate, a step to about 0.9 of the limit, which takes the rail past
// its setpoint and makes the rail loop bind. The regulator rings above the
// setpoint for many samples but stays under the limit, so no sample trip may
// fire. Every EV_RAIL_TRIP entry of rail 0 must be matched by an evaluation
// of the testbench rail model with its prediction over the limit, and
// package power must settle within 2% of its final value within 20
// intervals of the step, with its short-window average at most 5% above
// that value. The step raises power at a constant issue rate, so the
// overshoot counts only from the third interval after the step, starting at
// the first sample whose average is within 2% of the final value.
localparam real SetpointRate = 2.07;
localparam real SetpointStart = 0.7;  // load before the step, fraction of the limit
localparam real SetpointTarget = 0.9;  // load after the step by the plant's event powers
localparam real SetpointMargin = 0.15;
localparam int unsigned SetpointWindows = 30;
localparam int unsigned SetpointFinalWindows = 5;

// Plant current of one core per unit of mix scale at the setpoint rate, from
// the event powers of the core plant at 0.85 V
function automatic real setpoint_amps_per_mix();
  real per_issue;
  per_issue = PlantEventPower[1] * 0.50 + PlantEventPower[2] * 0.30 + PlantEventPower[3] * 0.15
            + PlantEventPower[8] * 0.15 + PlantEventPower[9] * 0.05 + PlantEventPower[10] * 0.02
            + PlantEventPower[11] * 0.10 + PlantEventPower[12] * 0.05
            + PlantEventPower[13] * 0.01 + PlantEventPower[14] * 0.05;
  for (int e = 4; e < 8; e++) per_issue += PlantEventPower[e] * 0.05;
  return per_issue * SetpointRate / PlantVoltage;
endfunction

task automatic test_closed_rail_setpoint();
  int unsigned worst;
  int unsigned limit_code;
  int unsigned trips;
  int unsigned bind_windows;
  int          settle;
  real         start_amps;
  real         mix;
  real         setpoint;
  real         final_power;
  real         overshoot;
  longint      armed_at;
  real         power[$];
  longint      opened[$];
  logic [31:0] status;

  set_watchdog(160_000);
  set_workloads(0, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_rate[c] = SetpointRate;

  // SETUP
  write_plant_model(512);
  write_rail_guard(10.0, 24.0);
  for (int r = 0; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 10; window++) wait_boundary();

  // Limit from the measured load
  start_amps = 0.0;
  for (int window = 0; window < 4; window++) begin
    wait_boundary();
    start_amps += window_rail_power[0] / (real'(window_voltage[0]) / 2048.0) / 4.0;
  end
  limit_code = int'(start_amps / SetpointStart * 64.0 + 0.5);
  setpoint = real'(limit_code) / 64.0 * (1.0 - SetpointMargin);
  mix = 1.0 + (SetpointTarget - SetpointStart) * real'(limit_code) / 64.0
      / (real'(CORES_PER_RAIL) * setpoint_amps_per_mix());
  reg_write(REG_RAIL_CURRENT_LIMIT, limit_code);
  reg_write(REG_RAIL_MARGIN, int'(real'(limit_code) * SetpointMargin + 0.5));
  commit_or_fail();
  for (int window = 0; window < 8; window++) wait_boundary();
  drain_rail_log();
  clear_rail_guard_figures();
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAIL_TRIP);

  // STEP
  wait_until_cycle(boundary_cycle + longint'(active_cfg.interval) / 2);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_mix_scale[c] = mix;
  short_trace_start();
  opened.push_back(boundary_cycle);
  trips = 0;
  bind_windows = 0;
  for (int window = 0; window < SetpointWindows; window++) begin
    bit  binds;
    real budget;
    real demand;
    wait_boundary();
    power.push_back(window_package_power);
    opened.push_back(boundary_cycle);
    reg_read(REG_IRQ_STATUS, status);
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAIL_TRIP);
    if (status[IRQ_RAIL_TRIP]) trips++;
    drain_rail_log();

    read_rail_binding(0, binds, budget, demand);
    if (binds) bind_windows++;
    $display("SETPOINT window %0d package %0.2f W rail 0 %0.2f W budget %0.2f W demand %0.2f W",
             boundary_index, window_package_power, window_rail_power[0], budget, demand);
  end

  // Settling against the mean of the last windows
  final_power = 0.0;
  for (int window = SetpointWindows - SetpointFinalWindows; window < SetpointWindows; window++) begin
    final_power += power[window] / real'(SetpointFinalWindows);
  end
  settle = SetpointWindows;
  for (int window = SetpointWindows - 1; window >= 0; window--) begin
    real error;
    error = (power[window] - final_power) / final_power;
    if (error < 0.0) error = -error;
    if (error > PkgSettleBand) break;
    settle = window;
  end
  short_trace_on = 1'b0;
  overshoot = short_trace_overshoot(final_power, PkgSettleBand, opened[3], armed_at);

  worst = report_rail_guard();
  measure("rail0_start_current", start_amps, "A");
  measure("rail0_setpoint", setpoint, "A");
  measure("mix_scale_after_step", mix, "");
  measure("package_settle", real'(settle), "intervals");
  measure("package_final_power", final_power, "W");
  if (armed_at >= 0) begin
    measure("package_overshoot", 100.0 * overshoot, "% of final power");
    measure("package_overshoot_armed", real'(armed_at - opened[3]), "cycles after window 3 starts");
  end else begin
    $display("MEASURE %s package_overshoot not armed, short-window average outside 2%% of the final power",
             test_name);
  end
  measure("rail0_binding_windows", real'(bind_windows), "windows");
  measure("rail_trip_status_windows", real'(trips), "windows");
  test_check(real'(rail_sample_max[0]) / 64.0 > setpoint,
             "no rail 0 sample above the setpoint, so the case was not set up");
  test_check(rail_sample_max[0] <= rail_active.current_limit[0], $sformatf(
             "a rail 0 sample reached %0.2f A over the %0.2f A limit, so the case was not set up",
             real'(rail_sample_max[0]) / 64.0, real'(rail_active.current_limit[0]) / 64.0));
  test_check(bind_windows >= SetpointWindows / 2, $sformatf(
             "rail 0 bound in %0d of %0d windows", bind_windows, SetpointWindows));
  test_check(rail_above_setpoint[0] >= 8, $sformatf(
             "%0d rail 0 samples above the setpoint, so the case was not set up",
             rail_above_setpoint[0]));
  // The copy's activity latency is a reading, so a prediction within 1% of
  // the limit is taken as one the design may see over it.
  test_check(rail_trip_pulses[0] <= rail_predict_near[0], $sformatf(
             "rail 0 tripped %0d times with every sample under its limit and the model within 1%% of it in %0d evaluations",
             rail_trip_pulses[0], rail_predict_near[0]));
  test_check(settle <= PkgSettleMax, $sformatf("package power settled after %0d intervals", settle));
  test_check(armed_at >= 0, "short-window average never within 2% of the final power from window 3");
  test_check(overshoot <= PkgOvershootMax, $sformatf(
             "short-window overshoot %0.2f%% of the final power", 100.0 * overshoot));
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
