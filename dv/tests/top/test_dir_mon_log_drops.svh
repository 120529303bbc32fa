// LOG DROPS
// Droop sources that fire again every other cycle lose entries to their own
// pending bits, and a full log loses every entry, and each loss is counted
// on its own. The cores of a round sit in different clusters.
localparam longint MonDropStart = 300;
localparam int MonDropCode = 10;
localparam int MonDropRounds = 6;
localparam int MonDropCores = 4;
localparam int MonDropSettle = 200;  // above the longest log wait
localparam int MonDropFullOffset = 300;  // rounds on the full log, after a boundary

typedef struct {
  int unsigned cores;
  int unsigned droops;
  int unsigned fired;
  int unsigned counted;
  int unsigned expected;
  int unsigned entries;
  logic [31:0] irq;
} mon_drop_round_t;

// One core from each of the first n clusters
function automatic void mon_cluster_cores(input int count, ref int cores[$]);
  cores.delete();
  for (int cluster = 0; cluster < count; cluster++) cores.push_back(cluster * CORES_PER_CLUSTER);
endfunction

// Droops on a full log: every event is dropped
task automatic mon_full_rounds(input int count, output mon_drop_round_t result);
  ref_mon_log model;
  ref_log_entry_t filler;
  int cores[$];
  int unsigned entries;
  int unsigned dropped_before;
  int unsigned dropped_after;
  int from;
  longint start;

  model = new();
  filler = '{0, EV_DROOP, 0, 0};
  repeat (LOG_DEPTH) model.write(filler);
  model.fired = 0;
  mon_cluster_cores(count, cores);

  start = ((mon_cycle() / longint'(INTERVAL_MIN)) + 1) * longint'(INTERVAL_MIN)
          + MonDropFullOffset;
  mon_until(start - 40);
  dir_write(REG_IRQ_STATUS, IRQ_ALL);
  mon_log_status(entries, dropped_before);
  test_check(entries == LOG_DEPTH, $sformatf(
             "%0d cores: log holds %0d entries before the rounds, expected 128", count, entries));

  from = mon_droops.size();
  mon_code_rounds(cores, MonDropCode, start, MonDropRounds);
  mon_until(start + 2 * MonDropRounds + MonDropSettle - 40);
  mon_log_status(entries, dropped_after);
  dir_read(REG_IRQ_STATUS, result.irq);

  for (int index = from; index < mon_droops.size(); index++) begin
    model.write('{0, EV_DROOP, mon_droops[index].source, 0});
  end
  if (result.irq[IRQ_DROOP_PENALTY]) model.write('{0, EV_DROOP_PENALTY, 0, 0});
  result.cores = count;
  result.droops = mon_droops.size() - from;
  result.fired = model.fired;
  result.counted = dropped_after - dropped_before;
  result.expected = model.dropped;
  result.entries = entries;
  $display("MON full log, %0d cores: %0d events fired, %0d counted as dropped, IRQ_STATUS 0x%08h",
           count, result.fired, result.counted, result.irq);
endtask

task automatic test_dir_mon_log_drops();
  ref_mon_log model;
  mon_drop_round_t full[2];
  ref_log_entry_t entry;
  int cores[$];
  int unsigned entries;
  int unsigned dropped;
  int unsigned fill_dropped;
  int unsigned droops_fired;
  int unsigned droops_written;
  int unsigned penalties;
  int unsigned others;
  logic [31:0] irq;
  int from;

  set_watchdog(40000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  model = new();

  // FOUR SOURCES EVERY OTHER CYCLE
  mon_until(MonDropStart - 40);
  mon_log_status(entries, dropped);
  test_check(entries == 0 && dropped == 0, $sformatf(
             "LOG_STATUS holds %0d entries and %0d dropped before the rounds", entries, dropped));
  from = mon_droops.size();
  mon_cluster_cores(MonDropCores, cores);
  mon_code_rounds(cores, MonDropCode, MonDropStart, MonDropRounds);
  mon_until(MonDropStart + 2 * MonDropRounds + MonDropSettle - 40);
  mon_log_status(entries, dropped);
  dir_read(REG_IRQ_STATUS, irq);
  droops_fired = mon_droops.size() - from;

  // The first round brings partition 0 to BLAME_COUNT (4 at reset), so its
  // penalty pulses once and the later rounds restart the cut without one.
  // Every written entry is an event that fired, and any other source found
  // in the log fired once.
  droops_written = 0;
  penalties = 0;
  others = 0;
  repeat (entries) begin
    mon_log_pop(entry);
    $display("MON rounds: logged %s", ref_log_text(entry));
    model.write(entry);
    if (entry.code == EV_DROOP) droops_written++;
    else if (entry.code == EV_DROOP_PENALTY) penalties++;
    else others++;
  end
  model.drop_pending(droops_fired - droops_written);
  $display("MON rounds: %0d droops and %0d other events fired, %0d entries written, %0d dropped",
           droops_fired, model.fired - droops_fired, entries, dropped);
  measure("rounds_events_fired", real'(model.fired), "events");
  measure("rounds_entries_written", real'(entries), "entries");
  measure("rounds_dropped", real'(dropped), "entries");

  // FULL LOG
  mon_log_status(entries, fill_dropped);
  for (int group = 0; entries < LOG_DEPTH; group++) begin
    test_check(group < 8, "log not filled to 128 entries");
    mon_all_cores(cores);
    while (cores.size() > LOG_DEPTH - entries) void'(cores.pop_back());
    mon_dip(cores, 30, 3);
    wait_cycles(300);
    mon_log_status(entries, fill_dropped);
  end
  mon_full_rounds(3, full[0]);
  mon_full_rounds(8, full[1]);

  // CHECKS
  test_check(droops_fired == MonDropCores * MonDropRounds, $sformatf(
             "rounds: %0d droop events at the ports, expected %0d", droops_fired,
             MonDropCores * MonDropRounds));
  test_check(penalties == 1, $sformatf("%0d EV_DROOP_PENALTY entries, expected 1", penalties));
  test_check(model.dropped == dropped, $sformatf(
             "rounds: LOG_STATUS dropped %0d, expected %0d (%0d events fired, %0d written)",
             dropped, model.dropped, model.fired, model.fired - model.dropped));
  test_check(irq[IRQ_LOG_OVERFLOW] === 1'b1, $sformatf(
             "rounds: IRQ_STATUS 0x%08h without LOG_OVERFLOW after drops", irq));
  foreach (full[index]) begin
    test_check(full[index].droops == MonDropRounds * full[index].cores, $sformatf(
               "full log, %0d cores: %0d droop events at the ports, expected %0d",
               full[index].cores, full[index].droops, MonDropRounds * full[index].cores));
    test_check(full[index].counted == full[index].expected, $sformatf(
               "full log, %0d cores: LOG_STATUS dropped rose by %0d, expected %0d",
               full[index].cores, full[index].counted, full[index].expected));
    test_check(full[index].entries == LOG_DEPTH, $sformatf(
               "full log, %0d cores: %0d entries after the rounds", full[index].cores,
               full[index].entries));
    test_check(full[index].irq[IRQ_LOG_OVERFLOW] === 1'b1, $sformatf(
               "full log, %0d cores: IRQ_STATUS 0x%08h without LOG_OVERFLOW", full[index].cores,
               full[index].irq));
  end
  measure("full_3_dropped", real'(full[0].counted), "entries");
  measure("full_8_dropped", real'(full[1].counted), "entries");
endtask
