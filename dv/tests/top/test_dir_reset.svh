// WATCHDOG AT THE WORST CASE
// Every legal limit is at or above its stage's worst case, and the worst
// cases and handoffs fit the shortest interval of 512 cycles, so no legal
// configuration can make the watchdog fire. The test commits every limit at
// its worst case under full traffic and checks that sequences finish, that
// no stage reports more cycles than its limit and that grants keep coming.
task automatic test_dir_watchdog();
  int unsigned worst[NUM_STAGES] = '{
      WC_ESTIMATE,
      WC_CALIBRATE,
      WC_LIMITS,
      WC_ALLOCATE,
      WC_ACTUATE,
      WC_RAMP
  };
  logic [31:0] stage_cycles;
  logic [31:0] level;
  longint earliest;
  longint latest;
  int total;
  int released = 0;

  set_watchdog(200000);
  dir_force_codes(DirCodeHigh);
  // A heavy load keeps every core cap-limited, so every core is granted. A
  // virus load at full rate heats its cluster past the reset THERMAL_LIMIT
  // within the run, and the hotspot level may then hold cores above their
  // guaranteed portion (0 here) at 15.
  dir_set_workload(2);
  dir_reset(8);

  for (int stage = 0; stage < NUM_STAGES; stage++) begin
    dir_write(ADDR_WD_LIMIT + 16'(4 * stage), worst[stage]);
  end
  dir_commit_applied("watchdog limits at the worst case");

  for (int window = 0; window < 12; window++) begin
    dir_find_boundary(earliest, latest);
    wait_cycles(500 - int'(cycle - earliest));
    total = 0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      dir_read(ADDR_STAGE_CYCLES + 16'(4 * stage), stage_cycles);
      test_check(stage_cycles <= worst[stage] && stage_cycles != 0, $sformatf(
                 "sequence %0d stage %0d took %0d cycles, worst case %0d",
                 window,
                 stage,
                 stage_cycles,
                 worst[stage]
                 ));
      total += int'(stage_cycles) + 1;
    end
    test_check(total < 512, $sformatf("sequence %0d took %0d cycles with handoffs", window, total));
  end

  // Grants were applied, which an aborted sequence never does
  for (int core = 0; core < NUM_CORES; core++) begin
    dir_read(ADDR_CORE_LEVEL + 16'(4 * core), level);
    if (level[7:4] < 4'd15) released++;
  end
  if (released != NUM_CORES) begin
    logic [31:0] flags;
    logic [31:0] issued;
    logic [31:0] budget;
    logic [31:0] demand;
    logic [31:0] package_budget;
    dir_read(ADDR_FLAGS, flags);
    dir_read(ADDR_CORE_ISSUED, issued);
    dir_read(ADDR_CORE_LEVEL, level);
    dir_read(16'h0980, budget);
    dir_read(16'h0900, demand);
    dir_read(16'h0AA0, package_budget);
    begin
      logic [31:0] share;
      longint demand_sum = 0;
      longint budget_sum = 0;
      dir_read(16'h0A80, share);
      for (int core = 0; core < NUM_CORES; core++) begin
        logic [31:0] value;
        dir_read(16'h0900 + 16'(4 * core), value);
        demand_sum += value;
        dir_read(16'h0980 + 16'(4 * core), value);
        budget_sum += value;
      end
      $display("DIR partition 0 share 0x%05h, demand sum 0x%05h, core budget sum 0x%05h", share,
               demand_sum, budget_sum);
      for (int hotspot = 0; hotspot < NUM_HOTSPOTS; hotspot++) begin
        logic [31:0] temp;
        dir_read(16'h0B00 + 16'(4 * hotspot), temp);
        $display("DIR hotspot %0d at %0.1f C", hotspot, real'(temp[11:0]) / 16.0);
      end
    end
    test_fail($sformatf(
              {
                "only %0d cores granted below level 15 in 12 intervals (core 0: CORE_LEVEL",
                " 0x%08h, issued %0d, demand 0x%05h, budget 0x%05h, PACKAGE_BUDGET 0x%05h,",
                " FLAGS 0x%08h)"
              },
              released,
              level,
              issued,
              demand,
              budget,
              package_budget,
              flags
              ));
  end
endtask

// RESET IN MID-TRAFFIC
bit dir_traffic_on = 1'b0;

// Fail-safe outputs from the fall of rst_ni until the internal reset is
// released on the second rising edge after rst_ni rises. The first sample is
// 1 ps after the fall, once every zero-delay update of its time step has
// settled, and the next 200 ps after it. Later samples are taken at every
// falling edge and 200 ps after every rising edge, away from the edges where
// the output flops change. The first bad sample fails the test at once,
// ahead of the APB master's own assertion on pready at the next rising edge.
task automatic dir_reset_watch(output int samples, output int bad, output string first);
  int rises_after_release = 0;
  realtime fell;
  string detail;
  samples = 0;
  bad = 0;
  first = "";
  wait (rst_n === 1'b0);
  fell = $realtime;
  #1ps;
  forever begin
    if (!dir_outputs_fail_safe(detail)) begin
      first = $sformatf("%s %0.3f ns after rst_ni fell, rst_ni %b, sample %0d", detail,
                        ($realtime - fell) / 1ns, rst_n, samples);
      bad++;
      test_fail($sformatf("outputs not fail-safe in reset: %s", first));
    end
    samples++;
    if (samples == 1) begin
      #199ps;
    end else begin
      @(clk);
      if (clk) begin
        if (rst_n === 1'b1) rises_after_release++;
        if (rises_after_release == SynchronizerEdges) break;
        #200ps;
      end
    end
  end
endtask

// Shadow writes and reads back to back, with random idle cycles
task automatic dir_apb_traffic();
  logic [31:0] data;
  logic err;
  u_apb.idle_max = 2;
  while (dir_traffic_on) begin
    logic [15:0] addr = 16'h014C + 16'(4 * $urandom_range(15));
    case ($urandom_range(
        2
    ))
      0: u_apb.write(addr, $urandom(), 4'hF, err);
      1: u_apb.read(addr, data, err);
      default: u_apb.read(ADDR_CORE_LEVEL + 16'(4 * $urandom_range(31)), data, err);
    endcase
  end
  u_apb.idle_max = 0;
endtask

// Where rst_ni falls against the clock: 300 ps into the low phase or 400 ps
// into the high phase. A fall in the time step of a clock edge is avoided,
// because Verilator can miss a fall made by a process that the falling edge
// resumed, and then no flop of the design or of the testbench sees the
// reset before the next rising edge.
typedef enum int {
  DirResetLowPhase,
  DirResetHighPhase
} dir_reset_place_e;

function automatic string dir_reset_place_tag(input dir_reset_place_e place);
  return (place == DirResetLowPhase) ? "low_phase" : "high_phase";
endfunction

function automatic int dir_cores_below_max();
  int count = 0;
  for (int core = 0; core < NUM_CORES; core++) begin
    if (u_dut.core_rsp_o[core].throttle !== 4'd15) count++;
  end
  return count;
endfunction

// Reset of a number of cycles, released on a falling edge like reset_dut
task automatic dir_reset_placed(input dir_reset_place_e place, input int unsigned cycles,
                                output int below);
  if (place == DirResetLowPhase) begin
    @(negedge clk);
    #300ps;
  end else begin
    @(posedge clk);
    #400ps;
  end
  below = dir_cores_below_max();
  assert_reset();
  repeat (cycles) @(negedge clk);
  release_reset();
  repeat (3) @(posedge clk);
  dir_cycle0 = cycle;
endtask

task automatic dir_reset_in_traffic(input dir_reset_place_e place, input int reset_cycles,
                                  input string what);
  string why;
  string detail;
  int cycles_in_reset = 0;
  int bad = 0;
  int edge_bad = 0;
  int samples = 0;
  int first_access_wait = -1;
  int below = 0;
  string tag;
  logic first_access_err = 1'b1;
  logic [31:0] data;

  dir_record_start();
  fork
    dir_reset_placed(place, reset_cycles, below);
    dir_reset_watch(samples, bad, why);
    begin
      // The sampling on the rising edge this test first used, kept as a figure
      wait (rst_n === 1'b0);
      while (rst_n === 1'b0) begin
        @(posedge clk);
        if (rst_n === 1'b0 && !dir_outputs_fail_safe(detail)) edge_bad++;
        cycles_in_reset++;
      end
    end
    begin
      // A droop and an access in the first cycle after the internal reset
      // is released, which is the second edge after rst_ni rises
      wait (rst_n === 1'b0);
      dir_traffic_on = 1'b0;
      @(posedge rst_n);
      @(posedge clk);
      @(negedge clk);
      code_force[13] = 40;
      @(posedge clk);
      u_apb.idle_max = 0;
      u_apb.write(ADDR_DROOP_LEVEL, 32'd11, 4'hF, first_access_err);
      first_access_wait = u_apb.last_wait;
    end
  join
  tag = $sformatf("%s_%0d_cycles", dir_reset_place_tag(place), reset_cycles);
  measure({tag, "_cores_below_15_at_fall"}, real'(below), "cores");
  measure({tag, "_edge_samples_not_fail_safe"}, real'(edge_bad), "samples");
  test_check(bad == 0, $sformatf(
             "%s: outputs not fail-safe in %0d of %0d samples (first: %s)",
             what,
             bad,
             samples,
             why
             ));
  test_check(first_access_err === 1'b0 && first_access_wait == 0, $sformatf(
             "%s: first write after reset err %b with %0d wait states",
             what,
             first_access_err,
             first_access_wait
             ));
  dir_expect(ADDR_DROOP_LEVEL, 32'd11, {what, ": DROOP_LEVEL written in the first cycle"});
  dir_expect(ADDR_EST_OFFSET, 32'h0, {what, ": EST_OFFSET[0] after reset"});
  dir_expect(ADDR_LOCK, 32'h0, {what, ": LOCK after reset"});

  // The droop keeps its core stretched while its code stays low, and for
  // the hold of its last raise after that
  wait_cycles(400);
  code_force[13] = DirCodeHigh;
  wait_cycles(check_active.droop_hold + 20);
  dir_record_stop();
  begin
    int threshold = int'(check_active.droop_th2);
    int low = dir_first_below(13, threshold, 0);
    int last_low = low;
    int hold = int'(check_active.droop_hold);
    int run;

    test_check(low >= 0, $sformatf("%s: core 13 never saw its low code", what));
    for (int index = low; index < dir_rec_code.size(); index++) begin
      if (int'(dir_rec_code[index][13]) < threshold) last_low = index;
    end

    // No grant lowers a level before the first sequence after reset ends
    for (int index = low; index < low + 400 && index < dir_rec_throttle.size(); index++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        test_check(dir_rec_throttle[index][core] == 4'd15, $sformatf(
                   "%s: core %0d level %0d %0d cycles after reset, expected 15",
                   what,
                   core,
                   dir_rec_throttle[index][core],
                   index - low
                   ));
      end
    end

    // The last low code is registered one cycle later, and that raise
    // holds the stretch through the hold after it
    run = dir_stretch_run(13, low + 2);
    test_check(run == last_low - low + hold, $sformatf(
               "%s: core 13 stretched %0d cycles from two cycles after its first low code, expected %0d (codes low for %0d cycles, hold %0d)",
               what,
               run,
               last_low - low + hold,
               last_low - low + 1,
               hold
               ));
  end
endtask

task automatic test_dir_reset_mid_traffic();
  longint earliest;
  longint latest;

  set_watchdog(200000);
  dir_force_codes(DirCodeHigh);
  dir_set_workload(2);
  dir_reset(8);

  // Traffic, ramping levels and a held droop on core 2, then a reset in a
  // sequence, once for each placement against the clock
  for (int place = DirResetLowPhase; place <= DirResetHighPhase; place++) begin
    dir_reset_place_e where = dir_reset_place_e'(place);
    dir_find_boundary(earliest, latest);
    wait_cycles(3 * 512);
    code_force[2]  = 30;
    dir_traffic_on = 1'b1;
    fork
      dir_apb_traffic();
      begin
        wait_cycles(100 + $urandom_range(300));
        dir_reset_in_traffic(where, 5, $sformatf("reset in a sequence, %s", dir_reset_place_tag(
                             where)));
      end
    join
    code_force[2] = DirCodeHigh;
  end

  // A reset close to a boundary, one cycle long
  wait_cycles(4 * 512);
  dir_find_boundary(earliest, latest);
  wait_cycles(512 - int'(cycle - earliest) - 3);
  dir_traffic_on = 1'b1;
  fork
    dir_apb_traffic();
    begin
      wait_cycles(2);
      dir_reset_in_traffic(DirResetLowPhase, 1, "one-cycle reset at a boundary");
    end
  join
endtask
