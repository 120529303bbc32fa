// DROOP MODEL
// Codes are placed against the scoreboard's cycle count, so each rule of the
// droop agent is reached while the scoreboard compares every cycle.

function automatic longint droop_now();
  return u_droop_scoreboard.model.cycle;
endfunction

function automatic int unsigned droop_fault_rises();
  return u_droop_scoreboard.model.reached[DROOP_FAULT_RANGE_LOW] +
      u_droop_scoreboard.model.reached[DROOP_FAULT_RANGE_HIGH] +
      u_droop_scoreboard.model.reached[DROOP_FAULT_STUCK];
endfunction

// Returns on the falling edge inside cycle t - 1, so a code forced now is
// presented in cycle t
task automatic droop_at(input longint t);
  do @(negedge clk); while (droop_now() < t - 1);
endtask

// Presents codes[i] for lengths[i] cycles from cycle t, then gives the core
// back to the plant
task automatic droop_sequence(input int core, input int codes[$], input int lengths[$],
                              input longint t);
  droop_at(t);
  foreach (codes[i]) begin
    code_force[core] = codes[i];
    repeat (lengths[i]) @(negedge clk);
  end
  code_force[core] = -1;
endtask

// A first code for a number of cycles from cycle t, then codes of low and
// low + 1 in turn, in range and changing, then the plant's code. Below
// threshold 2 they show through the stretch the cycle in which a fault clears.
task automatic droop_alternate(input int core, input int first, input int first_cycles,
                               input int low, input int cycles, input longint t);
  int codes[$];
  int lengths[$];
  codes.push_back(first);
  lengths.push_back(first_cycles);
  for (int i = 0; i < cycles; i++) begin
    codes.push_back(low + i % 2);
    lengths.push_back(1);
  end
  droop_sequence(core, codes, lengths, t);
endtask

