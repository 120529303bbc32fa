// Cores 28 to 31 sit in a disabled partition, so their target level is 15
// and their P-state steps down. The partition is then enabled, the target
// levels fall and the P-state steps back toward the firmware target of 0. The
// policy model predicts every request of cores 28 and 29 from the target
// levels of the stage X model. Core 29 acknowledges late and core 30 never
// does.
localparam int unsigned PstateLevel = 12;
localparam int unsigned PstateDown = 3;
localparam int unsigned PstateUp = 2;
localparam int unsigned PstateTimeout = 300;
localparam int unsigned PstateLateAck = 200;
localparam int unsigned PstatePhaseWindows = 20;
localparam logic [NUM_CORES-1:0] PstateModelCores = 32'h3000_0000;

// POLICY MODEL
// Counts of high and relief windows per core, as far as the stage X model
// decides them. A window whose target range leaves the answer open makes
// the counts unknown until the next request restarts them.
typedef struct {
  int          core;
  int unsigned high;
  int unsigned relief;
  bit          known;
  int          expected;  // request due at the last boundary, -1 for none
  longint      decided;   // that boundary
  int unsigned predicted;
  int unsigned requests;
  int unsigned down_steps;
  int unsigned up_steps;
  int unsigned unknown_windows;
} pstate_policy_t;

bit pstate_policy_run = 1'b0;
pstate_policy_t pstate_policy[NUM_CORES];
int unsigned pstate_policy_failures = 0;
longint pstate_hold_max = 0;

function automatic void pstate_policy_fail(input string message);
  pstate_policy_failures++;
  $display("PSTATE %s %s", test_name, message);
  test_fail(message);
endfunction

// High and relief of the window that closed at boundary T: 1 or 0 when the
// model decides it, -1 when it does not
function automatic void pstate_window(input int core, input longint closing, output int high,
                                      output int relief);
  stagex_sequence_t older;
  stagex_sequence_t newer;
  longint opening;
  int first;
  int last;
  bit relief_all;
  bit relief_ends;
  int unsigned level;

  high = -1;
  relief = -1;
  if (boundary_history.size() < 3) return;
  opening = boundary_history[boundary_history.size()-2];
  newer = stagex_find(opening);
  older = stagex_find(boundary_history[boundary_history.size()-3]);
  if (!newer.valid || !older.valid || !newer.known[core] || !older.known[core]) return;
  level = window_set.pstate_level;

  // The older target holds from the opening boundary until this window's
  // stage X lands, and the newer one from there to the end
  if (older.target[core].lo >= int'(level) && newer.target[core].lo >= int'(level)) high = 1;
  else if (older.target[core].hi < int'(level) || newer.target[core].hi < int'(level)) high = 0;

  first = stagex_pstate_at(core, opening);
  last = stagex_pstate_at(core, closing - 1);
  relief_all = 1'b1;
  for (int p = 0; p < 8; p++) begin
    bit seen;
    seen = p == first;
    foreach (stagex_pstate_log[core][i]) begin
      if (stagex_pstate_log[core][i].pstate == p && stagex_pstate_log[core][i].from > opening
          && stagex_pstate_log[core][i].from < closing)
        seen = 1'b1;
    end
    if (!seen) continue;
    relief_all &= ref_pstate_relief(older.target[core].hi, p, level)
               && ref_pstate_relief(newer.target[core].hi, p, level);
  end
  relief_ends = ref_pstate_relief(older.target[core].lo, first, level)
             && ref_pstate_relief(newer.target[core].lo, last, level);
  if (relief_all) relief = 1;
  else if (!relief_ends) relief = 0;
endfunction

