// RESIDENCY COUNTERS
// The hook counts every core's cycles with throttle above 0 and with
// stretch, and charges droops and stretched cycles to partitions. The cores
// of rail r form partition 4 + r, so a droop goes to its rail's partition
// whichever core leads the rail. The walk moves a counter into RAM in its
// read slot, so the counter must equal the hook's count up to the cycle
// before that slot.
localparam int unsigned MonResidencyInterval = 2048;
localparam int MonRailPart = 4;

function automatic longint mon_hook_count(input int unsigned index, input longint t);
  int slot;
  slot = int'(t % MonHistory);
  if (index < CNT_STRETCH) return mon_level_ring[slot][index-CNT_LEVEL];
  if (index < CNT_PART_DROOP) return mon_stretch_ring[slot][index-CNT_STRETCH];
  if (index < CNT_PART_STRETCH) return mon_droop_ring[slot][index-CNT_PART_DROOP];
  return mon_part_stretch_ring[slot][index-CNT_PART_STRETCH];
endfunction

// Stretched cycles before a core's first droop go to partition 0, the
// reset value of the blamed partition, and the hook charges them there.
task automatic mon_check_residency(input longint boundary, input string what);
  int unsigned stage_e;
  mon_stage_e(stage_e);
  for (int unsigned index = CNT_LEVEL; index < NUM_COUNTERS; index++) begin
    longint unsigned value;
    longint slot;
    longint hook;

    mon_counter(index, value);
    slot = boundary + longint'(ref_walk_slot(index, stage_e));
    hook = mon_hook_count(index, slot - 1);
    test_check(longint'(value) == hook, $sformatf(
               "%s: counter %0d reads %0d, testbench count %0d before its slot in cycle %0d",
               what, index, value, hook, slot));
  end
endtask

task automatic test_dir_mon_residency();
  longint low;
  longint high;
  longint boundary;
  int cores[$];
  longint droops;

  set_watchdog(100000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  for (int c = 0; c < NUM_CORES; c++) core_workload[c] = c % 3;
  dir_reset(8);

  dir_write(REG_INTERVAL, MonResidencyInterval);
  dir_write(REG_RATE_SCALE, (16 * (1 << 20)) / (3 * MonResidencyInterval));
  for (int c = 0; c < NUM_CORES; c++) begin
    dir_write(REG_CORE_PART + 16'(4 * c), MonRailPart + c / CORES_PER_RAIL);
  end
  dir_write(REG_PART_ENABLE, 32'hF0);
  mon_commit_bracket(low, high);
  boundary = mon_commit_boundary(low, high);
  for (int c = 0; c < NUM_CORES; c++) mon_charge_part[c] = MonRailPart + c / CORES_PER_RAIL;

  // Every core droops once, so each has a blamed partition
  mon_all_cores(cores);
  mon_dip(cores, 30, 3);

  for (int window = 1; window <= 5; window++) begin
    string what;
    boundary += longint'(MonResidencyInterval);
    what = $sformatf("window %0d", window);
    mon_until(boundary + WALK_START + WALK_CYCLES + 40);
    mon_check_residency(boundary, what);

    // Stimulus away from the next walk
    mon_until(boundary + 1300);
    case (window)
      1: begin
        cores = '{2};
        mon_dip(cores, 30, 4);
        wait_cycles(50);
        cores = '{13};
        mon_dip(cores, 20, 2);
      end
      2: begin
        emergency = 1'b1;
        repeat (8) @(negedge clk);
        emergency = 1'b0;
      end
      3: begin
        // Below threshold 1 only: throttle without stretch
        cores = '{17, 18, 19};
        mon_dip(cores, 80, 300);
      end
      4: begin
        cores = '{24, 25};
        mon_dip(cores, 30, 3);
      end
      default: ;
    endcase
  end

  droops = 0;
  for (int p = 0; p < NUM_PARTS; p++) droops += mon_part_droops[p];
  measure("droops_charged", real'(droops), "droops");
  measure("stretch_before_first_droop", real'(mon_part_stretch[MonPreBucket]), "cycles");
  test_check(mon_part_stretch[MonPreBucket] > 0, "no stretch before the first droops");
endtask
