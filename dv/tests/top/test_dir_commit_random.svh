// RANDOM COMMITS
// Each draw writes every field the commit check reads. A field is legal
// most of the time and otherwise lands on or next to the edge of its rule,
// so that several rules often fail together and the reporting order counts.
localparam int unsigned CommitDraws = 200;
localparam int unsigned CommitDrawsMax = 600;

function automatic bit commit_draw_bad(input int unsigned percent);
  return $urandom_range(99) < percent;
endfunction

// A value in [low, high], or low - 1 .. low - span when bad (kept at or above 0)
function automatic int unsigned commit_draw_floor(input int unsigned low, input int unsigned high,
                                                  input bit bad, input int unsigned span = 1);
  if (!bad) return $urandom_range(high, low);
  if (low == 0) return 0;
  return low - 1 - $urandom_range((span > low) ? low - 1 : span - 1);
endfunction

task automatic commit_draw_set(output ref_commit_set_t set);
  int unsigned limit;
  int unsigned sum;
  int unsigned enabled;
  int unsigned low;
  int unsigned high;

  set = ref_commit_reset();

  // Interval short enough to reach the boundary soon
  set.interval = commit_draw_floor(INTERVAL_MIN, 2 * INTERVAL_MIN, commit_draw_bad(8), 512);
  for (int s = 0; s < NUM_STAGES; s++) begin
    set.wd_limit[s] = commit_draw_floor(REF_STAGE_WORST[s], (1 << WD_LIMIT_W) - 1,
                                        commit_draw_bad(3), 4);
  end

  // Droop thresholds, hold and fault time
  set.droop_th1 = $urandom_range(255, 1);
  set.droop_th2 = commit_draw_bad(8) ? $urandom_range(255, set.droop_th1)
                                     : $urandom_range(set.droop_th1 - 1, 0);
  set.droop_hold = commit_draw_floor(8, 255, commit_draw_bad(8), 8);
  set.fault_time = commit_draw_bad(8) ? $urandom_range(set.droop_hold, 0)
                                      : $urandom_range(65535, set.droop_hold + 1);

  // Ranges, inverted by one or more
  low = $urandom_range(250, 0);
  set.code_valid_min = low;
  set.code_valid_max = commit_draw_bad(4) ? $urandom_range(low - 1, 0) : $urandom_range(255, low);
  if (set.code_valid_min == 0) set.code_valid_max = 255;
  low = $urandom_range(4000, 1);
  set.temp_valid_min = low;
  set.temp_valid_max = commit_draw_bad(4) ? low - 1 : $urandom_range(4095, low);
  low = $urandom_range(16'hFFF0, 1);
  set.cal_gain_min = low;
  set.cal_gain_max = commit_draw_bad(4) ? low - 1 : $urandom_range(16'hFFFF, low);
  set.issue_event = $urandom_range(15);

  // Limits and reserve
  set.pl1_limit = $urandom_range(20'hFFFFF, 20'h00100);
  set.pl2_limit = $urandom_range(20'hFFFFF, 20'h00100);
  limit = (set.pl1_limit < set.pl2_limit) ? set.pl1_limit : set.pl2_limit;
  set.reserve = commit_draw_bad(8) ? $urandom_range(20'hFFFFF, limit)
                                   : $urandom_range(limit - 1, 0) / $urandom_range(8, 1);

  // Minimums against the smaller limit less the reserve, and caps
  set.part_enable = $urandom_range(255, 1);
  enabled = $countones(8'(set.part_enable));
  limit = (limit > set.reserve) ? limit - set.reserve : 0;
  sum = 0;
  for (int p = 0; p < NUM_PARTS; p++) begin
    set.part_min[p] = $urandom_range(limit / enabled / 2);
    if (set.part_min[p] > 0 && commit_draw_bad(3)) begin
      set.part_cap[p] = $urandom_range(set.part_min[p] - 1, 0);
    end else begin
      set.part_cap[p] = $urandom_range(20'hFFFFF, set.part_min[p]);
    end
    if (set.part_enable[p]) sum += set.part_min[p];
  end
  if (commit_draw_bad(8)) begin
    // Lift one enabled minimum to the limit, or one count past it
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (set.part_enable[p] && sum <= limit) begin
        high = set.part_min[p] + limit - sum + $urandom_range(1);
        if (high <= 20'hFFFFF) begin
          sum += high - set.part_min[p];
          set.part_min[p] = high;
        end
        break;
      end
    end
  end

  // Ramp step against the headroom
  set.ramp_headroom = $urandom_range(15);
  set.cap_tol_shift = $urandom_range(7);
  set.ramp_step = commit_draw_floor(int'(ref_step_floor(set.ramp_headroom, set.cap_tol_shift)),
                                    (1 << STEP_W) - 1, commit_draw_bad(8), 16);

  // Rail limits well above the guaranteed power, except one rail that lands
  // on its guaranteed power or one current step below it
  for (int c = 0; c < NUM_CORES; c++) set.core_part[c] = $urandom_range(NUM_PARTS - 1);
  set.rail_margin = $urandom_range(255);
  set.rail_nominal_voltage = $urandom_range(12'hFFF, 12'h600);
  for (int r = 0; r < NUM_RAILS; r++) set.rail_current_limit[r] = $urandom_range(16'hFFFF, 16'hC000);
  if (commit_draw_bad(10)) begin
    int unsigned rail;
    longint      current;
    rail = $urandom_range(NUM_RAILS - 1);
    current = longint'(set.rail_margin)
            + ref_rail_min(set, rail) * 512 / longint'(set.rail_nominal_voltage)
            - longint'($urandom_range(1));
    if (current < 0) current = 0;
    if (current > 16'hFFFF) current = 16'hFFFF;
    set.rail_current_limit[rail] = int'(current);
  end
endtask

task automatic commit_write_set(input ref_commit_set_t set);
  reg_write(REG_INTERVAL, set.interval);
  reg_write(REG_RATE_SCALE, (16 * (1 << 20)) / (3 * ((set.interval < 1) ? 1 : set.interval)));
  for (int s = 0; s < NUM_STAGES; s++) reg_write(REG_WD_LIMIT + 16'(4 * s), set.wd_limit[s]);
  reg_write(REG_DROOP_TH1, set.droop_th1);
  reg_write(REG_DROOP_TH2, set.droop_th2);
  reg_write(REG_DROOP_HOLD, set.droop_hold);
  reg_write(REG_FAULT_TIME, set.fault_time);
  reg_write(REG_CODE_VALID_MIN, set.code_valid_min);
  reg_write(REG_CODE_VALID_MAX, set.code_valid_max);
  reg_write(REG_TEMP_VALID_MIN, set.temp_valid_min);
  reg_write(REG_TEMP_VALID_MAX, set.temp_valid_max);
  reg_write(REG_CAL_GAIN_MIN, set.cal_gain_min);
  reg_write(REG_CAL_GAIN_MAX, set.cal_gain_max);
  reg_write(REG_ISSUE_EVENT, set.issue_event);
  reg_write(REG_PL1_LIMIT, set.pl1_limit);
  reg_write(REG_PL2_LIMIT, set.pl2_limit);
  reg_write(REG_RESERVE, set.reserve);
  reg_write(REG_PART_ENABLE, set.part_enable);
  for (int p = 0; p < NUM_PARTS; p++) begin
    reg_write(REG_PART_MIN + 16'(4 * p), set.part_min[p]);
    reg_write(REG_PART_CAP + 16'(4 * p), set.part_cap[p]);
  end
  reg_write(REG_RAMP_HEADROOM, set.ramp_headroom);
  reg_write(REG_CAP_TOL_SHIFT, set.cap_tol_shift);
  reg_write(REG_RAMP_STEP, set.ramp_step);
  for (int c = 0; c < NUM_CORES; c++) reg_write(REG_CORE_PART + 16'(4 * c), set.core_part[c]);
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), set.rail_current_limit[r]);
  end
  reg_write(REG_RAIL_MARGIN, set.rail_margin);
  reg_write(REG_RAIL_NOMINAL_VOLTAGE, set.rail_nominal_voltage);
endtask

task automatic test_dir_commit_random();
  ref_commit_set_t set;
  int unsigned     seen_before [REF_COMMIT_CODES+1];
  int unsigned     reached     [REF_COMMIT_CODES+1];
  int unsigned     missing;
  int unsigned     multiple = 0;
  int unsigned     draws = 0;
  bit              accepted;

  set_watchdog(1_200_000);
  set_workloads(0, NUM_CORES - 1, WorkLight);
  seen_before = commit_codes_seen;

  do begin
    int unsigned failing = 0;
    commit_draw_set(set);
    commit_write_set(set);
    @(negedge clk);
    test_check(ref_commit_same(check_shadow, set), $sformatf(
               "draw %0d: shadow mirror differs from the draw", draws));
    for (int code = 1; code <= REF_COMMIT_CODES; code++) failing += ref_commit_fails(set, code);
    if (failing > 1) multiple++;
    commit_config(1'b1, accepted);
    draws++;

    missing = 0;
    for (int code = 0; code <= REF_COMMIT_CODES; code++) begin
      reached[code] = commit_codes_seen[code] - seen_before[code];
      if (reached[code] == 0) missing++;
    end
  end while ((draws < CommitDraws || missing != 0) && draws < CommitDrawsMax);

  for (int code = 0; code <= REF_COMMIT_CODES; code++) begin
    measure($sformatf("code%0d_%s", code, ref_commit_name(code)), real'(reached[code]), "commits");
  end
  measure("draws", real'(draws), "commits");
  measure("several_rules_failing", real'(multiple), "commits");
  test_check(missing == 0, $sformatf("%0d verdicts never reached in %0d draws", missing, draws));
endtask
