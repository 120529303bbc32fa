// WORKLOAD KINDS
localparam int WorkIdle = 0;
localparam int WorkLight = 1;
localparam int WorkHeavy = 2;
localparam int WorkVirus = 3;
localparam int WorkVector = 4;

// Watts per count per cycle of each event in the core plant, the weights
// the estimator is given.
localparam real PlantEventPower[NUM_EVENTS] = '{
    1.10,
    0.30,
    0.55,
    0.45,
    0.90,
    0.90,
    0.90,
    0.90,
    0.20,
    0.70,
    1.30,
    0.75,
    0.60,
    0.95,
    0.30,
    0.10
};

// SHARED SETUP
function automatic logic [31:0] watts(input real value);
  return 32'(int'(value * 256.0 + 0.5));
endfunction

function automatic void set_workloads(input int first, input int last, input int kind);
  for (int c = first; c <= last; c++) begin
    core_workload[c] = kind;
    core_rate[c] = -1.0;
  end
endfunction

// Estimator coefficients matched to the plant. A feature is the event's
// per-cycle rate times 0.12, and the weights are the plant's power per
// event times gain over 0.12. Gain must stay below 0.76 to keep every weight
// under 8. Events 1 and 2 carry offsets of an eighth of the interval, which
// makes their features negative on quiet cores, and the bias gives them back.
localparam real FeaturePerRate = 0.12;

