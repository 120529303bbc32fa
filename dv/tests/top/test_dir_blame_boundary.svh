// DROOP CHARGES AT A BOUNDARY
// Every case starts from its own reset, with every core in partition 3, a
// hold of 8 and a cut of one interval, and places single-cycle codes of 30
// on chosen cores around the boundary T. The expected cuts come from the
// blame model below, fed with the droop events the hook saw.
localparam int BoundaryBlamePart = 3;
localparam logic [31:0] BoundaryBlameEnables = 32'h09;
localparam int BoundaryBlameHold = 8;
localparam int BoundaryBlamePenaltyIntervals = 1;
localparam int BoundaryBlameCode = 30;
localparam int BoundaryBlameIndex = 15;  // T = 7680, where the case was found
localparam int BoundaryBlameFlagsBit = 12 + BoundaryBlamePart;  // FLAGS partition penalized
localparam longint BoundaryBlameProbe = 400;  // FLAGS read, cycles after each boundary
localparam longint BoundaryBlameTail = 100;  // cycles kept after the last count

// Droop agent, charge and monitor delays
localparam longint BoundaryBlameEventDelay = 2;  // code below DROOP_TH2 in t, droop_event in t + 2
localparam longint BoundaryBlameCountDelay = 3;  // droop_event in k, counted in k + 3
localparam longint BoundaryBlameHeldCycles = 2;  // counts due in T + 1 and T + 2 come out in T + 3

// The cut is registered, so penalty_o pulses in the cycle after the count that
// reaches BLAME_COUNT. The status bit is set at the end of the pulse cycle and
// irq_o follows it one cycle later.
localparam longint BoundaryBlamePulseDelay = 1;
localparam longint BoundaryBlameIrqDelay = 2;

localparam int BoundaryBlameSaturation = 15;  // interval count of the history
localparam longint BoundaryBlameInterval = longint'(INTERVAL_MIN);  // reset INTERVAL

string boundary_blame_failures[$];
int    boundary_blame_cases = 0;

// Cycle in which a droop event is counted
function automatic longint boundary_blame_count_cycle(input longint fired);
  longint due;
  longint phase;
  due = fired + BoundaryBlameCountDelay;
  phase = due % BoundaryBlameInterval;
  if (phase >= 1 && phase <= BoundaryBlameHeldCycles) due += BoundaryBlameHeldCycles + 1 - phase;
  return due;
endfunction

