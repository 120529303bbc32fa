// DROOP CHARGE BURSTS
// Every core alternates between a code below DROOP_TH2 and one above R2, so
// each gives a droop event every second cycle and the die 32 in every other
// cycle. Every core is in partition 0 at reset, so all charges go there. A
// blame window and a cut of one interval each let every phase start its own
// cut, and BLAME_COUNT is at its largest so that a single core can stay one
// charge short of it.
localparam int MonBurstBlameCount = 15;
localparam int MonBurstOffset = 88;  // burst start after a boundary, the walk starts at 90
localparam int MonBurstShortStart = 100;
localparam int MonBurstLastStart = 250;
localparam int MonBurstCode = 10;
localparam int MonBurstShortCode = 30;
localparam int MonBurstFlagsPart = 12;  // FLAGS bit of partition 0 penalized

task automatic mon_penalty_state(output bit pulsed, output bit penalized);
  logic [31:0] data;
  dir_read(REG_IRQ_STATUS, data);
  pulsed = data[IRQ_DROOP_PENALTY];
  dir_read(REG_FLAGS, data);
  penalized = data[MonBurstFlagsPart];
endtask

// A burst of every core from a boundary, with its droops counted at the
// ports, the cut it starts, and counter 104 after the walk
task automatic mon_charge_burst(input longint boundary, input int cycles, input string what);
  int cores[$];
  int from;
  bit pulsed;
  bit penalized;
  longint unsigned value;
  longint slot;
  int unsigned stage_e;

  mon_until(boundary + 20);
  mon_penalty_state(pulsed, penalized);
  test_check(!penalized, $sformatf("%s: partition 0 still penalized before the burst", what));
  dir_write(REG_IRQ_STATUS, 32'(1) << IRQ_DROOP_PENALTY);

  mon_all_cores(cores);
  from = mon_droops.size();
  mon_code_rounds(cores, MonBurstCode, boundary + MonBurstOffset, cycles / 2);
  test_check(mon_droops.size() - from == NUM_CORES * cycles / 2, $sformatf(
             "%s: %0d droop events at the ports, expected %0d", what, mon_droops.size() - from,
             NUM_CORES * cycles / 2));

  mon_until(boundary + MonBurstOffset + cycles + 60);
  mon_penalty_state(pulsed, penalized);
  test_check(pulsed && penalized, $sformatf(
             "%s: %0d charges, BLAME_COUNT %0d, penalty interrupt %b, FLAGS penalized %b", what,
             mon_droops.size() - from, MonBurstBlameCount, pulsed, penalized));

  mon_until(boundary + WALK_START + WALK_CYCLES + 20);
  mon_stage_e(stage_e);
  mon_counter(CNT_PART_DROOP, value);
  slot = boundary + longint'(ref_walk_slot(CNT_PART_DROOP, stage_e));
  $display("MON %s: counter %0d reads %0d, charges at the ports %0d", what, CNT_PART_DROOP, value,
           mon_hook_count(CNT_PART_DROOP, slot - 1));
  test_check(longint'(value) == mon_hook_count(CNT_PART_DROOP, slot - 1), $sformatf(
             "%s: counter %0d reads %0d, droops charged at the ports %0d", what, CNT_PART_DROOP,
             value, mon_hook_count(CNT_PART_DROOP, slot - 1)));
  measure({what, "_charged"}, real'(value), "droops");
endtask

task automatic test_dir_droop_charge_burst();
  int cores[$];
  bit pulsed;
  bit penalized;
  longint low;
  longint high;
  longint boundary;

  set_watchdog(40000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  for (int c = 0; c < NUM_CORES; c++) mon_charge_part[c] = 0;

  dir_write(REG_BLAME_COUNT, MonBurstBlameCount);
  dir_write(REG_BLAME_INTERVALS, 32'd1);
  dir_write(REG_PENALTY_SHIFT, 32'd1);
  dir_write(REG_PENALTY_INTERVALS, 32'd1);
  mon_commit_bracket(low, high);
  boundary = mon_commit_boundary(low, high);

  // EIGHT CYCLES
  mon_charge_burst(boundary, 8, "burst_8");
  boundary += longint'(INTERVAL_MIN);

  // ONE CHARGE SHORT, THEN THE LAST
  mon_until(boundary + 20);
  mon_penalty_state(pulsed, penalized);
  test_check(!penalized, "partition 0 still penalized an interval after the first burst");
  dir_write(REG_IRQ_STATUS, 32'(1) << IRQ_DROOP_PENALTY);
  cores = '{0};
  mon_code_rounds(cores, MonBurstShortCode, boundary + MonBurstShortStart, MonBurstBlameCount - 1);
  mon_until(boundary + MonBurstLastStart - 40);
  mon_penalty_state(pulsed, penalized);
  test_check(!pulsed && !penalized, $sformatf(
             "%0d charges, one short of BLAME_COUNT: penalty interrupt %b, FLAGS penalized %b",
             MonBurstBlameCount - 1, pulsed, penalized));
  mon_code_rounds(cores, MonBurstShortCode, boundary + MonBurstLastStart, 1);
  mon_until(boundary + MonBurstLastStart + 40);
  mon_penalty_state(pulsed, penalized);
  test_check(pulsed && penalized, $sformatf(
             "%0d charges, BLAME_COUNT reached: penalty interrupt %b, FLAGS penalized %b",
             MonBurstBlameCount, pulsed, penalized));
  boundary += longint'(INTERVAL_MIN);

  // SIXTEEN CYCLES
  mon_charge_burst(boundary, 16, "burst_16");
endtask
