// Rail 0 switches between integer and vector code every three intervals,
// so its trip fires again and again. After each trip the rail runs under
// its setpoint while the allocation may still report a rail cut. The rail
// budget must stay within the bound of the specification: at most the
// rail power of the sample that updated it plus RAIL_RISE. Only rail 0 runs
// near its limit, so a RAIL_TRIP status bit is taken as a trip of rail 0, and
// every one of the six vector blocks must trip.
localparam int unsigned RepeatTripBlocks = 6;

real repeat_power_history[4];

always @(posedge clk) begin
  if (vr[0].valid) begin
    for (int k = 3; k > 0; k--) repeat_power_history[k] = repeat_power_history[k-1];
    repeat_power_history[0] = real'(vr[0].current) * real'(vr[0].voltage) / 131072.0;
  end
end

task automatic test_closed_rail_repeat();
  int unsigned worst;
  real         rise;
  real         budget_max;
  real         excess_max;
  int unsigned reads;
  int unsigned trip_windows;
  int unsigned trip_blocks;
  bit          block_tripped;
  logic [31:0] status;

  set_watchdog(120_000);
  set_workloads(0, 7, WorkHeavy);
  set_workloads(8, 31, WorkLight);
  for (int c = 0; c < CORES_PER_RAIL; c++) core_rate[c] = MixRate;
  rise = 24.0;

  // SETUP
  write_plant_model(512);
  write_rail_guard(10.0, rise);
  reg_write(REG_RAIL_CURRENT_LIMIT, 100 * 64);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 12; window++) wait_boundary();
  clear_rail_overruns();

  // RUN
  budget_max = 0.0;
  excess_max = -1.0e9;
  reads = 0;
  trip_windows = 0;
  trip_blocks = 0;
  block_tripped = 1'b0;
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAIL_TRIP);
  for (int window = 0; window < 36; window++) begin
    if (window % 3 == 0) begin
      for (int c = 0; c < CORES_PER_RAIL; c++) begin
        core_workload[c] = ((window / 3) % 2 == 0) ? WorkVector : WorkHeavy;
      end
      block_tripped = 1'b0;
    end
    wait_boundary();

    // Trips of the window just closed
    reg_read(REG_IRQ_STATUS, status);
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAIL_TRIP);
    if (status[IRQ_RAIL_TRIP]) begin
      trip_windows++;
      if (!block_tripped && (window / 3) % 2 == 0) trip_blocks++;
      block_tripped = 1'b1;
    end

    for (int k = 0; k < 4; k++) begin
      logic [31:0] budget_code;
      real         budget;
      real         reach;
      wait_until_cycle(boundary_cycle + 60 + 110 * k);
      reg_read(REG_RAIL_BUDGET, budget_code);
      budget = real'(budget_code[POWER_W-1:0]) * POWER_LSB;
      reach = 0.0;
      for (int h = 0; h < 4; h++) if (repeat_power_history[h] > reach) reach = repeat_power_history[h];
      reach += rise;
      if (budget > budget_max) budget_max = budget;
      if (budget - reach > excess_max) excess_max = budget - reach;
      reads++;
      test_check(budget <= reach + 2.0 * POWER_LSB, $sformatf(
                 "window %0d rail 0 budget %0.3f W above rail power plus rise %0.3f W",
                 boundary_index, budget, reach));
    end
  end

  worst = report_rail_runs();
  measure("rail0_budget_max", budget_max, "W");
  measure("rail0_budget_over_bound_max", excess_max, "W");
  measure("trip_windows", real'(trip_windows), "windows");
  measure("vector_blocks_tripped", real'(trip_blocks), "blocks");
  test_check(reads == 144, "rail budget reads missing");
  test_check(trip_blocks >= RepeatTripBlocks, $sformatf(
             "rail 0 tripped in %0d of the vector blocks, %0d needed", trip_blocks,
             RepeatTripBlocks));
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
