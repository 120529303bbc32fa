// EVENT LOG
// Events are provoked at cycles the test knows from the ports, in groups at
// least 300 cycles apart. The order of the arbiter inside a group is not
// given, so a popped entry must match an event of the earliest group that
// still has one, and timestamps must rise.
localparam int MonLogFaultCore = 22;
localparam int MonLogDropoutRail = 2;
localparam int unsigned MonFaultTime = 1024;  // FAULT_TIME and FAULT_CLEAR_TIME reset values

ref_log_event_t mon_expected[$];
int             mon_expected_group[$];
int             mon_group = 0;
ref_mon_log     mon_log_model;

function automatic void mon_expect_event(input log_code_e code, input int unsigned source,
                                         input int unsigned data, input longint fired,
                                         input int unsigned spread);
  ref_log_event_t event_seen;
  event_seen = '{code, source, data, fired, spread};
  mon_expected.push_back(event_seen);
  mon_expected_group.push_back(mon_group);
  mon_log_model.write('{0, code, source, data});
endfunction

function automatic void mon_next_group();
  mon_group++;
endfunction

// Droops the hook saw since a given queue position, as one group
function automatic void mon_expect_droops(input int from);
  for (int index = from; index < mon_droops.size(); index++) begin
    mon_expect_event(EV_DROOP, mon_droops[index].source, 0, mon_droops[index].fired, 0);
  end
  mon_next_group();
endfunction

// Pops every expected entry and matches it
task automatic mon_log_check(input string what);
  bit     used[$];
  longint last_stamp;
  longint latency_max;
  int unsigned entries;
  int unsigned dropped;

  last_stamp = -1;
  latency_max = 0;
  foreach (mon_expected[index]) used.push_back(1'b0);
  foreach (mon_expected[count]) begin
    ref_log_entry_t entry;
    int group;
    int found;
    group = mon_group;
    foreach (mon_expected[index]) begin
      if (!used[index] && mon_expected_group[index] < group) group = mon_expected_group[index];
    end
    mon_log_pop(entry);
    found = -1;
    foreach (mon_expected[index]) begin
      if (found < 0 && !used[index] && mon_expected_group[index] == group &&
          ref_log_same(mon_expected[index], entry)) begin
        found = index;
      end
    end
    test_check(found >= 0, $sformatf(
               "%s: entry %0d is %s, no such event pending in group %0d",
               what, count, ref_log_text(entry), group));
    used[found] = 1'b1;
    test_check(ref_log_stamp_ok(mon_expected[found], entry.stamp), $sformatf(
               "%s: entry %0d %s, event fired in cycle %0d (+%0d)",
               what, count, ref_log_text(entry), mon_expected[found].fired,
               mon_expected[found].spread));
    test_check(longint'(entry.stamp) > last_stamp, $sformatf(
               "%s: entry %0d %s written before the entry ahead of it (%0d)",
               what, count, ref_log_text(entry), last_stamp));
    last_stamp = longint'(entry.stamp);
    if (longint'(entry.stamp) - mon_expected[found].fired > latency_max) begin
      latency_max = longint'(entry.stamp) - mon_expected[found].fired;
    end
  end
  mon_log_status(entries, dropped);
  test_check(entries == 0, $sformatf("%s: %0d entries left after the expected ones", what,
                                     entries));
  measure({what, "_entries"}, real'(mon_expected.size()), "entries");
  measure({what, "_stamp_latency_max"}, real'(latency_max), "cycles");
  mon_expected.delete();
  mon_expected_group.delete();
  mon_group = 0;
endtask

// Commit whose application is bracketed by the polls of COMMIT_STATUS,
// since applied shows from T + 1
task automatic mon_commit_bracket(output longint low, output longint high);
  logic [31:0] status;
  longint previous;
  dir_write(ADDR_COMMIT, 32'h1);
  @(negedge clk);
  previous = mon_last().setup;
  forever begin
    dir_read(ADDR_COMMIT_STATUS, status);
    @(negedge clk);
    if (!status[STATUS_PENDING]) break;
    previous = mon_last().setup;
    test_check(mon_cycle() - previous < 2000, "commit still pending");
  end
  test_check(status[STATUS_APPLIED] === 1'b1, $sformatf("COMMIT_STATUS 0x%08h", status));
  low = previous + 1;
  high = mon_last().setup;
endtask

task automatic test_dir_mon_log();
  logic [31:0] data;
  mon_apb_t seen;
  int unsigned entries;
  int unsigned dropped;
  int unsigned baseline;
  int unsigned drained;
  int cores[$];
  int from;
  longint access;
  longint low;
  longint high;
  longint at;

  set_watchdog(150000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  mon_log_model = new();

  // TIMESTAMP counts cycles from cycle 0 and is taken while the read waits
  dir_read(REG_TIMESTAMP, data);
  @(negedge clk);
  seen = mon_last();
  test_check(longint'(data) >= seen.setup && longint'(data) <= seen.setup + seen.waits, $sformatf(
             "TIMESTAMP %0d read with setup in cycle %0d and %0d wait states",
             data, seen.setup, seen.waits));

  // Background entries of the first intervals
  wait_cycles(3 * INTERVAL_MIN);
  mon_log_drain("after reset", drained);
  measure("background_entries", real'(drained), "entries");
  mon_log_status(entries, baseline);

  // Empty log: LOG_DATA_LO reads and latches zero, and a pop does nothing
  dir_expect(REG_LOG_DATA_LO, 32'h0, "LOG_DATA_LO of the empty log");
  dir_expect(REG_LOG_DATA_HI, 32'h0, "LOG_DATA_HI after reading the empty log");
  dir_write(REG_LOG_POP, 32'h1);
  dir_expect(REG_LOG_STATUS, {16'(baseline), 16'h0}, "LOG_STATUS after a pop of the empty log");

  // A droop on one core
  from = mon_droops.size();
  cores = '{3};
  mon_dip(cores, 30, 3);
  wait_cycles(300);
  mon_expect_droops(from);

  // A rejected commit, whose reject pulses in w + REF_COMMIT_RESULT
  dir_write(ADDR_DROOP_HOLD, 32'd7);
  dir_write(ADDR_COMMIT, 32'h1);
  @(negedge clk);
  access = mon_last().setup + 1;
  mon_expect_event(EV_COMMIT_REJECT, 0, 5, access + REF_COMMIT_RESULT, 0);
  mon_next_group();
  wait_cycles(REF_COMMIT_RESULT + 20);
  dir_write(ADDR_DROOP_HOLD, 32'd255);
  wait_cycles(300);

  // Emergency input raised after a falling edge is first seen in that cycle
  // and rises at the synchronizer output two cycles later
  @(negedge clk);
  at = mon_cycle();
  emergency = 1'b1;
  repeat (8) @(negedge clk);
  emergency = 1'b0;
  mon_expect_event(EV_EMERGENCY, 0, 0, at + 2, 0);
  mon_next_group();
  wait_cycles(300);

  // Droops on two rails in one cycle
  from = mon_droops.size();
  cores = '{8, 20};
  mon_dip(cores, 30, 3);
  wait_cycles(300);
  mon_expect_droops(from);

  // An applied commit, which pulses in T + 1
  mon_commit_bracket(low, high);
  mon_expect_event(EV_COMMIT_APPLIED, 0, 0, low, int'(high - low));
  mon_next_group();
  wait_cycles(300);

  // A code above the valid range faults the sensor after FAULT_TIME + 2
  // cycles, and a changing code in range clears it after FAULT_CLEAR_TIME
  @(negedge clk);
  at = mon_cycle();
  code_force[MonLogFaultCore] = 252;
  wait_cycles(MonFaultTime + 300);
  mon_expect_event(EV_SENSOR_FAULT, MonLogFaultCore, 0, at + MonFaultTime + 2, 0);
  mon_next_group();
  @(negedge clk);
  at = mon_cycle();
  repeat (MonFaultTime + 300) begin
    code_force[MonLogFaultCore] = (code_force[MonLogFaultCore] == 200) ? 202 : 200;
    @(negedge clk);
  end
  code_force[MonLogFaultCore] = DirCodeHigh;
  mon_expect_event(EV_SENSOR_CLEAR, MonLogFaultCore, 0, at + MonFaultTime, 4);
  mon_next_group();

  // Rail dropout after DROPOUT_TIMEOUT + 3 cycles without a sample, and its
  // end two cycles after the second sample back
  rail_dropout[MonLogDropoutRail] = 1'b1;
  wait_cycles(400);
  mon_expect_event(EV_DROPOUT, MonLogDropoutRail, 0, mon_vr_last[MonLogDropoutRail] + 192 + 3, 0);
  mon_next_group();
  @(negedge clk);
  at = mon_vr_last[MonLogDropoutRail];
  rail_dropout[MonLogDropoutRail] = 1'b0;
  while (mon_vr_last[MonLogDropoutRail] == at) @(negedge clk);
  at = mon_vr_last[MonLogDropoutRail] + 64;
  wait_cycles(300);
  mon_expect_event(EV_DROPOUT_CLEAR, MonLogDropoutRail, 0, at + 2, 0);
  mon_next_group();

  mon_log_check("log_order");

  // Overflow: four groups of droops fill the log to 128 entries with the
  // penalty of partition 0 in the first, and the fifth is dropped
  mon_log_model = new();
  mon_all_cores(cores);
  for (int group = 0; group < 5; group++) begin
    if (group == 3) void'(cores.pop_back());
    if (group == 4) mon_all_cores(cores);
    from = mon_droops.size();
    mon_dip(cores, 30, 3);
    wait_cycles(300);
    if (group == 0) mon_expect_event(EV_DROOP_PENALTY, 0, 0, mon_droops[from].fired, 40);
    mon_expect_droops(from);
  end
  mon_log_status(entries, dropped);
  test_check(entries == LOG_DEPTH, $sformatf("LOG_STATUS holds %0d entries, expected 128", entries));
  test_check(dropped == baseline + mon_log_model.dropped, $sformatf(
             "LOG_STATUS dropped %0d, expected %0d", dropped, baseline + mon_log_model.dropped));
  dir_read(REG_IRQ_STATUS, data);
  test_check(data[IRQ_LOG_OVERFLOW] === 1'b1 && data[IRQ_LOG_NONEMPTY] === 1'b1, $sformatf(
             "IRQ_STATUS 0x%08h with the log full and entries dropped", data));
  measure("dropped", real'(dropped - baseline), "entries");

  // Expected entries are those the model kept
  while (mon_expected.size() > LOG_DEPTH) begin
    void'(mon_expected.pop_back());
    void'(mon_expected_group.pop_back());
  end
  mon_log_check("log_overflow");
  dir_read(REG_IRQ_STATUS, data);
  test_check(data[IRQ_LOG_NONEMPTY] === 1'b0, $sformatf(
             "IRQ_STATUS 0x%08h after popping every entry", data));
endtask
