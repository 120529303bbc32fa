  // DROOP AGENTS
  // Cycle-by-cycle model of the 32 droop agents. The state holds the values of
  // one cycle t, and ref_droop_step moves it to t+1 from the codes presented
  // in t and the configuration active in t. Holds are kept as the raise cycle
  // and the hold taken at that raise, not as counters.

  localparam int RefNoCode = 256;  // no code registered yet, above every threshold
  localparam int unsigned RefFirstBoundary = 512;
  localparam int unsigned RefChangingWindow = 64;
  localparam int unsigned RefResetHold = 255;

  // REGISTER WORDS
  // Shadow and active sets are kept as the words the port holds, so byte
  // strobes merge as they do in the block. Fields are decoded from the words.
  typedef logic [31:0] ref_words_t[int unsigned];

  function automatic ref_words_t ref_reset_words();
    ref_words_t words;
    int unsigned wd_reset[NUM_STAGES] = '{96, 20, 16, 200, 40, 80};
    words[REG_INTERVAL] = 512;
    for (int s = 0; s < NUM_STAGES; s++) words[REG_WD_LIMIT+4*s] = wd_reset[s];
    words[REG_DROOP_TH1] = 96;
    words[REG_DROOP_TH2] = 64;
    words[REG_DROOP_HYST1] = 8;
    words[REG_DROOP_HYST2] = 8;
    words[REG_DROOP_HOLD] = 255;
    words[REG_DROOP_LEVEL] = 8;
    words[REG_CODE_VALID_MIN] = 16;
    words[REG_CODE_VALID_MAX] = 250;
    words[REG_FAULT_TIME] = 1024;
    words[REG_STUCK_TIME] = 4096;
    words[REG_FAULT_CLEAR_TIME] = 1024;
    words[REG_FAULT_LEVEL] = 12;
    words[REG_ISSUE_EVENT] = 0;
    words[REG_CAL_GAIN_MIN] = 'h2000;
    words[REG_CAL_GAIN_MAX] = 'h8000;
    words[REG_PL1_LIMIT] = 'hFFFFF;
    words[REG_PL2_LIMIT] = 'hFFFFF;
    words[REG_RESERVE] = 0;
    words[REG_TEMP_VALID_MIN] = 'h010;
    words[REG_TEMP_VALID_MAX] = 'hFF0;
    words[REG_PART_ENABLE] = 'h01;
    for (int p = 0; p < NUM_PARTS; p++) begin
      words[REG_PART_MIN+4*p] = 0;
      words[REG_PART_CAP+4*p] = 'hFFFFF;
    end
    words[REG_RAMP_STEP] = 128;
    words[REG_RAMP_HEADROOM] = 1;
    return words;
  endfunction

  // Field of width bits at a word address, zero for a word not kept
  function automatic int unsigned ref_field(input ref_words_t words, input logic [15:0] addr,
                                            input int unsigned width);
    if (!words.exists(addr)) return 0;
    return int'(words[addr] & ((64'd1 << width) - 1));
  endfunction

  // Byte-lane merge of one write, bits above the field are dropped on decode
  function automatic void ref_words_write(ref ref_words_t words, input logic [15:0] addr,
                                          input logic [31:0] data, input logic [3:0] strobe);
    logic [15:0] word;
    logic [31:0] merged;
    word   = {addr[15:2], 2'b00};
    merged = words.exists(word) ? words[word] : 32'h0;
    for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    words[word] = merged;
  endfunction

  // CONFIGURATION OF THE AGENTS
  typedef struct {
    int unsigned interval;
    int unsigned th1;
    int unsigned th2;
    int unsigned hyst1;
    int unsigned hyst2;
    int unsigned hold;
    int unsigned droop_level;
    int unsigned valid_min;
    int unsigned valid_max;
    int unsigned fault_time;
    int unsigned stuck_time;
    int unsigned clear_time;
    int unsigned fault_level;
  } ref_droop_cfg_t;

  function automatic ref_droop_cfg_t ref_droop_cfg(input ref_words_t words);
    ref_droop_cfg_t cfg;
    cfg.interval    = ref_field(words, REG_INTERVAL, 16);
    cfg.th1         = ref_field(words, REG_DROOP_TH1, 8);
    cfg.th2         = ref_field(words, REG_DROOP_TH2, 8);
    cfg.hyst1       = ref_field(words, REG_DROOP_HYST1, 8);
    cfg.hyst2       = ref_field(words, REG_DROOP_HYST2, 8);
    cfg.hold        = ref_field(words, REG_DROOP_HOLD, 8);
    cfg.droop_level = ref_field(words, REG_DROOP_LEVEL, 4);
    cfg.valid_min   = ref_field(words, REG_CODE_VALID_MIN, 8);
    cfg.valid_max   = ref_field(words, REG_CODE_VALID_MAX, 8);
    cfg.fault_time  = ref_field(words, REG_FAULT_TIME, 16);
    cfg.stuck_time  = ref_field(words, REG_STUCK_TIME, 16);
    cfg.clear_time  = ref_field(words, REG_FAULT_CLEAR_TIME, 16);
    cfg.fault_level = ref_field(words, REG_FAULT_LEVEL, 4);
    return cfg;
  endfunction

  // AGENT STATE
  typedef struct {
    bit          active;
    longint      raised;
    int unsigned hold;
  } ref_request_t;

  typedef struct {
    int           code     [4];  // registered codes of cycles t, t-1, t-2, t-3
    bit           deep;
    bit           shallow;
    bit           fault;
    bit           changed;
    longint       changed_last;  // last cycle up to t with changed high
    int unsigned  range_count;
    int unsigned  stuck_count;
    int unsigned  clear_count;
    ref_request_t own_stretch;
    ref_request_t sibling_stretch;
    ref_request_t own_throttle;
    ref_request_t sibling_throttle;
    int unsigned  level_min;     // output throttle floor in t, from the sources of t-1
  } ref_agent_t;

  // Rules reached, counted for the directed test
  typedef enum int unsigned {
    DROOP_STRETCH_RAISE,
    DROOP_STRETCH_REFRESH,
    DROOP_STRETCH_HYSTERESIS,
    DROOP_STRETCH_HOLD_END,
    DROOP_STRETCH_CODE_END,
    DROOP_THROTTLE_RAISE,
    DROOP_THROTTLE_FILTERED,
    DROOP_THROTTLE_HYSTERESIS,
    DROOP_THROTTLE_HOLD_END,
    DROOP_THROTTLE_CODE_END,
    DROOP_SIBLING_FROM_0,
    DROOP_SIBLING_FROM_1,
    DROOP_SIBLING_FROM_2,
    DROOP_SIBLING_FROM_3,
    DROOP_SIBLING_THROTTLE,
    DROOP_FAULT_RANGE_LOW,
    DROOP_FAULT_RANGE_HIGH,
    DROOP_FAULT_STUCK,
    DROOP_IDLE_CLUSTER,
    DROOP_FAULT_HOLD_FINISHED,
    DROOP_FAULT_BLOCKED_RAISE,
    DROOP_FAULT_SIBLING_KEPT,
    DROOP_FAULT_CLEAR,
    DROOP_RESET_RELEASE,
    DROOP_RULES
  } ref_droop_rule_e;

  typedef struct {
    longint      cycle;
    ref_agent_t  agent[NUM_CORES];
    int unsigned reached[DROOP_RULES];
  } ref_droop_t;

  function automatic bit ref_droop_stretch(input ref_droop_t model, input int core);
    return model.agent[core].own_stretch.active || model.agent[core].sibling_stretch.active;
  endfunction

  function automatic bit ref_droop_throttle(input ref_droop_t model, input int core);
    return model.agent[core].own_throttle.active || model.agent[core].sibling_throttle.active;
  endfunction

  // Cycle 0 after the internal reset is released
  function automatic void ref_droop_reset(ref ref_droop_t model);
    model.cycle = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      ref_agent_t agent;
      for (int i = 0; i < 4; i++) agent.code[i] = RefNoCode;
      agent.deep = 1'b0;
      agent.shallow = 1'b0;
      agent.fault = 1'b0;
      agent.changed = 1'b0;
      agent.changed_last = -longint'(RefChangingWindow) - 1;
      agent.range_count = 0;
      agent.stuck_count = 0;
      agent.clear_count = 0;
      agent.own_stretch = '{active: 1'b1, raised: -1, hold: RefResetHold};
      agent.own_throttle = agent.own_stretch;
      agent.sibling_stretch = '{active: 1'b0, raised: -1, hold: 0};
      agent.sibling_throttle = agent.sibling_stretch;
      agent.level_min = LEVEL_MAX;
      model.agent[c] = agent;
    end
  endfunction

  function automatic void ref_droop_clear_reached(ref ref_droop_t model);
    for (int r = 0; r < DROOP_RULES; r++) model.reached[r] = 0;
  endfunction

  // One request from cycle t to t+1. Returns 1 when it falls.
  function automatic bit ref_request_next(ref ref_request_t request, input bit raise,
                                          input bit may_fall, input longint cycle,
                                          input int unsigned hold);
    if (raise) begin
      request.active = 1'b1;
      request.raised = cycle;
      request.hold   = hold;
      return 1'b0;
    end
    if (request.active && may_fall && cycle >= request.raised + longint'(request.hold)) begin
      request.active = 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int ref_min_code(input int codes[4]);
    int lowest = codes[0];
    for (int i = 1; i < 4; i++) if (codes[i] < lowest) lowest = codes[i];
    return lowest;
  endfunction

  // From cycle t to t+1 with the codes presented in t and the active set of t
  function automatic void ref_droop_step(ref ref_droop_t model, input ref_droop_cfg_t cfg,
                                         input int codes[NUM_CORES]);
    ref_droop_t  now;
    longint      t;
    int unsigned r1;
    int unsigned r2;

    now = model;
    t = model.cycle;
    r1 = (cfg.th1 + cfg.hyst1 > 255) ? 255 : cfg.th1 + cfg.hyst1;
    r2 = (cfg.th2 + cfg.hyst2 > 255) ? 255 : cfg.th2 + cfg.hyst2;

    for (int c = 0; c < NUM_CORES; c++) begin
      ref_agent_t  agent;
      ref_agent_t  next;
      int          code;
      int          filtered;
      bit          below2;
      bit          below1;
      bit          sibling_deep;
      bit          sibling_shallow;
      bit          sibling_changed;
      bit          fault_next;
      int          first;

      agent = now.agent[c];
      next = agent;
      code = agent.code[0];
      filtered = ref_min_code(agent.code);
      below2 = code < int'(cfg.th2);
      below1 = filtered < int'(cfg.th1);

      first = c - c % CORES_PER_CLUSTER;
      sibling_deep = 1'b0;
      sibling_shallow = 1'b0;
      sibling_changed = 1'b0;
      for (int s = first; s < first + CORES_PER_CLUSTER; s++) begin
        if (s == c) continue;
        sibling_deep |= now.agent[s].deep;
        sibling_shallow |= now.agent[s].shallow;
        sibling_changed |= now.agent[s].changed;
        if (now.agent[s].deep && !agent.sibling_stretch.active)
          model.reached[DROOP_SIBLING_FROM_0+s%CORES_PER_CLUSTER]++;
      end

      // Sensor fault
      fault_next = agent.fault;
      if (agent.fault) begin
        bit qualifies;
        qualifies = code != RefNoCode && code >= int'(cfg.valid_min) &&
            code <= int'(cfg.valid_max) && agent.changed_last > t - longint'(RefChangingWindow);
        next.clear_count = qualifies ? agent.clear_count + 1 : 0;
        if (next.clear_count >= ((cfg.clear_time == 0) ? 1 : cfg.clear_time)) begin
          fault_next = 1'b0;
          next.clear_count = 0;
          model.reached[DROOP_FAULT_CLEAR]++;
        end
      end else begin
        bit out_of_range;
        out_of_range = code != RefNoCode &&
            (code < int'(cfg.valid_min) || code > int'(cfg.valid_max));
        next.range_count = out_of_range ? agent.range_count + 1 : 0;
        if (agent.changed) next.stuck_count = 0;
        else if (sibling_changed) next.stuck_count = agent.stuck_count + 1;
        if (!agent.changed && !sibling_changed && agent.code[0] == agent.code[1] &&
            agent.code[0] != RefNoCode)
          model.reached[DROOP_IDLE_CLUSTER]++;
        if (next.range_count >= cfg.fault_time + 1) begin
          fault_next = 1'b1;
          model.reached[(code < int'(cfg.valid_min)) ?
              DROOP_FAULT_RANGE_LOW : DROOP_FAULT_RANGE_HIGH]++;
        end
        if (next.stuck_count >= ((cfg.stuck_time == 0) ? 1 : cfg.stuck_time)) begin
          fault_next = 1'b1;
          model.reached[DROOP_FAULT_STUCK]++;
        end
        if (fault_next) begin
          next.range_count = 0;
          next.stuck_count = 0;
          next.clear_count = 0;
        end
      end
      next.fault = fault_next;

      // Compares with hysteresis, low while faulted. The compare of a faulted
      // cycle counts no more than its raise does, so after a clear in k the
      // first high deep is in k+2 with the own stretch, and siblings follow in
      // k+3.
      next.deep = !agent.fault && !fault_next && (below2 || (agent.deep && code < int'(r2)));
      next.shallow = !agent.fault && !fault_next &&
          (below1 || (agent.shallow && filtered < int'(r1)));

      // Requests
      if (below2 && !agent.fault) begin
        model.reached[agent.own_stretch.active ? DROOP_STRETCH_REFRESH : DROOP_STRETCH_RAISE]++;
      end
      if (below1 && !agent.fault && code >= int'(cfg.th1)) begin
        model.reached[DROOP_THROTTLE_FILTERED]++;
      end
      if (below1 && !agent.fault && !agent.own_throttle.active) begin
        model.reached[DROOP_THROTTLE_RAISE]++;
      end
      if (agent.fault && (below2 || below1)) model.reached[DROOP_FAULT_BLOCKED_RAISE]++;
      if (agent.fault && sibling_deep) model.reached[DROOP_FAULT_SIBLING_KEPT]++;
      if (agent.own_stretch.active && !below2 && code < int'(r2) && !agent.fault &&
          t >= agent.own_stretch.raised + longint'(agent.own_stretch.hold))
        model.reached[DROOP_STRETCH_HYSTERESIS]++;
      if (agent.own_throttle.active && !below1 && filtered < int'(r1) && !agent.fault &&
          t >= agent.own_throttle.raised + longint'(agent.own_throttle.hold))
        model.reached[DROOP_THROTTLE_HYSTERESIS]++;
      if (sibling_shallow && !agent.sibling_throttle.active)
        model.reached[DROOP_SIBLING_THROTTLE]++;

      if (ref_request_next(next.own_stretch, below2 && !agent.fault,
                           code >= int'(r2) || agent.fault, t, cfg.hold)) begin
        if (agent.fault) model.reached[DROOP_FAULT_HOLD_FINISHED]++;
        else if (agent.own_stretch.raised < 0) model.reached[DROOP_RESET_RELEASE]++;
        else if (t == agent.own_stretch.raised + longint'(agent.own_stretch.hold))
          model.reached[DROOP_STRETCH_HOLD_END]++;
        else model.reached[DROOP_STRETCH_CODE_END]++;
      end
      void'(ref_request_next(next.sibling_stretch, sibling_deep, 1'b1, t, cfg.hold));
      if (ref_request_next(next.own_throttle, below1 && !agent.fault,
                           filtered >= int'(r1) || agent.fault, t, cfg.hold)) begin
        if (!agent.fault && agent.own_throttle.raised >= 0) begin
          model.reached[(t == agent.own_throttle.raised + longint'(agent.own_throttle.hold)) ?
              DROOP_THROTTLE_HOLD_END : DROOP_THROTTLE_CODE_END]++;
        end
      end
      void'(ref_request_next(next.sibling_throttle, sibling_shallow, 1'b1, t, cfg.hold));

      // Throttle floor of the next cycle
      next.level_min = 0;
      if (ref_droop_throttle(now, c)) next.level_min = cfg.droop_level;
      if (agent.fault && cfg.fault_level > next.level_min) next.level_min = cfg.fault_level;

      // Registered codes and change detect
      next.changed = code != RefNoCode && agent.code[1] != RefNoCode && code != agent.code[1];
      if (next.changed) next.changed_last = t + 1;
      next.code[3] = agent.code[2];
      next.code[2] = agent.code[1];
      next.code[1] = agent.code[0];
      next.code[0] = codes[c];

      model.agent[c] = next;
    end
    model.cycle = t + 1;
  endfunction
