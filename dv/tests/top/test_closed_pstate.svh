// Cores 28 to 31 sit in a disabled partition, so their target level is 15
// and their P-state steps down. The partition is then enabled, the target
// levels fall and the P-state steps back toward the firmware target of 0. A
// model of the policy predicts every request of cores 28 and 29 from their
// target levels (CORE_LEVEL[11:8]). Core 29 acknowledges late and core 30
// never does.
localparam int unsigned PstateLevel = 12;
localparam int unsigned PstateDown = 3;
localparam int unsigned PstateUp = 2;
localparam int unsigned PstateReliefMargin = 3;
localparam int unsigned PstateTimeout = 300;
localparam int unsigned PstateLateAck = 200;
localparam int unsigned PstatePhaseWindows = 20;
localparam int PstateModelCores[2] = '{28, 29};

// Policy model state per modelled core
int unsigned pstate_high[2];
int unsigned pstate_relief[2];
int unsigned pstate_present[2];
int unsigned pstate_requests[2];
int unsigned pstate_down_steps[2];
int unsigned pstate_up_steps[2];
bit pstate_window_high[2];
bit pstate_window_relief[2];
bit pstate_synced[2];
bit pstate_run = 1'b0;
longint pstate_hold_max = 0;

// Decision at boundary T for one core, or -1 for no request
function automatic int pstate_decide(input int i, input bit pending);
  int unsigned target;
  bit down;
  bit slower;
  int request;
  target = 0;
  if (pending) return -1;
  down = pstate_high[i] >= ((PstateDown == 0) ? 1 : PstateDown) && pstate_present[i] < 7;
  slower = target > pstate_present[i];
  if (down || slower) begin
    request = down ? int'(pstate_present[i]) + 1 : 0;
    if (slower && int'(target) > request) request = int'(target);
    return request;
  end
  if (pstate_relief[i] >= ((PstateUp == 0) ? 1 : PstateUp) && pstate_present[i] > target) begin
    return int'(pstate_present[i]) - 1;
  end
  return -1;
endfunction

// Checks every cycle: the hold of a request and the model's request at
// each boundary
task automatic pstate_monitor();
  longint last_boundary = -1;
  longint valid_since[2] = '{-1, -1};
  int expected[2] = '{-1, -1};
  logic [2:0] held_target[2];
  bit was_valid[2] = '{1'b0, 1'b0};
  bit was_acked[2] = '{1'b0, 1'b0};

  while (pstate_run) begin
    @(negedge clk);
    for (int i = 0; i < 2; i++) begin
      int c;
      bit valid;
      c = PstateModelCores[i];
      valid = core_rsp[c].pstate_valid;

      // Request hold until the acknowledge
      if (was_valid[i] && valid) begin
        test_check(core_rsp[c].pstate_target == held_target[i], $sformatf(
                   "core %0d target moved from %0d to %0d while the request was held", c,
                   held_target[i], core_rsp[c].pstate_target));
      end
      if (was_valid[i] && valid) begin
        test_check(!was_acked[i], $sformatf("core %0d request still valid after its acknowledge", c));
      end
      if (was_valid[i] && !valid) begin
        test_check(valid_since[i] >= 0, "request fell with no start seen");
        test_check(was_acked[i], $sformatf("core %0d request fell with no acknowledge", c));
        if (cycle - valid_since[i] > pstate_hold_max) pstate_hold_max = cycle - valid_since[i];
      end

      // Model: request in T+1 for the decision at T
      if (cycle == last_boundary + 1 && pstate_synced[i]) begin
        if (expected[i] >= 0) begin
          test_check(valid && !was_valid[i] && core_rsp[c].pstate_target == 3'(expected[i]),
                     $sformatf("core %0d request %0d at boundary %0d, seen valid %0d target %0d",
                               c, expected[i], boundary_index, valid,
                               core_rsp[c].pstate_target));
        end else if (!was_valid[i]) begin
          test_check(!valid, $sformatf("core %0d request %0d at boundary %0d, model expects none",
                                       c, core_rsp[c].pstate_target, boundary_index));
        end
      end
      if (valid && !was_valid[i]) begin
        valid_since[i] = cycle;
        held_target[i] = core_rsp[c].pstate_target;
        if (!pstate_synced[i]) begin
          pstate_synced[i] = 1'b1;
          pstate_high[i] = 0;
          pstate_relief[i] = 0;
        end
        pstate_requests[i]++;
        if (int'(held_target[i]) > int'(pstate_present[i])) pstate_down_steps[i]++;
        else pstate_up_steps[i]++;
      end
      if (valid && core_req[c].pstate_ack) pstate_present[i] = held_target[i];
      was_valid[i] = valid;
      was_acked[i] = valid && core_req[c].pstate_ack;
    end

    // Boundary T: close the window, decide, then open the next window
    if (cycle == boundary_cycle && cycle != last_boundary) begin
      last_boundary = cycle;
      for (int i = 0; i < 2; i++) begin
        pstate_high[i] = pstate_window_high[i] ? ((pstate_high[i] < 15) ? pstate_high[i] + 1 : 15) : 0;
        pstate_relief[i] = pstate_window_relief[i] ?
            ((pstate_relief[i] < 15) ? pstate_relief[i] + 1 : 15) : 0;
        expected[i] = pstate_decide(i, was_valid[i]);
        if (expected[i] >= 0) begin
          pstate_high[i] = 0;
          pstate_relief[i] = 0;
        end
        pstate_window_high[i] = 1'b1;
        pstate_window_relief[i] = 1'b1;
      end
    end
    // A window is high when the target level stayed at or above the level,
    // and one of relief when the target's slot rate at the present P-state
    // reached that of three levels below it one P-state faster
    for (int i = 0; i < 2; i++) begin
      int level;
      int present;
      level = int'(u_dut.u_actuator.target_level_o[PstateModelCores[i]]);
      present = int'(pstate_present[i]);
      if (level < int'(PstateLevel)) pstate_window_high[i] = 1'b0;
      if ((16 - level) * (8 - present)
          < (16 + int'(PstateReliefMargin) - int'(PstateLevel)) * (9 - present)) begin
        pstate_window_relief[i] = 1'b0;
      end
    end
  end
endtask

task automatic test_closed_pstate();
  logic [31:0] data;
  int unsigned found;
  longint valid_cycle;
  longint irq_cycle;
  bit held;

  set_watchdog(80_000);
  set_workloads(0, NUM_CORES - 1, WorkLight);

  // Cores 28 to 31 want every slot, so the ramp caps them at full rate and
  // their levels can reach 0 once they have a budget
  for (int c = 28; c < NUM_CORES; c++) core_rate[c] = real'(ISSUE_PEAK);
  gen_core[29].u_core.ack_delay = PstateLateAck;

  // SETUP
  write_plant_model(512);
  write_partition(0, 0, 27, 16, 0.0, 0.0);
  write_partition(1, 28, 31, 16, 0.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h01);
  reg_write(REG_PSTATE_LEVEL, PstateLevel);
  reg_write(REG_PSTATE_LEVEL + 16'h4, PstateDown);
  reg_write(REG_PSTATE_LEVEL + 16'h8, PstateUp);
  reg_write(REG_PSTATE_LEVEL + 16'hC, PstateTimeout);
  for (int c = 0; c < NUM_CORES; c++) reg_write(REG_PSTATE_TARGET + 16'(4 * c), 0);
  wait_boundary();
  commit_or_fail();
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_write(16'h1004, 32'(1) << IRQ_PSTATE_TIMEOUT);

  // Present P-state of the modelled cores with no request pending
  for (int i = 0; i < 2; i++) begin
    while (core_rsp[PstateModelCores[i]].pstate_valid) @(negedge clk);
    reg_read(REG_CORE_LEVEL + 16'(4 * PstateModelCores[i]), data);
    pstate_present[i] = data[14:12];
    pstate_synced[i] = 1'b0;
    pstate_requests[i] = 0;
    pstate_down_steps[i] = 0;
    pstate_up_steps[i] = 0;
  end
  pstate_run = 1'b1;

  fork
    pstate_monitor();
  join_none
  fork
    begin
      // Timeout of core 30: the acknowledge is cut while no request is
      // pending, so the first request from here on is never acknowledged
      while (core_rsp[30].pstate_valid) @(negedge clk);
      core_ack_enable[30] = 1'b0;
      valid_cycle = -1;
      irq_cycle = -1;
      while (valid_cycle < 0) begin
        @(negedge clk);
        if (core_rsp[30].pstate_valid) valid_cycle = cycle;
      end
      while (irq_cycle < 0 && cycle < valid_cycle + PstateTimeout + 50) begin
        @(negedge clk);
        if (irq) irq_cycle = cycle;
      end
      held = 1'b1;
      while (cycle < valid_cycle + PstateTimeout + 100) begin
        @(negedge clk);
        if (!core_rsp[30].pstate_valid) held = 1'b0;
      end
    end
    begin
      // Down, then up once the partition is enabled
      repeat (PstatePhaseWindows) wait_boundary();
      reg_write(REG_PART_ENABLE, 32'h03);
      commit_or_fail();
      repeat (PstatePhaseWindows) wait_boundary();
    end
  join
  pstate_run = 1'b0;

  // CHECK
  for (int i = 0; i < 2; i++) begin
    measure($sformatf("core%0d_down_steps", PstateModelCores[i]), real'(pstate_down_steps[i]), "");
    measure($sformatf("core%0d_up_steps", PstateModelCores[i]), real'(pstate_up_steps[i]), "");
    test_check(pstate_synced[i] && pstate_down_steps[i] >= 2 && pstate_up_steps[i] >= 1,
               $sformatf("core %0d made %0d steps down and %0d up", PstateModelCores[i],
                         pstate_down_steps[i], pstate_up_steps[i]));
  end
  measure("hold_max", real'(pstate_hold_max), "cycles");
  test_check(pstate_hold_max >= PstateLateAck, $sformatf(
             "longest request held %0d cycles, core 29 acknowledges after %0d", pstate_hold_max,
             PstateLateAck));
  measure("timeout_irq", real'(irq_cycle - valid_cycle), "cycles");
  test_check(irq_cycle >= valid_cycle + PstateTimeout, $sformatf(
             "irq_o %0d cycles after the request of core 30, timeout %0d", irq_cycle - valid_cycle,
             PstateTimeout));
  test_check(irq_cycle <= valid_cycle + PstateTimeout + 3, $sformatf(
             "no irq_o within 3 cycles of the timeout (seen %0d cycles after the request)",
             irq_cycle - valid_cycle));
  test_check(held, "core 30 request dropped after the timeout");
  reg_read(REG_IRQ_STATUS, data);
  test_check(data[IRQ_PSTATE_TIMEOUT], $sformatf("IRQ_STATUS 0x%08h without PSTATE_TIMEOUT", data));
  found = 0;
  closed_log_count(EV_PSTATE_TIMEOUT, 30, 128, found);
  test_check(found > 0, "no EV_PSTATE_TIMEOUT entry for core 30");
endtask
