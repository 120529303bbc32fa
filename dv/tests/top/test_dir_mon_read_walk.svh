// READS DURING THE WALK
// Counter and log reads run back to back from before each walk to after
// it, and the hook fails any read above its wait-state bound. With a
// 4,096-cycle interval and a bias of 1,953.125 W every core's estimate is
// 500,000 LSB, so each window adds 2,048,000,000 to a core's energy and
// 32 times that to partition 0. The high halves then move during walks,
// and each pair of halves must belong to the value before the walk's
// charge or after it.
localparam int unsigned MonWalkInterval = 4096;
localparam int MonWalkBias = 8000000;
localparam int unsigned MonWalkWindows = 4;

task automatic mon_wait_stats(input int first, input logic [15:0] low, input logic [15:0] high,
                              input bit low_halves, inout int unsigned least,
                              inout int unsigned most, inout int unsigned count);
  for (int index = first; index < mon_apb_done.size(); index++) begin
    mon_apb_t seen;
    seen = mon_apb_done[index];
    if (seen.write || seen.addr < low || seen.addr > high) continue;
    if (low_halves && seen.addr[2]) continue;
    if (seen.waits < least) least = seen.waits;
    if (seen.waits > most) most = seen.waits;
    count++;
  end
endtask

task automatic test_dir_mon_read_walk();
  ref_mon_energy model;
  int unsigned estimate[NUM_CORES];
  int unsigned window_map[NUM_CORES];
  int unsigned expected;
  longint unsigned value;
  longint low;
  longint high;
  longint boundary;
  int unsigned counter_least = '1;
  int unsigned counter_most = 0;
  int unsigned counter_reads = 0;
  int unsigned log_least = '1;
  int unsigned log_most = 0;
  int unsigned log_reads = 0;
  int unsigned pairs_new = 0;
  int unsigned pairs_old = 0;
  int cores[$];
  int first;

  set_watchdog(120000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  model = new();

  // A counter read at once after reset waits for the clearing walk
  mon_counter(CNT_PART_ENERGY, value);
  test_check(value == 0, $sformatf("counter %0d reads %0d after reset", CNT_PART_ENERGY, value));
  @(negedge clk);
  measure("clearing_walk_read_waits", real'(mon_apb_done[mon_apb_done.size()-2].waits), "cycles");

  dir_write(REG_INTERVAL, MonWalkInterval);
  dir_write(REG_RATE_SCALE, (16 * (1 << 20)) / (3 * MonWalkInterval));
  dir_write(REG_EST_BIAS, MonWalkBias);
  mon_commit_bracket(low, high);
  boundary = high - 1;
  expected = ref_bias_estimate(MonWalkBias, 0);
  foreach (estimate[c]) begin
    estimate[c] = expected;
    window_map[c] = 0;
  end

  // Log entries for the LOG_DATA_LO reads
  mon_all_cores(cores);
  mon_dip(cores, 30, 3);

  for (int window = 1; window <= int'(MonWalkWindows); window++) begin
    longint unsigned charged_before[CNT_LEVEL];
    longint unsigned charged_after[CNT_LEVEL];
    bit moved[CNT_LEVEL];
    int unsigned index;
    string what;

    what = $sformatf("window %0d", window);
    boundary += longint'(MonWalkInterval);
    for (int i = 0; i < int'(CNT_LEVEL); i++) begin
      charged_before[i] = model.counter(i);
      moved[i] = 1'b0;
    end
    model.charge(estimate, MonWalkInterval, window_map);
    for (int i = 0; i < int'(CNT_LEVEL); i++) charged_after[i] = model.counter(i);

    // Pairs read through the walk, each the old value or the new one
    mon_until(boundary + 40);
    first = mon_apb_done.size();
    index = 0;
    while (mon_cycle() < boundary + longint'(WALK_START + WALK_CYCLES) + 60) begin
      logic [31:0] data;
      mon_counter(index, value);
      if (value == charged_after[index]) begin
        moved[index] = 1'b1;
        pairs_new++;
      end else begin
        test_check(value == charged_before[index] && !moved[index], $sformatf(
                   "%s: counter %0d reads 0x%016h, before the walk 0x%016h, after 0x%016h",
                   what, index, value, charged_before[index], charged_after[index]));
        pairs_old++;
      end
      if (index % 4 == 3) begin
        dir_read(REG_LOG_DATA_LO, data);
        dir_read(REG_LOG_DATA_HI, data);
      end
      index = (index + 1) % CNT_LEVEL;
      @(negedge clk);
    end
    mon_wait_stats(first, REG_COUNTER, REG_COUNTER + 16'(8 * NUM_COUNTERS), 1'b1, counter_least,
                   counter_most, counter_reads);
    mon_wait_stats(first, REG_LOG_DATA_LO, REG_LOG_DATA_LO, 1'b0, log_least, log_most, log_reads);

    // Every counter holds the new value after the walk, and the estimates
    // charged are those of the specification
    for (int i = 0; i < int'(CNT_LEVEL); i++) begin
      mon_counter(i, value);
      test_check(value == charged_after[i], $sformatf(
                 "%s: counter %0d reads 0x%016h after the walk, model 0x%016h", what, i, value,
                 charged_after[i]));
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      dir_expect(REG_CORE_ESTIMATE + 16'(4 * c), expected, $sformatf(
                 "%s: CORE_ESTIMATE of core %0d from the bias", what, c));
    end
  end

  // The high half comes from the last low read of any counter
  begin
    logic [31:0] data;
    dir_read(ref_counter_lo(CNT_PART_ENERGY), data);
    dir_read(ref_counter_lo(0), data);
    dir_expect(ref_counter_hi(CNT_PART_ENERGY), 32'(model.counter(0) >> 32),
               "COUNTER_HI after a low read of another counter");
  end

  measure("counter_lo_waits_min", real'(counter_least), "cycles");
  measure("counter_lo_waits_max", real'(counter_most), "cycles");
  measure("counter_lo_reads", real'(counter_reads), "reads");
  measure("log_data_lo_waits_min", real'(log_least), "cycles");
  measure("log_data_lo_waits_max", real'(log_most), "cycles");
  measure("pairs_before_charge", real'(pairs_old), "reads");
  measure("pairs_after_charge", real'(pairs_new), "reads");
  test_check(pairs_old > 0 && pairs_new > 0, "no read fell on both sides of a walk");
endtask
