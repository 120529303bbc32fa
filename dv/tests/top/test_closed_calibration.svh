// Every rail alternates between light and heavy work in blocks of sixteen
// windows, so the load departs from its running mean in most windows. The
// regulator current rings for about four windows after each change of load,
// and its energy is off the plant's linear law there by up to the size of
// the step. A block of sixteen leaves three quarters of every block on the
// law, which the convergence rule assumes. The estimator runs without its
// leakage table, so a core's raw estimate is 0.25 W plus the programmed gain
// times its dynamic power at nominal voltage, and the plant's rail power is
// the voltage scale times that dynamic power plus the leakage.
localparam real CalEstimatorGain = 0.7;
localparam real CalCoreBias = 0.25;
localparam int unsigned CalGainStep = 'h100;
localparam int unsigned CalOffsetStep = 'h40;
localparam int unsigned CalSettleWindows = 32;
localparam int unsigned CalAverageWindows = 16;
localparam int unsigned CalBlockWindows = 16;

function automatic real cal_abs(input real value);
  return (value < 0.0) ? -value : value;
endfunction

// Plant gain and offset of one rail at the plant's present voltage and the
// temperatures of its two clusters
function automatic void cal_plant_truth(input int rail, output real gain, output real offset);
  real volts;
  real scale;
  real leakage;
  volts = real'(window_voltage[rail]) / 2048.0;
  scale = (volts / 0.85) * (volts / 0.85);
  leakage = 0.0;
  for (int c = rail * CORES_PER_RAIL; c < (rail + 1) * CORES_PER_RAIL; c++) begin
    leakage += 0.6 * scale * (volts / 0.85) * $exp(0.02 * (cluster_temp[c/CORES_PER_CLUSTER] - 60.0));
  end
  gain = scale / CalEstimatorGain;
  offset = leakage - gain * CalCoreBias * real'(CORES_PER_RAIL);
endfunction

task automatic test_closed_calibration();
  logic [31:0] data;
  real gain_start[NUM_RAILS];
  real offset_start[NUM_RAILS];
  real gain_truth[NUM_RAILS];
  real offset_truth[NUM_RAILS];
  real raw_mean[NUM_RAILS];
  int unsigned windows;
  int unsigned travel;
  real gain_step;
  real offset_step;

  set_watchdog(120_000);
  gain_step = real'(CalGainStep) / 16384.0;
  offset_step = real'(CalOffsetStep) * POWER_LSB;

  // SETUP
  write_estimator(512, CalEstimatorGain);
  reg_write(REG_CAL_GAIN_STEP, CalGainStep);
  reg_write(REG_CAL_OFFSET_STEP, CalOffsetStep);
  reg_write(REG_RAMP_STEP, (1 << STEP_W) - 1);
  set_workloads(0, NUM_CORES - 1, WorkLight);
  wait_boundary();
  commit_or_fail();
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_read(REG_CAL_GAIN + 16'(4 * r), data);
    gain_start[r] = real'(data[15:0]) / 16384.0;
    reg_read(REG_CAL_OFFSET + 16'(4 * r), data);
    offset_start[r] = real'(int'(data)) * POWER_LSB;
  end

  // Travel at the step limits, from the nominal truth
  travel = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    real gain;
    real offset;
    int unsigned count;
    cal_plant_truth(r, gain, offset);
    count = int'($ceil(cal_abs(gain - gain_start[r]) / gain_step)
                 + $ceil(cal_abs(offset - offset_start[r]) / offset_step));
    if (count > travel) travel = count;
  end
  windows = travel + CalSettleWindows;
  measure("travel_windows", real'(travel), "intervals");

  // RUN
  for (int r = 0; r < NUM_RAILS; r++) begin
    gain_truth[r] = 0.0;
    offset_truth[r] = 0.0;
    raw_mean[r] = 0.0;
  end
  for (int window = 0; window < windows; window++) begin
    set_workloads(0, NUM_CORES - 1, ((window / CalBlockWindows) % 2 == 0) ? WorkHeavy : WorkLight);
    wait_boundary();
    if (window + CalAverageWindows < windows) continue;
    for (int r = 0; r < NUM_RAILS; r++) begin
      real gain;
      real offset;
      cal_plant_truth(r, gain, offset);
      gain_truth[r] += gain / real'(CalAverageWindows);
      offset_truth[r] += offset / real'(CalAverageWindows);
      raw_mean[r] += (window_rail_power[r] - offset) / gain / real'(CalAverageWindows);
    end
  end

  // CHECK
  wait_cycles(EstimateReadDelay);
  for (int r = 0; r < NUM_RAILS; r++) begin
    real gain;
    real offset;
    real gain_bound;
    real offset_bound;
    reg_read(REG_CAL_GAIN + 16'(4 * r), data);
    gain = real'(data[15:0]) / 16384.0;
    reg_read(REG_CAL_OFFSET + 16'(4 * r), data);
    offset = real'(int'(data)) * POWER_LSB;
    gain_bound = 4.0 * gain_step;
    offset_bound = 4.0 * offset_step + 4.0 * gain_step * raw_mean[r];
    measure($sformatf("rail%0d_gain", r), gain, "");
    measure($sformatf("rail%0d_gain_plant", r), gain_truth[r], "");
    measure($sformatf("rail%0d_offset", r), offset, "W");
    measure($sformatf("rail%0d_offset_plant", r), offset_truth[r], "W");
    measure($sformatf("rail%0d_gain_error", r), gain - gain_truth[r], "");
    measure($sformatf("rail%0d_offset_error", r), offset - offset_truth[r], "W");
    test_check(cal_abs(gain - gain_truth[r]) <= gain_bound, $sformatf(
               "rail %0d gain %0.4f after %0d intervals, plant %0.4f, bound %0.4f", r, gain,
               windows, gain_truth[r], gain_bound));
    test_check(cal_abs(offset - offset_truth[r]) <= offset_bound, $sformatf(
               "rail %0d offset %0.3f W after %0d intervals, plant %0.3f W, bound %0.3f W", r,
               offset, windows, offset_truth[r], offset_bound));
  end
  measure("windows", real'(windows), "intervals");
endtask
