// Rail 1 stops sending samples in the middle of a window for three
// intervals while PL1 binds. The rail must be flagged as dropped out after
// DROPOUT_TIMEOUT (192 cycles), its calibration and budget must hold, the
// package must stay within 5% of PL1, and two good samples must clear the
// flag.
task automatic test_closed_dropout();
  logic [31:0] flags;
  logic [31:0] gain_before;
  logic [31:0] offset_before;
  logic [31:0] budget_before;
  logic [31:0] value;
  real         limit;
  real         worst;

  set_watchdog(80_000);
  set_workloads(0, 31, WorkHeavy);
  limit = 100.0;

  // SETUP
  write_plant_model(512);
  write_limits(limit, 130.0);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 20; window++) wait_boundary();

  reg_read(REG_FLAGS, flags);
  test_check(flags[1] == 1'b0, "rail 1 flagged as dropped out before the dropout");
  wait_until_cycle(boundary_cycle + 250);
  reg_read(REG_CAL_GAIN + 16'(4 * 1), gain_before);
  reg_read(REG_CAL_OFFSET + 16'(4 * 1), offset_before);

  // DROPOUT
  // The rail budget is taken once no sample can still arrive.
  rail_dropout[1] = 1'b1;
  wait_cycles(72);
  reg_read(REG_RAIL_BUDGET + 16'(4 * 1), budget_before);
  wait_cycles(192);
  reg_read(REG_FLAGS, flags);
  test_check(flags[1] == 1'b1, "rail 1 not flagged after the dropout timeout");
  worst = 0.0;
  for (int window = 0; window < 3; window++) begin
    wait_boundary();
    if (window_plant_power > worst) worst = window_plant_power;
    wait_until_cycle(boundary_cycle + AllocReadDelay);
    reg_read(REG_CAL_GAIN + 16'(4 * 1), value);
    test_check(value == gain_before, "rail 1 calibration gain moved during the dropout");
    reg_read(REG_CAL_OFFSET + 16'(4 * 1), value);
    test_check(value == offset_before, "rail 1 calibration offset moved during the dropout");
    reg_read(REG_RAIL_BUDGET + 16'(4 * 1), value);
    test_check(value == budget_before, "rail 1 budget moved during the dropout");
    reg_read(REG_FLAGS, flags);
    test_check(flags[1] == 1'b1, "rail 1 flag cleared during the dropout");
  end

  // RECOVERY
  rail_dropout[1] = 1'b0;
  wait_cycles(3 * 64 + 16);
  reg_read(REG_FLAGS, flags);
  test_check(flags[1] == 1'b0, "rail 1 still flagged after two good samples");
  for (int window = 0; window < 4; window++) begin
    wait_boundary();
    if (window_plant_power > worst) worst = window_plant_power;
  end

  // Package power is taken from the plant, because rail 1 sends nothing
  measure("package_power_max", worst, "W");
  test_check(worst <= 1.05 * limit, $sformatf(
             "package power %0.2f W over PL1 %0.1f W by more than 5%%", worst, limit));
  report_invariants();
endtask
