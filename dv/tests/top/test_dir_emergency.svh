// EMERGENCY PULSES
localparam int DirEmergencyLevel = 15;
localparam int DirRateLimit = 4;  // CORE_RATE_LIMIT reset value
localparam int DirStep = 128;  // RAMP_STEP reset value

function automatic void dir_set_workload(input int kind);
  for (int core = 0; core < NUM_CORES; core++) core_workload[core] = kind;
endfunction

// Sum of issued counts of every core so far
function automatic longint dir_issued_total();
  longint total = 0;
  for (int core = 0; core < NUM_CORES; core++) total += cum_events[core][0];
  return total;
endfunction

// Issue rate of a window in sixteenths of one core's peak
function automatic real dir_issue_rate(input longint issued, input int interval);
  return real'(issued) * real'(CAP_FULL) / (real'(ISSUE_PEAK) * real'(interval));
endfunction

// Checks, over the recording, that every level decrease of core c falls in
// cycle T + c + 1 after a boundary T, as grants are applied with the reset
// stagger of 1, and that it is never more than the rate limit.
task automatic dir_check_releases(input string what);
  for (int core = 0; core < NUM_CORES; core++) begin
    for (int index = 1; index < dir_rec_throttle.size(); index++) begin
      int level_before = int'(dir_rec_throttle[index-1][core]);
      int level_now = int'(dir_rec_throttle[index][core]);
      longint offset = (dir_rec_cycle[index] - dir_cycle0) % INTERVAL_MIN;
      if (level_now >= level_before) continue;
      test_check(offset == core + 1, $sformatf(
                 "%s: core %0d level %0d to %0d at boundary offset %0d, grant expected at %0d",
                 what,
                 core,
                 level_before,
                 level_now,
                 offset,
                 core + 1
                 ));
      test_check(level_before - level_now <= DirRateLimit, $sformatf(
                 "%s: core %0d dropped %0d levels in one grant, rate limit %0d",
                 what,
                 core,
                 level_before - level_now,
                 DirRateLimit
                 ));
      // The input reaches the output through two synchronizer flops and the
      // output register, so only an input high on both edges three and four
      // cycles back is sure to hold the level in this cycle.
      test_check(index < 4 || !(dir_rec_emergency[index-3] && dir_rec_emergency[index-4]),
                 $sformatf("%s: core %0d released during the emergency", what, core));
    end
  end
endtask

task automatic test_dir_emergency_windows();
  logic [31:0] stage_cycles[NUM_STAGES];
  int offsets[$];
  int start;
  int first = 4;

  set_watchdog(400000);
  dir_force_codes(DirCodeHigh);
  dir_set_workload(2);
  dir_reset(8);

  // Stage windows of the sequence after boundary 1
  dir_wait_until(dir_boundary(1) + 500);
  for (int stage = 0; stage < NUM_STAGES; stage++) begin
    dir_read(ADDR_STAGE_CYCLES + 16'(4 * stage), stage_cycles[stage]);
  end

  // One pulse in the middle of each stage, then the gaps around the boundary
  start = 1;
  for (int stage = 0; stage < NUM_STAGES; stage++) begin
    offsets.push_back(start + int'(stage_cycles[stage]) / 2);
    start += int'(stage_cycles[stage]) + 1;
  end
  offsets.push_back((start + 504) / 2);
  offsets.push_back(506);
  offsets.push_back(511);
  offsets.push_back(0);
  $display("DIR emergency pulse offsets %p from stage cycles %p", offsets, stage_cycles);

  // Pulses five intervals apart, so the levels are well down each time
  dir_wait_until(dir_boundary(first) - 16);
  dir_record_start();
  fork
    dir_issue_monitor(first, 5 * (offsets.size() + 1), "emergency pulses");
    dir_emergency_pulses(first, offsets);
  join
  dir_record_stop();

  dir_check_releases("emergency pulses");

  // Progress: each pulse is released again within five intervals
  foreach (offsets[index]) begin
    int before_next = dir_rec_index(dir_boundary(first + 5 * (index + 2)) - 8);
    for (int core = 0; core < NUM_CORES; core++) begin
      test_check(int'(dir_rec_throttle[before_next][core]) < DirEmergencyLevel, $sformatf(
                 "pulse at boundary offset %0d: core %0d still at level %0d five intervals later",
                 offsets[index],
                 core,
                 dir_rec_throttle[before_next][core]
                 ));
    end
  end
endtask

task automatic dir_emergency_pulses(input int first, input int offsets[$]);
  foreach (offsets[index]) begin
    longint at = dir_boundary(first + 5 * (index + 1)) + offsets[index];
    int rise;

    // Raised just after a falling edge, so the input is first seen in cycle at
    dir_wait_until(at - 1);
    @(negedge clk);
    #0.3;
    emergency = 1'b1;
    repeat (8) @(negedge clk);
    emergency = 1'b0;

    // Every core at the emergency level within 2 + 4 cycles of the pulse
    rise = dir_rec_index(at);
    while (rise < dir_rec_emergency.size() && !dir_rec_emergency[rise]) rise++;
    wait_cycles(2);
    for (int core = 0; core < NUM_CORES; core++) begin
      test_check(int'(dir_rec_throttle[rise+6][core]) >= DirEmergencyLevel, $sformatf(
                 "pulse at boundary offset %0d: core %0d level %0d six cycles later",
                 offsets[index],
                 core,
                 dir_rec_throttle[rise+6][core]
                 ));
    end
  end
  dir_wait_until(dir_boundary(first + 5 * (offsets.size() + 1)));
endtask

// Issue-rate invariant on the plant's issued counts at exact boundaries. The
// plant's credit bucket lets a window differ from its integrated cap by at
// most three issues per core, so two sixteenths are allowed on top.
task automatic dir_issue_monitor(input int first, input int windows, input string what);
  longint last_total;
  real previous_rate;
  real tolerance = dir_issue_rate(2 * ISSUE_PEAK * NUM_CORES, INTERVAL_MIN);

  dir_wait_until(dir_boundary(first));
  last_total = dir_issued_total();
  for (int window = 0; window < windows; window++) begin
    real rate;
    longint total;
    dir_wait_until(dir_boundary(first + window + 1));
    total = dir_issued_total();
    rate  = dir_issue_rate(total - last_total, INTERVAL_MIN);
    if (window > 0) begin
      test_check(rate <= previous_rate + real'(DirStep) + tolerance, $sformatf(
                 "%s: window %0d issue rate %0.1f sixteenths after %0.1f, step %0d",
                 what,
                 window,
                 rate,
                 previous_rate,
                 DirStep
                 ));
    end
    previous_rate = rate;
    last_total = total;
  end
endtask
