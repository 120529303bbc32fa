// EMERGENCY PULSES
localparam int DirEmergencyLevel = 15;
localparam int DirRateLimit = 4;  // CORE_RATE_LIMIT reset value
localparam int DirStep = 128;  // RAMP_STEP reset value
localparam int DirDepth = DirEmergencyLevel;  // levels above a target of 0

// Release bound of the specification, in boundaries after the one that opens
// the window in which the emergency ends
function automatic int dir_release_bound(input int step, input int rate, input int cores,
                                         input int depth);
  int floor_budget = step - NUM_CORES;
  return 2 + (2 * cores * depth - 1) / floor_budget + (depth + rate - 1) / rate;
endfunction

localparam int DirReleaseBound = dir_release_bound(DirStep, DirRateLimit, NUM_CORES, DirDepth);
localparam int DirPulseSpacing = DirReleaseBound + 2;  // intervals between pulses
localparam int DirPulseWidth = 8;  // cycles
localparam int DirOutputLag = 4;  // synchronizer and output register

// Slow level, target level and P-state of every core at the release bound of each pulse
int dir_after_slow[16][NUM_CORES];
int dir_after_target[16][NUM_CORES];
int dir_before_target[NUM_CORES];  // read before the first pulse
int dir_after_pstate[16][NUM_CORES];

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

// Every core demands its full issue rate, so it stays cap-limited up to cap 16
function automatic void dir_set_full_rate();
  for (int core = 0; core < NUM_CORES; core++) core_rate[core] = real'(ISSUE_PEAK);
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

  set_watchdog(longint'(INTERVAL_MIN) * (DirPulseSpacing * 12 + 24));
  dir_force_codes(DirCodeHigh);
  dir_set_workload(2);
  dir_set_full_rate();
  dir_reset(8);

  // The release bound holds for cores at their full issue rate. A P-state
  // step down leaves a core short of its cap, so it is reclaimed and never
  // asks for its target again. Only 15 windows at level 15 step one down here.
  dir_write(REG_PSTATE_LEVEL, 32'd15);
  dir_write(REG_PSTATE_LEVEL + 16'h4, 32'd15);
  dir_commit_applied("P-state step down held off");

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

  // Pulses far enough apart that every core is back at level 0 before the next
  measure("release_bound", real'(DirReleaseBound), "intervals");

  // The bound assumes targets that hold still, so they are read once here
  dir_wait_until(dir_boundary(first - 1) + NUM_CORES + 8);
  for (int core = 0; core < NUM_CORES; core++) begin
    logic [31:0] level;
    dir_read(ADDR_CORE_LEVEL + 16'(4 * core), level);
    dir_before_target[core] = int'(level[11:8]);
  end
  dir_wait_until(dir_boundary(first) - 16);
  dir_record_start();
  fork
    dir_issue_monitor(first, DirPulseSpacing * (offsets.size() + 1), "emergency pulses");
    dir_emergency_pulses(first, offsets);
  join
  dir_record_stop();

  dir_check_releases("emergency pulses");

  // Release figures first, so that every pulse is measured before a check stops the run
  foreach (offsets[index]) begin
    int window = dir_end_window(dir_pulse_cycle(first, index, offsets[index]));
    int last = 0;
    for (int boundary = window + 1; boundary <= window + DirReleaseBound; boundary++) begin
      int entry = dir_rec_index(dir_boundary(boundary) + NUM_CORES + 8);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (int'(dir_rec_throttle[entry][core]) > dir_after_target[index][core]) begin
          last = boundary - window;
        end
      end
    end
    measure($sformatf("release_offset_%0d", offsets[index]), real'(last + 1), "intervals");
  end

  // Every core back at its target level by the bound
  foreach (offsets[index]) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      test_check(dir_after_target[index][core] == dir_before_target[core]
                 && dir_after_pstate[index][core] == 0, $sformatf(
                 "pulse at boundary offset %0d: core %0d target %0d and P-state %0d, %0d and 0 before the pulses",
                 offsets[index],
                 core,
                 dir_after_target[index][core],
                 dir_after_pstate[index][core],
                 dir_before_target[core]
                 ));
      test_check(dir_after_slow[index][core] == dir_after_target[index][core], $sformatf(
                 "pulse at boundary offset %0d: core %0d at slow level %0d, target %0d, P-state %0d, %0d intervals later",
                 offsets[index],
                 core,
                 dir_after_slow[index][core],
                 dir_after_target[index][core],
                 dir_after_pstate[index][core],
                 DirReleaseBound
                 ));
    end
  end
endtask

// Boundary that opens the window in which the emergency is last seen
function automatic int dir_end_window(input longint at);
  return int'((at + DirPulseWidth + DirOutputLag - dir_cycle0) / INTERVAL_MIN);
endfunction

// Cycle in which the pulse of an offset is first seen
function automatic longint dir_pulse_cycle(input int first, input int index, input int offset);
  return dir_boundary(first + DirPulseSpacing * (index + 1)) + offset;
endfunction

task automatic dir_emergency_pulses(input int first, input int offsets[$]);
  foreach (offsets[index]) begin
    longint at = dir_pulse_cycle(first, index, offsets[index]);
    int rise;

    // Raised just after a falling edge, so the input is first seen in cycle at
    dir_wait_until(at - 1);
    @(negedge clk);
    #0.3;
    emergency = 1'b1;
    repeat (DirPulseWidth) @(negedge clk);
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

    // Levels once the grants of the bound's boundary have been applied
    dir_wait_until(dir_boundary(dir_end_window(at) + DirReleaseBound) + NUM_CORES + 8);
    for (int core = 0; core < NUM_CORES; core++) begin
      logic [31:0] level;
      dir_read(ADDR_CORE_LEVEL + 16'(4 * core), level);
      dir_after_slow[index][core]   = int'(level[7:4]);
      dir_after_target[index][core] = int'(level[11:8]);
      dir_after_pstate[index][core] = int'(level[14:12]);
    end
  end
  dir_wait_until(dir_boundary(first + DirPulseSpacing * (offsets.size() + 1)));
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
