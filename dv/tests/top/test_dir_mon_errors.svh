// MONITOR ERRORS
// Offsets of the monitor range outside its register map and writes to its
// read-only registers are refused with pslverr. The monitor answers them in
// the cycle after A1, as it answers a write, and none of them changes a
// register: the interrupt enable and status, the log head and the counters
// read back as before, and the timestamp keeps counting.
task automatic mon_error_access(input logic [15:0] addr, input bit write, input string what);
  logic [31:0] data;
  logic        err;
  mon_apb_t    seen;

  if (write) u_apb.write(addr, 32'hFFFF_FFFF, 4'hF, err);
  else u_apb.read(addr, data, err);
  @(negedge clk);
  seen = mon_last();
  test_check(seen.addr == addr && seen.write == write, $sformatf(
             "%s: access to 0x%04h not seen at the port", what, addr));
  test_check(err === 1'b1, $sformatf("%s: %s of 0x%04h not refused", what,
                                     write ? "write" : "read", addr));
  test_check(seen.waits == REF_MON_ERROR_WAITS, $sformatf(
             "%s: %s of 0x%04h refused after %0d wait states, expected %0d", what,
             write ? "write" : "read", addr, seen.waits, REF_MON_ERROR_WAITS));
endtask

task automatic test_dir_mon_errors();
  logic [15:0] unmapped[] = '{
      16'h101C,
      16'h1020,
      16'h10FC,
      ref_counter_lo(NUM_COUNTERS),
      ref_counter_hi(NUM_COUNTERS),
      16'h1800,
      16'h1FFC
  };
  logic [15:0] read_only[] = '{
      REG_LOG_STATUS,
      REG_LOG_DATA_LO,
      REG_LOG_DATA_HI,
      REG_TIMESTAMP,
      ref_counter_lo(0),
      ref_counter_hi(0),
      ref_counter_lo(CNT_PART_DROOP),
      ref_counter_hi(CNT_PART_DROOP),
      ref_counter_lo(NUM_COUNTERS - 1),
      ref_counter_hi(NUM_COUNTERS - 1)
  };
  logic        [31:0] status;
  logic        [31:0] status_after;
  logic        [31:0] head_low;
  logic        [31:0] head_high;
  logic        [31:0] data;
  longint unsigned    droops;
  int unsigned        refused = 0;

  set_watchdog(30000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  wait_cycles(CLEAR_WALK_CYCLES + 20);

  // A rejected commit sets a status bit and puts an entry at the log head
  dir_write(ADDR_DROOP_HOLD, 32'd7);
  dir_commit_and_check(status);
  dir_write(ADDR_DROOP_HOLD, 32'd255);
  wait_cycles(LOG_WAIT_MAX + 4);
  dir_write(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_REJECT);
  dir_read(REG_IRQ_STATUS, status);
  test_check(status[IRQ_COMMIT_REJECT] === 1'b1, $sformatf(
             "IRQ_STATUS 0x%08h after a rejected commit", status));
  dir_read(REG_LOG_DATA_LO, head_low);
  dir_read(REG_LOG_DATA_HI, head_high);
  test_check(head_low != 0, "log empty after a rejected commit");

  foreach (unmapped[index]) begin
    mon_error_access(unmapped[index], 1'b0, "unmapped offset");
    mon_error_access(unmapped[index], 1'b1, "unmapped offset");
    refused += 2;
  end
  foreach (read_only[index]) begin
    mon_error_access(read_only[index], 1'b1, "read-only register");
    refused++;
  end

  // Nothing changed
  dir_expect(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_REJECT, "IRQ_ENABLE after refused writes");
  dir_read(REG_IRQ_STATUS, status_after);
  test_check(status_after[IRQ_COMMIT_REJECT] === 1'b1, $sformatf(
             "IRQ_STATUS 0x%08h after refused writes of all ones, was 0x%08h", status_after,
             status));
  dir_expect(REG_LOG_DATA_LO, head_low, "log head after refused writes");
  dir_expect(REG_LOG_DATA_HI, head_high, "log head bits 63:32 after refused writes");
  dir_read(REG_TIMESTAMP, data);
  @(negedge clk);
  test_check(longint'(data) >= mon_last().setup - 8 && longint'(data) <= mon_last().setup + 8,
             $sformatf("TIMESTAMP %0d read in cycle %0d after a refused write of all ones", data,
                       mon_last().setup));
  mon_counter(CNT_PART_DROOP, droops);
  test_check(droops == 0, $sformatf("droop counter of partition 0 reads %0d with no droop", droops));
  measure("refused_accesses", real'(refused), "accesses");
endtask
