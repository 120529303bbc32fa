module tb_hrt_thermal_limiter;
  import hrt_pkg::*;

  localparam int unsigned Seed = 32'd7341;
  localparam int unsigned GainFrac = PI_GAIN_FRAC;
  localparam longint HeadroomFull = 240;
  localparam int unsigned ScanSettle = 2 * NUM_SENSORS + 8;  // cycles for the scan to see a change

  // DUT CONNECTIONS
  logic                                 clk;
  logic                                 rst_n;
  hrt_cfg_t                             cfg;
  hrt_seq_t                             seq;
  hrt_therm_sample_t                    therm;
  hrt_core_alloc_t   [   NUM_CORES-1:0] core_alloc;
  level_t            [   NUM_CORES-1:0] guard_level;
  logic              [   NUM_CORES-1:0] live_above;
  level_t            [   NUM_CORES-1:0] thermal_level;
  logic                                 critical;
  temp_t             [NUM_HOTSPOTS-1:0] hotspot_temp;
  logic              [NUM_HOTSPOTS-1:0] hotspot_invalid;
  logic              [NUM_HOTSPOTS-1:0] hotspot_over;
  logic              [NUM_HOTSPOTS-1:0] hotspot_guard;
  logic                                 done;

  hrt_thermal_limiter u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg.thermal),
      .seq_i            (seq),
      .therm_i          (therm),
      .core_alloc_i     (core_alloc),
      .guard_level_i    (guard_level),
      .live_above_i     (live_above),
      .thermal_level_o  (thermal_level),
      .critical_o       (critical),
      .hotspot_temp_o   (hotspot_temp),
      .hotspot_invalid_o(hotspot_invalid),
      .hotspot_over_o   (hotspot_over),
      .hotspot_guard_o  (hotspot_guard),
      .done_o           (done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // BOOKKEEPING
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned failed_cases;
  int unsigned escalations;
  bit          model_on;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("  mismatch at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void report(string name);
    if (errors == 0 && checks > 0) begin
      $display("RESULT %s PASS checks=%0d", name, checks);
    end else begin
      $display("RESULT %s FAIL checks=%0d errors=%0d", name, checks, errors);
      failed_cases++;
    end
    errors = 0;
    checks = 0;
  endfunction

  function automatic void pi_step(inout longint integral, output longint out, input longint error,
                                  input longint kp, input longint ki, input longint out_max);
    longint sum = integral + error * ki;
    if (sum < 0) sum = 0;
    if (sum > (out_max <<< GainFrac)) sum = out_max <<< GainFrac;
    integral = sum;
    out = (sum + error * kp + (longint'(1) <<< (GainFrac - 1))) >>> GainFrac;
    if (out < 0) out = 0;
    if (out > out_max) out = out_max;
  endfunction

  // MODEL STATE
  longint m_reading  [ NUM_SENSORS];
  bit     m_seen     [ NUM_SENSORS];
  longint m_captured [ NUM_SENSORS];  // port cycle of the last reading
  longint m_integral [NUM_HOTSPOTS];
  longint e_temp     [NUM_HOTSPOTS];
  bit     e_invalid  [NUM_HOTSPOTS];
  bit     e_critical;

  // A sensor is valid in cycle x when enabled, read, in range and younger
  // than the stale time, its age counting from two cycles after the port.
  function automatic bit sensor_valid(int s, longint at);
    longint age = at - (m_captured[s] + 2);
    return cfg.thermal.sensor_enable[s] && m_seen[s]
        && m_reading[s] >= longint'(cfg.thermal.temp_valid_min)
        && m_reading[s] <= longint'(cfg.thermal.temp_valid_max)
        && age < longint'(cfg.thermal.temp_stale_time);
  endfunction

  task automatic model_reset();
    for (int s = 0; s < NUM_SENSORS; s++) begin
      m_reading[s]  = 0;
      m_seen[s]     = 0;
      m_captured[s] = 0;
    end
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      m_integral[h] = HeadroomFull <<< GainFrac;
      e_temp[h]     = 0;
      e_invalid[h]  = 0;
    end
    e_critical = 0;
  endtask

  always @(posedge clk) cycle++;

  // Critical flag, checked every cycle against the readings of the model
  always @(negedge clk) begin
    if (rst_n && model_on) begin
      bit next_critical;
      next_critical = 0;
      check(critical == e_critical, $sformatf("critical %0b expected %0b", critical, e_critical));
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (sensor_valid(
                s, longint'(cycle) + 1
            ) && m_reading[s] > longint'(cfg.thermal.critical_limit)) begin
          next_critical = 1;
        end
      end
      e_critical = next_critical;
      if (therm.valid && therm.id < NUM_SENSORS) begin
        m_reading[therm.id]  = longint'(therm.reading);
        m_seen[therm.id]     = 1;
        m_captured[therm.id] = longint'(cycle);
      end
    end
  end

  // SHARED-RESOURCE ORDER
  // Flagged cores first by excess, largest first, then the rest, ties to the
  // lower index. Pass one fills flagged cores up to their keep levels, and
  // steps left over go to every core up to 15 while the hotspot is above its
  // limit, live-above cores first. The keep level is one under the guard
  // level for a core with a guaranteed portion, and the guard level for a
  // core without.
  function automatic longint keep_of(int c);
    if (core_alloc[c].guaranteed == '0 || guard_level[c] == '0) return longint'(guard_level[c]);
    return longint'(guard_level[c]) - 1;
  endfunction

  function automatic longint excess_of(int c);
    longint b = longint'(core_alloc[c].budget);
    longint g = longint'(core_alloc[c].guaranteed);
    return (b > g) ? b - g : 0;
  endfunction

  function automatic bit comes_before(int a, int b);
    if (core_alloc[a].above != core_alloc[b].above) return core_alloc[a].above;
    if (core_alloc[a].above && excess_of(a) != excess_of(b)) return excess_of(a) > excess_of(b);
    return a < b;
  endfunction

  function automatic bit escalates_before(int a, int b);
    if (live_above[a] != live_above[b]) return live_above[a];
    return comes_before(a, b);
  endfunction

  function automatic void hotspot_levels(input int h, input longint steps, input bit hot,
                                         output longint levels[CORES_PER_CLUSTER],
                                         output bit escalated);
    int     order[CORES_PER_CLUSTER];
    longint left;
    for (int k = 0; k < CORES_PER_CLUSTER; k++) order[k] = h * CORES_PER_CLUSTER + k;
    for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
      for (int j = i + 1; j < CORES_PER_CLUSTER; j++) begin
        if (comes_before(order[j], order[i])) begin
          int t = order[i];
          order[i] = order[j];
          order[j] = t;
        end
      end
    end
    left = steps;
    for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
      int     c = order[i];
      longint room = core_alloc[c].above ? keep_of(c) : 0;
      longint take = (left < room) ? left : room;
      levels[c%CORES_PER_CLUSTER] = take;
      left -= take;
    end
    escalated = hot && left > 0;
    if (!escalated) return;
    for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
      for (int j = i + 1; j < CORES_PER_CLUSTER; j++) begin
        if (escalates_before(order[j], order[i])) begin
          int t = order[i];
          order[i] = order[j];
          order[j] = t;
        end
      end
    end
    for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
      int     c = order[i];
      longint room = 15 - levels[c%CORES_PER_CLUSTER];
      longint take = (left < room) ? left : room;
      levels[c%CORES_PER_CLUSTER] += take;
      left -= take;
    end
  endfunction

  // DRIVERS
  task automatic idle(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic send(int unsigned id, int unsigned reading);
    @(posedge clk);
    #1;
    therm.valid   = 1'b1;
    therm.id      = SENSOR_ID_W'(id);
    therm.reading = temp_t'(reading);
    @(posedge clk);
    #1;
    therm.valid = 1'b0;
  endtask

  // Boundary and stage E, with the hotspots taken from the model at t0
  task automatic interval(input bit abort_stage = 0);
    int unsigned cycles;
    longint      steps  [NUM_HOTSPOTS];
    bit          over   [NUM_HOTSPOTS];
    bit          hot    [NUM_HOTSPOTS];
    level_t      prior  [   NUM_CORES];

    @(posedge clk);
    #1;
    seq.t0 = 1'b1;
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      longint hottest = -1;
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (int'(cfg.thermal.sensor_hotspot[s]) == h && sensor_valid(
                s, longint'(cycle)
            ) && m_reading[s] > hottest) begin
          hottest = m_reading[s];
        end
      end
      e_invalid[h] = (hottest < 0);
      if (hottest >= 0) e_temp[h] = hottest;
    end
    @(posedge clk);
    #1;
    seq.t0 = 1'b0;
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      check(longint'(hotspot_temp[h]) == e_temp[h], $sformatf(
            "hotspot_temp[%0d] %0d expected %0d", h, hotspot_temp[h], e_temp[h]));
      check(hotspot_invalid[h] == e_invalid[h], $sformatf("hotspot_invalid[%0d]", h));
    end
    idle(3);

    for (int c = 0; c < NUM_CORES; c++) prior[c] = thermal_level[c];
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      longint out;
      over[h]  = !e_invalid[h] && e_temp[h] > longint'(cfg.thermal.thermal_limit) + longint'(cfg.thermal.thermal_margin);
      hot[h]   = !e_invalid[h] && e_temp[h] > longint'(cfg.thermal.thermal_limit);
      steps[h] = 0;
      if (!e_invalid[h] && !abort_stage) begin
        pi_step(m_integral[h], out, longint'(cfg.thermal.thermal_limit) - e_temp[h], cfg.thermal.thermal_kp,
                cfg.thermal.thermal_ki, HeadroomFull);
        steps[h] = (HeadroomFull - out + 2) >>> 2;
      end
    end
    seq.start[STAGE_ESTIMATE] = 1'b1;
    @(posedge clk);
    #1;
    seq.start[STAGE_ESTIMATE] = 1'b0;
    cycles = 1;
    while (!done && cycles < 120) begin
      if (abort_stage && cycles == 4) seq.abort = 1'b1;
      @(posedge clk);
      #1;
      seq.abort = 1'b0;
      cycles++;
    end
    if (abort_stage) begin
      check(!done, "done after abort");
      for (int c = 0; c < NUM_CORES; c++)
      check(thermal_level[c] == prior[c], "abort changed a level");
      return;
    end
    check(done && cycles <= WC_ESTIMATE, $sformatf("thermal stage took %0d cycles", cycles));
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      longint levels[CORES_PER_CLUSTER];
      bit     escalated;
      hotspot_levels(h, steps[h], hot[h], levels, escalated);
      if (e_invalid[h]) escalated = 0;
      for (int k = 0; k < CORES_PER_CLUSTER; k++) begin
        int     c = h * CORES_PER_CLUSTER + k;
        longint expected = e_invalid[h] ? longint'(cfg.thermal.hotspot_safe_level) : levels[k];
        check(longint'(thermal_level[c]) == expected, $sformatf(
              "thermal_level[%0d] %0d expected %0d", c, thermal_level[c], expected));
      end
      check(hotspot_over[h] == over[h], $sformatf("hotspot_over[%0d]", h));
      check(hotspot_guard[h] == escalated, $sformatf("hotspot_guard[%0d] %0b expected %0b", h,
                                                     hotspot_guard[h], escalated));
      if (escalated) escalations++;
    end
    idle(1);
    check(hotspot_guard == '0, "hotspot_guard longer than one cycle");
  endtask

  task automatic cfg_default();
    cfg               = '0;
    cfg.thermal.sensor_enable = '1;
    for (int s = 0; s < NUM_SENSORS; s++) cfg.thermal.sensor_hotspot[s] = HOTSPOT_IDX_W'(s / 5);
    cfg.thermal.temp_valid_min     = temp_t'(10 << TEMP_FRAC);
    cfg.thermal.temp_valid_max     = temp_t'(140 << TEMP_FRAC);
    cfg.thermal.temp_stale_time    = 16'd2000;
    cfg.thermal.thermal_limit      = temp_t'(95 << TEMP_FRAC);
    cfg.thermal.thermal_margin     = temp_t'(5 << TEMP_FRAC);
    cfg.thermal.critical_limit     = temp_t'(115 << TEMP_FRAC);
    cfg.thermal.thermal_kp         = gain_t'(16'h0800);
    cfg.thermal.thermal_ki         = gain_t'(16'h0100);
    cfg.thermal.hotspot_safe_level = level_t'(9);
  endtask

  // Flags, budgets and guard levels, with equal excesses now and then
  task automatic random_alloc();
    for (int c = 0; c < NUM_CORES; c++) begin
      int unsigned guaranteed = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 4000);
      int unsigned excess = ($urandom_range(0, 3) == 0) ? 256 : $urandom_range(0, 3000);
      core_alloc[c].above      = 1'($urandom_range(0, 1));
      core_alloc[c].guaranteed = power_t'(guaranteed);
      core_alloc[c].budget     = power_t'(guaranteed + excess);
      guard_level[c]           = level_t'($urandom_range(0, 15));
      live_above[c]            = 1'($urandom_range(0, 1));
    end
  endtask

  task automatic sweep_sensors(int unsigned low, int unsigned high);
    for (int s = 0; s < NUM_SENSORS; s++) send(s, $urandom_range(low, high));
  endtask

  // CASES
  task automatic case_reset();
    idle(3);
    check(thermal_level == '0 && !critical && hotspot_over == '0 && hotspot_invalid == '0,
          "outputs not clear after reset");
    report("thermal_reset");
  endtask

  task automatic case_hotspots();
    for (int k = 0; k < 12; k++) begin
      for (int s = 0; s < NUM_SENSORS; s++)
      cfg.thermal.sensor_hotspot[s] = HOTSPOT_IDX_W'($urandom_range(0, 7));
      random_alloc();
      sweep_sensors(60 << TEMP_FRAC, 112 << TEMP_FRAC);
      idle(ScanSettle);
      interval();
    end
    report("hotspot_maximum_and_levels");
  endtask

  task automatic case_invalid();
    cfg_default();
    sweep_sensors(70 << TEMP_FRAC, 90 << TEMP_FRAC);
    // hotspot 2 loses every sensor: two disabled, three out of range
    cfg.thermal.sensor_enable[10] = 1'b0;
    cfg.thermal.sensor_enable[11] = 1'b0;
    send(12, 5 << TEMP_FRAC);
    send(13, 150 << TEMP_FRAC);
    send(14, 0);
    // ids past the last sensor are ignored, even with a critical reading
    for (int id = NUM_SENSORS; id < 64; id++) send(id, 130 << TEMP_FRAC);
    // hotspot 3 keeps one valid sensor among disabled hot ones
    cfg.thermal.sensor_enable[15] = 1'b0;
    cfg.thermal.sensor_enable[16] = 1'b0;
    send(15, 125 << TEMP_FRAC);
    idle(ScanSettle);
    check(!critical, "critical from an ignored or disabled sensor");
    interval();
    check(hotspot_invalid[2] && !hotspot_invalid[3], "hotspot validity");
    for (int c = 8; c < 12; c++) check(thermal_level[c] == cfg.thermal.hotspot_safe_level, "safe level");
    cfg_default();
    report("invalid_sensors");
  endtask

  task automatic case_stale();
    cfg_default();
    cfg.thermal.temp_stale_time = 16'd400;
    sweep_sensors(70 << TEMP_FRAC, 90 << TEMP_FRAC);
    idle(ScanSettle);
    interval();
    // hotspot 5 stops reporting while the others refresh
    for (int round = 0; round < 4; round++) begin
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (s / 5 != 5) send(s, $urandom_range(70 << TEMP_FRAC, 90 << TEMP_FRAC));
      end
      idle(60);
    end
    idle(ScanSettle);
    interval();
    check(hotspot_invalid[5] && !hotspot_invalid[4], "stale hotspot not invalid");
    sweep_sensors(70 << TEMP_FRAC, 90 << TEMP_FRAC);
    idle(ScanSettle);
    interval();
    check(!hotspot_invalid[5], "fresh hotspot still invalid");
    cfg_default();
    report("stale_sensors");
  endtask

  task automatic case_critical();
    cfg_default();
    sweep_sensors(70 << TEMP_FRAC, 90 << TEMP_FRAC);
    idle(4);
    // rises two cycles after the port and holds while the reading stands
    @(posedge clk);
    #1;
    therm.valid   = 1'b1;
    therm.id      = SENSOR_ID_W'(21);
    therm.reading = temp_t'(120 << TEMP_FRAC);
    @(posedge clk);
    #1;
    therm.valid = 1'b0;
    check(!critical, "critical one cycle after the port");
    @(posedge clk);
    #1;
    check(critical, "critical not two cycles after the port");
    idle(50);
    check(critical, "critical dropped while the reading stands");
    send(21, 100 << TEMP_FRAC);
    idle(2);
    check(!critical, "critical held after a cool reading");
    // a hot sensor going stale or being disabled also clears it
    cfg.thermal.temp_stale_time = 16'd300;
    send(7, 118 << TEMP_FRAC);
    idle(4);
    check(critical, "critical missing");
    idle(300);
    check(!critical, "critical held by a stale sensor");
    cfg.thermal.temp_stale_time = 16'd2000;
    send(7, 118 << TEMP_FRAC);
    idle(4);
    cfg.thermal.sensor_enable[7] = 1'b0;
    idle(3);
    check(!critical, "critical held by a disabled sensor");
    cfg_default();
    // random readings around the limit
    for (int k = 0; k < 400; k++) begin
      send($urandom_range(0, 45), $urandom_range(100 << TEMP_FRAC, 130 << TEMP_FRAC));
      idle($urandom_range(0, 5));
      if (k % 50 == 0) cfg.thermal.sensor_enable = {$urandom(), $urandom()};
    end
    cfg_default();
    sweep_sensors(70 << TEMP_FRAC, 90 << TEMP_FRAC);
    idle(4);
    report("critical_flag");
  endtask

  task automatic case_levels();
    cfg_default();
    // flagged cores by excess up to their keep levels, the rest only in escalation
    for (int k = 0; k < 20; k++) begin
      cfg.thermal.thermal_kp = gain_t'($urandom_range(0, 16'h2000));
      cfg.thermal.thermal_ki = gain_t'($urandom_range(0, 16'h0800));
      random_alloc();
      sweep_sensors(85 << TEMP_FRAC, 108 << TEMP_FRAC);
      idle(ScanSettle);
      interval();
    end
    report("hotspot_levels");
  endtask

  // Hotspot 0 runs hot with the loop gains high enough to saturate. Core 1
  // has the largest excess, cores 0 and 3 tie and core 2 is not flagged, so
  // the first pass fills 1, 0, 3 up to their keep levels (15, one under the
  // guards of 6 and 4) before the escalation reaches core 2. Written out
  // from the rule, not from the model. No core is live-above.
  task automatic case_order();
    int unsigned first_escalation;
    cfg_default();
    cfg.thermal.thermal_kp = gain_t'(16'h0000);
    cfg.thermal.thermal_ki = gain_t'(16'h0400);
    core_alloc = '0;
    guard_level = '0;
    live_above = '0;
    core_alloc[0] = '{budget: power_t'(900), guaranteed: power_t'(400), above: 1'b1};
    core_alloc[1] = '{budget: power_t'(2000), guaranteed: power_t'(0), above: 1'b1};
    core_alloc[2] = '{budget: power_t'(5000), guaranteed: power_t'(5000), above: 1'b0};
    core_alloc[3] = '{budget: power_t'(600), guaranteed: power_t'(100), above: 1'b1};
    guard_level[0] = level_t'(6);
    guard_level[1] = level_t'(15);
    guard_level[2] = level_t'(3);
    guard_level[3] = level_t'(4);
    // cool down first, so the loop starts from no steps at all
    sweep_sensors(70 << TEMP_FRAC, 80 << TEMP_FRAC);
    idle(ScanSettle);
    for (int k = 0; k < 20 && thermal_level[3:0] != '0; k++) interval();
    check(thermal_level[3:0] == '0, "hotspot 0 still throttled after cooling");
    for (int s = 0; s < 5; s++) send(s, 100 << TEMP_FRAC);
    idle(ScanSettle);
    first_escalation = 0;
    escalations = 0;
    for (int k = 0; k < 40 && thermal_level[2] != 4'd15; k++) begin
      int unsigned escalations_before = escalations;
      interval();
      if (thermal_level[0] != 0) check(thermal_level[1] == 15, "core 0 raised before core 1 is full");
      if (thermal_level[3] != 0) check(thermal_level[0] >= 5, "core 3 raised before core 0 is at its keep level");
      if (thermal_level[2] != 0) begin
        check(thermal_level[0] == 15 && thermal_level[3] == 15,
              "core 2 raised before the flagged cores are at 15");
      end
      if (escalations != escalations_before) begin
        check(thermal_level[0] >= 5 && thermal_level[3] >= 3,
              "guard event before every flagged core is at its keep level");
        if (first_escalation == 0) first_escalation = k + 1;
      end else if (first_escalation == 0) begin
        check(thermal_level[0] <= 5 && thermal_level[3] <= 3 && thermal_level[2] == 0,
              "a level past its keep level without a guard event");
      end
    end
    check(first_escalation != 0 && thermal_level[2] == 15, "escalation never reached core 2");
    check(thermal_level[0] == 15 && thermal_level[3] == 15, "escalation left a core below 15");
    // below the limit the escalation stops and the keep levels hold
    for (int s = 0; s < 5; s++) send(s, 80 << TEMP_FRAC);
    idle(ScanSettle);
    interval();
    check(thermal_level[0] == 5 && thermal_level[1] == 15 && thermal_level[2] == 0
          && thermal_level[3] == 3, "levels past the keep levels below the limit");
    core_alloc = '0;
    guard_level = '0;
    cfg_default();
    sweep_sensors(70 << TEMP_FRAC, 80 << TEMP_FRAC);
    idle(ScanSettle);
    report("hotspot_order_and_escalation");
  endtask

  // Hotspot 1 runs hot. Core 4 is flagged with the larger excess but draws
  // under its guaranteed portion by the live measure, core 6 is not flagged
  // but draws above it. After the first pass, escalation takes core 6 to 15
  // before core 4 passes its keep level, and core 5 and 7 last.
  task automatic case_live_order();
    int unsigned escalated;
    cfg_default();
    cfg.thermal.thermal_kp = gain_t'(16'h0000);
    cfg.thermal.thermal_ki = gain_t'(16'h0400);
    core_alloc  = '0;
    guard_level = '0;
    live_above  = '0;
    core_alloc[4] = '{budget: power_t'(3000), guaranteed: power_t'(1000), above: 1'b1};
    core_alloc[5] = '{budget: power_t'(1000), guaranteed: power_t'(1000), above: 1'b0};
    core_alloc[6] = '{budget: power_t'(1000), guaranteed: power_t'(1000), above: 1'b0};
    core_alloc[7] = '{budget: power_t'(1000), guaranteed: power_t'(1000), above: 1'b0};
    guard_level[4] = level_t'(8);
    live_above[6]  = 1'b1;
    sweep_sensors(70 << TEMP_FRAC, 80 << TEMP_FRAC);
    idle(ScanSettle);
    for (int k = 0; k < 20 && thermal_level[7:4] != '0; k++) interval();
    check(thermal_level[7:4] == '0, "hotspot 1 still throttled after cooling");
    for (int s = 5; s < 10; s++) send(s, 100 << TEMP_FRAC);
    idle(ScanSettle);
    escalated = 0;
    for (int k = 0; k < 60 && thermal_level[7] != 4'd15; k++) begin
      interval();
      if (thermal_level[6] != 0) escalated = 1;
      if (thermal_level[4] > 7) check(thermal_level[6] == 15, "core 4 past its keep level before core 6 is full");
      if (thermal_level[5] != 0 || thermal_level[7] != 0) begin
        check(thermal_level[6] == 15 && thermal_level[4] == 15,
              "a core under its guaranteed portion raised before the others are at 15");
      end
    end
    check(escalated && thermal_level[7:4] == 16'hFFFF, "escalation did not reach every core");
    core_alloc  = '0;
    guard_level = '0;
    live_above  = '0;
    cfg_default();
    sweep_sensors(70 << TEMP_FRAC, 80 << TEMP_FRAC);
    idle(ScanSettle);
    for (int k = 0; k < 20 && thermal_level != '0; k++) interval();
    report("hotspot_live_order");
  endtask

  task automatic case_abort();
    sweep_sensors(96 << TEMP_FRAC, 108 << TEMP_FRAC);
    idle(ScanSettle);
    interval(1'b1);
    interval();
    report("thermal_abort");
  endtask

  // Three stage E runs on one latch of the hotspots. The first run's done
  // cycle carries an abort, as a boundary that cuts a late stage does, and the
  // second run starts right after it. The third starts in the second's done cycle.
  task automatic case_back_to_back();
    int unsigned cycles;
    int unsigned first_cycles;
    longint      steps  [NUM_HOTSPOTS];
    bit          hot    [NUM_HOTSPOTS];

    cfg_default();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_alloc[c].above = 1'($urandom_range(0, 1));
      guard_level[c]      = level_t'($urandom_range(0, 15));
    end
    sweep_sensors(88 << TEMP_FRAC, 108 << TEMP_FRAC);
    idle(ScanSettle);
    interval();

    first_cycles = 0;
    seq.start[STAGE_ESTIMATE] = 1'b1;
    for (int run = 0; run < 3; run++) begin
      for (int h = 0; h < NUM_HOTSPOTS; h++) begin
        longint out;
        hot[h]   = !e_invalid[h] && e_temp[h] > longint'(cfg.thermal.thermal_limit);
        steps[h] = 0;
        if (!e_invalid[h]) begin
          pi_step(m_integral[h], out, longint'(cfg.thermal.thermal_limit) - e_temp[h], cfg.thermal.thermal_kp,
                  cfg.thermal.thermal_ki, HeadroomFull);
          steps[h] = (HeadroomFull - out + 2) >>> 2;
        end
      end
      @(posedge clk);
      #1;
      seq.start[STAGE_ESTIMATE] = 1'b0;
      cycles = 1;
      while (!done && cycles < 120) begin
        @(posedge clk);
        #1;
        cycles++;
      end
      if (run == 0) first_cycles = cycles;
      check(done && cycles <= WC_ESTIMATE && cycles == first_cycles, $sformatf(
            "run %0d done after %0d cycles, first run %0d", run, cycles, first_cycles));
      for (int h = 0; h < NUM_HOTSPOTS; h++) begin
        longint levels[CORES_PER_CLUSTER];
        bit     escalated;
        hotspot_levels(h, steps[h], hot[h], levels, escalated);
        for (int k = 0; k < CORES_PER_CLUSTER; k++) begin
          int     c = h * CORES_PER_CLUSTER + k;
          longint expected = e_invalid[h] ? longint'(cfg.thermal.hotspot_safe_level) : levels[k];
          check(longint'(thermal_level[c]) == expected, $sformatf(
                "run %0d thermal_level[%0d] %0d expected %0d", run, c, thermal_level[c], expected));
        end
      end
      if (run == 0) begin
        seq.abort = 1'b1;
        @(posedge clk);
        #1;
        seq.abort = 1'b0;
      end
      seq.start[STAGE_ESTIMATE] = (run < 2);
    end
    idle(1);
    report("thermal_back_to_back");
  endtask

  // MAIN
  initial begin
    void'($urandom(Seed));
    cycle        = 0;
    errors       = 0;
    checks       = 0;
    failed_cases = 0;
    escalations  = 0;
    model_on     = 0;
    seq          = '0;
    therm        = '0;
    core_alloc   = '0;
    guard_level  = '0;
    live_above   = '0;
    cfg_default();
    rst_n = 1'b0;
    idle(4);
    model_reset();
    rst_n    = 1'b1;
    model_on = 1;

    case_reset();
    case_hotspots();
    case_invalid();
    case_stale();
    case_critical();
    case_levels();
    case_order();
    case_live_order();
    case_abort();
    case_back_to_back();

    if (failed_cases != 0) begin
      $fatal(1, "tb_hrt_thermal_limiter: %0d case(s) failed", failed_cases);
    end
    $display("tb_hrt_thermal_limiter: all cases passed after %0d cycles", cycle);
    $finish;
  end

endmodule
