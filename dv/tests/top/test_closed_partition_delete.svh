// Partition 1 (cores 16 to 31) is throttled under a tight package limit.
// One commit deletes it and moves core 16 to partition 0. Its other cores
// must be parked at level 15 with no budget once the first sequence after
// the commit has ended, and stay parked. Core 16 must keep its level at
// the commit and then come down by grants only.
task automatic test_closed_partition_delete();
  logic        [31:0] level;
  logic        [31:0] value;
  int unsigned        moved_level;
  longint             parked_issue;

  set_watchdog(80_000);
  set_workloads(0, 31, WorkHeavy);

  // SETUP
  write_plant_model(512);
  write_partition(0, 0, 15, 16, 0.0, 0.0);
  write_partition(1, 16, 31, 16, 0.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h03);
  write_limits(70.0, 90.0);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 12; window++) wait_boundary();

  // Partition 1 must be throttled before it is deleted
  reg_read(REG_CORE_LEVEL + 16'(4 * 20), level);
  measure("throttled_level", real'(level[3:0]), "level");
  test_check(level[3:0] > 0, "partition 1 not throttled before the delete");

  // DELETE AND MOVE
  reg_write(REG_PART_ENABLE, 32'h01);
  reg_write(REG_CORE_PART + 16'(4 * 16), 0);
  wait_boundary();
  wait_until_cycle(boundary_cycle + EstimateReadDelay);
  reg_read(REG_CORE_LEVEL + 16'(4 * 16), level);
  moved_level = level[3:0];
  commit_or_fail();
  measure("moved_core_level_at_commit", real'(moved_level), "level");

  // First sequence after the commit
  wait_until_cycle(boundary_cycle + AllocReadDelay);
  for (int c = 17; c < NUM_CORES; c++) begin
    reg_read(REG_CORE_LEVEL + 16'(4 * c), level);
    test_check(level[3:0] == 4'd15, $sformatf(
               "deleted core %0d at level %0d, not parked at 15", c, level[3:0]));
    reg_read(REG_CORE_BUDGET + 16'(4 * c), value);
    test_check(value[POWER_W-1:0] == 0, $sformatf(
               "deleted core %0d still has budget %0d", c, value[POWER_W-1:0]));
  end
  reg_read(REG_PART_SHARE + 16'(4 * 1), value);
  test_check(value[POWER_W-1:0] == 0, "deleted partition still has a share");
  reg_read(REG_CORE_LEVEL + 16'(4 * 16), level);
  // One grant of at most CORE_RATE_LIMIT (4) lands at the commit boundary
  test_check(int'(level[3:0]) + 4 >= int'(moved_level), $sformatf(
             "moved core dropped from level %0d to %0d at the commit", moved_level, level[3:0]));

  // Parked cores issue at most their one-sixteenth cap in later windows
  for (int window = 0; window < 6; window++) begin
    wait_boundary();
    parked_issue = 0;
    for (int c = 17; c < NUM_CORES; c++) parked_issue += window_counts[c][0];
    if (window > 0) begin
      test_check(parked_issue <= longint'(15 * (ISSUE_PEAK * window_interval / 16 + 3)), $sformatf(
                 "parked cores issued %0d in window %0d", parked_issue, boundary_index));
    end
  end
  reg_read(REG_CORE_LEVEL + 16'(4 * 16), level);
  measure("moved_core_level_final", real'(level[3:0]), "level");
  report_invariants();
endtask
