// Rail trips on a load step that is spread unevenly over the rail's cores, so
// that the live-excess order of the trip differs from the core index order.
// With every partition minimum at 0 no core has a guaranteed portion, so a
// core's live excess is its live current and the order follows its frame load
// S(c). The cores raised with a trip must be the first cores of that order.
localparam int unsigned OrderRounds = 2;
localparam int unsigned OrderLeadCycles = 200;  // from the boundary to the planned trip
localparam int unsigned OrderKeepLevel = 15;
localparam int unsigned OrderRestIntervals = 3;
localparam real OrderLightRate = 0.8;
// Lower than the 38 A of the stage trips. At 38 A the testbench model put the
// stepped frame between 37.1 A and 48.6 A on seeds 1 to 3, so some steps did
// not trip, while light work predicts about 17 A.
localparam int unsigned OrderLimitAmps = 32;

// Scales of the virus mix over the eight cores of a rail, by round. Every
// pattern puts its heaviest core above a lower-indexed one. The step changes
// the mix at the light issue rate, because the throttle of light work caps a
// core near 0.94 issues a cycle and would flatten a step of the rate itself.
localparam real OrderMixScales[OrderRounds][CORES_PER_RAIL] = '{
    '{-1.0, 1.0, -1.0, 1.5, -1.0, -1.0, 3.0, -1.0},
    '{-1.0, 3.0, -1.0, -1.0, 1.0, -1.0, -1.0, 1.5}
};

// Core a is ahead of core b in the order for every latency
function automatic bit order_surely_ahead(input longint low[CORES_PER_RAIL],
                                          input longint high[CORES_PER_RAIL], input int a,
                                          input int b);
  if (low[a] > high[b]) return 1'b1;
  return low[a] == high[b] && low[a] == high[a] && low[b] == high[b] && a < b;
endfunction

