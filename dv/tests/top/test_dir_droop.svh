// STRETCH CHECKS
localparam int DirCodeHigh = 200;

// First recorded cycle at or after from in which the core saw a code below
// the threshold, or -1
function automatic int dir_first_below(input int core, input int threshold, input int from = 0);
  for (int index = from; index < dir_rec_code.size(); index++) begin
    if (int'(dir_rec_code[index][core]) < threshold) return index;
  end
  return -1;
endfunction

function automatic int dir_first_stretch(input int core, input int from = 0);
  for (int index = from; index < dir_rec_stretch.size(); index++) begin
    if (dir_rec_stretch[index][core] === 1'b1) return index;
  end
  return -1;
endfunction

// Number of cycles from start with stretch held high
function automatic int dir_stretch_run(input int core, input int start);
  int run = 0;
  for (int index = start; index < dir_rec_stretch.size(); index++) begin
    if (dir_rec_stretch[index][core] !== 1'b1) break;
    run++;
  end
  return run;
endfunction

// A code below threshold 2 in cycle dip: own stretch by dip + 2, siblings by
// dip + 3, each held for at least the hold, and no other cluster touched
task automatic dir_check_raise(input int core, input int dip, input int hold, input string what,
                               input bit check_others = 1'b1);
  int cluster = core / CORES_PER_CLUSTER;
  int run;

  test_check(dip >= 0, $sformatf("%s: core %0d never saw the low code", what, core));
  test_check(dip + 3 + hold < dir_rec_stretch.size(), $sformatf("%s: recording too short", what));
  test_check(dir_rec_stretch[dip+2][core] === 1'b1, $sformatf(
             "%s: core %0d stretch %b two cycles after code %0d, expected 1",
             what,
             core,
             dir_rec_stretch[dip+2][core],
             dir_rec_code[dip][core]
             ));
  run = dir_stretch_run(core, dip + 2);
  test_check(run >= hold, $sformatf(
             "%s: core %0d stretch held %0d cycles, hold is %0d", what, core, run, hold));
  for (
      int sibling = cluster * CORES_PER_CLUSTER;
      sibling < (cluster + 1) * CORES_PER_CLUSTER;
      sibling++
  ) begin
    if (sibling == core) continue;
    test_check(dir_rec_stretch[dip+3][sibling] === 1'b1, $sformatf(
               "%s: sibling %0d of core %0d stretch %b three cycles after the code, expected 1",
               what,
               sibling,
               core,
               dir_rec_stretch[dip+3][sibling]
               ));
    run = dir_stretch_run(sibling, dip + 3);
    test_check(run >= hold, $sformatf(
               "%s: sibling %0d stretch held %0d cycles, hold is %0d", what, sibling, run, hold));
  end
  for (int other = 0; other < NUM_CORES && check_others; other++) begin
    if (other / CORES_PER_CLUSTER == cluster) continue;
    if (dir_rec_stretch[dip][other] === 1'b0) begin
      test_check(dir_rec_stretch[dip+4][other] === 1'b0, $sformatf(
                 "%s: core %0d of another cluster stretched by core %0d", what, other, core));
    end
  end
endtask

// Stretch must drop once the code is high again and the hold has run
task automatic dir_check_release(input int core, input int from, input int limit,
                                 input string what);
  for (int index = from; index < dir_rec_stretch.size(); index++) begin
    if (dir_rec_stretch[index][core] === 1'b0) return;
    if (index - from > limit) break;
  end
  test_fail($sformatf("%s: core %0d stretch not released within %0d cycles", what, core, limit));
endtask

// Presents a code on one core for a number of cycles, then a high code
task automatic dir_dip(input int core, input int code, input int cycles,
                       input int after = DirCodeHigh);
  @(negedge clk);
  code_force[core] = code;
  repeat (cycles) @(negedge clk);
  code_force[core] = after;
endtask

// Commits and returns once applied
task automatic dir_commit_applied(input string what);
  logic [31:0] status;
  dir_commit_and_check(status);
  test_check(status[STATUS_ACCEPTED] || status[STATUS_APPLIED], $sformatf(
             "%s: commit not accepted, COMMIT_STATUS 0x%08h", what, status));
  dir_commit_settle(status);
  test_check(status[STATUS_APPLIED] === 1'b1, $sformatf("%s: COMMIT_STATUS 0x%08h", what, status));
endtask

task automatic dir_wait_until(input longint target);
  while (cycle < target) @(posedge clk);
endtask

// Places one-cycle dips on one core of each cluster in consecutive cycles
// from first_cycle, core offset position within each cluster
task automatic dir_staggered_dips(input longint first_cycle, input int position, input int code);
  dir_wait_until(first_cycle - 2);
  @(negedge clk);
  for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
    code_force[cluster*CORES_PER_CLUSTER+position] = code;
    if (cluster > 0) code_force[(cluster-1)*CORES_PER_CLUSTER+position] = DirCodeHigh;
    @(negedge clk);
  end
  code_force[(NUM_CLUSTERS-1)*CORES_PER_CLUSTER+position] = DirCodeHigh;
endtask

task automatic test_dir_stretch_latency();
  longint earliest;
  longint latest;
  longint boundary;
  longint next;
  int dip;
  int raise;

  set_watchdog(60000);
  dir_force_codes(DirCodeHigh);
  dir_reset(8);

  // Reset hold with high codes
  dir_record_start();
  wait_cycles(300);
  for (int core = 0; core < NUM_CORES; core++) begin
    test_check(
        dir_stretch_run(core, 0) >= 250, $sformatf(
        "core %0d released its reset stretch after %0d cycles", core, dir_stretch_run(core, 0)));
    test_check(dir_rec_stretch[dir_rec_stretch.size()-1][core] === 1'b0, $sformatf(
               "core %0d still stretched 300 cycles after reset with code %0d", core, DirCodeHigh));
  end

  // One-cycle code below threshold 2 at the reset hold of 255
  dir_record_start();
  dir_dip(5, 40, 1);
  wait_cycles(300);
  dip = dir_first_below(5, 64);
  dir_check_raise(5, dip, 255, "hold 255");
  for (int core = 4; core < 8; core++) dir_check_release(core, dip + 3 + 255, 16, "hold 255");

  // Hold 8 and threshold 2 at 80, applied at a boundary found from core 0
  // whose code of 76 lies between the two thresholds
  dir_write(ADDR_DROOP_HOLD, 32'd8);
  dir_write(ADDR_DROOP_TH2, 32'd80);
  dir_write(16'h0140, 32'hFFFF);  // STUCK_TIME at its top keeps forced codes from faulting
  code_force[0] = 76;
  dir_find_boundary(earliest, latest);
  wait_cycles(20);
  dir_record_start();
  dir_commit_applied("threshold commit");
  wait_cycles(20);
  raise = dir_first_stretch(0);
  test_check(raise > 0, "core 0 never stretched with code 76 under threshold 2 of 80");
  boundary = dir_rec_cycle[raise] - 2;
  test_check((boundary - dir_cycle0) % INTERVAL_MIN == 0, $sformatf(
             "new threshold took effect for the code of cycle %0d, boundaries are at multiples of 512",
             boundary - dir_cycle0
             ));
  test_check(boundary >= earliest + 512 - 4 && boundary <= latest + 512 + 4, $sformatf(
             "stretch under the new threshold from cycle %0d, boundary polled in %0d to %0d",
             dir_rec_cycle[raise],
             earliest + 512,
             latest + 512
             ));
  for (int index = 0; index < raise; index++) begin
    test_check(dir_rec_stretch[index][0] === 1'b0,
               "core 0 stretched under the old threshold of 64");
  end
  code_force[0] = DirCodeHigh;
  dir_record_start();
  wait_cycles(30);
  dir_check_release(0, 0, 12, "hold 8 after code 76");

  // Hysteresis keeps the stretch while the code stays below 88
  dir_record_start();
  dir_dip(9, 40, 1, 84);
  wait_cycles(30);
  code_force[9] = DirCodeHigh;
  wait_cycles(30);
  dip = dir_first_below(9, 80);
  dir_check_raise(9, dip, 8, "hold 8");
  test_check(dir_stretch_run(9, dip + 2) >= 30,
             "core 9 released while its code was inside the hysteresis");
  dir_check_release(9, dip + 34, 16, "hysteresis");

  // Threshold 2 from 80 to 50 at the next boundary, with one-cycle codes of
  // 60 placed from four cycles before the boundary to three after it
  next = boundary + 512;
  dir_write(ADDR_DROOP_TH2, 32'd50);
  dir_write(ADDR_COMMIT, 32'h1);
  dir_record_start();
  dir_staggered_dips(next - 4, 1, 60);
  wait_cycles(40);
  for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
    int core = cluster * CORES_PER_CLUSTER + 1;
    dip = dir_first_below(core, 80);
    test_check(dip >= 0, $sformatf("core %0d never saw its code of 60", core));
    if (dir_rec_cycle[dip] < next) begin
      dir_check_raise(core, dip, 8, $sformatf(
                      "code 60 at boundary offset %0d", dir_rec_cycle[dip] - next), 1'b0);
    end else begin
      for (int index = dip; index < dip + 8; index++) begin
        test_check(dir_rec_stretch[index][core] === 1'b0, $sformatf(
                   "core %0d stretched by code 60 at boundary offset %0d under threshold 50",
                   core,
                   dir_rec_cycle[dip] - next
                   ));
      end
    end
  end

  // Back to 64, with codes of 40 below both thresholds around the boundary
  next = next + 512;
  dir_write(ADDR_DROOP_TH2, 32'd64);
  dir_write(ADDR_COMMIT, 32'h1);
  dir_record_start();
  dir_staggered_dips(next - 4, 2, 40);
  wait_cycles(40);
  for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
    int core = cluster * CORES_PER_CLUSTER + 2;
    dip = dir_first_below(core, 50);
    dir_check_raise(core, dip, 8, $sformatf(
                    "code 40 at boundary offset %0d", dir_rec_cycle[dip] - next), 1'b0);
  end
  dir_record_stop();
endtask