// Writes the shadow registers and COMMIT early in a window and returns the
// boundary that applies them
task automatic droop_commit(input logic [15:0] addrs[$], input logic [31:0] values[$],
                           output longint boundary);
  droop_at(u_droop_scoreboard.next_boundary + 2);
  foreach (addrs[i]) dir_write(addrs[i], values[i]);
  dir_write(ADDR_COMMIT, 32'h1);
  boundary = u_droop_scoreboard.next_boundary;
  test_check(boundary - droop_now() > 100, "droop model: commit written too late in the window");
endtask

task automatic droop_commit_applied(input longint boundary, input int unsigned count,
                                    input string what);
  logic [31:0] status;
  droop_at(boundary + 8);
  dir_read(ADDR_COMMIT_STATUS, status);
  test_check(!status[STATUS_PENDING] && status[STATUS_APPLIED], $sformatf(
             "%s: COMMIT_STATUS 0x%08h after the boundary", what, status));
  test_check(u_droop_scoreboard.commits_applied == count, $sformatf(
             "%s: model applied %0d commits, expected %0d",
             what,
             u_droop_scoreboard.commits_applied,
             count
             ));
endtask

// Fault bit of CORE_LEVEL against the model, for cores whose fault did not
// move over the read
task automatic droop_check_fault_bits(input string what);
  for (int core = 0; core < NUM_CORES; core++) begin
    logic [31:0] level;
    bit faulted;
    faulted = u_droop_scoreboard.model.agent[core].fault;
    dir_read(ADDR_CORE_LEVEL + 16'(4 * core), level);
    if (u_droop_scoreboard.model.agent[core].fault != faulted) continue;
    test_check(level[16] === faulted, $sformatf(
               "%s: core %0d CORE_LEVEL fault bit %b, model %0d", what, core, level[16], faulted));
  end
endtask

task automatic droop_check_irq(input bit expected, input string what);
  logic [31:0] data;
  dir_read(ADDR_IRQ_STATUS, data);
  test_check(data[IRQ_SENSOR_FAULT] === expected, $sformatf(
             "%s: IRQ_STATUS SENSOR_FAULT %b, expected %0d", what, data[IRQ_SENSOR_FAULT], expected
             ));
endtask

task automatic test_dir_droop_model();
  longint boundary;
  longint t;
  int unsigned rises;

  set_watchdog(40000);
  dir_force_codes(-1);
  code_force[31] = 0;  // dead from reset
  dir_reset(8);

  // Reset hold, then hold 16, fault after 100, stuck after 1000, clear after 30
  droop_at(300);
  droop_check_irq(1'b0, "before any fault");
  droop_commit('{ADDR_DROOP_HOLD, ADDR_FAULT_TIME, REG_STUCK_TIME, REG_FAULT_CLEAR_TIME},
               '{16, 100, 1000, 30}, boundary);
  droop_commit_applied(boundary, 1, "hold 16");

  // Core 31 faults on the new fault time, which the sticky bit shows
  droop_at(boundary + 40);
  test_check(u_droop_scoreboard.model.agent[31].fault, "dead core 31 not faulted in the model");
  droop_check_irq(1'b1, "dead sensor");
  droop_check_fault_bits("dead sensor");
  dir_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_SENSOR_FAULT);
  droop_check_irq(1'b0, "after W1C");
  rises = droop_fault_rises();

  // One-cycle dips from each position of cluster 0, then hysteresis of both
  // thresholds, the filter, and a droop longer than the hold
  for (int position = 0; position < CORES_PER_CLUSTER; position++) begin
    droop_sequence(position, '{40}, '{1}, droop_now() + 4);
    droop_at(droop_now() + 40);
  end
  droop_sequence(5, '{60, 68}, '{3, 40}, droop_now() + 4);
  droop_sequence(9, '{90, 100, 120}, '{5, 40, 2}, droop_now() + 4);
  droop_sequence(10, '{90}, '{1}, droop_now() + 40);
  droop_sequence(13, '{30}, '{60}, droop_now() + 40);
  droop_at(droop_now() + 60);
  test_check(droop_fault_rises() == rises, "droop model: a fault during the droop cases");
  droop_check_irq(1'b0, "droops without a fault");

  // Code 0 on core 16 past the fault time and 253 on core 25, a sibling
  // droop while core 16 is faulted, then changing codes below threshold 2
  // clear both
  t = droop_now() + 4;
  fork
    droop_alternate(16, 0, 300, 50, 80, t);
    droop_sequence(18, '{40}, '{1}, t + 200);
    droop_alternate(25, 253, 150, 60, 80, t);
    begin
      droop_at(t + 200);
      droop_check_fault_bits("out of range");
    end
  join
  droop_check_irq(1'b1, "out of range");
  droop_at(droop_now() + 80);
  test_check(!u_droop_scoreboard.model.agent[16].fault && !u_droop_scoreboard.model.agent[25].fault,
             "droop model: out-of-range faults did not clear");
  droop_check_fault_bits("cleared");
  droop_check_irq(1'b1, "sticky after the clear");
  dir_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_SENSOR_FAULT);
  droop_check_irq(1'b0, "W1C after the clear");

  // Thresholds 80 and 110 and hold 40 applied in the middle of a hold on
  // core 1, whose code of 75 lies between the old and new threshold 2, with
  // one-cycle codes of 70 from three cycles before the boundary to two after
  droop_commit('{ADDR_DROOP_TH1, ADDR_DROOP_TH2, ADDR_DROOP_HOLD}, '{110, 80, 40}, boundary);
  fork
    droop_sequence(1, '{40, 75}, '{1, 150}, boundary - 8);
    begin
      droop_at(boundary - 3);
      for (int cluster = 2; cluster < NUM_CLUSTERS; cluster++) begin
        code_force[cluster*CORES_PER_CLUSTER+2] = 70;
        @(negedge clk);
        code_force[cluster*CORES_PER_CLUSTER+2] = -1;
      end
    end
  join
  droop_commit_applied(boundary, 2, "thresholds in a hold");
  droop_at(droop_now() + 200);

  // Idle cluster 5 at code 50 never counts, then a changing sibling makes the
  // others stuck, which ends their stretch. A sibling droop still stretches
  // them, and changing codes below threshold 2 clear them.
  for (int core = 20; core < 24; core++) code_force[core] = 50;
  droop_commit('{REG_STUCK_TIME}, '{40}, boundary);
  droop_commit_applied(boundary, 3, "stuck time 40");
  droop_at(boundary + 200);
  droop_check_fault_bits("idle cluster");
  code_force[21] = -1;
  droop_at(droop_now() + 100);
  droop_check_fault_bits("stuck");
  t = droop_now() + 4;
  fork
    droop_sequence(21, '{40}, '{1}, t);
    droop_sequence(22, '{40}, '{1}, t + 60);
  join
  droop_at(droop_now() + 60);
  t = droop_now() + 4;
  fork
    droop_alternate(20, 60, 0, 60, 80, t);
    droop_alternate(22, 60, 0, 60, 80, t);
    droop_alternate(23, 60, 0, 60, 80, t);
  join
  droop_at(droop_now() + 60);
  droop_check_fault_bits("stuck cleared");

  // Reset in the middle of a droop
  code_force[4] = 40;
  droop_at(droop_now() + 20);
  dir_reset(6);
  droop_at(300);
  code_force[4] = -1;
  droop_at(600);

  for (int rule = 0; rule < DROOP_RULES; rule++) begin
    ref_droop_rule_e name = ref_droop_rule_e'(rule);
    measure(name.name(), real'(u_droop_scoreboard.model.reached[rule]), "cycles");
    test_check(u_droop_scoreboard.model.reached[rule] > 0, $sformatf(
               "droop model: rule %s never reached", name.name()));
  end
  measure("commits_in_hold", real'(u_droop_scoreboard.commits_in_hold), "commits");
  test_check(u_droop_scoreboard.commits_in_hold > 0, "droop model: no commit landed in a hold");
endtask