task automatic test_dir_rail_trip_order();
  int unsigned trips_checked;
  int unsigned pairs_decided;
  int unsigned raised_total;

  set_watchdog(80_000);
  dir_force_codes(DirCodeHigh);
  set_workloads(0, NUM_CORES - 1, WorkLight);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = OrderLightRate;

  // SETUP
  write_plant_model(TripInterval);
  write_rail_guard(4.0, 24.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), OrderLimitAmps * 64);
  end
  wait_boundary();
  commit_or_fail();
  for (int p = 0; p < NUM_PARTS; p++) begin
    test_check(active_cfg.part_min[p] == 0, $sformatf(
               "partition %0d has a minimum, so guaranteed portions are not 0", p));
  end
  repeat (6) wait_boundary();
  begin
    int unsigned trips, stamped, others, guards, aborts;
    trip_drain_log(0, 0, trips, stamped, others, guards, aborts);
    test_check(trips + others == 0, $sformatf(
               "%0d rail trips on light work before any step", trips + others));
  end
  trip_clear_status();
  clear_rail_overruns();

  // RUN
  trips_checked = 0;
  pairs_decided = 0;
  raised_total = 0;
  for (int round = 0; round < OrderRounds; round++) begin
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      longint trip;
      longint step;
      longint low [CORES_PER_RAIL];
      longint high[CORES_PER_RAIL];
      logic [LEVEL_W-1:0] prior[CORES_PER_RAIL];
      bit     raised[CORES_PER_RAIL];
      int     raised_count;
      int     rise;
      int     first_rise;
      int     first_core;
      longint peak;
      string  text;
      int unsigned trips, stamped, others, guards, aborts;

      repeat (OrderRestIntervals) wait_boundary();
      trip = boundary_cycle + longint'(OrderLeadCycles);
      trip += (longint'(RailFrameCycles) - (trip - cycle0) % longint'(RailFrameCycles))
            % longint'(RailFrameCycles);
      step = trip - longint'(TripStepLead);

      // One frame of the virus mix on the pattern's cores
      dir_record_start();
      wait_until_cycle(step);
      for (int i = 0; i < CORES_PER_RAIL; i++) begin
        if (OrderMixScales[round][i] > 0.0) begin
          core_workload[rail*CORES_PER_RAIL+i] = WorkVirus;
          core_mix_scale[rail*CORES_PER_RAIL+i] = OrderMixScales[round][i];
        end
      end
      wait_until_cycle(step + longint'(RailFrameCycles));
      for (int i = 0; i < CORES_PER_RAIL; i++) begin
        core_workload[rail*CORES_PER_RAIL+i] = WorkLight;
        core_mix_scale[rail*CORES_PER_RAIL+i] = 1.0;
      end

      // Loads of the frame that the evaluation before the trip ranks, and
      // the testbench model's peak for that evaluation
      wait_until_cycle(trip - 20);
      peak = rail_peak_state[rail];
      for (int i = 0; i < CORES_PER_RAIL; i++) begin
        low[i]  = -1;
        high[i] = -1;
        for (int k = LiveLatencyMin; k <= LiveLatencyMax; k++) begin
          longint live;
          live = live_current(live_load_frame[rail*CORES_PER_RAIL+i][k]);
          if (low[i] < 0 || live < low[i]) low[i] = live;
          if (live > high[i]) high[i] = live;
        end
      end
      wait_until_cycle(trip + longint'(TripWatch));
      dir_record_stop();

      // First rise on the rail, for the report
      first_rise = -1;
      first_core = -1;
      for (int k = 1; k < dir_rec_cycle.size() && first_rise < 0; k++) begin
        for (int i = 0; i < CORES_PER_RAIL && first_rise < 0; i++) begin
          int c;
          c = rail * CORES_PER_RAIL + i;
          if (dir_rec_throttle[k][c] > dir_rec_throttle[k-1][c]) begin
            first_rise = k;
            first_core = c;
          end
        end
      end

      // Cores raised in the cycle after the trip
      rise = dir_rec_index(trip + 1);
      text = "";
      raised_count = 0;
      for (int i = 0; i < CORES_PER_RAIL; i++) begin
        int c;
        c = rail * CORES_PER_RAIL + i;
        prior[i] = dir_rec_throttle[rise-1][c];
        raised[i] = dir_rec_throttle[rise][c] > prior[i];
        text = {text, $sformatf(" %0d:%0d..%0d%s", c, low[i], high[i], raised[i] ? "*" : "")};
        test_check(prior[i] < LEVEL_W'(OrderKeepLevel), $sformatf(
                   "rail %0d: core %0d at level %0d before the trip, so it is no candidate", rail,
                   c, prior[i]));
        if (raised[i]) begin
          raised_count++;
          test_check(dir_rec_throttle[rise][c] == LEVEL_W'(OrderKeepLevel), $sformatf(
                     "rail %0d: core %0d raised with the trip to %0d, its keep level is %0d",
                     rail, c, dir_rec_throttle[rise][c], OrderKeepLevel));
        end
      end
      $display("ORDER %s round %0d rail %0d trip in cycle %0d, model peak %0.2f A, live current (raised *)%s",
               test_name, round, rail, trip - cycle0, real'(peak) / 256.0 / 64.0, text);
      raised_total += raised_count;
      test_check(raised_count > 0, $sformatf(
                 "rail %0d: no core rose in cycle %0d after the step in cycle %0d (first rise %s, testbench model peak %0.2f A against %0.2f A)",
                 rail, trip + 1 - cycle0, step - cycle0, first_rise < 0 ? "none" :
                 $sformatf("core %0d in cycle %0d", first_core, dir_rec_cycle[first_rise] - cycle0),
                 real'(peak) / 256.0 / 64.0, real'(rail_active.current_limit[rail]) / 64.0));

      // No core left down may rank ahead of a raised one
      for (int a = 0; a < CORES_PER_RAIL; a++) begin
        for (int b = 0; b < CORES_PER_RAIL; b++) begin
          if (!raised[b] || raised[a]) continue;
          if (order_surely_ahead(low, high, a, b) || order_surely_ahead(low, high, b, a)) begin
            pairs_decided++;
          end
          test_check(!order_surely_ahead(low, high, a, b), $sformatf(
                     "rail %0d: core %0d raised while core %0d, ahead of it by live excess, was not:%s",
                     rail, rail * CORES_PER_RAIL + b, rail * CORES_PER_RAIL + a, text));
        end
      end

      // The pattern's heaviest core must lead the order at every latency
      begin
        int top;
        top = 0;
        for (int i = 1; i < CORES_PER_RAIL; i++) begin
          if (OrderMixScales[round][i] > OrderMixScales[round][top]) top = i;
        end
        for (int i = 0; i < CORES_PER_RAIL; i++) begin
          test_check(i == top || order_surely_ahead(low, high, top, i), $sformatf(
                     "rail %0d: the step left core %0d not surely ahead of core %0d:%s", rail,
                     rail * CORES_PER_RAIL + top, rail * CORES_PER_RAIL + i, text));
        end
      end
      trips_checked++;

      wait_until_cycle(trip + longint'(TripLogWait));
      trip_drain_log(rail, trip - cycle0, trips, stamped, others, guards, aborts);
      test_check(trips == 1 && stamped == 1, $sformatf(
                 "rail %0d trip in cycle %0d: %0d EV_RAIL_TRIP entries, %0d stamped in the bound",
                 rail, trip - cycle0, trips, stamped));
      test_check(others == 0 && guards == 0, $sformatf(
                 "%0d trips of other rails and %0d guard breaks logged", others, guards));
      trip_clear_status();
    end
  end

  measure("trips_checked", real'(trips_checked), "trips");
  measure("cores_raised", real'(raised_total), "cores");
  measure("pairs_decided", real'(pairs_decided), "pairs");
endtask
