// RESET IN EVERY STAGE AND IN AN APB TRANSFER
// Reset is asserted in the middle of each stage window of a sequence, in the
// idle tail before the next boundary, and in each phase of a read and of a
// write. After each release a register access is set up in cycle 0 and the
// code of one core is below threshold 2 in cycle 0.
localparam int DirCodeLow = 30;

typedef enum int {
  ResetInStage,
  ResetInTail,
  ResetInSetup,
  ResetInAccess,
  ResetInSecondAccess
} dir_reset_point_e;

typedef struct {
  string            name;
  dir_reset_point_e point;
  int               stage;
  bit               write;  // transfer cut by the reset, and the first access after it
} dir_reset_case_t;

function automatic void dir_reset_cases(ref dir_reset_case_t cases[$]);
  string stage_names[NUM_STAGES] = '{"E", "C", "L", "A", "X", "R"};
  cases.delete();
  for (int stage = 0; stage < NUM_STAGES; stage++) begin
    cases.push_back('{$sformatf("stage %s", stage_names[stage]), ResetInStage, stage, stage % 2});
  end
  cases.push_back('{"idle tail", ResetInTail, 0, 1'b0});
  cases.push_back('{"write setup", ResetInSetup, 0, 1'b1});
  cases.push_back('{"write access", ResetInAccess, 0, 1'b1});
  cases.push_back('{"read setup", ResetInSetup, 0, 1'b0});
  cases.push_back('{"read first access cycle", ResetInAccess, 0, 1'b0});
  cases.push_back('{"read second access cycle", ResetInSecondAccess, 0, 1'b0});
endfunction

