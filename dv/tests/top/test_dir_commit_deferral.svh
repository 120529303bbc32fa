// COMMIT DEFERRAL
// A commit is written at every offset d from 0 to REF_COMMIT_RESULT + 2
// cycles before a boundary B, once accepted and once rejected. An accepted
// commit raises DROOP_TH2 by one and swaps INTERVAL between 512 and 640, and
// core 5 is held one code under the new threshold around the boundary the
// model applies it at. The model gives every figure: COMMIT_STATUS on each
// read (through the APB monitor), irq_o from COMMIT_APPLIED or
// COMMIT_REJECT, the stretch of core 5 two cycles after the applying
// boundary and none before. The next trial's stretch and irq_o fall at
// boundaries placed by the committed interval.
localparam int CommitCore = 5;
localparam int unsigned CommitDeferIntervals[2] = '{512, 640};
localparam int CommitReadSpacing = 4;
localparam int CommitForceLead = 8;
localparam int CommitForceTail = 5;
localparam logic [31:0] CommitIrqMask = (32'(1) << IRQ_COMMIT_REJECT) | (32'(1) << IRQ_COMMIT_APPLIED);

int unsigned commit_defer_th2 = 64;
int unsigned commit_defer_applied_at_b = 0;
int unsigned commit_defer_deferred = 0;
int unsigned commit_defer_rejected = 0;
int unsigned commit_defer_reads = 0;

