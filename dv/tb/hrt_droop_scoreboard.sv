// Every-cycle scoreboard of the 32 droop agents against the reference model.
module hrt_droop_scoreboard
  import hrt_pkg::*;
  import hrt_ref_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input hrt_apb_req_t                        apb_req_i,
    input hrt_apb_rsp_t                        apb_rsp_i,
    input hrt_core_req_t       [NUM_CORES-1:0] core_req_i,
    input hrt_core_rsp_t       [NUM_CORES-1:0] core_rsp_i
);

  localparam int unsigned CodeHistory = 8;

  // RESULTS
  bit          failed = 1'b0;
  string       failure = "";
  longint      cycles_checked = 0;
  longint      stretch_cycles = 0;  // cycles with a stretch predicted on some core
  longint      floor_cycles = 0;  // core cycles with a droop or fault floor checked
  longint      reset_cycles = 0;
  int unsigned commits_seen = 0;
  int unsigned commits_applied = 0;
  int unsigned commits_in_hold = 0;  // applied while an own request was held

  // MODEL AND MIRROR
  ref_droop_t     model;
  ref_words_t     shadow_words;
  ref_words_t     active_words;
  ref_words_t     commit_words;
  ref_commit_set_t check_shadow;  // fields the commit check reads
  ref_droop_cfg_t active;
  bit             commit_waiting = 1'b0;
  longint         commit_written = 0;  // cycle of the COMMIT write
  longint         next_boundary = RefFirstBoundary;
  logic     [1:0] sync_q = 2'b00;
  int unsigned    edges_in_reset = 0;
  bit             powered = 1'b0;
  int             code_ring[NUM_CORES][CodeHistory];

  // BOUNDARY PREDICTION
  // Boundaries follow the sequencer timing of the specification: the first at
  // cycle 512 and each later one INTERVAL cycles on, with INTERVAL as active
  // in the cycle after the previous boundary. Only this function and the
  // first boundary need to change when a shared prediction takes over.
  function automatic longint boundary_after(input longint boundary, input ref_droop_cfg_t cfg);
    return boundary + longint'(cfg.interval);
  endfunction

  // RESET
  function automatic void reset_mirror();
    shadow_words   = ref_reset_words();
    check_shadow   = ref_commit_reset();
    active_words   = shadow_words;
    active         = ref_droop_cfg(active_words);
    commit_waiting = 1'b0;
    next_boundary  = RefFirstBoundary;
    ref_droop_reset(model);
  endfunction

  initial begin
    reset_mirror();
    ref_droop_clear_reached(model);
    for (int c = 0; c < NUM_CORES; c++) for (int i = 0; i < CodeHistory; i++) code_ring[c][i] = 0;
  end

  // MISMATCH REPORT
  function automatic string request_text(input ref_request_t request);
    return request.active ? $sformatf("1 (raised %0d, hold %0d)", request.raised, request.hold) :
        "0";
  endfunction

  function automatic void mismatch(input int core, input string what);
    ref_agent_t agent;
    string codes;
    if (failed) return;
    agent = model.agent[core];
    codes = "";
    for (int i = CodeHistory - 1; i >= 0; i--) codes = {codes, $sformatf(" %0d", code_ring[core][i])};
    failed = 1'b1;
    failure = $sformatf("droop model: core %0d cycle %0d %s", core, model.cycle, what);
    $display("DROOP_MISMATCH core %0d cycle %0d (time %0t): %s", core, model.cycle, $time, what);
    $display("DROOP_MISMATCH codes presented in cycles %0d to %0d:%s", model.cycle - CodeHistory,
             model.cycle - 1, codes);
    $display(
        "DROOP_MISMATCH config TH1 %0d TH2 %0d HYST1 %0d HYST2 %0d HOLD %0d LEVEL %0d VALID %0d..%0d FAULT_TIME %0d STUCK_TIME %0d CLEAR_TIME %0d FAULT_LEVEL %0d",
        active.th1, active.th2, active.hyst1, active.hyst2, active.hold, active.droop_level,
        active.valid_min, active.valid_max, active.fault_time, active.stuck_time,
        active.clear_time, active.fault_level);
    $display(
        "DROOP_MISMATCH model own stretch %s, sibling stretch %s, own throttle %s, sibling throttle %s, fault %0d, deep %0d, shallow %0d",
        request_text(agent.own_stretch), request_text(agent.sibling_stretch),
        request_text(agent.own_throttle), request_text(agent.sibling_throttle), agent.fault,
        agent.deep, agent.shallow);
  endfunction

  // APB SNOOP
  // Completed writes at the port update the shadow words, and a commit
  // request is checked from the specification and applied at the boundary
  // that ref_commit_applies picks.
  function automatic void snoop_apb();
    logic [15:0] word;
    int unsigned reason;
    if (!(apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite)) return;
    if (apb_rsp_i.pready !== 1'b1 || apb_rsp_i.pslverr !== 1'b0) return;
    word = {apb_req_i.paddr[15:2], 2'b00};
    if (word >= 16'h0100 && word < 16'h0800) begin
      ref_words_write(shadow_words, word, apb_req_i.pwdata, apb_req_i.pstrb);
      ref_commit_write(check_shadow, word, apb_req_i.pwdata, apb_req_i.pstrb);
    end else if (word == REG_COMMIT && apb_req_i.pwdata[0] && apb_req_i.pstrb[0]) begin
      commits_seen++;
      reason = ref_commit_check(check_shadow);
      $display("DROOP_SB commit requested in cycle %0d, check reason %0d", model.cycle, reason);
      if (reason == 0) begin
        commit_words   = shadow_words;
        commit_waiting = 1'b1;
        commit_written   = model.cycle;
      end
    end
  endfunction

  function automatic void apply_commit();
    ref_droop_cfg_t next;
    bit held;
    next = ref_droop_cfg(commit_words);
    held = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      held |= model.agent[c].own_stretch.active || model.agent[c].own_throttle.active;
    end
    if (held && (next.th1 != active.th1 || next.th2 != active.th2 || next.hold != active.hold))
      commits_in_hold++;
    active_words = commit_words;
    active = next;
    commit_waiting = 1'b0;
    commits_applied++;
    $display("DROOP_SB commit applied at boundary %0d: TH1 %0d TH2 %0d HOLD %0d, interval %0d",
             next_boundary, active.th1, active.th2, active.hold, active.interval);
  endfunction

  // RESET SYNCHRONIZER COPY
  // Cleared as soon as rst_ni falls, so a pulse that spans no rising edge
  // still restarts the count to cycle 0.
  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni !== 1'b1) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end

  // CYCLE CHECK
  // The edge that ends cycle t sees the outputs and codes of t. The
  // synchronizer copy releases the model on the second edge after rst_ni
  // rises, which starts cycle 0.
  always @(posedge clk_i) begin
    bit in_reset;
    int codes[NUM_CORES];
    bit any_stretch;

    in_reset = (rst_ni !== 1'b1) || !sync_q[1];

    // The first edge of the run is not checked. A flop whose random initial
    // value already equals its reset value sees no reset edge, so it takes
    // the reset value only at this edge.
    if (in_reset && !powered) begin
      powered = 1'b1;
      reset_mirror();
    end else if (in_reset) begin
      string unsafe;
      int first_unsafe;
      unsafe = "";
      first_unsafe = -1;
      reset_cycles++;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_rsp_i[c].stretch !== 1'b1 || core_rsp_i[c].throttle !== 4'(LEVEL_MAX)) begin
          if (first_unsafe < 0) first_unsafe = c;
          unsafe = {unsafe, $sformatf(" core %0d stretch %b throttle %0d,", c,
                                      core_rsp_i[c].stretch, core_rsp_i[c].throttle)};
        end
      end
      if (first_unsafe >= 0) begin
        mismatch(first_unsafe, $sformatf(
                 "in reset (rst_ni %b, reset edge %0d):%s expected stretch 1 and throttle 15",
                 rst_ni, edges_in_reset, unsafe));
      end
      edges_in_reset++;
      reset_mirror();
    end else begin
      edges_in_reset = 0;
      any_stretch = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        bit expected;
        expected = ref_droop_stretch(model, c);
        any_stretch |= expected;
        if (core_rsp_i[c].stretch !== expected) begin
          mismatch(c, $sformatf("stretch %b, model %0d", core_rsp_i[c].stretch, expected));
        end
        if (model.agent[c].level_min != 0) floor_cycles++;
        if ($isunknown(core_rsp_i[c].throttle) ||
            int'(core_rsp_i[c].throttle) < int'(model.agent[c].level_min)) begin
          mismatch(c, $sformatf("throttle %0d below the model's floor of %0d",
                                core_rsp_i[c].throttle, model.agent[c].level_min));
        end
      end
      cycles_checked++;
      if (any_stretch) stretch_cycles++;

      snoop_apb();

      for (int c = 0; c < NUM_CORES; c++) begin
        codes[c] = int'(core_req_i[c].code);
        for (int i = CodeHistory - 1; i > 0; i--) code_ring[c][i] = code_ring[c][i-1];
        code_ring[c][0] = codes[c];
      end
      ref_droop_step(model, active, codes);

      // model.cycle is now t + 1
      if (model.cycle - 1 == next_boundary) begin
        if (commit_waiting && ref_commit_applies(commit_written, next_boundary)) apply_commit();
        next_boundary = boundary_after(next_boundary, active);
      end
    end
  end

endmodule
