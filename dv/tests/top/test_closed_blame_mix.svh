// Blame weights roughly in proportion to the plant's power per event
localparam int BlameWeights[NUM_EVENTS] = '{9, 2, 4, 4, 7, 7, 7, 7, 2, 6, 10, 6, 5, 8, 2, 1};

// Core 0 (partition 1) and core 4 (partition 2) share rail 0 and issue at the
// same steady rate. Core 0 then switches from integer to vector code at that
// rate, so its issued count does not move but its weighted activity does, and
// the code of core 4 is then pulled below threshold 2. The droop must be
// charged to partition 1, whose activity rose, and not to core 4's own
// partition.
//
// Blame compares the last complete 64-cycle span with the one before it, and
// the spans are aligned to cycle 0. The switch is placed on a span start and
// the droop comes in the next span, so the rise it sees is one whole vector
// span against one whole integer span.
localparam int unsigned BlameSpan = 64;
localparam int unsigned BlameDroopOffset = 80;  // span start to forced code, 66 to 120
localparam real BlameIssueTolerance = 0.05;  // issue count change allowed across the switch

task automatic test_closed_blame_mix();
  longint unsigned charged_before[3];
  longint unsigned charged_after[3];
  logic [31:0] issued_before;
  logic [31:0] issued_after;
  longint span_start;
  longint plant_before;
  longint plant_after;
  real issue_change;

  set_watchdog(90_000);
  set_workloads(0, 31, WorkIdle);
  set_workloads(0, 0, WorkHeavy);
  set_workloads(4, 4, WorkHeavy);
  core_rate[0] = 1.5;
  core_rate[4] = 1.5;

  // SETUP
  write_plant_model(512);
  write_partition(0, 0, 31, 16, 0.0, 0.0);
  reg_write(REG_CORE_PART + 16'(4 * 0), 1);
  reg_write(REG_CORE_PART + 16'(4 * 4), 2);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  for (int e = 0; e < NUM_EVENTS; e++) reg_write(REG_BLAME_WEIGHT + 16'(4 * e), BlameWeights[e]);
  wait_boundary();
  commit_or_fail();
  // Sixteen windows let both cores finish their ramp from reset, so the
  // window before the switch is not still cap-limited.
  for (int window = 0; window < 16; window++) wait_boundary();
  plant_before = issued_history[$].issued[0];
  reg_read(REG_CORE_ISSUED, issued_before);
  wait_until_cycle(boundary_cycle + AllocReadDelay);
  for (int p = 0; p < 3; p++) read_counter(104 + p, charged_before[p]);

  // MIX CHANGE AND DROOP
  // The events of a workload set in cycle s - 2 reach the blame sums in s.
  wait_until_cycle(boundary_cycle + 600);
  span_start = cycle0 + ((cycle - cycle0) / BlameSpan + 1) * BlameSpan;
  wait_until_cycle(span_start - 2);
  @(negedge clk);
  core_workload[0] = WorkVector;
  wait_until_cycle(span_start + BlameDroopOffset);
  @(negedge clk);
  code_force[4] = 40;
  wait_cycles(8);
  code_force[4] = -1;
  wait_boundary();
  wait_boundary();
  plant_after = issued_history[$].issued[0];
  reg_read(REG_CORE_ISSUED, issued_after);
  wait_until_cycle(boundary_cycle + AllocReadDelay);
  for (int p = 0; p < 3; p++) read_counter(104 + p, charged_after[p]);

  measure("issued_before", real'(issued_before), "instructions");
  measure("issued_after", real'(issued_after), "instructions");
  issue_change = real'(plant_after - plant_before) / real'(plant_before);
  measure("plant_issued_before", real'(plant_before), "instructions");
  measure("plant_issued_after", real'(plant_after), "instructions");
  measure("charged_switching", real'(charged_after[1] - charged_before[1]), "droops");
  measure("charged_steady", real'(charged_after[2] - charged_before[2]), "droops");
  test_check(plant_before > 0 && issue_change <= BlameIssueTolerance
             && issue_change >= -BlameIssueTolerance, $sformatf(
             "core 0 issued %0d in a full integer window and %0d in a full vector window",
             plant_before, plant_after));
  test_check(charged_after[1] - charged_before[1] == 1, $sformatf(
             "%0d droops charged to the switching partition, expected 1",
             charged_after[1] - charged_before[1]));
  test_check(charged_after[2] == charged_before[2], "droop charged to the steady victim's partition");
  test_check(charged_after[0] == charged_before[0], "droop charged to the idle partition");
  report_invariants();
endtask
