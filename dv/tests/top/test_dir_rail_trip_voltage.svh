// Two flagged cores of rail 0 whose order by live excess turns over with
// RAIL_NOMINAL_VOLTAGE. Core 0 runs the virus and core 1 the vector mix, both
// at 3 issues a cycle. Core 0 is alone in a partition whose minimum is the
// difference of their live currents times VoltageCross, and core 1 alone in a
// partition without one. Live excess is live power less the guaranteed
// portion, so core 1 leads below VoltageCross and core 0 above it. Cores 2 to
// 7 run light work in a partition whose minimum covers their demand, so they
// are not flagged, and three of them switch to the virus mix for one frame to
// push the forecast a few amps over the limit. That excess is smaller than
// the live excess of either core, so the trip raises the first candidate
// alone. Trips are made at VoltageLow, then a commit moves the nominal
// voltage to VoltageHigh, and the next trips must raise core 0 where the
// earlier ones raised core 1.
localparam int unsigned VoltRounds = 3;  // trips tried at each voltage
localparam int unsigned VoltRestIntervals = 7;  // a core at 15 back at 0
localparam int unsigned VoltLeadCycles = 200;
localparam int unsigned VoltLowCode = 1126;  // 0.55 V
localparam int unsigned VoltHighCode = 3891;  // 1.9 V
localparam real VoltageCross = 1.0;
localparam real VoltFullRate = 3.0;
localparam real VoltLightRate = 0.6;
localparam real VoltNeighbourMinimum = 16.0;
localparam real VoltLimitAbove = 5.0;  // A over the highest forecast of the steady load
localparam real VoltMargin = 1.0;
localparam int unsigned VoltStepFirst = 2;  // cores switched for one frame
localparam int unsigned VoltStepLast = 4;

// Plant current of one core issuing a mix at a rate, at 0.85 V
function automatic real volt_core_amps(input int kind, input real rate);
  real per_issue;
  real mix[NUM_EVENTS];
  for (int e = 0; e < NUM_EVENTS; e++) mix[e] = 0.0;
  mix[0] = 1.0;
  if (kind == WorkVirus) begin
    for (int e = 1; e < NUM_EVENTS - 1; e++) mix[e] = 0.55;
  end else begin
    mix = '{1.0, 0.50, 0.30, 0.15, 0.05, 0.05, 0.05, 0.05, 0.15, 0.05, 0.02, 0.10, 0.05, 0.01,
            0.05, 0.0};
    if (kind == WorkVector) for (int e = 4; e < 8; e++) mix[e] = 0.70;
  end
  per_issue = 0.0;
  for (int e = 0; e < NUM_EVENTS; e++) per_issue += PlantEventPower[e] * mix[e];
  return (per_issue * rate + PlantLeakage) / PlantVoltage;
endfunction

