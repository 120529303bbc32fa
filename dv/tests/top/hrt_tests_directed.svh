// PORT RECORDER
// Every edge stores the values the DUT saw in the cycle that the edge ends,
// so entry t holds cycle t of the recording.
bit                                  dir_recording = 1'b0;
logic   [NUM_CORES-1:0][ CODE_W-1:0] dir_rec_code         [$];
logic   [NUM_CORES-1:0]              dir_rec_stretch      [$];
logic   [NUM_CORES-1:0][LEVEL_W-1:0] dir_rec_throttle     [$];
logic                                dir_rec_emergency    [$];
longint                              dir_rec_cycle        [$];

always @(posedge clk) begin
  if (dir_recording) begin
    logic [NUM_CORES-1:0][ CODE_W-1:0] codes;
    logic [NUM_CORES-1:0]              stretches;
    logic [NUM_CORES-1:0][LEVEL_W-1:0] levels;
    for (int core = 0; core < NUM_CORES; core++) begin
      codes[core] = core_req[core].code;
      stretches[core] = core_rsp[core].stretch;
      levels[core] = core_rsp[core].throttle;
    end
    dir_rec_code.push_back(codes);
    dir_rec_stretch.push_back(stretches);
    dir_rec_throttle.push_back(levels);
    dir_rec_emergency.push_back(emergency);
    dir_rec_cycle.push_back(cycle);
  end
end

function automatic void dir_record_start();
  dir_rec_code.delete();
  dir_rec_stretch.delete();
  dir_rec_throttle.delete();
  dir_rec_emergency.delete();
  dir_rec_cycle.delete();
  dir_recording = 1'b1;
endfunction

function automatic void dir_record_stop();
  dir_recording = 1'b0;
endfunction

// Entry of the recording that holds a given cycle
function automatic int dir_rec_index(input longint at_cycle);
  if (dir_rec_cycle.size() == 0) return -1;
  return int'(at_cycle - dir_rec_cycle[0]);
endfunction

// Cycle 0 is the first cycle after the internal reset is released, and
// with the reset interval the boundaries fall on multiples of 512 from it.
longint dir_cycle0 = 0;

task automatic dir_reset(input int unsigned cycles);
  reset_dut(cycles);
  dir_cycle0 = cycle;
endtask

function automatic longint dir_boundary(input int index);
  return dir_cycle0 + longint'(INTERVAL_MIN) * index;
endfunction

// Sets every core's sensor code, -1 gives the codes back to the plant
function automatic void dir_force_codes(input int code);
  for (int core = 0; core < NUM_CORES; core++) code_force[core] = code;
endfunction

`include "test_dir_regmap.svh"
`include "test_dir_regs.svh"
`include "test_dir_commit.svh"
`include "test_dir_commit_random.svh"
`include "test_dir_commit_deferral.svh"
`include "test_dir_droop.svh"
`include "test_dir_emergency.svh"
`include "test_dir_reset.svh"
`include "test_dir_reset_stages.svh"
`include "test_dir_irq.svh"
`include "test_dir_mon_common.svh"
`include "test_dir_mon_irq.svh"
`include "test_dir_mon_log.svh"
`include "test_dir_mon_energy.svh"
`include "test_dir_mon_residency.svh"
`include "test_dir_mon_read_walk.svh"
`include "test_dir_droop_model.svh"
`include "test_dir_rail_trip_stages.svh"
`include "test_dir_rail_trip_order.svh"
`include "test_dir_rail_trip_voltage.svh"
`include "test_dir_gate.svh"
`include "test_dir_leak_voltage.svh"
`include "test_dir_mon_errors.svh"
`include "test_dir_step_bound.svh"
`include "test_dir_mon_log_drops.svh"
`include "test_dir_mon_stretch_part.svh"
`include "test_dir_droop_charge_burst.svh"
`include "test_dir_blame_boundary.svh"

// TEST PROCESSES
// Each test runs in its own process, started by the dispatcher, so Verilator
// emits every test as a separate coroutine. Calling them all from the main
// process made one C++ function of close to a million lines.
int dir_selected = -1;
bit dir_finished = 1'b0;

initial begin : dir_reset_values_process
  wait (dir_selected == 0);
  test_dir_reset_values();
  dir_finished = 1'b1;
end

initial begin : dir_reg_rw_process
  wait (dir_selected == 1);
  test_dir_reg_rw();
  dir_finished = 1'b1;
end

initial begin : dir_pslverr_process
  wait (dir_selected == 2);
  test_dir_pslverr();
  dir_finished = 1'b1;
end

initial begin : dir_commit_process
  wait (dir_selected == 3);
  test_dir_commit();
  dir_finished = 1'b1;
end

initial begin : dir_stretch_latency_process
  wait (dir_selected == 4);
  test_dir_stretch_latency();
  dir_finished = 1'b1;
end

initial begin : dir_emergency_windows_process
  wait (dir_selected == 5);
  test_dir_emergency_windows();
  dir_finished = 1'b1;
end

initial begin : dir_watchdog_process
  wait (dir_selected == 6);
  test_dir_watchdog();
  dir_finished = 1'b1;