// Cycle after boundary T at which the reset falls, from the stage lengths of
// the last sequence (stage E starts in T + 1, each later stage one cycle
// after the end of the one before)
function automatic longint dir_reset_offset(input dir_reset_case_t entry,
                                            input int unsigned lengths[NUM_STAGES]);
  longint start = 1;
  for (int stage = 0; stage < NUM_STAGES; stage++) begin
    if (entry.point == ResetInStage && stage == entry.stage) return start + lengths[stage] / 2;
    start += lengths[stage] + 1;
  end
  if (entry.point == ResetInTail) return (start + longint'(INTERVAL_MIN)) / 2;
  return 200;
endfunction

// Asserts reset in the phase of a transfer the case names, 300 ps after the
// falling edge on which the master drove that phase
task automatic dir_reset_in_transfer(input dir_reset_case_t entry, input int reset_cycles,
                                     output logic err, output int unsigned completed);
  logic [31:0] data;
  int unsigned transfers;
  transfers = u_apb.transfers;
  fork
    if (entry.write) u_apb.write(ADDR_DROOP_LEVEL, 32'd5, 4'hF, err);
    else u_apb.read(ADDR_ID, data, err);
    begin
      if (entry.point == ResetInSetup) wait (apb_req.psel === 1'b1 && apb_req.penable === 1'b0);
      else wait (apb_req.psel === 1'b1 && apb_req.penable === 1'b1);
      if (entry.point == ResetInSecondAccess) @(negedge clk);
      #300ps;
      assert_reset();
      repeat (reset_cycles) @(negedge clk);
      release_reset();
    end
  join
  completed = u_apb.transfers - transfers;
endtask

// Asserts reset at an offset after the next predicted boundary, in the first
// or the second half of the cycle, and probes the port while in reset
task automatic dir_reset_at(input longint at, input bit late_half, input int reset_cycles,
                            output int unsigned ready_cycles);
  ready_cycles = 0;
  dir_wait_until(at);
  @(posedge clk);
  #(late_half ? 1.5ns : 0.4ns);
  assert_reset();
  fork
    if (reset_cycles >= 3) u_apb.probe(ADDR_ID, reset_cycles - 2, ready_cycles);
    begin
      repeat (reset_cycles) @(negedge clk);
      release_reset();
    end
  join
endtask

// Code and stretch of every core from cycle 0 to cycle 299, sampled on
// falling edges
task automatic dir_record_stretch(output logic [NUM_CORES-1:0] stretch[300],
                                  output logic [NUM_CORES-1:0][CODE_W-1:0] codes[300]);
  do @(negedge clk); while (cycle < cycle0);
  for (int index = 0; index < 300; index++) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      stretch[index][core] = core_rsp[core].stretch;
      codes[index][core] = core_req[core].code;
    end
    @(negedge clk);
  end
endtask

// A code below threshold 2 in cycle 0 alone. Its raise in cycle 1 takes the
// reset-default hold of 255, so the own stretch falls after cycle 256 and
// the siblings' after cycle 257, while every other core falls after the
// reset hold alone, after cycle 254.
function automatic void dir_check_first_droop(input string what, input int droop_core,
                                              input logic [NUM_CORES-1:0] stretch[300]);
  for (int core = 0; core < NUM_CORES; core++) begin
    int expected;
    int first_low = -1;
    if (core == droop_core) expected = 257;
    else if (core / CORES_PER_CLUSTER == droop_core / CORES_PER_CLUSTER) expected = 258;
    else expected = 255;
    for (int index = 0; index < 300; index++) begin
      if (stretch[index][core] !== 1'b1) begin
        first_low = index;
        break;
      end
    end
    test_check(first_low == expected, $sformatf(
               "%s: core %0d stretch first low in cycle %0d, expected %0d (droop on core %0d)",
               what,
               core,
               first_low,
               expected,
               droop_core
               ));
  end
endfunction

task automatic test_dir_reset_stages();
  dir_reset_case_t cases[$];
  int unsigned     lengths[NUM_STAGES];
  int              total_samples = 0;

  set_watchdog(60000);
  dir_force_codes(DirCodeHigh);
  set_workloads(0, NUM_CORES - 1, WorkHeavy);
  dir_reset_cases(cases);

  foreach (cases[index]) begin
    dir_reset_case_t             entry;
    string                       what;
    string                       first;
    int                          samples;
    int                          bad;
    int                          reset_cycles;
    int                          droop_core;
    int unsigned                 ready_cycles;
    int unsigned                 completed;
    logic                        cut_err;
    logic                        first_err;
    int unsigned                 first_wait;
    logic          [       31:0] data;
    logic          [NUM_CORES-1:0] stretch[300];
    logic          [NUM_CORES-1:0][CODE_W-1:0] codes[300];

    entry = cases[index];
    what = $sformatf("reset in %s", entry.name);
    reset_cycles = 1 + index % 4;
    droop_core = (5 * index + 1) % NUM_CORES;
    ready_cycles = 0;
    completed = 0;
    cut_err = 1'b1;

    // Stage lengths of the first sequence after the last release
    wait_boundary();
    wait_until_cycle(boundary_cycle + INTERVAL_MIN - 40);
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      logic [31:0] value;
      reg_read(REG_STAGE_CYCLES + 16'(4 * stage), value);
      lengths[stage] = value;
    end
    @(boundary_event);

    // Reset, then an access set up in cycle 0 and a low code in cycle 0
    fork
      dir_reset_watch(samples, bad, first);
      begin
        if (entry.point == ResetInStage || entry.point == ResetInTail) begin
          dir_reset_at(boundary_cycle + dir_reset_offset(entry, lengths), index % 2, reset_cycles,
                       ready_cycles);
        end else begin
          dir_wait_until(boundary_cycle + dir_reset_offset(entry, lengths));
          dir_reset_in_transfer(entry, reset_cycles, cut_err, completed);
        end
      end
      begin
        // The plant registers the forced code, so it is set one cycle early
        wait (rst_n === 1'b0);
        wait (rst_n === 1'b1);
        do @(negedge clk); while (cycle < cycle0 - 1);
        code_force[droop_core] = DirCodeLow;
        @(negedge clk);
        code_force[droop_core] = DirCodeHigh;
      end
      begin
        wait (rst_n === 1'b0);
        wait (rst_n === 1'b1);
        data = entry.write ? 32'd11 : 32'h0;
        u_apb.idle_max = 0;
        access_at(cycle0, entry.write, entry.write ? ADDR_DROOP_LEVEL : ADDR_ID, data);
        first_wait = u_apb.last_wait;
      end
      begin
        wait (rst_n === 1'b0);
        wait (rst_n === 1'b1);
        dir_record_stretch(stretch, codes);
      end
    join
    total_samples += samples;
    test_check(codes[0][droop_core] < 64 && codes[1][droop_core] >= 72, $sformatf(
               "%s: core %0d codes %0d and %0d in cycles 0 and 1", what, droop_core,
               codes[0][droop_core], codes[1][droop_core]));

    test_check(bad == 0, $sformatf("%s: outputs not fail-safe in %0d of %0d samples (first: %s)",
                                   what, bad, samples, first));
    test_check(ready_cycles == 0, $sformatf("%s: pready high in %0d cycles of a read held in reset",
                                            what, ready_cycles));
    if (entry.point != ResetInStage && entry.point != ResetInTail) begin
      test_check(cut_err === 1'b1 && completed == 0, $sformatf(
                 "%s: the transfer cut by reset completed (err %b)", what, cut_err));
    end
    test_check(first_wait == (entry.write ? 0 : 1), $sformatf(
               "%s: first access after reset took %0d wait states", what, first_wait));
    if (entry.write) begin
      dir_expect(ADDR_DROOP_LEVEL, 32'd11, {what, ": DROOP_LEVEL written in cycle 0"});
    end else begin
      test_check(data == 32'h4852_5450, $sformatf("%s: ID 0x%08h read in cycle 0", what, data));
      dir_expect(ADDR_DROOP_LEVEL, 32'd8, {what, ": DROOP_LEVEL after reset"});
    end
    dir_check_first_droop(what, droop_core, stretch);
  end
  measure("reset_cases", real'(cases.size()), "resets");
  measure("fail_safe_samples", real'(total_samples), "samples");
endtask
