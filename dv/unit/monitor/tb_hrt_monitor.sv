// Unit testbench for the monitor: interrupts, event log and counters through the register bus.
module tb_hrt_monitor;
  import hrt_pkg::*;

  localparam int WatchdogCycles = 200_000;
  localparam int ReadBound = 3;  // cycles from the first cycle of valid to ready

  localparam logic [15:0] AddrIrqStatus = 16'h1000;
  localparam logic [15:0] AddrIrqEnable = 16'h1004;
  localparam logic [15:0] AddrLogStatus = 16'h1008;
  localparam logic [15:0] AddrLogPop = 16'h100C;
  localparam logic [15:0] AddrLogDataLo = 16'h1010;
  localparam logic [15:0] AddrLogDataHi = 16'h1014;
  localparam logic [15:0] AddrTimestamp = 16'h1018;
  localparam logic [15:0] AddrCounter = 16'h1100;
  localparam int BurstCores[2] = '{3, 8};

  logic                                                clk;
  // Reset is asynchronous in the design and also gates the testbench checks
  /* verilator lint_off SYNCASYNCNET */
  logic                                                rst_n;
  /* verilator lint_on SYNCASYNCNET */

  hrt_win_t                                            win;
  hrt_seq_t                                            seq;
  hrt_regbus_req_t                                     req;
  hrt_regbus_rsp_t                                     rsp;
  hrt_mon_events_t                                     events;
  level_t          [NUM_CORES-1:0]                     throttle;
  logic            [NUM_CORES-1:0]                     stretch;
  hrt_core_est_t   [NUM_CORES-1:0]                     est;
  logic            [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count;
  logic            [NUM_CORES-1:0][    PART_IDX_W-1:0] blamed_part;
  logic                                                irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_monitor dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .win_interval_i (win.interval),
      .win_core_part_i(win.core_part),
      .seq_i          (seq),
      .reg_req_i      (req),
      .reg_rsp_o      (rsp),
      .events_i       (events),
      .throttle_i     (throttle),
      .stretch_i      (stretch),
      .est_i          (est),
      .charge_count_i (charge_count),
      .blamed_part_i  (blamed_part),
      .irq_o          (irq)
  );

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", WatchdogCycles);
  end

  // CASE BOOKKEEPING
  string case_name;
  int    case_errors;
  int    case_checks;
  int    total_failed;

  task automatic start_case(string name);
    case_name   = name;
    case_errors = 0;
    case_checks = 0;
  endtask

  task automatic fail(string text);
    if (case_errors < 10) $display("  %s: %s (time %0t)", case_name, text, $time);
    case_errors++;
  endtask

  task automatic check(string what, longint got, longint want);
    case_checks++;
    if (got != want) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, got, want));
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      $display("RESULT %s PASS %0d checks", case_name, case_checks);
    end else begin
      $display("RESULT %s FAIL %0d mismatches in %0d checks", case_name, case_errors, case_checks);
      total_failed++;
    end
  endtask

  // DRIVERS
  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      #1;
    end
  endtask

  // Register access as the configuration unit makes it: valid held until
  // ready, and dropped in the cycle after ready. Event pulses given in
  // with_events are driven in the first cycle of valid.
  int last_latency;

  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit error,
                         input hrt_mon_events_t with_events = '0);
    int waited = 0;
    req.valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    req.strb  = write ? 4'hF : 4'h0;
    events    = with_events;
    tick();
    events = '0;
    while (!rsp.ready) begin
      waited++;
      if (waited > 1000) begin
        fail($sformatf("no ready for address 0x%0h", addr));
        break;
      end
      tick();
    end
    last_latency = waited + 1;
    rdata = rsp.rdata;
    error = rsp.error;
    tick();
    req = '0;
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    access (1'b0, addr, '0, data, error);
    if (error) fail($sformatf("read of 0x%0h returned an error", addr));
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    access (1'b1, addr, data, unused, error);
    if (error) fail($sformatf("write of 0x%0h returned an error", addr));
  endtask

  task automatic reset_dut();
    rst_n        = 1'b0;
    req          = '0;
    events       = '0;
    seq          = '0;
    throttle     = '0;
    stretch      = '0;
    est          = '0;
    charge_count = '0;
    blamed_part  = '0;
    win          = '0;
    tick(3);
    rst_n = 1'b1;
    tick();
  endtask

  // CASES
  task automatic case_irq();
    logic [31:0] data;
    logic [31:0] unused;
    bit error;
    hrt_mon_events_t pulse;
    start_case("irq_w1c_set_wins");
    reset_dut();
    // Wait out the clearing walk with a timestamp read, which does not wait
    tick(140);
    pulse = '0;
    pulse.commit_applied = 1'b1;
    events = pulse;
    tick();
    events = '0;
    tick(2);
    rd(AddrIrqStatus, data);
    check("status after commit_applied", data[IRQ_COMMIT_APPLIED], 1);
    check("irq while disabled", irq, 0);
    wr(AddrIrqEnable, 32'(1 << IRQ_COMMIT_APPLIED));
    tick(2);
    check("irq when enabled", irq, 1);

    // Plain clear
    wr(AddrIrqStatus, 32'(1 << IRQ_COMMIT_APPLIED));
    tick(2);
    rd(AddrIrqStatus, data);
    check("status after W1C", data[IRQ_COMMIT_APPLIED], 0);
    check("irq after W1C", irq, 0);

    // Clear in the same cycle as a new set: the set wins
    access (1'b1, AddrIrqStatus, 32'(1 << IRQ_COMMIT_APPLIED), unused, error, pulse);
    check("W1C error", error, 0);
    tick(2);
    rd(AddrIrqStatus, data);
    check("status after W1C against a set", data[IRQ_COMMIT_APPLIED], 1);
    check("irq after W1C against a set", irq, 1);

    // Level edges: fault rising sets SENSOR_FAULT once
    events.fault[7] = 1'b1;
    tick(5);
    wr(AddrIrqStatus, 32'(1 << IRQ_SENSOR_FAULT));
    rd(AddrIrqStatus, data);
    check("fault held high sets nothing more", data[IRQ_SENSOR_FAULT], 0);
    events = '0;
    end_case();
  endtask

  task automatic case_log();
    logic [31:0] data;
    logic [31:0] high;
    logic [31:0] stamp;
    bit error;
    logic [31:0] unused;
    start_case("log_push_pop");
    reset_dut();
    tick(140);
    rd(AddrTimestamp, stamp);
    // Three events in one cycle drain in source order after reset
    events.droop[5]       = 1'b1;
    events.watchdog       = 1'b1;
    events.watchdog_stage = 3'd3;
    events.commit_reject  = 1'b1;
    events.reject_code    = 4'd8;
    tick();
    events = '0;
    tick(6);
    rd(AddrLogStatus, data);
    check("entries", data[7:0], 3);
    check("dropped", data[31:16], 0);
    rd(AddrIrqStatus, data);
    check("non-empty status", data[IRQ_LOG_NONEMPTY], 1);

    rd(AddrLogDataLo, data);
    rd(AddrLogDataHi, high);
    check("first code", data[31:24], EV_DROOP);
    check("first source", data[23:16], 5);
    if (high <= stamp || high > stamp + 40) fail($sformatf("timestamp %0d after %0d", high, stamp));
    case_checks++;
    wr(AddrLogPop, 32'd0);

    rd(AddrLogDataLo, data);
    check("second code", data[31:24], EV_WATCHDOG);
    check("second data", data[15:0], 3);
    wr(AddrLogPop, 32'd0);
    rd(AddrLogDataLo, data);
    check("third code", data[31:24], EV_COMMIT_REJECT);
    check("third data", data[15:0], 8);
    wr(AddrLogPop, 32'd0);

    rd(AddrLogStatus, data);
    check("entries after pops", data[7:0], 0);
    rd(AddrLogDataLo, data);
    rd(AddrLogDataHi, high);
    check("empty read low", data, 0);
    check("empty read high", high, 0);
    wr(AddrLogPop, 32'd0);
    rd(AddrLogStatus, data);
    check("pop of an empty log", data[7:0], 0);
    rd(AddrIrqStatus, data);
    check("non-empty status when empty", data[IRQ_LOG_NONEMPTY], 0);

    // Register errors
    access (1'b1, AddrTimestamp, 32'd1, unused, error);
    check("write to a read-only register", error, 1);
    access (1'b0, 16'h1500, 32'd0, data, error);
    check("read of an unmapped offset", error, 1);
    access (1'b0, AddrLogPop, 32'd0, data, error);
    check("read of LOG_POP error", error, 0);
    check("read of LOG_POP data", data, 0);
    end_case();
  endtask

  // Every core droops at once, with room to drain between bursts
  task automatic droop_bursts(input int bursts);
    repeat (bursts) begin
      events.droop = '1;
      tick();
      events = '0;
      tick(40);
    end
  endtask

  // 160 droop entries, 32 at a time with room to drain: 128 kept, 32 dropped
  task automatic case_overflow();
    logic [31:0] data;
    start_case("log_overflow");
    reset_dut();
    tick(140);
    droop_bursts(5);
    rd(AddrLogStatus, data);
    check("entries when full", data[7:0], 128);
    check("dropped", data[31:16], 32);
    rd(AddrIrqStatus, data);
    check("overflow status", data[IRQ_LOG_OVERFLOW], 1);
    // A pop makes room for exactly one more
    wr(AddrLogPop, 32'd0);
    events.rail_trip[2] = 1'b1;
    tick();
    events = '0;
    tick(4);
    rd(AddrLogStatus, data);
    check("entries after a pop and a push", data[7:0], 128);
    check("dropped after a pop and a push", data[31:16], 32);
    end_case();
  endtask

  // Droops of the cores in mask every other cycle for six rounds, then a wait
  // long enough to drain what is left pending
  task automatic droop_rounds(input logic [NUM_CORES-1:0] mask);
    for (int round = 0; round < 6; round++) begin
      events.droop = mask;
      tick();
      events = '0;
      tick();
    end
    tick(20);
  endtask

  // Several drops in one cycle each count. Expected values follow the pending
  // bits and the round-robin drain of one entry a cycle.
  task automatic case_drops_per_cycle();
    logic [31:0] data;
    int dropped_before;
    start_case("log_drops_in_one_cycle");
    reset_dut();
    tick(140);

    // Cores 0, 4, 8 and 12 every other cycle for six rounds: 14 kept, 10 dropped
    droop_rounds(32'h0000_1111);
    rd(AddrLogStatus, data);
    check("entries after re-fired bursts", data[7:0], 14);
    check("dropped after re-fired bursts", data[31:16], 10);
    check("entries and drops of 24 events", data[7:0] + data[31:16], 24);

    // Fill the log, then n cores at once six times: all 6n are dropped
    droop_bursts(4);
    foreach (BurstCores[i]) begin
      rd(AddrLogStatus, data);
      check("entries when full", data[7:0], 128);
      dropped_before = int'(data[31:16]);
      droop_rounds(NUM_CORES'((64'd1 << BurstCores[i]) - 1));
      rd(AddrLogStatus, data);
      check($sformatf("drops of %0d cores on a full log", BurstCores[i]),
            int'(data[31:16]) - dropped_before, 6 * BurstCores[i]);
    end
    end_case();
  endtask

  // Droop charges of a partition in one cycle of the counter case: several
  // partitions at once, up to the most a cycle can bring
  function automatic int charges_in(int cycle, int part);
    if (cycle >= 10 || (cycle + part) % 3 == 0) return 0;
    return (cycle == 4 && part == 2) ? 96 : 1 + (cycle * 7 + part * 5) % 12;
  endfunction

  // Counters: known throttle, stretch and charge activity, one walk, then reads
  task automatic case_counters();
    logic [31:0] low;
    logic [31:0] high;
    longint energy[NUM_CORES];
    longint part_energy[NUM_PARTS];
    int max_latency;
    start_case("counter_read_latch");
    reset_dut();

    // First access after reset waits for the clearing walk
    rd(AddrCounter, low);
    check("counter after reset", low, 0);
    if (last_latency > 128 + ReadBound + 2) fail($sformatf("first read took %0d", last_latency));

    win.interval = 16'd40000;
    for (int core = 0; core < NUM_CORES; core++) begin
      est[core].estimate = power_t'(20'hF0000 + core * 1000);
      win.core_part[core] = 3'(core % 8);
      blamed_part[core] = 3'((core + 1) % 8);
      energy[core] = longint'(est[core].estimate) * 40000;
    end
    for (int part = 0; part < NUM_PARTS; part++) part_energy[part] = 0;
    for (int core = 0; core < NUM_CORES; core++) part_energy[core%8] += energy[core];

    // Core c throttled for c + 1 cycles and stretched for 2c + 3 cycles
    for (int cycle = 0; cycle < 70; cycle++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        throttle[core] = (cycle < core + 1) ? level_t'(3) : '0;
        stretch[core]  = cycle < 2 * core + 3;
      end
      for (int part = 0; part < NUM_PARTS; part++) begin
        charge_count[part] = CHARGE_COUNT_W'(charges_in(cycle, part));
      end
      tick();
    end
    throttle = '0;
    stretch = '0;
    charge_count = '0;

    seq.start[STAGE_CALIBRATE] = 1'b1;
    tick();
    seq = '0;
    tick(260);

    max_latency = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      rd(AddrCounter + 16'(8 * core), low);
      if (last_latency > max_latency) max_latency = last_latency;
      rd(AddrCounter + 16'(8 * core + 4), high);
      check($sformatf("energy of core %0d", core), {high, low}, energy[core]);
      rd(AddrCounter + 16'(8 * (40 + core)), low);
      check($sformatf("throttled cycles of core %0d", core), low, core + 1);
      rd(AddrCounter + 16'(8 * (72 + core)), low);
      check($sformatf("stretched cycles of core %0d", core), low, 2 * core + 3);
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      int charged = 0;
      int stretch_cycles = 0;
      rd(AddrCounter + 16'(8 * (32 + part)), low);
      rd(AddrCounter + 16'(8 * (32 + part) + 4), high);
      check($sformatf("energy of partition %0d", part), {high, low}, part_energy[part]);
      for (int cycle = 0; cycle < 10; cycle++) charged += charges_in(cycle, part);
      rd(AddrCounter + 16'(8 * (104 + part)), low);
      check($sformatf("droops charged to partition %0d", part), low, charged);
      for (int core = 0; core < NUM_CORES; core++) begin
        if ((core + 1) % 8 == part) stretch_cycles += 2 * core + 3;
      end
      rd(AddrCounter + 16'(8 * (112 + part)), low);
      check($sformatf("stretch cycles charged to partition %0d", part), low, stretch_cycles);
    end
    if (max_latency > ReadBound) fail($sformatf("counter read took %0d cycles", max_latency));
    case_checks++;

    // A second walk adds a second interval of energy, and reads during the
    // walk see whole values
    seq.start[STAGE_CALIBRATE] = 1'b1;
    tick();
    seq = '0;
    max_latency = 0;
    for (int n = 0; n < 40; n++) begin
      rd(AddrCounter + 16'(8 * 3), low);
      if (last_latency > max_latency) max_latency = last_latency;
      rd(AddrCounter + 16'(8 * 3 + 4), high);
      if ({high, low} != energy[3] && {high, low} != 2 * energy[3]) begin
        fail($sformatf("torn energy read 0x%0h", {high, low}));
      end
      case_checks++;
    end
    if (max_latency > ReadBound)
      fail($sformatf("counter read during a walk took %0d cycles", max_latency));
    tick(300);
    rd(AddrCounter + 16'(8 * 3), low);
    rd(AddrCounter + 16'(8 * 3 + 4), high);
    check("energy of core 3 after two walks", {high, low}, 2 * energy[3]);
    end_case();
  endtask

  // Read slot of counter i at 2i cycles into the walk. Cores 0 to 3 stretched
  // throughout and blamed on partition 0 give counter 112 what counters 72 to
  // 75 hold plus the cycles between their read slots and its own. A partition
  // charged c in every cycle gives counter 104 + p c times the cycles up to
  // its own read slot.
  localparam int StretchPartOffset = 2 * ((112 - 72) + (112 - 73) + (112 - 74) + (112 - 75));

  int cycle_count = 0;
  always @(posedge clk) cycle_count++;

  task automatic read_counter(input int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    rd(AddrCounter + 16'(8 * index), low);
    rd(AddrCounter + 16'(8 * index + 4), high);
    value = {high, low};
  endtask

  task automatic case_partition_read_slot();
    longint core_stretch[4];
    longint last_core_stretch[4];
    longint core_sum;
    longint part_stretch;
    longint droops;
    int walk_start;
    int last_walk_start;
    start_case("partition_counts_read_slot");
    reset_dut();
    read_counter(0, part_stretch);
    stretch[3:0] = '1;
    for (int part = 0; part < NUM_PARTS; part++)
      charge_count[part] = CHARGE_COUNT_W'(12 * (part + 1));
    tick(500);

    for (int walk = 0; walk < 3; walk++) begin
      seq.start[STAGE_CALIBRATE] = 1'b1;
      walk_start = cycle_count;
      tick();
      seq = '0;
      tick(260);
      core_sum = 0;
      for (int core = 0; core < 4; core++) begin
        read_counter(72 + core, core_stretch[core]);
        core_sum += core_stretch[core];
        if (walk > 0) begin
          check($sformatf("stretch of core %0d in update %0d", core, walk),
                core_stretch[core] - last_core_stretch[core], walk_start - last_walk_start);
        end
        last_core_stretch[core] = core_stretch[core];
      end
      read_counter(112, part_stretch);
      check($sformatf("stretch charged to partition 0 after update %0d", walk), part_stretch,
            core_sum + StretchPartOffset);
      for (int part = 0; part < NUM_PARTS; part++) begin
        read_counter(104 + part, droops);
        check($sformatf("droops charged to partition %0d after update %0d", part, walk), droops,
              12 * (part + 1) * (core_stretch[0] + 2 * (104 + part - 72)));
      end
      last_walk_start = walk_start;
      tick(300);
    end
    stretch = '0;
    charge_count = '0;
    end_case();
  endtask

  initial begin
    total_failed = 0;
    reset_dut();
    case_irq();
    case_log();
    case_overflow();
    case_drops_per_cycle();
    case_counters();
    case_partition_read_slot();
    if (total_failed != 0) $fatal(1, "%0d monitor cases failed", total_failed);
    $display("monitor: all cases passed");
    $finish;
  end

endmodule
