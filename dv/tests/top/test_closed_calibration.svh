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
localparam int unsigned CalRingWindows = 4;  // left out of the line fit after each step

function automatic real cal_abs(input real value);
  return (value < 0.0) ? -value : value;
endfunction

// Sum of the raw estimates of one rail in the window just closed, from the
// plant's event counts and the programmed estimator gain
function automatic real cal_raw_sum(input int rail);
  real total;
  total = 0.0;
  for (int c = rail * CORES_PER_RAIL; c < (rail + 1) * CORES_PER_RAIL; c++) begin
    real dynamic;
    dynamic = 0.0;
    for (int e = 0; e < NUM_EVENTS; e++) dynamic += PlantEventPower[e] * real'(window_counts[c][e]);
    total += CalCoreBias + CalEstimatorGain * dynamic / real'(window_interval);
  end
  return total;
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
  real gain_final[NUM_RAILS];
  real offset_final[NUM_RAILS];
  real fit_count[NUM_RAILS];
  real fit_raw[NUM_RAILS];
  real fit_power[NUM_RAILS];
  real fit_raw_square[NUM_RAILS];
  real fit_product[NUM_RAILS];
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
    fit_count[r] = 0.0;
    fit_raw[r] = 0.0;
    fit_power[r] = 0.0;
    fit_raw_square[r] = 0.0;
    fit_product[r] = 0.0;
  end
  for (int window = 0; window < windows; window++) begin
    set_workloads(0, NUM_CORES - 1, ((window / CalBlockWindows) % 2 == 0) ? WorkHeavy : WorkLight);
    wait_boundary();

    // Least-squares line of rail power on the raw sum over the last two
    // blocks, without the windows that ring after a step
    if (window + 2 * CalBlockWindows >= windows && window % CalBlockWindows >= CalRingWindows) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        real raw;
        raw = cal_raw_sum(r);
        fit_count[r] += 1.0;
        fit_raw[r] += raw;
        fit_power[r] += window_rail_power[r];
        fit_raw_square[r] += raw * raw;
        fit_product[r] += raw * window_rail_power[r];
      end
    end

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
  // Every rail is measured before the first check can stop the run
  wait_cycles(EstimateReadDelay);
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_read(REG_CAL_GAIN + 16'(4 * r), data);
    gain_final[r] = real'(data[15:0]) / 16384.0;
    reg_read(REG_CAL_OFFSET + 16'(4 * r), data);
    offset_final[r] = real'(int'(data)) * POWER_LSB;
    measure($sformatf("rail%0d_gain", r), gain_final[r], "");
    measure($sformatf("rail%0d_gain_plant", r), gain_truth[r], "");
    measure($sformatf("rail%0d_offset", r), offset_final[r], "W");
    measure($sformatf("rail%0d_offset_plant", r), offset_truth[r], "W");
    measure($sformatf("rail%0d_gain_error", r), gain_final[r] - gain_truth[r], "");
    measure($sformatf("rail%0d_offset_error", r), offset_final[r] - offset_truth[r], "W");
    begin
      real slope;
      slope = (fit_count[r] * fit_product[r] - fit_raw[r] * fit_power[r])
            / (fit_count[r] * fit_raw_square[r] - fit_raw[r] * fit_raw[r]);
      measure($sformatf("rail%0d_gain_fit", r), slope, "");
      measure($sformatf("rail%0d_offset_fit", r), (fit_power[r] - slope * fit_raw[r]) / fit_count[r],
              "W");
    end
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    real gain_bound;
    real offset_bound;
    gain_bound = 4.0 * gain_step;
    offset_bound = 4.0 * offset_step + 4.0 * gain_step * raw_mean[r];
    test_check(cal_abs(gain_final[r] - gain_truth[r]) <= gain_bound, $sformatf(
               "rail %0d gain %0.4f after %0d intervals, plant %0.4f, bound %0.4f", r,
               gain_final[r], windows, gain_truth[r], gain_bound));
    test_check(cal_abs(offset_final[r] - offset_truth[r]) <= offset_bound, $sformatf(
               "rail %0d offset %0.3f W after %0d intervals, plant %0.3f W, bound %0.3f W", r,
               offset_final[r], windows, offset_truth[r], offset_bound));
  end
  measure("windows", real'(windows), "intervals");
endtask
