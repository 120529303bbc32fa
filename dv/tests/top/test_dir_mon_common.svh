// MONITOR TEST HELPERS
// Cycle numbers are the hook's DUT cycles. A task that places an access in
// a given cycle starts from the falling edge before it and checks at the
// port that the setup phase landed there.

// Returns in the middle of cycle t, or at the next falling edge when t has passed
task automatic mon_until(input longint t);
  @(negedge clk);
  while (mon_now < t - 1) @(negedge clk);
endtask

// Cycle in progress, valid after a falling edge
function automatic longint mon_cycle();
  return mon_now + 1;
endfunction

function automatic mon_apb_t mon_last();
  test_check(mon_apb_done.size() > 0, "no APB transfer seen at the port");
  return mon_apb_done[$];
endfunction

// Write with its setup phase in a given cycle
task automatic mon_write_at(input longint setup, input logic [15:0] addr, input logic [31:0] data,
                            input string what);
  mon_apb_t seen;
  mon_until(setup - 1);
  dir_write(addr, data);
  @(negedge clk);
  seen = mon_last();
  test_check(seen.addr == addr && seen.setup == setup, $sformatf(
             "%s: write of 0x%04h set up in cycle %0d, wanted %0d", what, addr, seen.setup, setup));
endtask

task automatic mon_counter(input int unsigned index, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  dir_read(ref_counter_lo(index), low);
  dir_read(ref_counter_hi(index), high);
  value = {high, low};
endtask

task automatic mon_log_status(output int unsigned entries, output int unsigned dropped);
  logic [31:0] status;
  dir_read(REG_LOG_STATUS, status);
  entries = status[7:0];
  dropped = status[31:16];
endtask

// Reads the head entry and removes it
task automatic mon_log_pop(output ref_log_entry_t entry);
  logic [31:0] low;
  logic [31:0] high;
  dir_read(REG_LOG_DATA_LO, low);
  dir_read(REG_LOG_DATA_HI, high);
  dir_write(REG_LOG_POP, 32'h1);
  entry = ref_log_unpack({high, low});
endtask

// Pops every entry, printing what was there
task automatic mon_log_drain(input string what, output int unsigned drained);
  int unsigned entries;
  int unsigned dropped;
  drained = 0;
  mon_log_status(entries, dropped);
  while (entries != 0) begin
    ref_log_entry_t entry;
    mon_log_pop(entry);
    $display("MON %s: drained %s", what, ref_log_text(entry));
    drained++;
    test_check(drained <= 4 * LOG_DEPTH, $sformatf("%s: log never empties", what));
    mon_log_status(entries, dropped);
  end
endtask

// Polls INTERVAL_COUNT back to back until it moves. A status read returns
// the value of its setup cycle and the count moves in T + 1, so the
// boundary T lies in [low, high].
task automatic mon_find_boundary(output longint low, output longint high,
                                 output int unsigned count);
  logic [31:0] first;
  logic [31:0] now;
  longint previous;
  longint started;

  dir_read(REG_INTERVAL_COUNT, first);
  @(negedge clk);
  previous = mon_last().setup;
  started = previous;
  forever begin
    dir_read(REG_INTERVAL_COUNT, now);
    @(negedge clk);
    if (now != first) break;
    previous = mon_last().setup;
    test_check(previous - started < 140000, "INTERVAL_COUNT did not move");
  end
  low = previous;
  high = mon_last().setup - 1;
  count = now;
endtask

// irq_o from first to last as a string of 0 and 1, for messages
function automatic string mon_irq_trace(input longint first, input longint last);
  string text;
  text = "";
  for (longint t = first; t <= last; t++) text = {text, (mon_irq_ring[t%MonHistory] === 1'b1) ? "1" : "0"};
  return text;
endfunction

// irq_o in every cycle from first to last, from the hook's history
function automatic bit mon_irq_held(input longint first, input longint last, input logic value);
  for (longint t = first; t <= last; t++) begin
    if (mon_irq_ring[t%MonHistory] !== value) return 1'b0;
  end
  return 1'b1;
endfunction

// Forced code dip on a list of cores for a number of cycles
task automatic mon_dip(input int cores[$], input int code, input int cycles);
  @(negedge clk);
  foreach (cores[index]) code_force[cores[index]] = code;
  repeat (cycles) @(negedge clk);
  foreach (cores[index]) code_force[cores[index]] = DirCodeHigh;
endtask

function automatic void mon_all_cores(ref int cores[$]);
  cores.delete();
  for (int c = 0; c < NUM_CORES; c++) cores.push_back(c);
endfunction

// Codes of a list of cores low in cycles first, first + 2, ... for a number
// of rounds and high in the cycles between, so each core droops once a round
task automatic mon_code_rounds(input int cores[$], input int code, input longint first,
                               input int rounds);
  mon_until(first - 1);
  test_check(mon_cycle() == first - 1, $sformatf(
             "code rounds due in cycle %0d, already at %0d", first, mon_cycle() + 1));
  for (int step = 0; step < 2 * rounds; step++) begin
    foreach (cores[index]) code_force[cores[index]] = (step % 2 == 0) ? code : DirCodeHigh;
    @(negedge clk);
  end
endtask

// Boundary at which a bracketed commit was applied. Applied shows from T + 1,
// so T lies in [low - 1, high - 1], and with the reset interval it is a
// multiple of INTERVAL_MIN.
function automatic longint mon_commit_boundary(input longint low, input longint high);
  longint boundary;
  boundary = ((high - 1) / longint'(INTERVAL_MIN)) * longint'(INTERVAL_MIN);
  test_check(boundary >= low - 1, $sformatf(
             "no boundary between cycles %0d and %0d of the commit polls", low - 1, high - 1));
  return boundary;
endfunction

// Stage E cycles of the last sequence, which place the walk's read slots
task automatic mon_stage_e(output int unsigned cycles);
  logic [31:0] data;
  dir_read(REG_STAGE_CYCLES, data);
  cycles = data[WD_LIMIT_W-1:0];
endtask