end

initial begin : dir_reset_mid_traffic_process
  wait (dir_selected == 7);
  test_dir_reset_mid_traffic();
  dir_finished = 1'b1;
end

initial begin : dir_irq_log_process
  wait (dir_selected == 8);
  test_dir_irq_log();
  dir_finished = 1'b1;
end

initial begin : dir_commit_random_process
  wait (dir_selected == 30);
  test_dir_commit_random();
  dir_finished = 1'b1;
end

initial begin : dir_reset_stages_process
  wait (dir_selected == 31);
  test_dir_reset_stages();
  dir_finished = 1'b1;
end

initial begin : dir_mon_energy_process
  wait (dir_selected == 9);
  test_dir_mon_energy();
  dir_finished = 1'b1;
end

initial begin : dir_mon_residency_process
  wait (dir_selected == 10);
  test_dir_mon_residency();
  dir_finished = 1'b1;
end

initial begin : dir_mon_log_process
  wait (dir_selected == 11);
  test_dir_mon_log();
  dir_finished = 1'b1;
end

initial begin : dir_mon_irq_process
  wait (dir_selected == 12);
  test_dir_mon_irq();
  dir_finished = 1'b1;
end

initial begin : dir_mon_read_walk_process
  wait (dir_selected == 13);
  test_dir_mon_read_walk();
  dir_finished = 1'b1;
end

initial begin : dir_rail_trip_stages_process
  wait (dir_selected == 14);
  test_dir_rail_trip_stages();
  dir_finished = 1'b1;
end

initial begin : dir_rail_trip_order_process
  wait (dir_selected == 43);
  test_dir_rail_trip_order();
  dir_finished = 1'b1;
end

initial begin : dir_rail_trip_voltage_process
  wait (dir_selected == 44);
  test_dir_rail_trip_voltage();
  dir_finished = 1'b1;
end

initial begin : dir_droop_model_process
  wait (dir_selected == 32);
  test_dir_droop_model();
  dir_finished = 1'b1;
end

initial begin : dir_gate_smoke_process
  wait (dir_selected == 33);
  test_dir_gate_smoke();
  dir_finished = 1'b1;
end

initial begin : dir_leak_voltage_process
  wait (dir_selected == 40);
  test_dir_leak_voltage();
  dir_finished = 1'b1;
end

initial begin : dir_mon_errors_process
  wait (dir_selected == 41);
  test_dir_mon_errors();
  dir_finished = 1'b1;
end

initial begin : dir_commit_deferral_process
  wait (dir_selected == 42);
  test_dir_commit_deferral();
  dir_finished = 1'b1;
end

initial begin : dir_step_bound_process
  wait (dir_selected == 60);
  test_dir_step_bound();
  dir_finished = 1'b1;
end

initial begin : dir_mon_log_drops_process
  wait (dir_selected == 61);
  test_dir_mon_log_drops();
  dir_finished = 1'b1;
end

initial begin : dir_mon_stretch_part_process
  wait (dir_selected == 62);
  test_dir_mon_stretch_part();
  dir_finished = 1'b1;
end

initial begin : dir_droop_charge_burst_process
  wait (dir_selected == 63);
  test_dir_droop_charge_burst();
  dir_finished = 1'b1;
end

initial begin : dir_blame_boundary_process
  wait (dir_selected == 64);
  test_dir_blame_boundary();
  dir_finished = 1'b1;
end

task automatic run_directed_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "dir_reset_values":      dir_selected = 0;
    "dir_reg_rw":            dir_selected = 1;
    "dir_pslverr":           dir_selected = 2;
    "dir_commit":            dir_selected = 3;
    "dir_stretch_latency":   dir_selected = 4;
    "dir_emergency_windows": dir_selected = 5;
    "dir_watchdog":          dir_selected = 6;
    "dir_reset_mid_traffic": dir_selected = 7;
    "dir_irq_log":           dir_selected = 8;
    "dir_commit_random":     dir_selected = 30;
    "dir_reset_stages":      dir_selected = 31;
    "dir_mon_energy":        dir_selected = 9;
    "dir_mon_residency":     dir_selected = 10;
    "dir_mon_log":           dir_selected = 11;
    "dir_mon_irq":           dir_selected = 12;
    "dir_mon_read_walk":     dir_selected = 13;
    "dir_droop_model":       dir_selected = 32;
    "dir_rail_trip_stages":  dir_selected = 14;
    "dir_rail_trip_order":   dir_selected = 43;
    "dir_rail_trip_voltage": dir_selected = 44;
    "dir_gate_smoke":        dir_selected = 33;
    "dir_leak_voltage":      dir_selected = 40;
    "dir_mon_errors":        dir_selected = 41;
    "dir_commit_deferral":   dir_selected = 42;
    "dir_step_bound":        dir_selected = 60;
    "dir_mon_log_drops":     dir_selected = 61;
    "dir_mon_stretch_part":  dir_selected = 62;
    "dir_droop_charge_burst": dir_selected = 63;
    "dir_blame_boundary":    dir_selected = 64;
    default:                 found = 1'b0;
  endcase
  if (found) wait (dir_finished);
endtask
