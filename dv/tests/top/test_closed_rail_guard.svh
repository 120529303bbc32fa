// RAIL MODEL MIRROR
// Fields of the rail trip, decoded from the accepted writes at the port and
// copied to the active set at the boundary that applies a commit. Reset
// values are those of the register table.
typedef struct {
  int unsigned current_limit[NUM_RAILS];
  int unsigned margin;
  int unsigned model_a;
  int unsigned model_b;
  int unsigned ahead_a;
  int unsigned ahead_b;
  int unsigned ahead_shift;
  int unsigned load_gain;
  int unsigned load_offset;
  int unsigned correct_shift;
  int unsigned bias_shift;
  int unsigned nominal_voltage;
  int unsigned budget_max;
  int unsigned rise;
  int unsigned blame_weight[NUM_EVENTS];
} rail_cfg_t;

// Nominal die of the register table
localparam int unsigned RailResetLimit = 8000;  // 125 A
localparam int unsigned RailResetMargin = 800;
localparam int unsigned RailResetLoadGain = 1928;  // 0.1 W of activity at 0.85 V
localparam int unsigned RailResetLoadOffset = 361;
localparam int unsigned RailResetVoltage = 'h6CD;
localparam int unsigned RailResetBudgetMax = 27203;  // 106.26 W
localparam int unsigned RailResetRise = 6800;  // 26.56 W
localparam int unsigned RailResetWeight[NUM_EVENTS] = '{
    11, 3, 6, 5, 9, 9, 9, 9, 2, 7, 13, 8, 6, 10, 3, 1
};

function automatic rail_cfg_t rail_reset_cfg();
  rail_cfg_t cfg;
  for (int r = 0; r < NUM_RAILS; r++) cfg.current_limit[r] = RailResetLimit;
  cfg.margin = RailResetMargin;
  cfg.model_a = 662;
  cfg.model_b = 3953;
  cfg.ahead_a = 10597;
  cfg.ahead_b = 15812;
  cfg.ahead_shift = 2;
  cfg.load_gain = RailResetLoadGain;
  cfg.load_offset = RailResetLoadOffset;
  cfg.correct_shift = 0;
  cfg.bias_shift = 2;
  cfg.nominal_voltage = RailResetVoltage;
  cfg.budget_max = RailResetBudgetMax;
  cfg.rise = RailResetRise;
  for (int e = 0; e < NUM_EVENTS; e++) cfg.blame_weight[e] = RailResetWeight[e];
  return cfg;
endfunction

