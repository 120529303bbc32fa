// Unit testbench for one cluster of four droop agents against a behavioural model.
module tb_hrt_droop_agent;
  import hrt_pkg::*;

  localparam int Lanes = CORES_PER_CLUSTER;
  localparam int WatchdogCycles = 400_000;
  localparam int SpanCycles = 64;
  localparam int NoCycle = -1_000_000;

  // Request slots of the model
  localparam int OwnStretch = 0;
  localparam int SibStretch = 1;
  localparam int OwnThrottle = 2;
  localparam int SibThrottle = 3;

  logic                                   clk;
  // Reset is asynchronous in the agents and also gates the model and the checks
  /* verilator lint_off SYNCASYNCNET */
  logic                                   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hrt_cfg_t                               cfg;
  logic           [Lanes-1:0][CODE_W-1:0] code;
  hrt_droop_rsp_t [Lanes-1:0]             rsp;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CLUSTER UNDER TEST
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_agent
    localparam int Sib0 = (lane + 1) % Lanes;
    localparam int Sib1 = (lane + 2) % Lanes;
    localparam int Sib2 = (lane + 3) % Lanes;

    hrt_droop_agent #(
        .cfg_t(hrt_droop_cfg_t)
    ) u_agent (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .cfg_i        (cfg.droop),
        .code_i       (code[lane]),
        .sib_deep_i   ({rsp[Sib2].deep, rsp[Sib1].deep, rsp[Sib0].deep}),
        .sib_shallow_i({rsp[Sib2].shallow, rsp[Sib1].shallow, rsp[Sib0].shallow}),
        .sib_changed_i({rsp[Sib2].changed, rsp[Sib1].changed, rsp[Sib0].changed}),
        .rsp_o        (rsp[lane])
    );
  end

  // BEHAVIOURAL MODEL
  // Cycle k is the k-th cycle after reset release. Each request remembers the
  // cycle of its last raise and the hold taken then; the hold has run once
  // k >= raise cycle + hold.
  typedef struct {
    int code;
    int past[3];
    bit active[4];
    int raised_at[4];
    int hold[4];
    bit stretch;
    bit throttle;
    bit deep;
    bit shallow;
    bit droop_event;
    bit changed;
    bit fault;
    int out_run;
    int stuck_run;
    int clear_run;
    int last_change;
  } agent_model_t;

  agent_model_t model[Lanes];
  int cyc;

  function automatic agent_model_t model_reset();
    agent_model_t m;
    m.code = 255;
    for (int i = 0; i < 3; i++) m.past[i] = 255;
    for (int r = 0; r < 4; r++) begin
      m.active[r]    = 0;
      m.raised_at[r] = NoCycle;
      m.hold[r]      = 0;
    end
    // Reset counts as a raise one cycle before release with a hold of 255
    m.active[OwnStretch]     = 1;
    m.raised_at[OwnStretch]  = -1;
    m.hold[OwnStretch]       = 255;
    m.active[OwnThrottle]    = 1;
    m.raised_at[OwnThrottle] = -1;
    m.hold[OwnThrottle]      = 255;
    m.stretch                = 1;
    m.throttle               = 1;
    m.deep                   = 0;
    m.shallow                = 0;
    m.droop_event            = 0;
    m.changed                = 0;
    m.fault                  = 0;
    m.out_run                = 0;
    m.stuck_run              = 0;
    m.clear_run              = 0;
    m.last_change            = NoCycle;
    return m;
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // One clock edge of the whole cluster: state of cycle k and inputs of cycle k
  // give the state of cycle k+1.
  function automatic void model_step(int k, int code_in[Lanes]);
    agent_model_t next[Lanes];
    for (int a = 0; a < Lanes; a++) begin
      agent_model_t m;
      int filtered;
      int rel_deep;
      int rel_shallow;
      bit in_range;
      bit sibling_changed;
      bit sibling_deep;
      bit sibling_shallow;
      bit changing;
      bit to_fault;
      bit raise[4];
      bit clear_ok[4];
      m = model[a];

      filtered = m.code;
      for (int i = 0; i < 3; i++) filtered = min_int(filtered, m.past[i]);
      rel_deep    = min_int(int'(cfg.droop.droop_th2) + int'(cfg.droop.droop_hyst2), 255);
      rel_shallow = min_int(int'(cfg.droop.droop_th1) + int'(cfg.droop.droop_hyst1), 255);

      sibling_deep    = 0;
      sibling_shallow = 0;
      sibling_changed = 0;
      for (int s = 1; s < Lanes; s++) begin
        sibling_deep |= model[(a+s)%Lanes].deep;
        sibling_shallow |= model[(a+s)%Lanes].shallow;
        sibling_changed |= model[(a+s)%Lanes].changed;
      end

      // Sensor health
      in_range = (m.code >= int'(cfg.droop.code_valid_min)) && (m.code <= int'(cfg.droop.code_valid_max));
      changing = m.changed || (k - m.last_change) <= SpanCycles - 1;
      if (!m.fault) begin
        to_fault = (k >= 1 && !in_range && m.out_run >= int'(cfg.droop.fault_time)) ||
                   (!m.changed && sibling_changed && m.stuck_run + 1 >= int'(cfg.droop.stuck_time));
      end else begin
        to_fault = !(in_range && changing && m.clear_run + 1 >= int'(cfg.droop.fault_clear_time));
      end

      // Requests
      raise[OwnStretch]     = !m.fault && (m.code < int'(cfg.droop.droop_th2));
      raise[SibStretch]     = sibling_deep;
      raise[OwnThrottle]    = !m.fault && (filtered < int'(cfg.droop.droop_th1));
      raise[SibThrottle]    = sibling_shallow;
      clear_ok[OwnStretch]  = m.fault || (m.code >= rel_deep);
      clear_ok[SibStretch]  = 1;
      clear_ok[OwnThrottle] = m.fault || (filtered >= rel_shallow);
      clear_ok[SibThrottle] = 1;

      next[a]               = m;
      for (int r = 0; r < 4; r++) begin
        if (raise[r]) begin
          next[a].active[r]    = 1;
          next[a].raised_at[r] = k;
          next[a].hold[r]      = int'(cfg.droop.droop_hold);
        end else if (m.active[r] && clear_ok[r] && (k >= m.raised_at[r] + m.hold[r])) begin
          next[a].active[r] = 0;
        end
      end
      next[a].stretch = next[a].active[OwnStretch] || next[a].active[SibStretch];
      next[a].throttle = next[a].active[OwnThrottle] || next[a].active[SibThrottle];

      next[a].deep = !to_fault && (raise[OwnStretch] || (m.deep && m.code < rel_deep));
      next[a].shallow = !to_fault && (raise[OwnThrottle] || (m.shallow && filtered < rel_shallow));
      next[a].droop_event = !to_fault && raise[OwnStretch] && !m.deep;
      next[a].changed = (k >= 2) && (m.code != m.past[0]);
      next[a].fault = to_fault;

      next[a].out_run = (m.fault || k < 1 || in_range) ? 0 : m.out_run + 1;
      next[a].stuck_run = (m.fault || m.changed) ? 0 : m.stuck_run + (sibling_changed ? 1 : 0);
      next[a].clear_run = (m.fault && in_range && changing) ? m.clear_run + 1 : 0;
      if (m.changed) next[a].last_change = k;

      next[a].past[2] = m.past[1];
      next[a].past[1] = m.past[0];
      next[a].past[0] = m.code;
      next[a].code    = code_in[a];
    end
    for (int a = 0; a < Lanes; a++) model[a] = next[a];
  endfunction

  // The model is procedural code, not a register description
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < Lanes; a++) model[a] = model_reset();
      cyc = 0;
    end else begin
      int code_in[Lanes];
      for (int a = 0; a < Lanes; a++) code_in[a] = int'(code[a]);
      model_step(cyc, code_in);
      cyc = cyc + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // COMPARISON
  string case_name;
  int    case_errors;
  int    total_failed;
  bit    compare_on;

  task automatic fail(string what);
    if (case_errors < 8) $display("  %s: cycle %0d: %s", case_name, cyc, what);
    case_errors++;
  endtask

  always @(negedge clk) begin
    if (compare_on) begin
      for (int a = 0; a < Lanes; a++) begin
        if (rsp[a].stretch !== model[a].stretch ||
            rsp[a].throttle !== model[a].throttle ||
            rsp[a].fault !== model[a].fault ||
            rsp[a].deep !== model[a].deep ||
            rsp[a].shallow !== model[a].shallow ||
            rsp[a].droop_event !== model[a].droop_event ||
            rsp[a].changed !== model[a].changed) begin
          fail($sformatf(
               "lane %0d rtl s%0b t%0b f%0b d%0b h%0b e%0b c%0b model s%0b t%0b f%0b d%0b h%0b e%0b c%0b",
               a,
               rsp[a].stretch,
               rsp[a].throttle,
               rsp[a].fault,
               rsp[a].deep,
               rsp[a].shallow,
               rsp[a].droop_event,
               rsp[a].changed,
               model[a].stretch,
               model[a].throttle,
               model[a].fault,
               model[a].deep,
               model[a].shallow,
               model[a].droop_event,
               model[a].changed
               ));
        end
      end
    end
  end

  // Watchdog for a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", WatchdogCycles);
  end

  // DRIVER TASKS
  // tick waits for the middle of the next cycle, after the comparison; inputs
  // set after a tick belong to that cycle.
  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      #1;
    end
  endtask

  function automatic hrt_cfg_t default_cfg();
    hrt_cfg_t c;
    c                  = '0;
    c.droop.droop_th1        = 8'd96;
    c.droop.droop_th2        = 8'd64;
    c.droop.droop_hyst1      = 8'd8;
    c.droop.droop_hyst2      = 8'd8;
    c.droop.droop_hold       = 8'd255;
    c.actuator.droop_level      = 4'd8;
    c.droop.code_valid_min   = 8'd16;
    c.droop.code_valid_max   = 8'd250;
    c.droop.fault_time       = 16'd1024;
    c.droop.stuck_time       = 16'd4096;
    c.droop.fault_clear_time = 16'd1024;
    c.actuator.fault_level      = 4'd12;
    return c;
  endfunction

  task automatic start_case(string name);
    case_name   = name;
    case_errors = 0;
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      $display("RESULT %s PASS", case_name);
    end else begin
      $display("RESULT %s FAIL %0d mismatches", case_name, case_errors);
      total_failed++;
    end
  endtask

  task automatic expect_bit(string what, logic got, logic want);
    if (got !== want) fail($sformatf("%s is %b, expected %b", what, got, want));
  endtask

  // Reset the cluster with quiet codes and wait out the reset hold
  task automatic reset_cluster(hrt_cfg_t c, int settle = 300);
    cfg = c;
    for (int a = 0; a < Lanes; a++) code[a] = 8'd200;
    tick();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(settle);
  endtask

  function automatic logic any_sibling_stretch();
    return rsp[1].stretch || rsp[2].stretch || rsp[3].stretch;
  endfunction

  // CASES
  task automatic case_reset_release();
    int high;
    start_case("reset_release");
    cfg = default_cfg();
    for (int a = 0; a < Lanes; a++) code[a] = 8'd200;
    tick();
    rst_n = 1'b0;
    #1;
    for (int a = 0; a < Lanes; a++) expect_bit("stretch in reset", rsp[a].stretch, 1'b1);
    tick(3);
    rst_n = 1'b1;
    high  = 0;
    for (int i = 0; i < 300; i++) begin
      tick();
      if (rsp[0].stretch) high++;
    end
    // Stretch stays for the reset hold of 255 cycles after release
    if (high != 254)
      fail($sformatf("stretch high %0d cycles after the first tick, expected 254", high));
    end_case();
  endtask

  task automatic case_latency();
    start_case("latency");
    reset_cluster(default_cfg());
    expect_bit("idle stretch", rsp[0].stretch, 1'b0);
    code[0] = 8'd40;  // cycle t
    tick();  // t+1
    code[0] = 8'd200;
    expect_bit("own stretch at t+1", rsp[0].stretch, 1'b0);
    tick();  // t+2
    expect_bit("own stretch at t+2", rsp[0].stretch, 1'b1);
    expect_bit("sibling stretch at t+2", any_sibling_stretch(), 1'b0);
    expect_bit("droop event at t+2", rsp[0].droop_event, 1'b1);
    tick();  // t+3
    for (int a = 1; a < Lanes; a++) expect_bit("sibling stretch at t+3", rsp[a].stretch, 1'b1);
    expect_bit("single event", rsp[0].droop_event, 1'b0);
    for (int a = 1; a < Lanes; a++) expect_bit("sibling event", rsp[a].droop_event, 1'b0);
    tick(600);
    end_case();
  endtask

  task automatic case_latency_commit();
    hrt_cfg_t c;
    start_case("latency_commit");
    reset_cluster(default_cfg());

    // Threshold 2 rises in the cycle the registered code is compared
    code[1] = 8'd70;  // cycle t, above the old threshold 2
    tick();  // t+1, commit cycle
    code[1] = 8'd200;
    c = cfg;
    c.droop.droop_th2 = 8'd80;
    c.droop.droop_th1 = 8'd120;
    cfg = c;
    tick();  // t+2
    expect_bit("own stretch at t+2 after commit", rsp[1].stretch, 1'b1);
    tick();  // t+3
    expect_bit("sibling stretch at t+3 after commit",
               rsp[2].stretch && rsp[3].stretch && rsp[0].stretch, 1'b1);
    tick(600);

    // Threshold 2 falls in the compare cycle while the code sits between the two
    code[2] = 8'd70;
    tick();
    c = cfg;
    c.droop.droop_th2 = 8'd64;
    c.droop.droop_th1 = 8'd96;
    cfg = c;
    for (int i = 0; i < 40; i++) begin
      tick();
      expect_bit("no stretch when threshold 2 drops below the code", rsp[2].stretch, 1'b0);
      code[2] = 8'd200;
    end

    // A commit with the code above both old and new thresholds must not glitch
    tick(400);
    c = cfg;
    c.droop.droop_th2 = 8'd90;
    c.droop.droop_th1 = 8'd99;
    code[3] = 8'd100;
    tick();
    cfg = c;
    for (int i = 0; i < 20; i++) begin
      tick();
      for (int a = 0; a < Lanes; a++)
      expect_bit("no glitch at commit", rsp[a].stretch || rsp[a].throttle, 1'b0);
    end
    end_case();
  endtask

  task automatic case_hysteresis();
    hrt_cfg_t c;
    start_case("hysteresis");
    c = default_cfg();
    c.droop.droop_hold = 8'd8;
    reset_cluster(c);
    code[0] = 8'd40;
    tick();
    code[0] = 8'd71;  // one below threshold 2 plus hysteresis
    tick(30);
    expect_bit("held in hysteresis band", rsp[0].stretch, 1'b1);
    for (int a = 1; a < Lanes; a++)
      expect_bit("sibling held in hysteresis band", rsp[a].stretch, 1'b1);
    code[0] = 8'd72;  // cycle u
    tick();  // u+1, code registered
    expect_bit("own stretch at u+1", rsp[0].stretch, 1'b1);
    tick();  // u+2
    expect_bit("own release at u+2", rsp[0].stretch, 1'b0);
    // Siblings saw deep last in u+1 and hold 8 from there
    for (int i = 0; i < 7; i++) begin
      expect_bit("sibling hold", rsp[1].stretch, 1'b1);
      tick();
    end
    expect_bit("sibling last hold cycle", rsp[1].stretch, 1'b1);
    tick();
    expect_bit("sibling released", rsp[1].stretch, 1'b0);
    code[0] = 8'd200;
    tick(300);
    end_case();
  endtask

  task automatic run_hold(string name, int hold);
    hrt_cfg_t c;
    int own_high;
    int sib_high;
    int own_first;
    int sib_first;
    start_case(name);
    c = default_cfg();
    c.droop.droop_hold = 8'(hold);
    reset_cluster(c);
    code[0] = 8'd40;
    tick();
    code[0]   = 8'd200;
    own_high  = 0;
    sib_high  = 0;
    own_first = -1;
    sib_first = -1;
    for (int i = 1; i < hold + 20; i++) begin
      if (rsp[0].stretch) begin
        own_high++;
        if (own_first < 0) own_first = i;
      end
      if (rsp[2].stretch) begin
        sib_high++;
        if (sib_first < 0) sib_first = i;
      end
      tick();
    end
    if (own_first != 2 || own_high != hold)
      fail($sformatf(
           "own stretch from t+%0d for %0d cycles, expected t+2 for %0d", own_first, own_high, hold
           ));
    if (sib_first != 3 || sib_high != hold)
      fail($sformatf(
           "sibling stretch from t+%0d for %0d cycles, expected t+3 for %0d",
           sib_first,
           sib_high,
           hold
           ));
    tick(300);
    end_case();
  endtask

  task automatic case_propagation();
    start_case("propagation");
    reset_cluster(default_cfg());
    code[3] = 8'd80;  // between the thresholds
    tick();
    code[3] = 8'd200;
    expect_bit("own throttle at t+1", rsp[3].throttle, 1'b0);
    tick();
    expect_bit("own throttle at t+2", rsp[3].throttle, 1'b1);
    expect_bit("sibling throttle at t+2", rsp[0].throttle, 1'b0);
    tick();
    for (int a = 0; a < 3; a++) expect_bit("sibling throttle at t+3", rsp[a].throttle, 1'b1);
    for (int i = 0; i < 400; i++) begin
      for (int a = 0; a < Lanes; a++) begin
        expect_bit("no stretch on a shallow droop", rsp[a].stretch, 1'b0);
        expect_bit("no event on a shallow droop", rsp[a].droop_event, 1'b0);
      end
      tick();
    end
    end_case();
  endtask

  task automatic case_deep_long();
    hrt_cfg_t c;
    int own_drop;
    int sib_drop;
    int fault_at;
    start_case("deep_long");
    c = default_cfg();
    c.droop.droop_hold = 8'd255;
    c.droop.fault_time = 16'd300;
    reset_cluster(c);
    code[0]  = 8'd0;  // cycle t
    own_drop = -1;
    sib_drop = -1;
    fault_at = -1;
    for (int i = 1; i < 1500; i++) begin
      tick();
      if (i >= 2 && !rsp[0].stretch && own_drop < 0) own_drop = i;
      if (i >= 3 && !rsp[1].stretch && sib_drop < 0) sib_drop = i;
      if (rsp[0].fault && fault_at < 0) fault_at = i;
      if (sib_drop > 0 && any_sibling_stretch()) fail("sibling stretched again by a faulted agent");
      if (own_drop > 0 && rsp[0].stretch) fail("faulted agent raised a new stretch");
    end
    // Out of range from t+1; fault once more than 300 such cycles have passed
    if (fault_at != 302) fail($sformatf("fault at t+%0d, expected t+302", fault_at));
    // The last raise is in t+301, so the hold runs to t+556
    if (own_drop != 557) fail($sformatf("own stretch dropped at t+%0d, expected t+557", own_drop));
    if (sib_drop != 557)
      fail($sformatf("sibling stretch dropped at t+%0d, expected t+557", sib_drop));
    code[0] = 8'd200;
    tick(50);
    end_case();
  endtask

  task automatic case_stuck_idle();
    hrt_cfg_t c;
    int fault_at;
    int start;
    start_case("stuck_idle");
    c                  = default_cfg();
    c.droop.stuck_time       = 16'd50;
    c.droop.fault_clear_time = 16'd200;
    reset_cluster(c);
    for (int i = 0; i < 3000; i++) begin
      tick();
      for (int a = 0; a < Lanes; a++) expect_bit("no fault on an idle cluster", rsp[a].fault, 1'b0);
    end

    // Siblings move, lane 0 stays put
    fault_at = -1;
    start = cyc;
    for (int i = 0; i < 200; i++) begin
      for (int a = 1; a < Lanes; a++) code[a] = 8'(150 + ((i + a) % 2) * 10);
      tick();
      if (rsp[0].fault && fault_at < 0) fault_at = cyc - start;
      for (int a = 1; a < Lanes; a++) expect_bit("moving sibling not faulted", rsp[a].fault, 1'b0);
    end
    // Codes driven in cycle s show as changed from s+2, so the 50th counted
    // cycle is s+51 and the fault shows in s+52
    if (fault_at != 52)
      fail($sformatf("stuck fault %0d cycles after the siblings moved, expected 52", fault_at));
    expect_bit("stuck lane faulted", rsp[0].fault, 1'b1);
    expect_bit("faulted lane not propagating", rsp[0].deep || rsp[0].shallow, 1'b0);

    // Lane 0 moves again but pauses past the change span, which restarts the clear count
    for (int i = 0; i < 80; i++) begin
      code[0] = 8'(180 + (i % 2));
      tick();
    end
    tick(SpanCycles + 10);
    expect_bit("fault held after a pause", rsp[0].fault, 1'b1);
    for (int i = 0; i < 260; i++) begin
      code[0] = 8'(180 + (i % 3));
      tick();
    end
    expect_bit("fault cleared", rsp[0].fault, 1'b0);
    for (int a = 0; a < Lanes; a++) code[a] = 8'd200;
    tick(100);
    end_case();
  endtask

  task automatic case_dead_sensor();
    hrt_cfg_t c;
    start_case("dead_sensor");
    c = default_cfg();
    c.droop.droop_hold = 8'd100;
    c.droop.fault_time = 16'd400;
    cfg = c;
    for (int a = 0; a < Lanes; a++) code[a] = 8'd200;
    code[1] = 8'd0;
    tick();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(1000);
    expect_bit("dead sensor faulted", rsp[1].fault, 1'b1);
    expect_bit("dead sensor stretch finished", rsp[1].stretch, 1'b0);
    for (int i = 0; i < 3000; i++) begin
      tick();
      for (int a = 0; a < Lanes; a++)
      expect_bit("nobody stretched by a dead sensor", rsp[a].stretch, 1'b0);
      expect_bit("no propagated throttle", rsp[0].throttle || rsp[2].throttle || rsp[3].throttle,
                 1'b0);
    end
    // A healthy sibling still stretches the faulted core
    code[3] = 8'd30;
    tick();
    code[3] = 8'd200;
    tick(2);
    expect_bit("faulted core follows a sibling droop", rsp[1].stretch, 1'b1);
    tick(200);
    end_case();
  endtask

  task automatic case_reset_mid_droop();
    int high;
    start_case("reset_mid_droop");
    reset_cluster(default_cfg());
    code[2] = 8'd10;
    tick(20);
    rst_n = 1'b0;
    tick(2);
    for (int a = 0; a < Lanes; a++) expect_bit("stretch during reset", rsp[a].stretch, 1'b1);
    code[2] = 8'd200;
    rst_n = 1'b1;
    high = 0;
    for (int i = 0; i < 300; i++) begin
      tick();
      if (rsp[2].stretch) high++;
    end
    if (high != 254) fail($sformatf("stretch high %0d cycles after reset, expected 254", high));
    end_case();
  endtask

  // Random codes and commits on a fixed seed, compared with the model every cycle
  task automatic case_random(int seed, int cycles);
    hrt_cfg_t c;
    int level[Lanes];
    int events;
    int faults;
    int stretched;
    start_case($sformatf("random_%0d", seed));
    events    = 0;
    faults    = 0;
    stretched = 0;
    void'($urandom(seed));
    c                  = default_cfg();
    c.droop.droop_hold       = 8'd12;
    c.droop.fault_time       = 16'd60;
    c.droop.stuck_time       = 16'd40;
    c.droop.fault_clear_time = 16'd30;
    reset_cluster(c);
    for (int a = 0; a < Lanes; a++) level[a] = 150;
    for (int i = 0; i < cycles; i++) begin
      for (int a = 0; a < Lanes; a++) begin
        int pick;
        pick = $urandom_range(0, 999);
        if (pick < 4) level[a] = $urandom_range(0, 255);
        else if (pick < 40) level[a] = level[a] + $urandom_range(0, 20) - 10;
        if (level[a] < 0) level[a] = 0;
        if (level[a] > 255) level[a] = 255;
        // Lane 3 freezes for long spells to reach the stuck rule
        if (!(a == 3 && (i / 500) % 3 == 1)) code[a] = 8'(level[a]);
      end
      if ($urandom_range(0, 299) == 0) begin
        c                  = cfg;
        c.droop.droop_th2        = 8'($urandom_range(20, 120));
        c.droop.droop_th1        = 8'(c.droop.droop_th2 + $urandom_range(1, 60));
        c.droop.droop_hyst1      = 8'($urandom_range(0, 30));
        c.droop.droop_hyst2      = 8'($urandom_range(0, 30));
        c.droop.droop_hold       = 8'($urandom_range(8, 40));
        c.droop.fault_time       = 16'(c.droop.droop_hold + $urandom_range(1, 80));
        c.droop.stuck_time       = 16'($urandom_range(1, 80));
        c.droop.fault_clear_time = 16'($urandom_range(0, 80));
        c.droop.code_valid_min   = 8'($urandom_range(0, 30));
        c.droop.code_valid_max   = 8'($urandom_range(220, 255));
        cfg                = c;
      end
      if ($urandom_range(0, 9999) == 0) begin
        rst_n = 1'b0;
        tick();
        rst_n = 1'b1;
      end
      tick();
      for (int a = 0; a < Lanes; a++) begin
        if (rsp[a].droop_event) events++;
        if (rsp[a].fault) faults++;
        if (rsp[a].stretch) stretched++;
      end
    end
    // A random run that never reached a droop or a fault proves nothing
    if (events < 20 || faults == 0 || stretched == 0)
      fail($sformatf(
           "too little activity: %0d events, %0d fault cycles, %0d stretch cycles",
           events,
           faults,
           stretched
           ));
    end_case();
  endtask

  initial begin
    rst_n        = 1'b0;
    cfg          = default_cfg();
    code         = '{default: 8'd200};
    compare_on   = 1'b1;
    total_failed = 0;
    tick(2);

    case_reset_release();
    case_latency();
    case_latency_commit();
    case_hysteresis();
    run_hold("hold_8", 8);
    run_hold("hold_255", 255);
    case_propagation();
    case_deep_long();
    case_stuck_idle();
    case_dead_sensor();
    case_reset_mid_droop();
    case_random(1, 40_000);
    case_random(7, 40_000);

    if (total_failed != 0) $fatal(1, "%0d droop agent cases failed", total_failed);
    $display("All droop agent cases passed");
    $finish;
  end

endmodule