task automatic write_estimator(input int unsigned interval, input real gain,
                               input real per_rate = FeaturePerRate);
  int unsigned scale;
  real         unit;
  scale = int'(per_rate * 16777216.0 / real'(interval) + 0.5);
  unit  = real'(scale) * real'(interval) / 16777216.0;
  reg_write(REG_INTERVAL, interval);
  reg_write(REG_RATE_SCALE, (16 * (1 << 20)) / (3 * interval));
  for (int e = 0; e < NUM_EVENTS; e++) begin
    int offset;
    offset = (e == 1 || e == 2) ? int'(interval / 8) : 0;
    reg_write(REG_EST_OFFSET + 16'(4 * e), offset);
    reg_write(REG_EST_SCALE + 16'(4 * e), scale);
    reg_write(REG_EST_WEIGHT + 16'(4 * e),
              32'(int'(PlantEventPower[e] * gain / unit * 4096.0 + 0.5)) & 32'hFFFF);
  end
  reg_write(REG_EST_BIAS,
            32'(int'((0.25 + gain * (PlantEventPower[1] + PlantEventPower[2]) / 8.0)
                                   * 4096.0 + 0.5)) & 32'hFF_FFFF);
endtask

// Leakage table sampled from the plant's leakage law. Voltage breakpoints
// are 0.760 V apart by 32 codes, temperature breakpoints 40 C apart by 8 C.
task automatic write_leakage();
  reg_write(REG_LEAK_V_BASE, 1556);
  reg_write(REG_LEAK_V_SHIFT, 5);
  reg_write(REG_LEAK_T_BASE, 640);
  reg_write(REG_LEAK_T_SHIFT, 7);
  for (int t = 0; t < LEAK_POINTS; t++) begin
    for (int v = 0; v < LEAK_POINTS; v++) begin
      real volts;
      real degrees;
      real leak;
      volts = real'(1556 + 32 * v) / 2048.0;
      degrees = real'(640 + 128 * t) / 16.0;
      leak = 0.6 * (volts / 0.85) ** 3 * $exp(0.02 * (degrees - 60.0));
      reg_write(REG_LEAK_TABLE + 16'(4 * (LEAK_POINTS * t + v)), watts(leak));
    end
  end
endtask

task automatic write_partition(input int part, input int first, input int last, input int weight,
                               input real minimum, input real cap, input int stride = 1);
  for (int c = first; c <= last; c += stride) reg_write(REG_CORE_PART + 16'(4 * c), part);
  reg_write(REG_PART_WEIGHT + 16'(4 * part), weight);
  reg_write(REG_PART_MIN + 16'(4 * part), watts(minimum));
  reg_write(REG_PART_CAP + 16'(4 * part), (cap <= 0.0) ? 32'hFFFFF : watts(cap));
endtask

task automatic write_limits(input real pl1, input real pl2);
  reg_write(REG_PL1_LIMIT, watts(pl1));
  reg_write(REG_PL2_LIMIT, watts(pl2));
endtask

task automatic write_plant_model(input int unsigned interval);
  write_estimator(interval, 0.7);
  write_leakage();
endtask

// Shares the per-test reporting of the issue-rate invariant.
task automatic report_invariants();
  measure("issue_rise_max", issue_rise_max, "sixteenths");
  measure("issue_windows", real'(issue_windows), "windows");
  test_check(issue_windows > 0, "issue-rate invariant never evaluated");
  test_check(issue_violations == 0, $sformatf(
             "issue rate rose by more than the step in %0d windows", issue_violations));
  test_check(level_drop_violations == 0, $sformatf(
             "%0d output level falls away from grant application", level_drop_violations));
endtask

// Event log and interrupt status
localparam logic [15:0] REG_IRQ_STATUS = 16'h1000;
localparam logic [15:0] REG_LOG_STATUS = 16'h1008;
localparam logic [15:0] REG_LOG_POP = 16'h100C;
localparam logic [15:0] REG_LOG_DATA_LO = 16'h1010;

// Pops up to a number of log entries and adds those with a code, and with a
// source unless the source is negative, to a count
task automatic closed_log_count(input logic [7:0] code, input int source, input int unsigned most,
                                inout int unsigned found);
  logic [31:0] status;
  logic [31:0] entry;
  reg_read(REG_LOG_STATUS, status);
  repeat ((status[7:0] < most) ? status[7:0] : most) begin
    reg_read(REG_LOG_DATA_LO, entry);
    if (entry[31:24] == code && (source < 0 || int'(entry[23:16]) == source)) found++;
    reg_write(REG_LOG_POP, 32'h1);
  end
endtask

`include "hrt_closed_stagex.svh"
`include "test_closed_main_path.svh"
`include "test_closed_limit_step.svh"
`include "test_closed_rail_limit.svh"
`include "test_closed_rail_step.svh"
`include "test_closed_rail_mix.svh"
`include "test_closed_rail_repeat.svh"
`include "test_closed_virus_neighbor.svh"
`include "test_closed_wake_all.svh"
`include "test_closed_partition_delete.svh"
`include "test_closed_interval_commit.svh"
`include "test_closed_dropout.svh"
`include "test_closed_droop_in_throttle.svh"
`include "test_closed_counter_wrap.svh"
`include "test_closed_hotspot_escalation.svh"
`include "test_closed_rail_min_commit.svh"
`include "test_closed_blame_mix.svh"
`include "test_closed_calibration.svh"
`include "test_closed_min_scaled.svh"
`include "test_closed_thermal.svh"
`include "test_closed_pstate.svh"
`include "test_closed_pstate_step.svh"
`include "test_closed_share_clamps.svh"
`include "test_closed_load_step.svh"
`include "test_closed_rail_guard.svh"
`include "test_closed_hotspot_order.svh"
`include "test_closed_demand_rate.svh"
`include "hrt_closed_fill.svh"
`include "test_closed_wake_idle.svh"
`include "test_closed_held_core.svh"
`include "test_closed_rate_growth.svh"
`include "test_closed_dip_invariant.svh"
`include "test_closed_min_step.svh"
`include "test_closed_headroom_zero.svh"
`include "test_closed_mix_step.svh"
`include "test_closed_mix_step_down.svh"
`include "test_closed_part_step.svh"
`include "test_closed_pstate_split.svh"
`include "test_closed_mix_start.svh"
`include "test_closed_mix_step_pstate.svh"

// TEST PROCESSES
// Each test runs in a process of its own. Called from one task, every test
// would be inlined into a single C++ function too large to compile.
int closed_selected = -1;
bit closed_finished = 1'b0;

initial begin : closed_main_path_process
  wait (closed_selected == 0);
  test_closed_main_path();
  closed_finished = 1'b1;
end

initial begin : closed_limit_step_process
  wait (closed_selected == 1);
  test_closed_limit_step();
  closed_finished = 1'b1;
end

initial begin : closed_rail_limit_process
  wait (closed_selected == 2);
  test_closed_rail_limit();
  closed_finished = 1'b1;
end

initial begin : closed_virus_neighbor_process
  wait (closed_selected == 3);
  test_closed_virus_neighbor();
  closed_finished = 1'b1;
end

initial begin : closed_wake_all_process
  wait (closed_selected == 4);
  test_closed_wake_all();
  closed_finished = 1'b1;
end

initial begin : closed_partition_delete_process
  wait (closed_selected == 5);
  test_closed_partition_delete();
  closed_finished = 1'b1;
end

initial begin : closed_interval_commit_process
  wait (closed_selected == 6);
  test_closed_interval_commit();
  closed_finished = 1'b1;
end

initial begin : closed_dropout_process
  wait (closed_selected == 7);
  test_closed_dropout();
  closed_finished = 1'b1;
end

initial begin : closed_droop_in_throttle_process
  wait (closed_selected == 8);
  test_closed_droop_in_throttle();
  closed_finished = 1'b1;
end

initial begin : closed_counter_wrap_process
  wait (closed_selected == 9);
  test_closed_counter_wrap();
  closed_finished = 1'b1;
end

initial begin : closed_hotspot_escalation_process
  wait (closed_selected == 10);
  test_closed_hotspot_escalation();
  closed_finished = 1'b1;
end

initial begin : closed_rail_min_commit_process
  wait (closed_selected == 11);
  test_closed_rail_min_commit();
  closed_finished = 1'b1;
end

initial begin : closed_blame_mix_process
  wait (closed_selected == 12);
  test_closed_blame_mix();
  closed_finished = 1'b1;
end

initial begin : closed_rail_step_process
  wait (closed_selected == 13);
  test_closed_rail_step();
  closed_finished = 1'b1;
end

initial begin : closed_rail_mix_process
  wait (closed_selected == 14);
  test_closed_rail_mix();
  closed_finished = 1'b1;
end

initial begin : closed_rail_repeat_process
  wait (closed_selected == 15);
  test_closed_rail_repeat();
  closed_finished = 1'b1;
end

initial begin : closed_calibration_process
  wait (closed_selected == 17);
  test_closed_calibration();
  closed_finished = 1'b1;
end

initial begin : closed_min_scaled_process
  wait (closed_selected == 18);
  test_closed_min_scaled();
  closed_finished = 1'b1;
end

initial begin : closed_thermal_process
  wait (closed_selected == 19);
  test_closed_thermal();
  closed_finished = 1'b1;
end

initial begin : closed_pstate_process
  wait (closed_selected == 20);
  test_closed_pstate();
  closed_finished = 1'b1;
end

initial begin : closed_pstate_ack_grant_process
  wait (closed_selected == 23);
  test_closed_pstate_ack_grant();
  closed_finished = 1'b1;
end

initial begin : closed_pstate_grant_after_up_process
  wait (closed_selected == 24);
  test_closed_pstate_grant_after_up();
  closed_finished = 1'b1;
end

initial begin : closed_pstate_up_levels_process
  wait (closed_selected == 25);
  test_closed_pstate_up_levels();
  closed_finished = 1'b1;
end

initial begin : closed_share_clamps_process
  wait (closed_selected == 21);
  test_closed_share_clamps();
  closed_finished = 1'b1;
end

initial begin : closed_hotspot_order_process
  wait (closed_selected == 26);
  test_closed_hotspot_order();
  closed_finished = 1'b1;
end

initial begin : closed_rate_budget_step_process
  wait (closed_selected == 27);
  test_closed_rate_budget_step();
  closed_finished = 1'b1;
end

initial begin : closed_rate_thermal_process
  wait (closed_selected == 28);
  test_closed_rate_thermal();
  closed_finished = 1'b1;
end

initial begin : closed_rate_rail_cut_process
  wait (closed_selected == 29);
  test_closed_rate_rail_cut();
  closed_finished = 1'b1;
end

initial begin : closed_load_step_process
  wait (closed_selected == 22);
  test_closed_load_step();
  closed_finished = 1'b1;
end

initial begin : closed_wake_idle_process
  wait (closed_selected == 60);
  test_closed_wake_idle();
  closed_finished = 1'b1;
end

initial begin : closed_held_core_process
  wait (closed_selected == 61);
  test_closed_held_core();
  closed_finished = 1'b1;
end

initial begin : closed_rate_growth_process
  wait (closed_selected == 62);
  test_closed_rate_growth();
  closed_finished = 1'b1;
end

initial begin : closed_dip_invariant_process
  wait (closed_selected == 63);
  test_closed_dip_invariant();
  closed_finished = 1'b1;
end

initial begin : closed_min_step_process
  wait (closed_selected == 64);
  test_closed_min_step();
  closed_finished = 1'b1;
end

initial begin : closed_headroom_zero_process
  wait (closed_selected == 65);
  test_closed_headroom_zero();
  closed_finished = 1'b1;
end

initial begin : closed_mix_step_process
  wait (closed_selected == 66);
  test_closed_mix_step();
  closed_finished = 1'b1;
end

initial begin : closed_pstate_split_process
  wait (closed_selected == 67);
  test_closed_pstate_split();
  closed_finished = 1'b1;
end

initial begin : closed_mix_step_down_process
  wait (closed_selected == 68);
  test_closed_mix_step_down();
  closed_finished = 1'b1;
end

initial begin : closed_part_step_process
  wait (closed_selected == 69);
  test_closed_part_step();
  closed_finished = 1'b1;
end

initial begin : closed_mix_start_process
  wait (closed_selected == 70);
  test_closed_mix_start();
  closed_finished = 1'b1;
end

initial begin : closed_mix_step_pstate_process
  wait (closed_selected == 71);
  test_closed_mix_step_pstate();
  closed_finished = 1'b1;
end

task automatic run_closed_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "closed_main_path":          closed_selected = 0;
    "closed_limit_step":         closed_selected = 1;
    "closed_rail_limit":         closed_selected = 2;
    "closed_virus_neighbor":     closed_selected = 3;
    "closed_wake_all":           closed_selected = 4;
    "closed_partition_delete":   closed_selected = 5;
    "closed_interval_commit":    closed_selected = 6;
    "closed_dropout":            closed_selected = 7;
    "closed_droop_in_throttle":  closed_selected = 8;
    "closed_counter_wrap":       closed_selected = 9;
    "closed_hotspot_escalation": closed_selected = 10;
    "closed_rail_min_commit":    closed_selected = 11;
    "closed_blame_mix":          closed_selected = 12;
    "closed_rail_step":          closed_selected = 13;
    "closed_rail_mix":           closed_selected = 14;
    "closed_rail_repeat":        closed_selected = 15;
    "closed_calibration":        closed_selected = 17;
    "closed_min_scaled":         closed_selected = 18;
    "closed_thermal":            closed_selected = 19;
    "closed_pstate":             closed_selected = 20;
    "closed_share_clamps":       closed_selected = 21;
    "closed_load_step":          closed_selected = 22;
    "closed_pstate_ack_grant":   closed_selected = 23;
    "closed_pstate_grant_after_up": closed_selected = 24;
    "closed_pstate_up_levels":   closed_selected = 25;
    "closed_hotspot_order":      closed_selected = 26;
    "closed_rate_budget_step":   closed_selected = 27;
    "closed_rate_thermal":       closed_selected = 28;
    "closed_rate_rail_cut":      closed_selected = 29;
    "closed_wake_idle":          closed_selected = 60;
    "closed_held_core":          closed_selected = 61;
    "closed_rate_growth":        closed_selected = 62;
    "closed_dip_invariant":      closed_selected = 63;
    "closed_min_step":           closed_selected = 64;
    "closed_headroom_zero":      closed_selected = 65;
    "closed_mix_step":           closed_selected = 66;
    "closed_pstate_split":       closed_selected = 67;
    "closed_mix_step_down":      closed_selected = 68;
    "closed_part_step":          closed_selected = 69;
    "closed_mix_start":          closed_selected = 70;
    "closed_mix_step_pstate":    closed_selected = 71;
    default: found = 1'b0;
  endcase
  if (!found) begin
    run_rail_test(name, found);
    return;
  end
  stagex_run = 1'b1;
  fork
    stagex_monitor();
  join_none
  wait (closed_finished);
  stagex_run = 1'b0;
  stagex_report();
endtask