// Boundary T: count the closed window and decide, with the configuration
// active before any commit applied at T
function automatic void pstate_decide(inout pstate_policy_t model, input longint boundary);
  int high;
  int relief;
  int present;
  bit pending;
  ref_cfg_t set;

  set = window_set;
  pstate_window(model.core, boundary, high, relief);
  if (high < 0 || relief < 0) begin
    model.known = 1'b0;
    model.unknown_windows++;
  end
  model.high = (high == 1) ? ((model.high < 15) ? model.high + 1 : 15) : 0;
  model.relief = (relief == 1) ? ((model.relief < 15) ? model.relief + 1 : 15) : 0;

  // A commit that moves a policy field at T leaves the decision open
  if (set.pstate_target[model.core] != window_active.pstate_target[model.core]
      || set.pstate_down != window_active.pstate_down || set.pstate_up != window_active.pstate_up
      || set.pstate_level != window_active.pstate_level) begin
    model.known = 1'b0;
  end

  present = stagex_pstate_at(model.core, boundary);
  pending = core_rsp[model.core].pstate_valid === 1'b1;
  model.expected = -1;
  model.decided = boundary;
  if (!model.known || pending) return;
  model.expected = ref_pstate_request(model.high, model.relief, present,
                                      set.pstate_target[model.core], set.pstate_down,
                                      set.pstate_up, int'(core_rsp[model.core].throttle));
  if (model.expected >= 0) begin
    model.high = 0;
    model.relief = 0;
  end
endfunction

// Checks every cycle the hold of each request, and in T+1 the model's
// request at T
task automatic pstate_policy_monitor(input logic [NUM_CORES-1:0] cores);
  longint valid_since[NUM_CORES];
  logic [2:0] held_target[NUM_CORES];
  bit was_valid[NUM_CORES];
  bit was_acked[NUM_CORES];
  longint last_boundary = -1;

  for (int c = 0; c < NUM_CORES; c++) begin
    pstate_policy[c] = '{c, 0, 0, 1'b0, -1, -1, 0, 0, 0, 0, 0};
    was_valid[c] = 1'b0;
    was_acked[c] = 1'b0;
    valid_since[c] = -1;
  end

  while (pstate_policy_run) begin
    @(negedge clk);

    // Boundary T: decide for every core
    if (cycle == boundary_cycle && cycle != last_boundary) begin
      last_boundary = cycle;
      for (int c = 0; c < NUM_CORES; c++) if (cores[c]) pstate_decide(pstate_policy[c], cycle);
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      bit valid;
      if (!cores[c]) continue;
      valid = core_rsp[c].pstate_valid === 1'b1;

      // Request hold until the acknowledge
      if (was_valid[c] && valid) begin
        if (core_rsp[c].pstate_target != held_target[c]) begin
          pstate_policy_fail($sformatf("core %0d target moved from %0d to %0d while held", c,
                                       held_target[c], core_rsp[c].pstate_target));
        end
        if (was_acked[c]) pstate_policy_fail($sformatf(
              "core %0d request still valid after its acknowledge", c));
      end
      if (was_valid[c] && !valid) begin
        if (!was_acked[c]) pstate_policy_fail($sformatf(
              "core %0d request fell with no acknowledge", c));
        if (cycle - valid_since[c] > pstate_hold_max) pstate_hold_max = cycle - valid_since[c];
      end

      // Model: request in T+1 for the decision at T
      if (cycle == last_boundary + 1 && pstate_policy[c].decided == last_boundary
          && pstate_policy[c].known && !was_valid[c]) begin
        pstate_policy[c].predicted++;
        if (pstate_policy[c].expected >= 0 && !(valid && core_rsp[c].pstate_target ==
                                                3'(pstate_policy[c].expected))) begin
          pstate_policy_fail($sformatf(
                             "core %0d request %0d at boundary %0d, seen valid %0d target %0d",
                             c, pstate_policy[c].expected, boundary_index, valid,
                             core_rsp[c].pstate_target));
        end
        if (pstate_policy[c].expected < 0 && valid) begin
          pstate_policy_fail($sformatf(
                             "core %0d request %0d at boundary %0d, model expects none (level %0d)",
                             c, core_rsp[c].pstate_target, boundary_index,
                             core_rsp[c].throttle));
        end
      end

      // A request restarts both counts, which syncs an unknown model
      if (valid && !was_valid[c]) begin
        int present;
        present = stagex_pstate_at(c, cycle - 1);
        valid_since[c] = cycle;
        held_target[c] = core_rsp[c].pstate_target;
        pstate_policy[c].known = 1'b1;
        pstate_policy[c].high = 0;
        pstate_policy[c].relief = 0;
        pstate_policy[c].requests++;
        if (int'(held_target[c]) > present) pstate_policy[c].down_steps++;
        else pstate_policy[c].up_steps++;
      end
      was_valid[c] = valid;
      was_acked[c] = valid && core_req[c].pstate_ack === 1'b1;
    end
  end
endtask

function automatic void pstate_policy_report(input int core);
  measure($sformatf("core%0d_down_steps", core), real'(pstate_policy[core].down_steps), "");
  measure($sformatf("core%0d_up_steps", core), real'(pstate_policy[core].up_steps), "");
  measure($sformatf("core%0d_predicted", core), real'(pstate_policy[core].predicted),
          "boundaries");
  measure($sformatf("core%0d_unknown_windows", core),
          real'(pstate_policy[core].unknown_windows), "windows");
endfunction

task automatic test_closed_pstate();
  logic [31:0] data;
  int unsigned found;
  longint valid_cycle;
  longint irq_cycle;
  bit held;

  set_watchdog(80_000);
  set_workloads(0, NUM_CORES - 1, WorkLight);
  stagex_settle_enable = 1'b1;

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

  pstate_policy_run = 1'b1;
  fork
    pstate_policy_monitor(PstateModelCores);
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
  pstate_policy_run = 1'b0;

  // CHECK
  for (int c = 0; c < NUM_CORES; c++) begin
    if (!PstateModelCores[c]) continue;
    pstate_policy_report(c);
    test_check(pstate_policy[c].down_steps >= 2 && pstate_policy[c].up_steps >= 1, $sformatf(
               "core %0d made %0d steps down and %0d up", c, pstate_policy[c].down_steps,
               pstate_policy[c].up_steps));
    test_check(pstate_policy[c].predicted >= PstatePhaseWindows, $sformatf(
               "core %0d: the model predicted %0d boundaries of %0d", c,
               pstate_policy[c].predicted, 2 * PstatePhaseWindows));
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