rail_cfg_t rail_shadow = rail_reset_cfg();
rail_cfg_t rail_active = rail_reset_cfg();

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    rail_shadow = rail_reset_cfg();
    rail_active = rail_reset_cfg();
  end else if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready === 1'b1
               && apb_rsp.pslverr === 1'b0 && apb_req.pstrb == 4'hF) begin
    logic [15:0] word;
    logic [31:0] data;
    int unsigned i;
    word = {apb_req.paddr[15:2], 2'b00};
    data = apb_req.pwdata;
    if (in_array(word, REG_RAIL_CURRENT_LIMIT, NUM_RAILS, i)) rail_shadow.current_limit[i] = data[15:0];
    else if (in_array(word, REG_BLAME_WEIGHT, NUM_EVENTS, i)) rail_shadow.blame_weight[i] = data[3:0];
    else if (word == REG_RAIL_MARGIN) rail_shadow.margin = data[15:0];
    else if (word == REG_RAIL_MODEL_A) rail_shadow.model_a = data[15:0];
    else if (word == REG_RAIL_MODEL_B) rail_shadow.model_b = data[15:0];
    else if (word == REG_RAIL_AHEAD_A) rail_shadow.ahead_a = data[15:0];
    else if (word == REG_RAIL_AHEAD_B) rail_shadow.ahead_b = data[15:0];
    else if (word == REG_RAIL_AHEAD_SHIFT) rail_shadow.ahead_shift = data[1:0];
    else if (word == REG_RAIL_LOAD_GAIN) rail_shadow.load_gain = data[15:0];
    else if (word == REG_RAIL_LOAD_OFFSET) rail_shadow.load_offset = data[15:0];
    else if (word == REG_RAIL_CORRECT_SHIFT) rail_shadow.correct_shift = data[2:0];
    else if (word == REG_RAIL_BIAS_SHIFT) rail_shadow.bias_shift = data[2:0];
    else if (word == REG_RAIL_NOMINAL_VOLTAGE) rail_shadow.nominal_voltage = data[11:0];
    else if (word == REG_RAIL_BUDGET_MAX) rail_shadow.budget_max = data[19:0];
    else if (word == REG_RAIL_RISE) rail_shadow.rise = data[19:0];
  end
end

// RAIL MODEL
// The second-order prediction of the rail trip, stepped in 32-cycle frames
// from the events at the ports. The activity of a cycle is taken from the
// events two cycles before it at the port (the port register and the
// activity register). The specification leaves that latency to the unit
// note, so the predicted peak is a report figure, and no check compares it
// with a trip to the cycle.
localparam longint RailStateMax = (longint'(1) << 25) - 1;
localparam longint RailStateMin = -(longint'(1) << 25);

longint rail_current_state[NUM_RAILS];  // I, 8 fraction bits
longint rail_change_state[NUM_RAILS];  // W
longint rail_bias_state[NUM_RAILS];  // b
longint rail_innovation[NUM_RAILS];
bit     rail_innovation_valid[NUM_RAILS];
longint rail_load_sum[NUM_RAILS];  // S being summed
longint rail_load_frame[NUM_RAILS];  // S of the last frame
longint rail_peak_state[NUM_RAILS];  // P of the last step
int unsigned rail_activity[NUM_CORES];  // activity of the next cycle
int unsigned rail_port_activity[NUM_CORES];  // activity of the events at the port
hrt_vr_sample_t rail_guard_sample[NUM_RAILS];  // guard input of the next cycle
longint rail_previous_current[NUM_RAILS];  // I before the step of the ended cycle
bit     rail_sample_over[NUM_RAILS];

// Figures the tests report, cleared with clear_rail_guard_figures
longint rail_peak_max[NUM_RAILS];
int unsigned rail_sample_max[NUM_RAILS];
int unsigned rail_run[NUM_RAILS];  // samples over the limit in a row
int unsigned rail_run_max[NUM_RAILS];
int unsigned rail_over_count[NUM_RAILS];
int unsigned rail_above_setpoint[NUM_RAILS];  // samples above the limit less the margin
int unsigned rail_predict_over[NUM_RAILS];  // evaluations with P over the limit
int unsigned rail_predict_near[NUM_RAILS];  // evaluations with P over 99% of the limit
int unsigned rail_sample_trips[NUM_RAILS];  // evaluations with a sample over the limit
int unsigned rail_trip_pulses[NUM_RAILS];  // EV_RAIL_TRIP entries seen by the log reader
int unsigned rail_guard_pulses[NUM_RAILS];

// EVALUATION TRACE
// State of the copy at every phase-31 evaluation of the traced rail, and the
// throttles of its cores in every cycle, for the checks made after a run
typedef struct {
  longint at;  // DUT cycle of the evaluation
  longint peak;
  bit     last_over;  // the last sample before phase 31 was over the limit
  longint first_over;  // DUT cycle of the last sample that armed trip took, -1 for none
  longint limit;
} rail_eval_t;

typedef struct {
  longint at;
  logic [CORES_PER_RAIL-1:0][LEVEL_W-1:0] level;
} rail_level_t;

int          rail_trace_rail = -1;  // -1 traces nothing
rail_eval_t  rail_evals[$];
rail_level_t rail_levels[$];
longint      rail_trip_stamps[$];  // log stamps of the traced rail's entries
longint      rail_guard_stamps[$];
bit          rail_last_over[NUM_RAILS];
bit          rail_armed[NUM_RAILS];
longint      rail_first_over[NUM_RAILS];

function automatic void rail_trace_start(input int rail);
  rail_evals.delete();
  rail_levels.delete();
  rail_trip_stamps.delete();
  rail_guard_stamps.delete();
  rail_trace_rail = rail;
endfunction

function automatic longint rail_saturate(input longint value);
  if (value > RailStateMax) return RailStateMax;
  if (value < RailStateMin) return RailStateMin;
  return value;
endfunction

function automatic longint rail_scale(input int unsigned coef, input longint value);
  return ((value >>> 4) * longint'(coef)) >>> 12;
endfunction

function automatic void clear_rail_guard_figures();
  for (int r = 0; r < NUM_RAILS; r++) begin
    rail_peak_max[r] = RailStateMin;
    rail_sample_max[r] = 0;
    rail_run[r] = 0;
    rail_run_max[r] = 0;
    rail_over_count[r] = 0;
    rail_above_setpoint[r] = 0;
    rail_predict_over[r] = 0;
    rail_predict_near[r] = 0;
    rail_sample_trips[r] = 0;
    rail_trip_pulses[r] = 0;
    rail_guard_pulses[r] = 0;
  end
endfunction

function automatic void rail_model_reset();
  for (int r = 0; r < NUM_RAILS; r++) begin
    rail_current_state[r] = 0;
    rail_change_state[r] = 0;
    rail_bias_state[r] = 0;
    rail_innovation[r] = 0;
    rail_innovation_valid[r] = 1'b0;
    rail_load_sum[r] = 0;
    rail_load_frame[r] = 0;
    rail_peak_state[r] = 0;
    rail_sample_over[r] = 1'b0;
    rail_guard_sample[r] = '0;
    rail_previous_current[r] = 0;
    rail_last_over[r] = 1'b0;
    rail_armed[r] = 1'b1;
    rail_first_over[r] = -1;
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    rail_activity[c] = 0;
    rail_port_activity[c] = 0;
  end
endfunction

initial begin
  rail_model_reset();
  clear_rail_guard_figures();
end

// One model step and the look-ahead of rail r
function automatic void rail_model_step(input int r);
  longint u;
  longint change;
  longint current;
  longint error;
  longint peak;
  longint ahead_change;
  longint ahead_current;
  error = rail_innovation_valid[r] ? rail_innovation[r] : 0;
  rail_innovation_valid[r] = 1'b0;
  u = rail_saturate((rail_load_frame[r] * longint'(rail_active.load_gain)) >>> 5);
  u = rail_saturate(u + longint'(rail_active.load_offset) * 256);
  u = rail_saturate(u + rail_bias_state[r]);
  change = rail_saturate(rail_change_state[r]
                         + rail_scale(rail_active.model_a, rail_saturate(u - rail_current_state[r])));
  change = rail_saturate(change - rail_scale(rail_active.model_b, rail_change_state[r]));
  current = rail_saturate(rail_current_state[r] + change);
  current = rail_saturate(current + (error >>> rail_active.correct_shift));
  rail_bias_state[r] = rail_saturate(rail_bias_state[r] + (error >>> rail_active.bias_shift));
  rail_change_state[r] = change;
  rail_current_state[r] = current;

  // I0 is left out of the peak, because a sample sets it to its own value
  ahead_current = current;
  ahead_change = rail_saturate(change <<< rail_active.ahead_shift);
  peak = RailStateMin;
  for (int k = 0; k < 8; k++) begin
    longint next;
    next = rail_saturate(ahead_change
                         + rail_scale(rail_active.ahead_a, rail_saturate(u - ahead_current)));
    next = rail_saturate(next - rail_scale(rail_active.ahead_b, ahead_change));
    ahead_change = next;
    ahead_current = rail_saturate(ahead_current + ahead_change);
    if (ahead_current > peak) peak = ahead_current;
  end
  rail_peak_state[r] = peak;
  if (peak > rail_peak_max[r]) rail_peak_max[r] = peak;
endfunction

always @(posedge clk) begin
  if (!(aligned && rst_n === 1'b1) || cycle < cycle0) begin
    rail_model_reset();
  end else begin
    int unsigned phase;
    phase = int'((cycle - cycle0) % 32);  // DUT cycle that this edge ends
    for (int r = 0; r < NUM_RAILS; r++) begin
      longint load;
      load = 0;
      for (int i = 0; i < CORES_PER_RAIL; i++) load += longint'(rail_activity[r*CORES_PER_RAIL+i]);
      if (phase == 31) rail_load_sum[r] = load;
      else rail_load_sum[r] += load;
      if (phase == 30) rail_load_frame[r] = rail_load_sum[r];

      // A sample at the guard input in phase 5 corrects the next step
      if (phase == 5) rail_model_step(r);

      // Evaluation state, before a sample of phase 31, which counts for the next
      if (phase == 31 && r == rail_trace_rail) begin
        rail_eval_t evaluation;
        evaluation.at = cycle - cycle0;
        evaluation.peak = rail_peak_state[r];
        evaluation.last_over = rail_last_over[r];
        evaluation.first_over = rail_first_over[r];
        evaluation.limit = longint'(rail_active.current_limit[r]);
        rail_evals.push_back(evaluation);
      end

      if (rail_guard_sample[r].valid === 1'b1) begin
        int unsigned y;
        y = rail_guard_sample[r].current;
        rail_last_over[r] = y > rail_active.current_limit[r];
        if (rail_last_over[r] && rail_armed[r]) rail_first_over[r] = cycle - cycle0;
        rail_armed[r] = !rail_last_over[r];
        if (y > rail_sample_max[r]) rail_sample_max[r] = y;
        if (y + rail_active.margin > rail_active.current_limit[r]) rail_above_setpoint[r]++;
        if (y > rail_active.current_limit[r]) begin
          rail_sample_over[r] = 1'b1;
          rail_over_count[r]++;
          rail_run[r]++;
          if (rail_run[r] > rail_run_max[r]) rail_run_max[r] = rail_run[r];
        end else begin
          rail_run[r] = 0;
        end
        rail_innovation[r] = longint'(y) * 256 - rail_previous_current[r];
        rail_innovation_valid[r] = 1'b1;
      end
      rail_previous_current[r] = rail_current_state[r];

      if (phase == 31) begin
        if (rail_peak_state[r] > longint'(rail_active.current_limit[r]) * 256) rail_predict_over[r]++;
        if (rail_peak_state[r] * 100 > longint'(rail_active.current_limit[r]) * 256 * 99) begin
          rail_predict_near[r]++;
        end
        if (rail_sample_over[r]) rail_sample_trips[r]++;
        rail_sample_over[r] = 1'b0;
      end
      rail_guard_sample[r] = vr[r];
    end

    if (rail_trace_rail >= 0) begin
      rail_level_t levels;
      levels.at = cycle - cycle0;
      for (int i = 0; i < CORES_PER_RAIL; i++) begin
        levels.level[i] = core_rsp[rail_trace_rail*CORES_PER_RAIL+i].throttle;
      end
      rail_levels.push_back(levels);
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      int unsigned sum;
      sum = 0;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        sum += int'(core_req[c].events[e]) * rail_active.blame_weight[e];
      end
      rail_activity[c] = rail_port_activity[c];
      rail_port_activity[c] = sum;
    end
  end
end

// The active set follows the mirrored commits
always @(boundary_event) begin
  if (commit_apply == boundary_cycle) begin
    if (rail_shadow.load_gain != rail_active.load_gain
        || rail_shadow.load_offset != rail_active.load_offset) begin
      for (int r = 0; r < NUM_RAILS; r++) rail_bias_state[r] = 0;
    end
    rail_active = rail_shadow;
  end
end

// REPORTING
// Pops every log entry and counts the trip and guard entries of each rail
task automatic drain_rail_log();
  logic [31:0] status;
  logic [31:0] entry;
  logic [31:0] stamp;
  reg_read(REG_LOG_STATUS, status);
  repeat (int'(status[7:0])) begin
    reg_read(REG_LOG_DATA_LO, entry);
    reg_read(REG_LOG_DATA_HI, stamp);
    if (entry[23:16] < NUM_RAILS) begin
      if (entry[31:24] == EV_RAIL_TRIP) rail_trip_pulses[entry[23:16]]++;
      if (entry[31:24] == EV_RAIL_GUARD) rail_guard_pulses[entry[23:16]]++;
      if (int'(entry[23:16]) == rail_trace_rail) begin
        if (entry[31:24] == EV_RAIL_TRIP) rail_trip_stamps.push_back(longint'(stamp));
        if (entry[31:24] == EV_RAIL_GUARD) rail_guard_stamps.push_back(longint'(stamp));
      end
    end
    reg_write(REG_LOG_POP, 32'h1);
  end
endtask

// TRACE CHECKS
// A log entry is written between 1 and LOG_WAIT_MAX + 2 cycles after its
// pulse, and a trip pulses in the cycle after its evaluation, so an entry
// stamped s comes from an evaluation in [s - LOG_WAIT_MAX - 3, s - 2].
function automatic bit rail_eval_may_log(input longint evaluation, input longint stamp);
  return evaluation >= stamp - longint'(LOG_WAIT_MAX) - 3 && evaluation <= stamp - 2;
endfunction

// Counts the escalations that no evaluation which may have logged them can
// explain: a forecast within 1% of the limit or over it, or a sample that
// the armed trip took in the two frames before it. Returns the number of
// entries checked.
function automatic int unsigned rail_check_escalations(output int unsigned unexplained);
  int unsigned checked;
  checked = 0;
  unexplained = 0;
  foreach (rail_guard_stamps[k]) begin
    bit explained;
    bit seen;
    explained = 1'b0;
    seen = 1'b0;
    foreach (rail_evals[n]) begin
      rail_eval_t evaluation;
      evaluation = rail_evals[n];
      if (!rail_eval_may_log(evaluation.at, rail_guard_stamps[k])) continue;
      seen = 1'b1;
      if (evaluation.peak * 100 > evaluation.limit * 256 * 99) explained = 1'b1;
      if (evaluation.first_over >= 0 && evaluation.first_over < evaluation.at
          && evaluation.first_over >= evaluation.at - 2 * RailFrameCycles) begin
        explained = 1'b1;
      end
    end
    if (!seen) continue;
    checked++;
    if (!explained) begin
      unexplained++;
      $display("RAIL_GUARD %s escalation logged at %0d with no forecast within 1%% of the limit and no first sample over it",
               test_name, rail_guard_stamps[k]);
    end
  end
  return checked;
endfunction

// Trip levels held while the last sample is over. A core of the traced rail
// whose throttle rises above the droop level in phase 1 after an evaluation
// that may have logged a trip or guard entry was raised there, and its trip
// level is at least that throttle. The level may not fall below it up to the first evaluation whose
// last sample is not over, whose release reaches the throttle two cycles
// later. Returns the cycles checked and counts the falls.
localparam int unsigned RailHoldAbove = 8;  // reset DROOP_LEVEL, so a droop is not taken for a trip

function automatic int unsigned rail_check_holds(output int unsigned falls,
                                                 output int unsigned raises);
  longint stamps[$];
  int unsigned checked;
  checked = 0;
  falls = 0;
  raises = 0;
  stamps = {rail_trip_stamps, rail_guard_stamps};
  foreach (rail_evals[n]) begin
    longint raise_at;
    longint release_at;
    int first;
    bit logged;
    logic [CORES_PER_RAIL-1:0][LEVEL_W-1:0] floor_level;
    bit [CORES_PER_RAIL-1:0] held;

    logged = 1'b0;
    foreach (stamps[k]) if (rail_eval_may_log(rail_evals[n].at, stamps[k])) logged = 1'b1;
    if (!logged) continue;

    // Throttle of phase 0 and phase 1 after the evaluation
    raise_at = rail_evals[n].at + 2;
    first = -1;
    foreach (rail_levels[i]) begin
      if (rail_levels[i].at == raise_at) begin
        first = i;
        break;
      end
    end
    if (first < 1) continue;
    held = '0;
    for (int c = 0; c < CORES_PER_RAIL; c++) begin
      floor_level[c] = rail_levels[first].level[c];
      if (rail_levels[first].level[c] > rail_levels[first-1].level[c]
          && rail_levels[first].level[c] > LEVEL_W'(RailHoldAbove)) begin
        held[c] = 1'b1;
      end
    end
    if (held == '0) continue;
    raises++;

    // The first later evaluation with its last sample not over releases
    release_at = -1;
    for (int m = n + 1; m < rail_evals.size(); m++) begin
      if (!rail_evals[m].last_over) begin
        release_at = rail_evals[m].at + 2;
        break;
      end
    end
    if (release_at < 0) release_at = rail_levels[rail_levels.size()-1].at;

    for (int i = first; i < rail_levels.size() && rail_levels[i].at < release_at; i++) begin
      checked++;
      for (int c = 0; c < CORES_PER_RAIL; c++) begin
        if (held[c] && rail_levels[i].level[c] < floor_level[c]) begin
          falls++;
          $display("RAIL_HOLD %s core %0d raised to %0d in cycle %0d, at %0d in cycle %0d before the release in cycle %0d",
                   test_name, rail_trace_rail * CORES_PER_RAIL + c, floor_level[c], raise_at,
                   rail_levels[i].level[c], rail_levels[i].at, release_at);
          held[c] = 1'b0;
        end
      end
    end
  end
  return checked;
endfunction

// A rail binds when its budget, read after the allocation of the window, is
// below the demand of its cores
task automatic read_rail_binding(input int rail, output bit binds, output real budget,
                                 output real demand);
  logic [31:0] value;
  wait_until_cycle(boundary_cycle + AllocReadDelay);
  reg_read(REG_RAIL_BUDGET + 16'(4 * rail), value);
  budget = real'(value[POWER_W-1:0]) * POWER_LSB;
  demand = 0.0;
  for (int i = 0; i < CORES_PER_RAIL; i++) begin
    reg_read(REG_CORE_DEMAND + 16'(4 * (rail * CORES_PER_RAIL + i)), value);
    demand += real'(value[POWER_W-1:0]) * POWER_LSB;
  end
  binds = budget < demand - 0.05;
endtask

// Predicted peak, measured peak and the longest run over the limit of every
// rail. Returns the longest run of all rails.
function automatic int unsigned report_rail_guard();
  int unsigned worst;
  worst = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    real predicted;
    predicted = (rail_peak_max[r] == RailStateMin) ? 0.0 :
        real'(rail_peak_max[r]) / 256.0 / 64.0;
    measure($sformatf("rail%0d_limit", r), real'(rail_active.current_limit[r]) / 64.0, "A");
    measure($sformatf("rail%0d_predicted_peak", r), predicted, "A");
    measure($sformatf("rail%0d_measured_peak", r), real'(rail_sample_max[r]) / 64.0, "A");
    measure($sformatf("rail%0d_over_run_max", r), real'(rail_run_max[r]), "samples");
    measure($sformatf("rail%0d_over_samples", r), real'(rail_over_count[r]), "samples");
    measure($sformatf("rail%0d_above_setpoint_samples", r), real'(rail_above_setpoint[r]), "samples");
    measure($sformatf("rail%0d_predicted_over_frames", r), real'(rail_predict_over[r]), "frames");
    measure($sformatf("rail%0d_trip_entries", r), real'(rail_trip_pulses[r]), "entries");
    measure($sformatf("rail%0d_guard_entries", r), real'(rail_guard_pulses[r]), "entries");
    if (rail_run_max[r] > worst) worst = rail_run_max[r];
  end
  return worst;
endfunction

// Reads every rail register back and counts those that differ from the
// register table
task automatic rail_reset_mismatches(output int unsigned mismatches);
  rail_cfg_t   table_set;
  logic [31:0] value;
  logic [15:0] addr[$];
  int unsigned expected[$];
  string       name[$];
  table_set = rail_reset_cfg();
  for (int r = 0; r < NUM_RAILS; r++) begin
    addr.push_back(REG_RAIL_CURRENT_LIMIT + 16'(4 * r));
    expected.push_back(table_set.current_limit[r]);
    name.push_back($sformatf("RAIL_CURRENT_LIMIT[%0d]", r));
  end
  for (int e = 0; e < NUM_EVENTS; e++) begin
    addr.push_back(REG_BLAME_WEIGHT + 16'(4 * e));
    expected.push_back(table_set.blame_weight[e]);
    name.push_back($sformatf("BLAME_WEIGHT[%0d]", e));
  end
  addr = {addr, REG_RAIL_MARGIN, REG_RAIL_NOMINAL_VOLTAGE, REG_RAIL_MODEL_A, REG_RAIL_MODEL_B,
          REG_RAIL_AHEAD_A, REG_RAIL_AHEAD_B, REG_RAIL_AHEAD_SHIFT, REG_RAIL_LOAD_GAIN,
          REG_RAIL_LOAD_OFFSET, REG_RAIL_CORRECT_SHIFT, REG_RAIL_BIAS_SHIFT, REG_RAIL_BUDGET_MAX,
          REG_RAIL_RISE};
  expected = {expected, table_set.margin, table_set.nominal_voltage, table_set.model_a,
              table_set.model_b, table_set.ahead_a, table_set.ahead_b, table_set.ahead_shift,
              table_set.load_gain, table_set.load_offset, table_set.correct_shift,
              table_set.bias_shift, table_set.budget_max, table_set.rise};
  name = {name, "RAIL_MARGIN", "RAIL_NOMINAL_VOLTAGE", "RAIL_MODEL_A", "RAIL_MODEL_B",
          "RAIL_AHEAD_A", "RAIL_AHEAD_B", "RAIL_AHEAD_SHIFT", "RAIL_LOAD_GAIN", "RAIL_LOAD_OFFSET",
          "RAIL_CORRECT_SHIFT", "RAIL_BIAS_SHIFT", "RAIL_BUDGET_MAX", "RAIL_RISE"};
  mismatches = 0;
  foreach (addr[k]) begin
    reg_read(addr[k], value);
    if (value != 32'(expected[k])) begin
      mismatches++;
      $display("RESET_TABLE %s %s reads %0d, %0d in the register table", test_name, name[k],
               value, expected[k]);
    end
  end
endtask

`include "test_closed_rail_sync_step.svh"
`include "test_closed_rail_mix_neighbor.svh"
`include "test_closed_rail_setpoint.svh"
`include "test_closed_rail_reset_values.svh"
`include "test_closed_rail_reset_mix.svh"
`include "test_closed_rail_reset_neighbor.svh"
`include "test_closed_rail_wrong_model.svh"

// RAIL TEST PROCESSES
int rail_selected = -1;
bit rail_finished = 1'b0;

initial begin : closed_rail_sync_step_process
  wait (rail_selected == 0);
  test_closed_rail_sync_step();
  rail_finished = 1'b1;
end

initial begin : closed_rail_mix_neighbor_process
  wait (rail_selected == 1);
  test_closed_rail_mix_neighbor();
  rail_finished = 1'b1;
end

initial begin : closed_rail_setpoint_process
  wait (rail_selected == 2);
  test_closed_rail_setpoint();
  rail_finished = 1'b1;
end

initial begin : closed_rail_reset_values_process
  wait (rail_selected == 3);
  test_closed_rail_reset_values();
  rail_finished = 1'b1;
end

initial begin : closed_rail_reset_mix_process
  wait (rail_selected == 4);
  test_closed_rail_reset_mix();
  rail_finished = 1'b1;
end

initial begin : closed_rail_reset_neighbor_process
  wait (rail_selected == 5);
  test_closed_rail_reset_neighbor();
  rail_finished = 1'b1;
end

initial begin : closed_rail_wrong_model_process
  wait (rail_selected == 6);
  test_closed_rail_wrong_model();
  rail_finished = 1'b1;
end

task automatic run_rail_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "closed_rail_sync_step":     rail_selected = 0;
    "closed_rail_mix_neighbor":  rail_selected = 1;
    "closed_rail_setpoint":      rail_selected = 2;
    "closed_rail_reset_values":  rail_selected = 3;
    "closed_rail_reset_mix":     rail_selected = 4;
    "closed_rail_reset_neighbor": rail_selected = 5;
    "closed_rail_wrong_model":   rail_selected = 6;
    default: found = 1'b0;
  endcase
  if (found) wait (rail_finished);
endtask

// LIVE LOAD
// Frame loads S(c) from the events at the ports, for each port-to-activity
// latency from 1 to 3 cycles. The specification leaves that latency to the
// unit note, so the order is taken as known only where every latency agrees.
localparam int unsigned LiveLatencyMin = 1;
localparam int unsigned LiveLatencyMax = 3;

int unsigned live_port_activity[NUM_CORES][LiveLatencyMax+1];
longint      live_load_sum     [NUM_CORES][LiveLatencyMax+1];
longint      live_load_frame   [NUM_CORES][LiveLatencyMax+1];
longint      live_load_previous[NUM_CORES][LiveLatencyMax+1];  // the frame before

always @(posedge clk) begin
  if (!(aligned && rst_n === 1'b1) || cycle < cycle0) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int k = 0; k <= LiveLatencyMax; k++) begin
        live_port_activity[c][k] = 0;
        live_load_sum[c][k] = 0;
        live_load_frame[c][k] = 0;
        live_load_previous[c][k] = 0;
      end
    end
  end else begin
    int unsigned phase;
    phase = int'((cycle - cycle0) % RailFrameCycles);
    for (int c = 0; c < NUM_CORES; c++) begin
      int unsigned sum;
      sum = 0;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        sum += int'(core_req[c].events[e]) * rail_active.blame_weight[e];
      end
      for (int k = LiveLatencyMax; k > 0; k--) live_port_activity[c][k] = live_port_activity[c][k-1];
      live_port_activity[c][0] = sum;
      for (int k = LiveLatencyMin; k <= LiveLatencyMax; k++) begin
        if (phase == RailFrameCycles - 1) live_load_sum[c][k] = live_port_activity[c][k];
        else live_load_sum[c][k] += live_port_activity[c][k];
        if (phase == RailFrameCycles - 2) begin
          live_load_previous[c][k] = live_load_frame[c][k];
          live_load_frame[c][k] = live_load_sum[c][k];
        end
      end
    end
  end
end

// Live current i(c) in eighths of a current code
function automatic longint live_current(input longint load);
  return ((load * longint'(rail_active.load_gain)) >>> 10) + longint'(rail_active.load_offset);
endfunction

// Live power p(c) in the power format, the live current at
// RAIL_NOMINAL_VOLTAGE
function automatic longint live_power(input longint load);
  return (live_current(load) * longint'(rail_active.nominal_voltage)) >>> 12;
endfunction

// Lowest and highest live power of a core over the latencies and the last
// two frames
function automatic void live_power_range(input int core, output longint low,
                                         output longint high);
  low  = -1;
  high = -1;
  for (int k = LiveLatencyMin; k <= LiveLatencyMax; k++) begin
    longint frame[2];
    frame = '{live_power(live_load_frame[core][k]), live_power(live_load_previous[core][k])};
    foreach (frame[f]) begin
      if (low < 0 || frame[f] < low) low = frame[f];
      if (frame[f] > high) high = frame[f];
    end
  end
endfunction