task automatic test_dir_rail_trip_voltage();
  int unsigned decisive[2];
  int unsigned trips[2];
  int unsigned undecided;
  real         minimum;
  int unsigned limit_code;

  set_watchdog(200_000);
  dir_force_codes(DirCodeHigh);
  set_workloads(0, NUM_CORES - 1, WorkLight);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = VoltLightRate;
  core_workload[0] = WorkVirus;
  core_workload[1] = WorkVector;
  core_rate[0] = VoltFullRate;
  core_rate[1] = VoltFullRate;

  // SETUP
  minimum = (volt_core_amps(WorkVirus, VoltFullRate) - volt_core_amps(WorkVector, VoltFullRate))
          * VoltageCross;
  write_plant_model(TripInterval);
  write_rail_guard(VoltMargin, 24.0);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  write_partition(0, CORES_PER_RAIL, NUM_CORES - 1, 16, 0.0, 0.0);
  write_partition(1, 0, 0, 16, minimum, 0.0);
  write_partition(2, 1, 1, 16, 0.0, 0.0);
  write_partition(3, 2, CORES_PER_RAIL - 1, 16, VoltNeighbourMinimum, 0.0);
  reg_write(REG_PART_ENABLE, 32'h0F);
  wait_boundary();
  commit_or_fail();
  repeat (6) wait_boundary();

  // Limit a few amps over the highest forecast of the steady load
  clear_rail_guard_figures();
  repeat (4) wait_boundary();
  limit_code = int'(rail_peak_max[0] >>> 8) + int'(VoltLimitAbove * 64.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, limit_code);
  reg_write(REG_RAIL_NOMINAL_VOLTAGE, VoltLowCode);
  commit_or_fail();
  measure("core0_minimum", minimum, "W");
  measure("rail0_limit", real'(limit_code) / 64.0, "A");
  repeat (4) wait_boundary();
  begin
    int unsigned entries, stamped, others, guards, aborts;
    trip_drain_log(0, 0, entries, stamped, others, guards, aborts);
    test_check(entries + others == 0, $sformatf(
               "%0d rail trips on the steady load before any step", entries + others));
  end
  trip_clear_status();

  // RUN
  undecided = 0;
  for (int setting = 0; setting < 2; setting++) begin
    decisive[setting] = 0;
    trips[setting] = 0;
    if (setting == 1) begin
      reg_write(REG_RAIL_NOMINAL_VOLTAGE, VoltHighCode);
      commit_or_fail();
      test_check(rail_active.nominal_voltage == VoltHighCode,
                 "RAIL_NOMINAL_VOLTAGE not applied in the mirror");
    end
    for (int round = 0; round < VoltRounds; round++) begin
      longint trip;
      longint step;
      longint low [2];
      longint high[2];
      longint guaranteed[2];
      logic [LEVEL_W-1:0] prior[2];
      bit     raised[2];
      int     rise;
      int     first;
      longint peak;
      int unsigned entries, stamped, others, guards, aborts;

      repeat (VoltRestIntervals) wait_boundary();
      trip = boundary_cycle + longint'(VoltLeadCycles);
      trip += (longint'(RailFrameCycles) - (trip - cycle0) % longint'(RailFrameCycles))
            % longint'(RailFrameCycles);
      step = trip - longint'(TripStepLead);

      // One frame of the virus mix on the stepping cores
      dir_record_start();
      wait_until_cycle(step);
      for (int c = VoltStepFirst; c <= VoltStepLast; c++) core_workload[c] = WorkVirus;
      wait_until_cycle(step + longint'(RailFrameCycles));
      for (int c = VoltStepFirst; c <= VoltStepLast; c++) core_workload[c] = WorkLight;

      // Live excess of cores 0 and 1 in the frame the evaluation ranks
      wait_until_cycle(trip - 20);
      peak = rail_peak_state[0];
      guaranteed[0] = longint'(active_cfg.part_min[1]);
      guaranteed[1] = 0;
      for (int i = 0; i < 2; i++) begin
        low[i]  = -1;
        high[i] = -1;
        for (int k = LiveLatencyMin; k <= LiveLatencyMax; k++) begin
          longint excess;
          excess = live_power(live_load_frame[i][k]) - guaranteed[i];
          if (excess < 0) excess = 0;
          if (low[i] < 0 || excess < low[i]) low[i] = excess;
          if (excess > high[i]) high[i] = excess;
        end
      end
      wait_until_cycle(trip + longint'(TripWatch));
      dir_record_stop();

      rise = dir_rec_index(trip + 1);
      for (int i = 0; i < 2; i++) begin
        prior[i]  = dir_rec_throttle[rise-1][i];
        raised[i] = dir_rec_throttle[rise][i] > prior[i];
      end
      first = (low[0] > high[1]) ? 0 : (low[1] > high[0]) ? 1 : -1;
      $display("VOLTAGE %s V %0d round %0d trip in cycle %0d, model peak %0.2f A, excess core 0 %0d..%0d core 1 %0d..%0d, levels %0d->%0d and %0d->%0d",
               test_name, rail_active.nominal_voltage, round, trip - cycle0,
               real'(peak) / 256.0 / 64.0, low[0], high[0], low[1], high[1], prior[0],
               dir_rec_throttle[rise][0], prior[1], dir_rec_throttle[rise][1]);

      wait_until_cycle(trip + longint'(TripLogWait));
      trip_drain_log(0, trip - cycle0, entries, stamped, others, guards, aborts);
      trip_clear_status();
      test_check(others == 0 && guards == 0, $sformatf(
                 "%0d trips of other rails and %0d guard breaks logged", others, guards));

      // A round counts when both cores were candidates and the order is
      // known at every latency
      if (first < 0 || prior[0] != 0 || prior[1] != 0 || !(raised[0] || raised[1])) begin
        undecided++;
        continue;
      end
      trips[setting]++;
      test_check(first == 1 - setting, $sformatf(
                 "at RAIL_NOMINAL_VOLTAGE %0d the testbench model puts core %0d first, the setup expects core %0d",
                 rail_active.nominal_voltage, first, 1 - setting));
      test_check(raised[first], $sformatf(
                 "at RAIL_NOMINAL_VOLTAGE %0d the trip in cycle %0d raised core %0d and not core %0d, which leads by live excess",
                 rail_active.nominal_voltage, trip - cycle0, 1 - first, first));
      test_check(entries == 1 && stamped == 1, $sformatf(
                 "trip in cycle %0d: %0d EV_RAIL_TRIP entries, %0d stamped in the bound",
                 trip - cycle0, entries, stamped));
      if (!raised[1-first]) decisive[setting]++;
    end
  end

  measure("trips_low_voltage", real'(trips[0]), "trips");
  measure("trips_high_voltage", real'(trips[1]), "trips");
  measure("single_raises_low_voltage", real'(decisive[0]), "trips");
  measure("single_raises_high_voltage", real'(decisive[1]), "trips");
  measure("rounds_undecided", real'(undecided), "rounds");
  test_check(decisive[0] > 0 && decisive[1] > 0, $sformatf(
             "%0d and %0d trips raised one of the two cores alone at the low and high voltage, so the order was not shown",
             decisive[0], decisive[1]));
endtask
