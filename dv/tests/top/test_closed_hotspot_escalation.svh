// MONITOR ACCESS
localparam logic [15:0] MonIrqStatus = 16'h1000;
localparam logic [15:0] MonIrqEnable = 16'h1004;
localparam logic [15:0] MonLogStatus = 16'h1008;
localparam logic [15:0] MonLogPop = 16'h100C;
localparam logic [15:0] MonLogDataLo = 16'h1010;
localparam logic [15:0] MonCounterLo = 16'h1100;

// Pops every log entry and counts those with a given code and source
task automatic drain_log(input logic [7:0] code, input logic [7:0] source, inout int unsigned hits);
  logic [31:0] status;
  logic [31:0] entry;
  reg_read(MonLogStatus, status);
  repeat (int'(status[7:0])) begin
    reg_read(MonLogDataLo, entry);
    if (entry[31:24] == code && entry[23:16] == source) hits++;
    reg_write(MonLogPop, 32'h1);
  end
endtask

task automatic read_counter(input int unsigned index, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(MonCounterLo + 16'(8 * index), low);
  reg_read(MonCounterLo + 16'(8 * index) + 16'h4, high);
  value = {high, low};
endtask

// Two tenants with feasible minimums share hotspot 0 (cores 0 to 3), and both
// run above their minimums, so all four cores are flagged. Hotspot 0 carries
// 30 degrees of outside heat against a 70 C limit, so it stays over its limit
// with every flagged core at its guard level. The hotspot level must then
// escalate, log EV_HOTSPOT_GUARD for hotspot 0 and raise GUARD_BREAK, and it
// must not do so before the hotspot has run hot.
task automatic test_closed_hotspot_escalation();
  logic [31:0] status;
  int unsigned guard_entries;
  int unsigned first_window;

  set_watchdog(120_000);
  set_workloads(0, 3, WorkHeavy);
  set_workloads(4, 31, WorkLight);

  // SETUP
  write_plant_model(512);
  write_partition(0, 4, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 1, 16, 6.0, 0.0);
  write_partition(2, 2, 3, 16, 6.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  reg_write(REG_THERMAL_LIMIT, 70 * 16);
  reg_write(MonIrqEnable, 32'(1) << IRQ_GUARD_BREAK);
  wait_boundary();
  commit_or_fail();
  drain_log(EV_HOTSPOT_GUARD, 8'd0, guard_entries);
  test_check(guard_entries == 0, "guard event before the hotspot was heated");
  reg_write(MonIrqStatus, 32'hFFFF_FFFF);
  cluster_heat[0] = 30.0;

  // RUN
  first_window = 0;
  for (int window = 1; window <= 40 && first_window == 0; window++) begin
    wait_boundary();
    drain_log(EV_HOTSPOT_GUARD, 8'd0, guard_entries);
    if (guard_entries != 0) first_window = window;
  end
  reg_read(MonIrqStatus, status);

  measure("escalation_window", real'(first_window), "windows");
  measure("hotspot0_temp", cluster_temp[0], "C");
  test_check(first_window != 0, "no EV_HOTSPOT_GUARD entry for hotspot 0 within 40 windows");
  test_check(status[IRQ_GUARD_BREAK] === 1'b1, $sformatf(
             "GUARD_BREAK not set in IRQ_STATUS 0x%08h", status));
  test_check(irq === 1'b1, "irq_o low with GUARD_BREAK set and enabled");
  report_invariants();
endtask
