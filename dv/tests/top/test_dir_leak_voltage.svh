// LEAKAGE VOLTAGE
// Every regulator sample gets a new sag, so two samples of a rail in a row
// differ by 10 mV or more. A 575-cycle interval moves each rail's sample
// phase one cycle earlier against the boundary at every boundary. The
// leakage table depends on the voltage alone and every estimator weight is
// 0, so CORE_ESTIMATE is the leakage at the rail voltage that stage E took.
localparam int unsigned LeakInterval = 575;
localparam int unsigned LeakWindowsMax = 72;
localparam int unsigned LeakVoltageBase = 1561;
localparam int unsigned LeakVoltageShift = 5;
localparam real LeakSagStep = 0.010;  // volts
localparam int unsigned LeakSagLevels = 5;
localparam real LeakTolerance = 2.0 * POWER_LSB;

typedef struct {
  longint      cycle;
  int unsigned voltage;
} leak_sample_t;

bit           leak_recording = 1'b0;
leak_sample_t leak_samples   [NUM_RAILS][$];
int unsigned  leak_sag       [NUM_RAILS];

always @(posedge clk) begin
  if (leak_recording) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vr[r].valid === 1'b1) begin
        leak_samples[r].push_back('{cycle, vr[r].voltage});
        if (leak_samples[r].size() > 8) void'(leak_samples[r].pop_front());
        leak_sag[r] = (leak_sag[r] + 1 + $urandom_range(LeakSagLevels - 2)) % LeakSagLevels;
        rail_droop[r] = LeakSagStep * real'(leak_sag[r]);
      end
    end
  end
end

// Voltage of the last sample of a rail at the port up to a cycle, -1 if none
function automatic int leak_voltage_until(input int unsigned rail, input longint last);
  int voltage = -1;
  foreach (leak_samples[rail][i]) if (leak_samples[rail][i].cycle <= last) voltage = leak_samples[rail][i].voltage;
  return voltage;
endfunction

function automatic bit leak_sample_in(input int unsigned rail, input longint at_cycle);
  foreach (leak_samples[rail][i]) if (leak_samples[rail][i].cycle == at_cycle) return 1'b1;
  return 1'b0;
endfunction

task automatic test_dir_leak_voltage();
  int unsigned before_boundary[NUM_RAILS];
  int unsigned in_boundary[NUM_RAILS];
  int unsigned windows = 0;
  int unsigned estimates = 0;
  bit          done;
  real         error_max = 0.0;

  set_watchdog(LeakWindowsMax * LeakInterval + 20000);
  dir_force_codes(DirCodeHigh);
  for (int r = 0; r < NUM_RAILS; r++) begin
    before_boundary[r] = 0;
    in_boundary[r] = 0;
    leak_sag[r] = 0;
  end

  // One watt per voltage breakpoint, the same on every temperature row
  reg_write(REG_INTERVAL, LeakInterval);
  reg_write(REG_RATE_SCALE, (16 * (1 << 20)) / (3 * LeakInterval));
  reg_write(REG_LEAK_V_BASE, LeakVoltageBase);
  reg_write(REG_LEAK_V_SHIFT, LeakVoltageShift);
  for (int t = 0; t < LEAK_POINTS; t++) begin
    for (int v = 0; v < LEAK_POINTS; v++) begin
      reg_write(REG_LEAK_TABLE + 16'(4 * (LEAK_POINTS * t + v)), 32'(256 * (v + 1)));
    end
  end
  commit_or_fail();
  leak_recording = 1'b1;
  wait_boundary();

  do begin
    longint boundary;
    wait_boundary();
    boundary = boundary_cycle;
    windows++;
    wait_until_cycle(boundary + EstimateReadDelay);

    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      int unsigned core;
      int unsigned rail;
      int          voltage;
      int          voltage_late;
      int          voltage_early;
      logic [31:0] data;
      real         expected;
      real         seen;
      real         error;

      core = CORES_PER_CLUSTER * k + windows % CORES_PER_CLUSTER;
      rail = core / CORES_PER_RAIL;
      voltage = leak_voltage_until(rail, boundary - 1);
      voltage_late = leak_voltage_until(rail, boundary);
      voltage_early = leak_voltage_until(rail, boundary - 2);
      test_check(voltage >= 0, $sformatf("rail %0d sent no sample before boundary %0d", rail,
                                         boundary - cycle0));
      reg_read(REG_CORE_ESTIMATE + 16'(4 * core), data);
      expected = ref_leakage(active_cfg, voltage, 0);
      seen = real'(data[POWER_W-1:0]) * POWER_LSB;
      error = (seen > expected) ? seen - expected : expected - seen;
      if (error > error_max) error_max = error;
      estimates++;
      test_check(error <= LeakTolerance, $sformatf(
                 "boundary %0d core %0d estimate %0.4f W, model %0.4f W from the rail %0d sample up to T - 1 (%0d), the sample up to T gives %0.4f W (%0d), up to T - 2 %0.4f W (%0d)",
                 boundary - cycle0, core, seen, expected, rail, voltage,
                 ref_leakage(active_cfg, voltage_late, 0), voltage_late,
                 ref_leakage(active_cfg, voltage_early, 0), voltage_early));
      if (leak_sample_in(rail, boundary - 1)) before_boundary[rail]++;
      if (leak_sample_in(rail, boundary)) in_boundary[rail]++;
    end

    done = 1'b1;
    for (int r = 0; r < NUM_RAILS; r++) done &= before_boundary[r] > 0 && in_boundary[r] > 0;
  end while (!done && windows < LeakWindowsMax);

  leak_recording = 1'b0;
  for (int r = 0; r < NUM_RAILS; r++) rail_droop[r] = 0.0;
  measure("windows", real'(windows), "windows");
  measure("estimates_checked", real'(estimates), "reads");
  measure("estimate_error_max", error_max / POWER_LSB, "LSB");
  for (int r = 0; r < NUM_RAILS; r++) begin
    measure($sformatf("rail%0d_sample_in_T_minus_1", r), real'(before_boundary[r]), "reads");
    measure($sformatf("rail%0d_sample_in_T", r), real'(in_boundary[r]), "reads");
    test_check(before_boundary[r] > 0 && in_boundary[r] > 0, $sformatf(
               "rail %0d: no window with a sample in T - 1 (%0d) or in T (%0d) in %0d windows", r,
               before_boundary[r], in_boundary[r], windows));
  end
endtask