// Earliest predicted boundary whose offset d can still be written
function automatic longint commit_defer_boundary(input int unsigned offset);
  longint boundary;
  boundary = next_boundary;
  while (boundary - longint'(offset) < cycle + 60) boundary += longint'(check_active.interval);
  return boundary;
endfunction

// Reads COMMIT_STATUS at as many wanted setups as the port can serve, taken
// in priority order from a rotating first pick so that every wanted cycle is
// read in some trials. The APB monitor compares each read with the model.
task automatic commit_defer_reads_at(input longint wanted[$], input int unsigned rotate);
  longint chosen[$];
  longint earliest;
  #1ps;
  earliest = cycle + 1;
  for (int i = 0; i < wanted.size(); i++) begin
    longint setup;
    bit     clear;
    setup = wanted[(i + rotate) % wanted.size()];
    clear = setup >= earliest;
    foreach (chosen[j]) begin
      if (setup > chosen[j] - CommitReadSpacing && setup < chosen[j] + CommitReadSpacing) clear = 1'b0;
    end
    if (clear) chosen.push_back(setup);
  end
  chosen.sort();
  foreach (chosen[i]) begin
    logic [31:0] data;
    read_at(chosen[i], REG_COMMIT_STATUS, data);
    commit_defer_reads++;
  end
endtask

// irq_o low from first to rise - 1 and high from rise on, in testbench cycles
task automatic commit_defer_irq(input longint first, input longint rise, input string what);
  mon_until(rise - cycle0 + 4);
  test_check(mon_irq_held(first - cycle0, rise - cycle0 - 1, 1'b0) &&
             mon_irq_held(rise - cycle0, rise - cycle0 + 3, 1'b1), $sformatf(
             "%s: irq_o %s from cycle %0d, expected a rise in cycle %0d", what,
             mon_irq_trace(first - cycle0, rise - cycle0 + 3), first - cycle0, rise - cycle0));
endtask

task automatic commit_defer_accept(input int unsigned offset);
  longint      boundary;
  longint      apply;
  longint      written;
  longint      reads[$];
  int unsigned interval;
  string       what;

  boundary = commit_defer_boundary(offset);
  written = boundary - longint'(offset);
  apply = boundary;
  if (!ref_commit_applies(written, boundary)) apply = boundary + longint'(check_active.interval);
  interval = CommitDeferIntervals[(check_active.interval == CommitDeferIntervals[0]) ? 1 : 0];
  what = $sformatf("accepted commit %0d cycles before boundary %0d", offset, boundary - cycle0);

  reg_write(REG_IRQ_STATUS, CommitIrqMask);
  reg_write(REG_DROOP_TH2, commit_defer_th2 + 1);
  reg_write(REG_INTERVAL, interval);
  reg_write(REG_RATE_SCALE, (16 * (1 << 20)) / (3 * interval));

  fork
    begin
      wait_until_cycle(apply - CommitForceLead);
      @(negedge clk);
      code_force[CommitCore] = int'(commit_defer_th2);
      wait_until_cycle(apply + CommitForceTail);
      @(negedge clk);
      code_force[CommitCore] = DirCodeHigh;
    end
  join_none

  write_at(written - 1, REG_COMMIT, 32'h1);
  reads = '{written + 1, written + REF_COMMIT_RESULT - 1, written + REF_COMMIT_RESULT,
            boundary - 1, boundary, boundary + 1, apply - 1, apply, apply + 1};
  commit_defer_reads_at(reads, offset);
  test_check(commit_seen && commit_write == written && commit_code == 0, $sformatf(
             "%s: COMMIT write in cycle %0d, verdict %0d", what, commit_write - cycle0,
             commit_code));

  commit_defer_irq(written, apply + 3, what);
  test_check(commit_apply == apply, $sformatf(
             "%s: model applied it at %0d, expected %0d", what, commit_apply - cycle0, apply - cycle0));

  // Stretch of core 5 from the code presented in the applying boundary cycle
  for (longint t = apply - CommitForceLead + 2; t <= apply + 2; t++) begin
    int  slot;
    bit  stretched;
    slot = int'((t - cycle0) % MonHistory);
    stretched = mon_stretch_ring[slot][CommitCore] != mon_stretch_ring[(slot+MonHistory-1)%MonHistory][CommitCore];
    test_check(stretched == (t == apply + 2), $sformatf(
               "%s: core %0d stretch %0d in cycle %0d with its code at %0d, applied threshold %0d at %0d",
               what, CommitCore, stretched, t - cycle0, commit_defer_th2, commit_defer_th2 + 1,
               apply - cycle0));
  end
  commit_defer_th2++;
  if (apply == boundary) commit_defer_applied_at_b++;
  else commit_defer_deferred++;
endtask

task automatic commit_defer_reject(input int unsigned offset);
  longint      boundary;
  longint      written;
  longint      result;
  longint      reads[$];
  logic [31:0] status;
  string       what;

  boundary = commit_defer_boundary(offset);
  written = boundary - longint'(offset);
  result = written + REF_COMMIT_RESULT;
  what = $sformatf("rejected commit %0d cycles before boundary %0d", offset, boundary - cycle0);

  reg_write(REG_IRQ_STATUS, CommitIrqMask);
  reg_write(REG_DROOP_HOLD, 7);
  write_at(written - 1, REG_COMMIT, 32'h1);
  reads = '{written + 1, result - 1, result, boundary - 1, boundary, boundary + 1, result + 1};
  commit_defer_reads_at(reads, offset);
  test_check(commit_seen && commit_write == written && commit_code == 5, $sformatf(
             "%s: COMMIT write in cycle %0d, verdict %0d", what, commit_write - cycle0,
             commit_code));
  commit_defer_irq(written, result + 2, what);
  reg_write(REG_DROOP_HOLD, 8);

  // Nothing applied at the boundary
  wait_until_cycle(((boundary > result) ? boundary : result) + 4);
  reg_read(REG_IRQ_STATUS, status);
  test_check(status[IRQ_COMMIT_REJECT] && !status[IRQ_COMMIT_APPLIED], $sformatf(
             "%s: IRQ_STATUS 0x%08h", what, status));
  commit_defer_rejected++;
endtask

task automatic test_dir_commit_deferral();
  bit accepted;

  set_watchdog(400000);
  dir_force_codes(DirCodeHigh);
  reg_write(REG_DROOP_TH1, 190);
  reg_write(REG_DROOP_HOLD, 8);
  reg_write(REG_IRQ_ENABLE, CommitIrqMask);
  commit_or_fail();

  for (int unsigned offset = 0; offset <= REF_COMMIT_RESULT + 2; offset++) begin
    commit_defer_accept(offset);
  end
  for (int unsigned offset = 0; offset <= REF_COMMIT_RESULT + 2; offset++) begin
    commit_defer_reject(offset);
  end

  measure("applied_at_first_boundary", real'(commit_defer_applied_at_b), "commits");
  measure("deferred", real'(commit_defer_deferred), "commits");
  measure("rejected", real'(commit_defer_rejected), "commits");
  measure("status_reads", real'(commit_defer_reads), "reads");
  test_check(commit_defer_applied_at_b == 3 && commit_defer_deferred == REF_COMMIT_RESULT, $sformatf(
             "%0d commits applied at the first boundary and %0d deferred", commit_defer_applied_at_b,
             commit_defer_deferred));
endtask
