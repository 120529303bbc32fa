// PARTITION STRETCH
// Core 0 is held below DROOP_TH2, in range, so cores 0 to 3 are stretched in
// every cycle, and with every core in partition 0 each of those cycles is
// charged there. A counter read after a walk must hold the stretched cycles
// up to the cycle before its own read slot.
localparam longint MonStretchStart = 1000;
localparam int MonStretchCode = 40;
localparam int MonStretchWalks = 3;
localparam int MonStretchCores = 4;

task automatic test_dir_mon_stretch_part();
  int unsigned indices[$];
  longint unsigned seen[MonStretchWalks][$];
  longint unsigned expected[MonStretchWalks][$];
  longint boundary;
  int unsigned stage_e;

  set_watchdog(40000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  for (int core = 0; core < MonStretchCores; core++) indices.push_back(CNT_STRETCH + core);
  indices.push_back(CNT_PART_STRETCH);

  mon_until(MonStretchStart - 1);
  code_force[0] = MonStretchCode;

  // Counters after each walk, and the stretched cycles at the ports
  boundary = (MonStretchStart / longint'(INTERVAL_MIN) + 1) * longint'(INTERVAL_MIN);
  for (int walk = 0; walk < MonStretchWalks; walk++) begin
    mon_until(boundary + WALK_START + WALK_CYCLES + 20);
    mon_stage_e(stage_e);
    foreach (indices[position]) begin
      longint unsigned value;
      longint slot;
      mon_counter(indices[position], value);
      slot = boundary + longint'(ref_walk_slot(indices[position], stage_e));
      seen[walk].push_back(value);
      expected[walk].push_back(longint'(mon_hook_count(indices[position], slot - 1)));
      $display("MON walk at %0d: counter %0d reads 0x%0h, stretched cycles before slot %0d 0x%0h",
               boundary, indices[position], value, slot, expected[walk][position]);
    end
    boundary += longint'(INTERVAL_MIN);
  end
  code_force[0] = DirCodeHigh;

  // CHECKS
  for (int walk = 0; walk < MonStretchWalks; walk++) begin
    foreach (indices[position]) begin
      test_check(seen[walk][position] == expected[walk][position], $sformatf(
                 "walk %0d: counter %0d reads 0x%0h, stretched cycles at the ports 0x%0h", walk,
                 indices[position], seen[walk][position], expected[walk][position]));
    end
  end

  // Between walks cores 0 to 3 stretch in every cycle, so partition 0 gains
  // exactly what the four core counters gain together
  for (int walk = 1; walk < MonStretchWalks; walk++) begin
    longint unsigned cores_gain;
    longint unsigned part_gain;
    cores_gain = 0;
    for (int core = 0; core < MonStretchCores; core++) begin
      cores_gain += seen[walk][core] - seen[walk-1][core];
    end
    part_gain = seen[walk][MonStretchCores] - seen[walk-1][MonStretchCores];
    test_check(part_gain == cores_gain && cores_gain == MonStretchCores * INTERVAL_MIN, $sformatf(
               "walk %0d: counter %0d gained 0x%0h, counters 72 to 75 0x%0h, expected 0x%0h",
               walk, CNT_PART_STRETCH, part_gain, cores_gain, MonStretchCores * INTERVAL_MIN));
  end
  measure("stage_e_cycles", real'(stage_e), "cycles");
  measure("part_stretch_last", real'(seen[MonStretchWalks-1][MonStretchCores]), "cycles");
endtask
