  // COMMIT CHECK
  // Shadow fields the commit check reads, mirrored from every accepted write
  // with its byte strobes. Bits above a field's width are dropped as the port
  // drops them.
  typedef struct {
    int unsigned interval;
    int unsigned wd_limit[NUM_STAGES];
    int unsigned droop_th1;
    int unsigned droop_th2;
    int unsigned droop_hold;
    int unsigned code_valid_min;
    int unsigned code_valid_max;
    int unsigned fault_time;
    int unsigned issue_event;
    int unsigned cal_gain_min;
    int unsigned cal_gain_max;
    int unsigned pl1_limit;
    int unsigned pl2_limit;
    int unsigned reserve;
    int unsigned temp_valid_min;
    int unsigned temp_valid_max;
    int unsigned part_enable;
    int unsigned part_min[NUM_PARTS];
    int unsigned part_cap[NUM_PARTS];
    int unsigned ramp_step;
    int unsigned ramp_headroom;
    int unsigned cap_tol_shift;
    int unsigned rail_current_limit[NUM_RAILS];
    int unsigned rail_margin;
    int unsigned rail_nominal_voltage;
    int unsigned core_part[NUM_CORES];
  } ref_commit_set_t;

  localparam int unsigned REF_COMMIT_CODES = 11;  // highest rejection code

  // The check result of a COMMIT write whose access cycle is w comes in
  // R = w + REF_COMMIT_RESULT, and the commit is pending from w + 1. It is
  // signed so that a sum with a negative offset stays signed.
  localparam int REF_COMMIT_RESULT = 54;

  // An accepted commit is applied at the first boundary at or after R. A
  // boundary from w to R - 1 leaves it for the next one.
  function automatic bit ref_commit_applies(input longint written, input longint boundary);
    return boundary >= written + longint'(REF_COMMIT_RESULT);
  endfunction

  localparam int unsigned REF_STAGE_WORST[NUM_STAGES] = '{
      WC_ESTIMATE,
      WC_CALIBRATE,
      WC_LIMITS,
      WC_ALLOCATE,
      WC_ACTUATE,
      WC_RAMP
  };

  // Reporting order of the rejection codes. A new code is one more entry
  // here and one more case in ref_commit_fails.
  localparam int unsigned REF_COMMIT_ORDER[REF_COMMIT_CODES] = '{2, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11};

  function automatic string ref_commit_name(input int unsigned code);
    case (code)
      0: return "ACCEPT";
      1: return "MIN_SUM";
      2: return "RESERVE";
      3: return "INTERVAL";
      4: return "THRESHOLD";
      5: return "HOLD";
      6: return "MIN_CAP";
      7: return "FAULT_TIME";
      8: return "STEP";
      9: return "WATCHDOG";
      10: return "RANGE";
      11: return "RAIL_MIN";
      default: return $sformatf("CODE_%0d", code);
    endcase
  endfunction

  function automatic ref_commit_set_t ref_commit_reset();
    ref_commit_set_t set;
    int unsigned wd_reset[NUM_STAGES] = '{96, 20, 16, 200, 40, 80};
    set.interval = 512;
    set.wd_limit = wd_reset;
    set.droop_th1 = 96;
    set.droop_th2 = 64;
    set.droop_hold = 255;
    set.code_valid_min = 16;
    set.code_valid_max = 250;
    set.fault_time = 1024;
    set.issue_event = 0;
    set.cal_gain_min = 'h2000;
    set.cal_gain_max = 'h8000;
    set.pl1_limit = 'hFFFFF;
    set.pl2_limit = 'hFFFFF;
    set.reserve = 0;
    set.temp_valid_min = 'h010;
    set.temp_valid_max = 'hFF0;
    set.part_enable = 'h01;
    for (int p = 0; p < NUM_PARTS; p++) begin
      set.part_min[p] = 0;
      set.part_cap[p] = 'hFFFFF;
    end
    set.ramp_step = 128;
    set.ramp_headroom = 1;
    set.cap_tol_shift = 3;
    for (int r = 0; r < NUM_RAILS; r++) set.rail_current_limit[r] = 8000;
    set.rail_margin = 800;
    set.rail_nominal_voltage = 'h6CD;
    for (int c = 0; c < NUM_CORES; c++) set.core_part[c] = 0;
    return set;
  endfunction

  // Byte-lane merge of a write into a field of the given width
  function automatic int unsigned ref_merge(input int unsigned previous, input logic [31:0] data,
                                            input logic [3:0] strb, input int unsigned width);
    logic [31:0] mask;
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    merged = (32'(previous) & ~mask) | (data & mask);
    if (width < 32) merged &= (32'h1 << width) - 32'h1;
    return merged;
  endfunction

  // Decodes one accepted write into the check mirror
  function automatic void ref_commit_write(ref ref_commit_set_t set, input logic [15:0] addr,
                                           input logic [31:0] data, input logic [3:0] strb);
    int unsigned i;
    logic [15:0] word;
    word = {addr[15:2], 2'b00};
    if (word == REG_INTERVAL) set.interval = ref_merge(set.interval, data, strb, 16);
    else if (in_array(word, REG_WD_LIMIT, NUM_STAGES, i))
      set.wd_limit[i] = ref_merge(set.wd_limit[i], data, strb, WD_LIMIT_W);
    else if (word == REG_DROOP_TH1) set.droop_th1 = ref_merge(set.droop_th1, data, strb, 8);
    else if (word == REG_DROOP_TH2) set.droop_th2 = ref_merge(set.droop_th2, data, strb, 8);
    else if (word == REG_DROOP_HOLD) set.droop_hold = ref_merge(set.droop_hold, data, strb, 8);
    else if (word == REG_CODE_VALID_MIN)
      set.code_valid_min = ref_merge(set.code_valid_min, data, strb, 8);
    else if (word == REG_CODE_VALID_MAX)
      set.code_valid_max = ref_merge(set.code_valid_max, data, strb, 8);
    else if (word == REG_FAULT_TIME) set.fault_time = ref_merge(set.fault_time, data, strb, 16);
    else if (word == REG_ISSUE_EVENT) set.issue_event = ref_merge(set.issue_event, data, strb, 4);
    else if (word == REG_CAL_GAIN_MIN)
      set.cal_gain_min = ref_merge(set.cal_gain_min, data, strb, 16);
    else if (word == REG_CAL_GAIN_MAX)
      set.cal_gain_max = ref_merge(set.cal_gain_max, data, strb, 16);
    else if (word == REG_PL1_LIMIT) set.pl1_limit = ref_merge(set.pl1_limit, data, strb, 20);
    else if (word == REG_PL2_LIMIT) set.pl2_limit = ref_merge(set.pl2_limit, data, strb, 20);
    else if (word == REG_RESERVE) set.reserve = ref_merge(set.reserve, data, strb, 20);
    else if (word == REG_TEMP_VALID_MIN)
      set.temp_valid_min = ref_merge(set.temp_valid_min, data, strb, 12);
    else if (word == REG_TEMP_VALID_MAX)
      set.temp_valid_max = ref_merge(set.temp_valid_max, data, strb, 12);
    else if (word == REG_PART_ENABLE) set.part_enable = ref_merge(set.part_enable, data, strb, 8);
    else if (in_array(word, REG_PART_MIN, NUM_PARTS, i))
      set.part_min[i] = ref_merge(set.part_min[i], data, strb, 20);
    else if (in_array(word, REG_PART_CAP, NUM_PARTS, i))
      set.part_cap[i] = ref_merge(set.part_cap[i], data, strb, 20);
    else if (word == REG_RAMP_STEP) set.ramp_step = ref_merge(set.ramp_step, data, strb, STEP_W);
    else if (word == REG_RAMP_HEADROOM)
      set.ramp_headroom = ref_merge(set.ramp_headroom, data, strb, 4);
    else if (word == REG_CAP_TOL_SHIFT)
      set.cap_tol_shift = ref_merge(set.cap_tol_shift, data, strb, 3);
    else if (in_array(word, REG_RAIL_CURRENT_LIMIT, NUM_RAILS, i))
      set.rail_current_limit[i] = ref_merge(set.rail_current_limit[i], data, strb, 16);
    else if (word == REG_RAIL_MARGIN) set.rail_margin = ref_merge(set.rail_margin, data, strb, 16);
    else if (word == REG_RAIL_NOMINAL_VOLTAGE)
      set.rail_nominal_voltage = ref_merge(set.rail_nominal_voltage, data, strb, 12);
    else if (in_array(word, REG_CORE_PART, NUM_CORES, i))
      set.core_part[i] = ref_merge(set.core_part[i], data, strb, 3);
  endfunction

  typedef int unsigned ref_field_list_t[$];

  // Every field in one list, for comparing two sets
  function automatic ref_field_list_t ref_commit_fields(input ref_commit_set_t set);
    ref_field_list_t fields;
    fields = '{set.interval, set.droop_th1, set.droop_th2, set.droop_hold, set.code_valid_min,
               set.code_valid_max, set.fault_time, set.issue_event, set.cal_gain_min,
               set.cal_gain_max, set.pl1_limit, set.pl2_limit, set.reserve, set.temp_valid_min,
               set.temp_valid_max, set.part_enable, set.ramp_step, set.ramp_headroom,
               set.cap_tol_shift, set.rail_margin, set.rail_nominal_voltage};
    foreach (set.rail_current_limit[r]) fields.push_back(set.rail_current_limit[r]);
    foreach (set.core_part[c]) fields.push_back(set.core_part[c]);
    foreach (set.wd_limit[s]) fields.push_back(set.wd_limit[s]);
    foreach (set.part_min[p]) fields.push_back(set.part_min[p]);
    foreach (set.part_cap[p]) fields.push_back(set.part_cap[p]);
    return fields;
  endfunction

  function automatic bit ref_commit_same(input ref_commit_set_t a, input ref_commit_set_t b);
    ref_field_list_t first;
    ref_field_list_t second;
    first  = ref_commit_fields(a);
    second = ref_commit_fields(b);
    foreach (first[i]) if (first[i] != second[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Lowest RAMP_STEP of code 8. B is the largest reclaim or clamp charge of
  // one core above 16 x (headroom + 1), in whole sixteenths, by tolerance shift.
  function automatic longint ref_step_floor(input int unsigned headroom,
                                            input int unsigned cap_tol_shift);
    longint band_share;
    case (cap_tol_shift)
      0: band_share = 8;
      1: band_share = 4;
      2: band_share = 3;
      3, 4: band_share = 2;
      default: band_share = 1;
    endcase
    return 32 * (longint'(headroom) + 1 + band_share);
  endfunction

  // Sum of the minimums of the enabled partitions
  function automatic longint ref_min_sum(input ref_commit_set_t set);
    longint sum = 0;
    for (int p = 0; p < NUM_PARTS; p++) if (set.part_enable[p]) sum += longint'(set.part_min[p]);
    return sum;
  endfunction

  // Guaranteed power of the enabled partitions that falls on one rail. Each
  // minimum is split equally over the partition's cores and truncated per
  // core, and the rail carries the parts of its own cores.
  function automatic longint ref_rail_min(input ref_commit_set_t set, input int unsigned rail);
    longint sum = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      longint cores = 0;
      longint on_rail = 0;
      if (!set.part_enable[p]) continue;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (set.core_part[c] != p) continue;
        cores++;
        if (c / CORES_PER_RAIL == rail) on_rail++;
      end
      if (cores > 0) sum += on_rail * (longint'(set.part_min[p]) / cores);
    end
    return sum;
  endfunction

  // Rail power at its limit less the margin, at the nominal voltage
  function automatic longint ref_rail_capacity(input ref_commit_set_t set, input int unsigned rail);
    longint headroom;
    headroom = longint'(set.rail_current_limit[rail]) - longint'(set.rail_margin);
    if (headroom < 0) headroom = 0;
    return (headroom * longint'(set.rail_nominal_voltage)) >>> 9;
  endfunction

  // Whether the condition of one rejection code holds, regardless of order
  function automatic bit ref_commit_fails(input ref_commit_set_t set, input int unsigned code);
    bit fails = 1'b0;
    case (code)
      1: begin
        fails = ref_min_sum(set) > longint'(set.pl1_limit) - longint'(set.reserve)
             || ref_min_sum(set) > longint'(set.pl2_limit) - longint'(set.reserve);
      end
      2: fails = set.reserve >= set.pl1_limit || set.reserve >= set.pl2_limit;
      3: fails = set.interval < INTERVAL_MIN;
      4: fails = set.droop_th2 >= set.droop_th1;
      5: fails = set.droop_hold < 8;
      6: begin
        for (int p = 0; p < NUM_PARTS; p++) begin
          if (set.part_enable[p] && set.part_min[p] > set.part_cap[p]) fails = 1'b1;
        end
      end
      7: fails = set.fault_time <= set.droop_hold;
      8: fails = longint'(set.ramp_step) < ref_step_floor(set.ramp_headroom, set.cap_tol_shift);
      9: begin
        for (int s = 0; s < NUM_STAGES; s++) begin
          if (set.wd_limit[s] < REF_STAGE_WORST[s]) fails = 1'b1;
        end
      end
      10: begin
        fails = set.code_valid_min > set.code_valid_max
             || set.temp_valid_min > set.temp_valid_max
             || set.cal_gain_min > set.cal_gain_max || set.issue_event > 15;
      end
      11: begin
        for (int r = 0; r < NUM_RAILS; r++) begin
          if (ref_rail_min(set, r) > ref_rail_capacity(set, r)) fails = 1'b1;
        end
      end
      default: fails = 1'b0;
    endcase
    return fails;
  endfunction

  // Verdict of the check: 0 to accept, else the first failing code in order
  function automatic int unsigned ref_commit_check(input ref_commit_set_t set);
    foreach (REF_COMMIT_ORDER[i]) begin
      if (ref_commit_fails(set, REF_COMMIT_ORDER[i])) return REF_COMMIT_ORDER[i];
    end
    return 0;
  endfunction