// BLAME MODEL
// Counts of each cycle go to the history of the interval that holds the
// cycle, a t0 cycle opening the new one. A count is judged against the
// present interval and the BLAME_INTERVALS - 1 before it, and a cut clears the
// whole history with the count that reached BLAME_COUNT. The cut lasts to
// the PENALTY_INTERVALS-th boundary after it, and a cut inside it gives no
// pulse.
function automatic void boundary_blame_model(input longint fired[$], input int intervals,
                                             input int count, output longint cuts[$],
                                             output longint pulses[$], output longint ends[$]);
  int unsigned history[longint];
  longint counted[$];
  longint penalized_until;
  int window_length;

  cuts.delete();
  pulses.delete();
  ends.delete();
  foreach (fired[index]) counted.push_back(boundary_blame_count_cycle(fired[index]));
  counted.sort();
  penalized_until = -1;
  window_length = (intervals > 1) ? intervals : 1;

  while (counted.size() > 0) begin
    longint cycle_now;
    longint present;
    int unsigned charges;
    int unsigned window;

    cycle_now = counted[0];
    charges = 0;
    while (counted.size() > 0 && counted[0] == cycle_now) begin
      void'(counted.pop_front());
      charges++;
    end
    present = cycle_now / BoundaryBlameInterval;
    window = 0;
    for (longint n = present - longint'(window_length) + 1; n <= present; n++) begin
      if (history.exists(n)) window += history[n];
    end

    if (BoundaryBlamePenaltyIntervals > 0 && window + charges >= count) begin
      cuts.push_back(cycle_now);
      if (cycle_now >= penalized_until) pulses.push_back(cycle_now + BoundaryBlamePulseDelay);
      penalized_until = (present + BoundaryBlamePenaltyIntervals) * BoundaryBlameInterval;
      ends.push_back(penalized_until);
      history.delete();
    end else begin
      if (!history.exists(present)) history[present] = 0;
      history[present] += charges;
      if (history[present] > BoundaryBlameSaturation) history[present] = BoundaryBlameSaturation;
    end
  end
endfunction

function automatic bit boundary_blame_penalized(input longint at, input longint cuts[$],
                                                input longint ends[$]);
  foreach (cuts[index]) if (at > cuts[index] && at < ends[index]) return 1'b1;
  return 1'b0;
endfunction

function automatic bit boundary_blame_same(input longint first[$], input longint second[$]);
  if (first.size() != second.size()) return 1'b0;
  foreach (first[index]) if (first[index] != second[index]) return 1'b0;
  return 1'b1;
endfunction

function automatic string boundary_blame_offset(input longint at, input longint boundary);
  if (at == boundary) return "T";
  if (at > boundary) return $sformatf("T + %0d", at - boundary);
  return $sformatf("T - %0d", boundary - at);
endfunction

function automatic string boundary_blame_offsets(input longint cycles[$], input longint boundary);
  string text;
  text = "";
  foreach (cycles[index]) begin
    if (index > 0) text = {text, " and "};
    text = {text, boundary_blame_offset(cycles[index], boundary)};
  end
  return text;
endfunction

function automatic string boundary_blame_cycles(input longint cycles[$], input longint boundary);
  string text;
  if (cycles.size() == 0) return "none";
  text = "";
  foreach (cycles[index]) begin
    if (index > 0) text = {text, ", "};
    text = {text, $sformatf("%0d (%s)", cycles[index], boundary_blame_offset(cycles[index],
                                                                            boundary))};
  end
  return text;
endfunction

// One low code on every core listed for the cycle of entry next, which
// moves past them
task automatic boundary_blame_codes(input int cores[$], input longint offsets[$],
                                    input longint boundary, inout int next);
  int group[$];
  longint at;
  at = offsets[next];
  while (next < cores.size() && offsets[next] == at) begin
    group.push_back(cores[next]);
    next++;
  end
  mon_code_rounds(group, BoundaryBlameCode, boundary + at, 1);
endtask

// CASE
// Codes are given as cycles from T. The FLAGS reads sit mid-interval, away
// from any pulse and boundary, so they see the cut without its latency.
task automatic boundary_blame_case(input string name, input int intervals, input int count,
                                   input int cores[$], input longint offsets[$]);
  longint boundary;
  longint low;
  longint high;
  longint start;
  longint from;
  longint last;
  longint rise;
  longint fired[$];
  longint expected_fired[$];
  longint cuts[$];
  longint pulses[$];
  longint ends[$];
  longint probes[$];
  bit probe_seen[$];
  int droop_from;
  int next_code;
  int unsigned drained;
  int unsigned entries;
  int unsigned dropped;
  int penalty_entries;
  logic [31:0] status;
  string stimulus;
  string expected;
  string seen;
  string problems[$];

  // SETUP
  boundary_blame_cases++;
  foreach (offsets[index]) begin
    test_check(index == 0 || offsets[index] == offsets[index-1] ||
               offsets[index] > offsets[index-1] + 20, $sformatf(
               "%s: codes must be given in cycle order, 20 cycles apart", name));
  end
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  for (int c = 0; c < NUM_CORES; c++) mon_charge_part[c] = BoundaryBlamePart;
  dir_write(REG_DROOP_HOLD, BoundaryBlameHold);
  for (int c = 0; c < NUM_CORES; c++) dir_write(REG_CORE_PART + 16'(4 * c), BoundaryBlamePart);
  dir_write(REG_PART_ENABLE, BoundaryBlameEnables);
  dir_write(REG_BLAME_INTERVALS, 32'(intervals));
  dir_write(REG_BLAME_COUNT, 32'(count));
  dir_write(REG_PENALTY_INTERVALS, BoundaryBlamePenaltyIntervals);
  mon_commit_bracket(low, high);
  void'(mon_commit_boundary(low, high));
  dir_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DROOP_PENALTY);
  mon_log_drain(name, drained);
  dir_write(REG_IRQ_STATUS, IRQ_ALL);

  boundary = longint'(BoundaryBlameIndex) * BoundaryBlameInterval;
  stimulus = "";
  foreach (cores[index]) begin
    if (index > 0) stimulus = {stimulus, ", "};
    stimulus = {stimulus, $sformatf("core %0d code %0d in %s", cores[index], BoundaryBlameCode,
                                    boundary_blame_offset(boundary + offsets[index], boundary))};
    expected_fired.push_back(boundary + offsets[index] + BoundaryBlameEventDelay);
  end
  stimulus = $sformatf("%s, T = %0d, BLAME_INTERVALS %0d, BLAME_COUNT %0d", stimulus, boundary,
                       intervals, count);
  expected_fired.sort();
  for (int back = 2; back >= -1; back--) begin
    probes.push_back(boundary - longint'(back) * BoundaryBlameInterval + BoundaryBlameProbe);
  end
  last = boundary_blame_count_cycle(expected_fired[$]) + BoundaryBlameTail;
  if (probes[$] > last) last = probes[$];
  start = (probes[0] < boundary + offsets[0]) ? probes[0] : boundary + offsets[0];
  test_check(mon_cycle() < start - 40, $sformatf(
             "%s: setup ended in cycle %0d, after the first stimulus", name, mon_cycle()));

  mon_until(start - 30);
  dir_read(REG_IRQ_STATUS, status);
  test_check(status[IRQ_DROOP_PENALTY] === 1'b0 && irq === 1'b0, $sformatf(
             "%s: IRQ_STATUS 0x%08h, irq_o %b before the first code", name, status, irq));
  @(negedge clk);
  from = mon_cycle();
  test_check(last - from < longint'(MonHistory), $sformatf(
             "%s: span of %0d cycles outruns the hook's history", name, last - from));
  droop_from = mon_droops.size();

  // STIMULUS AND FLAGS READS
  // Codes and reads run in cycle order, and every code needs its exact cycle.
  next_code = 0;
  foreach (probes[index]) probe_seen.push_back(1'b0);
  foreach (probes[index]) begin
    while (next_code < cores.size() && boundary + offsets[next_code] < probes[index]) begin
      boundary_blame_codes(cores, offsets, boundary, next_code);
    end
    mon_until(probes[index]);
    dir_read(REG_FLAGS, status);
    probe_seen[index] = status[BoundaryBlameFlagsBit];
  end
  while (next_code < cores.size()) boundary_blame_codes(cores, offsets, boundary, next_code);
  mon_until(last);

  // DROOP EVENTS AT THE PORTS
  for (int index = droop_from; index < mon_droops.size(); index++) begin
    fired.push_back(mon_droops[index].fired);
  end
  fired.sort();
  test_check(boundary_blame_same(fired, expected_fired), $sformatf(
             "%s: droop events at the ports in cycles %s, the codes give %s", name,
             boundary_blame_cycles(fired, boundary), boundary_blame_cycles(expected_fired,
                                                                          boundary)));

  boundary_blame_model(fired, intervals, count, cuts, pulses, ends);
  if (pulses.size() == 0) expected = "no cut";
  else expected = $sformatf("cut in %s, penalty pulse in %s, irq_o from %s",
                            boundary_blame_offsets(cuts, boundary),
                            boundary_blame_offsets(pulses, boundary),
                            boundary_blame_offset(pulses[0] + BoundaryBlameIrqDelay, boundary));

  // IRQ_O CYCLE BY CYCLE
  @(negedge clk);
  rise = -1;
  for (longint t = from; t <= mon_now; t++) begin
    if (rise < 0 && mon_irq_ring[t%MonHistory] === 1'b1) rise = t;
  end
  if (rise < 0) seen = "irq_o low throughout";
  else seen = $sformatf("irq_o from %s", boundary_blame_offset(rise, boundary));
  if (pulses.size() == 0) begin
    if (rise >= 0) problems.push_back(seen);
  end else begin
    longint due;
    due = pulses[0] + BoundaryBlameIrqDelay;
    if (rise != due || !mon_irq_held(due, mon_now, 1'b1)) begin
      problems.push_back($sformatf("%s (%s from %s)", seen, mon_irq_trace(due - 4, due + 4),
                                   boundary_blame_offset(due - 4, boundary)));
    end
  end

  // STATUS, FLAGS AND LOG
  dir_read(REG_IRQ_STATUS, status);
  if (status[IRQ_DROOP_PENALTY] !== (pulses.size() > 0)) begin
    problems.push_back($sformatf("IRQ_STATUS 0x%08h", status));
  end
  foreach (probes[index]) begin
    bit due;
    due = boundary_blame_penalized(probes[index], cuts, ends);
    if (probe_seen[index] != due) begin
      problems.push_back($sformatf("FLAGS penalized %b in %s, expected %b", probe_seen[index],
                                   boundary_blame_offset(probes[index], boundary), due));
    end
  end

  penalty_entries = 0;
  drained = 0;
  mon_log_status(entries, dropped);
  if (dropped != 0) problems.push_back($sformatf("%0d log entries dropped", dropped));
  while (entries != 0) begin
    ref_log_entry_t entry;
    mon_log_pop(entry);
    if (entry.code == EV_DROOP_PENALTY) begin
      ref_log_event_t pulse;
      if (penalty_entries < pulses.size()) begin
        pulse = '{EV_DROOP_PENALTY, BoundaryBlamePart, 0, pulses[penalty_entries], 0};
        if (!ref_log_same(pulse, entry) || !ref_log_stamp_ok(pulse, entry.stamp)) begin
          problems.push_back($sformatf("log entry %s against a pulse in %0d", ref_log_text(entry),
                                       pulses[penalty_entries]));
        end
      end else begin
        problems.push_back($sformatf("log entry %s", ref_log_text(entry)));
      end
      penalty_entries++;
    end
    drained++;
    test_check(drained <= 4 * LOG_DEPTH, $sformatf("%s: log never empties", name));
    mon_log_status(entries, dropped);
  end
  if (penalty_entries < pulses.size()) begin
    problems.push_back($sformatf("%0d EV_DROOP_PENALTY entries, expected %0d", penalty_entries,
                                 pulses.size()));
  end

  // VERDICT
  if (problems.size() == 0) begin
    $display("BOUNDARY %s PASS: %s; expected %s; seen %s", name, stimulus, expected, seen);
  end else begin
    string text;
    text = problems[0];
    for (int index = 1; index < problems.size(); index++) text = {text, ", ", problems[index]};
    $display("BOUNDARY %s FAIL: %s; expected %s; seen %s", name, stimulus, expected, text);
    boundary_blame_failures.push_back($sformatf("%s (%s; expected %s; seen %s)", name, stimulus,
                                                expected, text));
  end
  measure({name, "_irq_rise"}, real'(rise), "cycle");
endtask

task automatic test_dir_blame_boundary();
  string text;

  set_watchdog(200000);
  mon_apb_check = 1'b1;
  boundary_blame_failures.delete();
  boundary_blame_cases = 0;

  // ONE-INTERVAL WINDOW
  // Core 5 is counted in T - 295, in the interval that T closes.
  boundary_blame_case("count_at_t0", 1, 2, '{5, 9}, '{-300, -5});
  boundary_blame_case("count_before_t0", 1, 2, '{5, 9}, '{-300, -6});
  boundary_blame_case("count_held", 1, 2, '{5, 9}, '{-300, -4});
  boundary_blame_case("count_at_t0_kept", 1, 2, '{9, 5}, '{-5, 100});

  // A cut reached in T - 195 ends at T, so two charges counted in T start a
  // new cut with its own pulse and log entry.
  boundary_blame_case("cut_over_at_t0", 1, 2, '{5, 6, 9, 10}, '{-300, -200, -5, -5});

  // TWO-INTERVAL WINDOW
  boundary_blame_case("window_drops_oldest", 2, 3, '{5, 6, 9},
                      '{-2 * BoundaryBlameInterval + 100, -BoundaryBlameInterval + 100, -5});
  boundary_blame_case("window_cut_at_t0", 2, 2, '{5, 9}, '{-BoundaryBlameInterval + 100, -5});
  boundary_blame_case("window_keeps_t0", 2, 2, '{9, 5}, '{-5, BoundaryBlameInterval + 100});

  if (boundary_blame_failures.size() == 0) return;
  text = boundary_blame_failures[0];
  for (int index = 1; index < boundary_blame_failures.size(); index++) begin
    text = {text, "; ", boundary_blame_failures[index]};
  end
  test_fail($sformatf("%0d of %0d cases: %s", boundary_blame_failures.size(), boundary_blame_cases,
                      text));
endtask
