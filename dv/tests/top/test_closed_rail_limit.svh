// RAIL GUARD SETUP
// The rail model is programmed from the plant's documented figures: the
// rail rings at 2,000 cycles with a damping ratio of 0.3, and every core
// draws the event powers of PlantEventPower plus 0.6 W of leakage at 0.85 V.
localparam real PlantRingCycles = 2000.0;
localparam real PlantDamping = 0.3;
localparam real PlantVoltage = 0.85;
localparam real PlantLeakage = 0.6;

// Blame weights are the event powers times BlameScale, which keeps the
// largest (1.3 W) at 15.
localparam real BlameScale = 11.5;
localparam int unsigned RailFrameCycles = 32;
localparam int unsigned RailAheadShift = 2;

function automatic logic [31:0] rail_coef(input real value);
  return 32'(int'(value * 65536.0 + 0.5));
endfunction

task automatic write_rail_guard(input real margin_amps, input real rise_watts);
  real omega;
  real step;
  real ahead;
  omega = 2.0 * 3.14159265358979 / PlantRingCycles;
  step  = omega * real'(RailFrameCycles);
  ahead = step * real'(1 << RailAheadShift);
  for (int e = 0; e < NUM_EVENTS; e++) begin
    reg_write(REG_BLAME_WEIGHT + 16'(4 * e), 32'(int'(PlantEventPower[e] * BlameScale + 0.5)));
  end
  reg_write(REG_RAIL_MODEL_A, rail_coef(step * step));
  reg_write(REG_RAIL_MODEL_B, rail_coef(2.0 * PlantDamping * step));
  reg_write(REG_RAIL_AHEAD_A, rail_coef(ahead * ahead));
  reg_write(REG_RAIL_AHEAD_B, rail_coef(2.0 * PlantDamping * ahead));
  reg_write(REG_RAIL_AHEAD_SHIFT, RailAheadShift);
  // Current codes per activity unit in UQ8.8, and the leakage of 8 cores
  reg_write(REG_RAIL_LOAD_GAIN, 32'(int'(256.0 * 64.0 / (BlameScale * PlantVoltage) + 0.5)));
  reg_write(REG_RAIL_LOAD_OFFSET,
            32'(int'(64.0 * real'(CORES_PER_RAIL) * PlantLeakage / PlantVoltage + 0.5)));
  reg_write(REG_RAIL_CORRECT_SHIFT, 1);
  reg_write(REG_RAIL_BIAS_SHIFT, 3);
  reg_write(REG_RAIL_MARGIN, 32'(int'(margin_amps * 64.0 + 0.5)));
  reg_write(REG_RAIL_RISE, watts(rise_watts));
endtask

// One line per call with every rail's budget and power and the levels,
// demand and budget of the first core of each rail, read 300 cycles after
// the last boundary.
task automatic print_rail_state();
  logic [31:0] budget[NUM_RAILS];
  logic [31:0] power[NUM_RAILS];
  logic [31:0] level[NUM_RAILS];
  logic [31:0] demand[NUM_RAILS];
  logic [31:0] core_budget[NUM_RAILS];
  string       line;
  wait_until_cycle(boundary_cycle + AllocReadDelay);
  line = $sformatf("RAILS %s window %0d", test_name, boundary_index);
  for (int r = 0; r < NUM_RAILS; r++) begin
    reg_read(REG_RAIL_BUDGET + 16'(4 * r), budget[r]);
    reg_read(REG_RAIL_POWER + 16'(4 * r), power[r]);
    reg_read(REG_CORE_LEVEL + 16'(4 * CORES_PER_RAIL * r), level[r]);
    reg_read(REG_CORE_DEMAND + 16'(4 * CORES_PER_RAIL * r), demand[r]);
    reg_read(REG_CORE_BUDGET + 16'(4 * CORES_PER_RAIL * r), core_budget[r]);
    line = {line, $sformatf(" | rail %0d budget %0.1f power %0.1f level %03h demand %0.2f core %0.2f",
                            r, real'(budget[r][POWER_W-1:0]) * POWER_LSB,
                            real'(power[r][POWER_W-1:0]) * POWER_LSB, level[r][11:0],
                            real'(demand[r][POWER_W-1:0]) * POWER_LSB,
                            real'(core_budget[r][POWER_W-1:0]) * POWER_LSB)};
  end
  $display("%s", line);
endtask

// Prints the worst over-limit run of every rail and returns the largest.
function automatic int unsigned report_rail_runs();
  int unsigned worst;
  worst = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    measure($sformatf("rail%0d_over_run_max", r), real'(rail_over_run_max[r]), "samples");
    measure($sformatf("rail%0d_over_samples", r), real'(rail_over_samples[r]), "samples");
    measure($sformatf("rail%0d_power", r), window_rail_power[r], "W");
    if (rail_over_run_max[r] > worst) worst = rail_over_run_max[r];
  end
  return worst;
endfunction

// Rail 0 runs a power virus against a current limit far below its draw,
// the other rails run heavy work under limits they do not reach. No rail
// may stay over its limit for more than 2 consecutive samples.
task automatic test_closed_rail_limit();
  int unsigned worst;

  set_watchdog(80_000);
  set_workloads(0, 7, WorkVirus);
  set_workloads(8, 31, WorkHeavy);

  // SETUP
  write_plant_model(512);
  write_rail_guard(5.0, 24.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, 50 * 64);
  for (int r = 1; r < NUM_RAILS; r++) reg_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * r), 120 * 64);
  wait_boundary();
  commit_or_fail();
  clear_rail_overruns();

  // RUN
  for (int window = 0; window < 30; window++) begin
    wait_boundary();
    print_rail_state();
  end

  worst = report_rail_runs();
  test_check(rail_samples[0] > 200, "too few rail 0 samples");
  test_check(window_rail_power[0] > 0.5 * 50.0 * 0.8,
             "rail 0 stayed below half its limit, so the limit was never exercised");
  test_check(worst <= 2, $sformatf("a rail stayed over its current limit for %0d samples", worst));
  report_invariants();
endtask
