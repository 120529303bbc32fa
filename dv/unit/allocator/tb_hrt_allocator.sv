module tb_hrt_allocator;
  import hrt_pkg::*;

  localparam real Lsb = 256.0;  // power LSBs per watt
  localparam int unsigned Watchdog = 1000;
  localparam int unsigned RandomRuns = 250;

  // DUT SIGNALS
  logic                            clk;
  logic                            rst_n;
  hrt_cfg_t                        cfg;
  hrt_seq_t                        seq;
  hrt_core_est_t   [NUM_CORES-1:0] est;
  power_t                          package_budget;
  power_t          [NUM_RAILS-1:0] rail_budget;
  hrt_core_alloc_t [NUM_CORES-1:0] core_alloc;
  power_t          [NUM_PARTS-1:0] share;
  logic            [NUM_RAILS-1:0] rail_limited;
  logic                            min_scaled;
  logic                            min_scaled_flag;
  logic                            done;

  hrt_allocator #(
      .cfg_t(hrt_partition_cfg_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg.partition),
      .seq_i            (seq),
      .est_i            (est),
      .package_budget_i (package_budget),
      .rail_budget_i    (rail_budget),
      .core_alloc_o     (core_alloc),
      .share_o          (share),
      .rail_limited_o   (rail_limited),
      .min_scaled_o     (min_scaled),
      .min_scaled_flag_o(min_scaled_flag),
      .done_o           (done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS STATE
  int unsigned demand          [NUM_CORES];
  int unsigned core_part       [NUM_CORES];
  bit          enable          [NUM_PARTS];
  int unsigned weight          [NUM_PARTS];
  int unsigned minimum         [NUM_PARTS];
  int unsigned cap             [NUM_PARTS];
  int unsigned budget;
  int unsigned rail            [NUM_RAILS];

  // REFERENCE RESULTS
  real         ref_lo          [NUM_PARTS];
  real         ref_share       [NUM_PARTS];
  real         ref_budget      [NUM_CORES];
  real         ref_guard       [NUM_CORES];
  real         ref_split       [NUM_CORES];  // budget before the rail cut
  real         ref_rail_sum    [NUM_RAILS];  // before the cut
  real         ref_rail_guard  [NUM_RAILS];
  bit          ref_scaled;

  int          failures;
  int          max_cycles;
  real         max_share_error;

  // REFERENCE MODEL
  function automatic real clamp_real(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic real level_sum(real lambda, real lo[NUM_PARTS], real hi[NUM_PARTS]);
    real total = 0.0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      total += (weight[p] == 0) ? lo[p] : clamp_real(weight[p] * lambda, lo[p], hi[p]);
    end
    return total;
  endfunction

  // Exact weighted max-min with floors and caps by walking the breakpoints of
  // the piecewise-linear sum, then the proportional split and the rail cut.
  function automatic void reference();
    real part_demand[NUM_PARTS];
    real hi[NUM_PARTS];
    real lo_eff[NUM_PARTS];
    real points[$];
    real sum_lo;
    real sum_hi;
    real lambda;
    bit unbounded;
    real previous;
    real previous_sum;

    foreach (part_demand[p]) part_demand[p] = 0.0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (enable[core_part[c]]) part_demand[core_part[c]] += real'(demand[c]);
    end

    sum_lo = 0.0;
    sum_hi = 0.0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      hi[p]     = (real'(cap[p]) < part_demand[p]) ? real'(cap[p]) : part_demand[p];
      ref_lo[p] = (real'(minimum[p]) < hi[p]) ? real'(minimum[p]) : hi[p];
      sum_lo += ref_lo[p];
      sum_hi += hi[p];
    end

    ref_scaled = sum_lo > real'(budget);
    if (ref_scaled) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        ref_share[p] = ref_lo[p] * real'(budget) / sum_lo;
        lo_eff[p]    = ref_share[p];
      end
    end else if (sum_hi <= real'(budget)) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        ref_share[p] = hi[p];
        lo_eff[p]    = ref_lo[p];
      end
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (weight[p] != 0) begin
          points.push_back(ref_lo[p] / weight[p]);
          points.push_back(hi[p] / weight[p]);
        end
      end
      points.sort();
      unbounded    = 1'b1;
      previous     = 0.0;
      previous_sum = level_sum(0.0, ref_lo, hi);
      lambda       = 0.0;
      foreach (points[i]) begin
        real here = level_sum(points[i], ref_lo, hi);
        if (here >= real'(budget)) begin
          if (here == previous_sum) lambda = previous;
          else
            lambda = previous + (real'(budget) - previous_sum) / (here - previous_sum)
                     * (points[i] - previous);
          unbounded = 1'b0;
          break;
        end
        previous     = points[i];
        previous_sum = here;
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (weight[p] == 0) ref_share[p] = ref_lo[p];
        else if (unbounded) ref_share[p] = hi[p];
        else ref_share[p] = clamp_real(weight[p] * lambda, ref_lo[p], hi[p]);
        lo_eff[p] = ref_lo[p];
      end
    end

    // Split in proportion to demand
    for (int c = 0; c < NUM_CORES; c++) begin
      int unsigned p = core_part[c];
      if (!enable[p] || part_demand[p] == 0.0) begin
        ref_budget[c] = 0.0;
        ref_guard[c]  = 0.0;
      end else begin
        ref_budget[c] = ref_share[p] * real'(demand[c]) / part_demand[p];
        ref_guard[c]  = lo_eff[p] * real'(demand[c]) / part_demand[p];
      end
    end

    // Rail cut
    ref_split = ref_budget;
    for (int r = 0; r < NUM_RAILS; r++) begin
      real total = 0.0;
      real guard = 0.0;
      for (int c = r * CORES_PER_RAIL; c < (r + 1) * CORES_PER_RAIL; c++) begin
        total += ref_budget[c];
        guard += ref_guard[c];
      end
      ref_rail_sum[r]   = total;
      ref_rail_guard[r] = guard;
      if (total > real'(rail[r])) begin
        for (int c = r * CORES_PER_RAIL; c < (r + 1) * CORES_PER_RAIL; c++) begin
          if (guard <= real'(rail[r])) begin
            ref_budget[c] = ref_guard[c] + (ref_budget[c] - ref_guard[c])
                            * (real'(rail[r]) - guard) / (total - guard);
          end else begin
            ref_budget[c] = ref_guard[c] * real'(rail[r]) / guard;
            ref_guard[c]  = ref_budget[c];
          end
        end
      end
    end
  endfunction

  // DRIVING
  task automatic apply_inputs();
    cfg = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      cfg.partition.core_part[c] = PART_IDX_W'(core_part[c]);
      est[c]           = '0;
      est[c].demand    = power_t'(demand[c]);
      est[c].estimate  = power_t'($urandom);  // fields the allocator must ignore
      est[c].leak      = power_t'($urandom);
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.partition.part_enable[p] = enable[p];
      cfg.partition.part_weight[p] = PART_WEIGHT_W'(weight[p]);
      cfg.partition.part_min[p]    = power_t'(minimum[p]);
      cfg.partition.part_cap[p]    = power_t'(cap[p]);
    end
    package_budget = power_t'(budget);
    for (int r = 0; r < NUM_RAILS; r++) rail_budget[r] = power_t'(rail[r]);
  endtask

  // Starts the stage and waits for done, counting cycles from the start
  task automatic run_stage(output int cycles, output bit finished);
    @(negedge clk);
    seq.start[STAGE_ALLOCATE] = 1'b1;
    @(negedge clk);
    seq.start[STAGE_ALLOCATE] = 1'b0;
    cycles = 1;
    finished = 1'b0;
    // Rail budgets keep moving after the start, as they do with regulator samples
    for (int i = 0; i < Watchdog; i++) begin
      if (done) begin
        finished = 1'b1;
        break;
      end
      if (i % 64 == 7) begin
        for (int r = 0; r < NUM_RAILS; r++) rail_budget[r] = power_t'($urandom);
      end
      @(negedge clk);
      cycles++;
    end
  endtask

  // CHECKS
  function automatic real tolerance();
    return 0.01 * real'(budget);
  endfunction

  function automatic void report(string name, bit pass, string detail);
    if (!pass) failures++;
    $display("RESULT %s %s %s", name, pass ? "PASS" : "FAIL", detail);
  endfunction

  // Returns the number of mismatches against the reference and the invariants,
  // with a short description of the first one.
  function automatic int compare(output string first);
    int errors = 0;
    real tol = tolerance();
    longint total_budget = 0;
    longint rail_total[NUM_RAILS];
    longint part_total[NUM_PARTS];
    first = "";

    foreach (rail_total[r]) rail_total[r] = 0;
    foreach (part_total[p]) part_total[p] = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      total_budget += core_alloc[c].budget;
      rail_total[c/CORES_PER_RAIL] += core_alloc[c].budget;
      part_total[core_part[c]] += core_alloc[c].budget;
    end

    // Invariants
    if (total_budget > budget) begin
      errors++;
      if (first == "")
        first = $sformatf("core budgets sum %0d over budget %0d", total_budget, budget);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (rail_total[r] > rail[r]) begin
        errors++;
        if (first == "") first = $sformatf("rail %0d sum %0d over %0d", r, rail_total[r], rail[r]);
      end
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (part_total[p] > share[p]) begin
        errors++;
        if (first == "")
          first = $sformatf("partition %0d cores %0d over share %0d", p, part_total[p], share[p]);
      end
    end

    // Shares, within 1% of the package budget and the stated 8 LSB bound
    for (int p = 0; p < NUM_PARTS; p++) begin
      real error = real'(share[p]) - ref_share[p];
      if (error < 0.0) error = -error;
      if (error > max_share_error) max_share_error = error;
      if (error > tol || error >= 8.0) begin
        errors++;
        if (first == "")
          first = $sformatf("share %0d is %0d, reference %.2f", p, share[p], ref_share[p]);
      end
    end

    // Core budgets and guaranteed portions
    for (int c = 0; c < NUM_CORES; c++) begin
      real error = real'(core_alloc[c].budget) - ref_budget[c];
      real guard_error = real'(core_alloc[c].guaranteed) - ref_guard[c];
      if (error < 0.0) error = -error;
      if (guard_error < 0.0) guard_error = -guard_error;
      if (error > tol) begin
        errors++;
        if (first == "")
          first = $sformatf(
              "core %0d budget %0d, reference %.2f", c, core_alloc[c].budget, ref_budget[c]
          );
      end
      if (guard_error > tol) begin
        errors++;
        if (first == "")
          first = $sformatf(
              "core %0d guaranteed %0d, reference %.2f", c, core_alloc[c].guaranteed, ref_guard[c]
          );
      end
      if (core_alloc[c].guaranteed > core_alloc[c].budget) begin
        errors++;
        if (first == "") first = $sformatf("core %0d guaranteed above budget", c);
      end
    end

    // Flags
    if (min_scaled_flag != ref_scaled) begin
      errors++;
      if (first == "")
        first = $sformatf("min_scaled_flag %0b, reference %0b", min_scaled_flag, ref_scaled);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      real margin = ref_rail_sum[r] - real'(rail[r]);
      bit  clear_over = margin > tol;
      bit  clear_under = margin < -tol;
      if ((clear_over && !rail_limited[r]) || (clear_under && rail_limited[r])) begin
        errors++;
        if (first == "")
          first = $sformatf(
              "rail_limited[%0d] %0b, reference margin %.1f", r, rail_limited[r], margin
          );
      end
      for (int c = r * CORES_PER_RAIL; c < (r + 1) * CORES_PER_RAIL; c++) begin
        bit share_above = share[core_part[c]] > power_t'(ref_lo[core_part[c]]);
        bit deep = ref_rail_guard[r] > real'(rail[r]) + tol;
        bit must_cut = clear_over && (deep ? ref_split[c] > tol : ref_budget[c] - ref_guard[c] > tol);
        if (clear_under && core_alloc[c].above != share_above) begin
          errors++;
          if (first == "")
            first = $sformatf(
                "core %0d above %0b, share above lo %0b", c, core_alloc[c].above, share_above
            );
        end
        if ((share_above || must_cut) && !core_alloc[c].above) begin
          errors++;
          if (first == "") first = $sformatf("core %0d above flag clear", c);
        end
      end
    end
    return errors;
  endfunction

  // One checked allocation on the present stimulus
  task automatic run_case(string name, output int errors);
    int    cycles;
    bit    finished;
    string first;
    bit    pulse_seen;
    apply_inputs();
    reference();
    run_stage(cycles, finished);
    pulse_seen = min_scaled;
    if (!finished) begin
      errors = 1;
      report(name, 1'b0, "no done within the watchdog");
      return;
    end
    if (cycles > max_cycles) max_cycles = cycles;
    errors = compare(first);
    if (cycles > WC_ALLOCATE) begin
      errors++;
      if (first == "") first = $sformatf("%0d cycles", cycles);
    end
    if (pulse_seen != ref_scaled) begin
      errors++;
      if (first == "") first = "min_scaled pulse";
    end
    if (name != "")
      report(name, errors == 0, errors == 0 ? $sformatf("cycles=%0d", cycles) : first);
    @(negedge clk);
  endtask

  // STIMULUS HELPERS
  function automatic int unsigned watts(real value);
    return int'(value * Lsb);
  endfunction

  // Eight cores per partition on the rail of the same number, four partitions
  function automatic void base_setup();
    for (int c = 0; c < NUM_CORES; c++) begin
      demand[c]    = 0;
      core_part[c] = c / CORES_PER_RAIL;
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      enable[p]  = p < NUM_RAILS;
      weight[p]  = 16;
      minimum[p] = 0;
      cap[p]     = watts(400.0);
    end
    budget = watts(100.0);
    foreach (rail[r]) rail[r] = watts(1000.0);
  endfunction

  function automatic void set_part_demand(int unsigned part, real total);
    int count = 0;
    for (int c = 0; c < NUM_CORES; c++) if (core_part[c] == part) count++;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_part[c] == part) demand[c] = watts(total / count);
    end
  endfunction

  function automatic void random_setup();
    for (int p = 0; p < NUM_PARTS; p++) begin
      enable[p]  = ($urandom_range(9) != 0);
      weight[p]  = ($urandom_range(9) == 0) ? 0 : $urandom_range(255, 1);
      minimum[p] = ($urandom_range(3) == 0) ? 0 : $urandom_range(watts(40.0));
      cap[p]     = minimum[p] + $urandom_range(watts(150.0));
      if ($urandom_range(19) == 0) cap[p] = minimum[p];
      if ($urandom_range(29) == 0) minimum[p] = cap[p] + $urandom_range(watts(10.0));
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_part[c] = $urandom_range(NUM_PARTS - 1);
      unique case ($urandom_range(
          5
      ))
        0:       demand[c] = 0;
        1:       demand[c] = watts(16.0);
        default: demand[c] = $urandom_range(watts(16.0));
      endcase
    end
    budget = $urandom_range(watts(400.0), watts(4.0));
    foreach (rail[r]) rail[r] = $urandom_range(watts(140.0), watts(5.0));
    if ($urandom_range(4) == 0) foreach (rail[r]) rail[r] = watts(1000.0);
  endfunction

  // DIRECTED CASES
  task automatic case_floor_idle();
    int errors;
    base_setup();
    set_part_demand(0, 80.0);
    set_part_demand(1, 80.0);
    enable[2]  = 0;
    enable[3]  = 0;
    minimum[0] = watts(40.0);
    reference();
    // Weighted max-min with a floor that does not bind: 50/50
    report("ref_floor_idle", ref_share[0] == watts(50.0) && ref_share[1] == watts(50.0), $sformatf(
           "reference %.1f/%.1f W", ref_share[0] / Lsb, ref_share[1] / Lsb));
    run_case("floor_idle", errors);
  endtask

  task automatic case_floor_binds();
    int errors;
    base_setup();
    set_part_demand(0, 80.0);
    set_part_demand(1, 80.0);
    enable[2]  = 0;
    enable[3]  = 0;
    minimum[0] = watts(60.0);
    reference();
    report("ref_floor_binds", ref_share[0] == watts(60.0) && ref_share[1] == watts(40.0), $sformatf(
           "reference %.1f/%.1f W", ref_share[0] / Lsb, ref_share[1] / Lsb));
    run_case("floor_binds", errors);
  endtask

  task automatic case_caps();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 60.0);
    cap[0] = watts(10.0);
    cap[1] = watts(20.0);
    run_case("caps", errors);
  endtask

  task automatic case_idle_donate();
    int errors;
    base_setup();
    set_part_demand(0, 2.0);
    set_part_demand(1, 0.0);
    set_part_demand(2, 90.0);
    set_part_demand(3, 90.0);
    minimum[0] = watts(20.0);
    minimum[1] = watts(20.0);
    weight[3]  = 48;
    run_case("idle_donate", errors);
  endtask

  task automatic case_disabled();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 50.0);
    enable[1]  = 0;
    enable[3]  = 0;
    minimum[1] = watts(30.0);
    run_case("disabled", errors);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!enable[core_part[c]] && (core_alloc[c].budget != 0 || core_alloc[c].guaranteed != 0)) begin
        errors++;
      end
    end
    report("disabled_zero", errors == 0, "cores of disabled partitions at 0");
  endtask

  task automatic case_min_equals_cap();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 60.0);
    minimum[2] = watts(15.0);
    cap[2]     = watts(15.0);
    weight[2]  = 200;
    run_case("min_equals_cap", errors);
  endtask

  task automatic case_min_scaled();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 60.0);
    minimum[0] = watts(40.0);
    minimum[1] = watts(30.0);
    minimum[2] = watts(50.0);
    budget     = watts(90.0);
    run_case("min_scaled", errors);
    report("min_scaled_flag_set", min_scaled_flag == 1'b1, "flag held after the scaled allocation");

    // Flag holds until an allocation without scaling
    budget = watts(200.0);
    run_case("", errors);
    report("min_scaled_flag_clear", errors == 0 && min_scaled_flag == 1'b0,
           "flag cleared by an unscaled allocation");
  endtask

  task automatic case_rail_virus();
    int errors;
    longint neighbour;
    base_setup();
    // Rail 0: cores 0-3 run a power virus in partition 0, cores 4-7 belong to
    // partition 1, which sits at its minimum.
    for (int c = 0; c < 4; c++) core_part[c] = 0;
    for (int c = 4; c < 8; c++) core_part[c] = 1;
    for (int c = 8; c < NUM_CORES; c++) core_part[c] = 2 + (c % 2);
    for (int c = 0; c < 4; c++) demand[c] = watts(16.0);
    for (int c = 4; c < 8; c++) demand[c] = watts(6.0);
    for (int c = 8; c < NUM_CORES; c++) demand[c] = watts(4.0);
    minimum[1] = watts(20.0);
    weight[0]  = 200;
    weight[1]  = 1;
    budget     = watts(120.0);
    rail[0]    = watts(45.0);
    run_case("rail_virus", errors);
    neighbour = 0;
    for (int c = 4; c < 8; c++) neighbour += core_alloc[c].budget;
    report("rail_virus_neighbour", rail_limited[0] && neighbour + 4 >= minimum[1], $sformatf(
           "neighbour %0d LSB, minimum %0d LSB, 1 LSB a core allowed", neighbour, minimum[1]));
  endtask

  task automatic case_rail_deep();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 40.0);
    minimum[0] = watts(30.0);
    minimum[1] = watts(30.0);
    budget     = watts(150.0);
    rail[0]    = watts(12.0);
    rail[1]    = watts(33.0);
    run_case("rail_deep", errors);
  endtask

  task automatic case_zero_budget();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 40.0);
    minimum[3] = watts(5.0);
    budget = 0;
    run_case("zero_budget", errors);
    budget = 0;
    minimum[3] = 0;
    run_case("zero_budget_no_min", errors);
  endtask

  task automatic case_weights();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 120.0);
    weight[0] = 1;
    weight[1] = 3;
    weight[2] = 255;
    weight[3] = 0;
    minimum[3] = watts(7.0);
    budget = watts(210.0);
    run_case("weights", errors);
  endtask

  task automatic case_saturated();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 20.0);
    minimum[1] = watts(25.0);
    run_case("saturated", errors);
  endtask

  // Bisection on every digit and a cut on every rail
  task automatic case_worst_case();
    int errors;
    base_setup();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_part[c] = c % NUM_PARTS;
      demand[c]    = watts(16.0);
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      enable[p]  = 1'b1;
      weight[p]  = 255 - 30 * p;
      minimum[p] = watts(2.0);
      cap[p]     = watts(63.0);
    end
    foreach (rail[r]) rail[r] = watts(60.0);
    budget = watts(230.0);
    run_case("worst_case", errors);
    report("worst_case_cycles", max_cycles <= WC_ALLOCATE, $sformatf(
           "max %0d cycles, limit %0d", max_cycles, WC_ALLOCATE));
  endtask

  // Abort halfway: no done, outputs unchanged, next allocation still right
  task automatic case_abort();
    int errors;
    int cycles;
    hrt_core_alloc_t [NUM_CORES-1:0] saved_alloc;
    power_t [NUM_PARTS-1:0] saved_share;
    bit done_seen = 0;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 60.0);
    run_case("", errors);
    saved_alloc = core_alloc;
    saved_share = share;
    for (int delay = 3; delay < 180; delay += 37) begin
      budget = watts(70.0 + delay);
      apply_inputs();
      @(negedge clk);
      seq.start[STAGE_ALLOCATE] = 1'b1;
      @(negedge clk);
      seq.start[STAGE_ALLOCATE] = 1'b0;
      repeat (delay) begin
        @(negedge clk);
        if (done) done_seen = 1;
      end
      seq.abort = 1'b1;
      @(negedge clk);
      seq.abort = 1'b0;
      repeat (WC_ALLOCATE) begin
        @(negedge clk);
        if (done) done_seen = 1;
      end
    end
    report("abort_quiet", !done_seen && core_alloc == saved_alloc && share == saved_share,
           "no done and outputs held after abort");
    budget = watts(90.0);
    run_case("abort_rerun", errors);
  endtask

  // Reset in the middle of an allocation
  task automatic case_reset();
    int errors;
    base_setup();
    for (int p = 0; p < 4; p++) set_part_demand(p, 60.0);
    apply_inputs();
    @(negedge clk);
    seq.start[STAGE_ALLOCATE] = 1'b1;
    @(negedge clk);
    seq.start[STAGE_ALLOCATE] = 1'b0;
    repeat (50) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    report("reset_values",
           core_alloc == '0 && share == '0 && rail_limited == '0 && !done && !min_scaled_flag,
           "outputs cleared in reset");
    rst_n = 1'b1;
    @(negedge clk);
    run_case("reset_rerun", errors);
  endtask

  // Largest values the formats hold
  task automatic case_full_scale();
    int errors;
    base_setup();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_part[c] = (c < 20) ? 0 : 1 + (c % 3);
      demand[c]    = (c % 5 == 0) ? 1 : 20'hFFFFF;
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      enable[p]  = 1'b1;
      weight[p]  = 255;
      minimum[p] = 20'h3FFFF;
      cap[p]     = 20'hFFFFF;
    end
    weight[0] = 1;
    budget = 20'hFFFFF;
    foreach (rail[r]) rail[r] = 20'hFFFFF;
    run_case("full_scale", errors);
    rail[2] = 20'h40000;
    rail[3] = 20'h00100;
    run_case("full_scale_rails", errors);
    budget = 20'h7FFFF;
    run_case("full_scale_scaled", errors);
  endtask

  // One partition holding every core, then one core per partition
  task automatic case_layouts();
    int errors;
    base_setup();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_part[c] = 5;
      demand[c]    = watts(1.0 + 0.4 * c);
    end
    enable[5] = 1'b1;
    minimum[5] = watts(50.0);
    budget = watts(180.0);
    rail[1] = watts(20.0);
    run_case("one_partition", errors);

    base_setup();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_part[c] = (c % CORES_PER_RAIL == 0) ? c / CORES_PER_RAIL : 7;
      demand[c]    = (c % CORES_PER_RAIL == 0) ? watts(14.0) : 0;
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      enable[p] = 1'b1;
      weight[p] = 10 * (p + 1);
    end
    budget = watts(30.0);
    run_case("single_cores", errors);
  endtask

  // Each start in the cycle after the previous done
  task automatic case_back_to_back();
    int errors;
    int failed = 0;
    for (int i = 0; i < 20; i++) begin
      random_setup();
      apply_inputs();
      reference();
      seq.start[STAGE_ALLOCATE] = 1'b1;
      @(negedge clk);
      seq.start[STAGE_ALLOCATE] = 1'b0;
      while (!done) @(negedge clk);
      begin
        string first;
        if (compare(first) != 0) failed++;
      end
      // Inputs move after the done cycle, as the configuration does at a boundary
      @(negedge clk);
    end
    report("back_to_back", failed == 0, $sformatf("20 runs, %0d failed", failed));
    @(negedge clk);
  endtask

  task automatic case_random();
    int errors;
    int failed = 0;
    int scaled = 0;
    int limited = 0;
    string first = "";
    for (int i = 0; i < RandomRuns; i++) begin
      random_setup();
      run_case("", errors);
      if (ref_scaled) scaled++;
      if (rail_limited != '0) limited++;
      if (errors != 0) begin
        failed++;
        if (first == "") begin
          void'(compare(first));
          first = $sformatf("run %0d: %s", i, first);
        end
      end
    end
    report("random", failed == 0, $sformatf(
           "%0d runs, %0d failed, %0d scaled, %0d rail-limited %s",
           RandomRuns,
           failed,
           scaled,
           limited,
           first
           ));
  endtask

  // MAIN
  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    failures        = 0;
    max_cycles      = 0;
    max_share_error = 0.0;
    rst_n           = 1'b0;
    seq             = '0;
    base_setup();
    apply_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case_floor_idle();
    case_floor_binds();
    case_caps();
    case_idle_donate();
    case_disabled();
    case_min_equals_cap();
    case_min_scaled();
    case_rail_virus();
    case_rail_deep();
    case_zero_budget();
    case_weights();
    case_saturated();
    case_worst_case();
    case_abort();
    case_reset();
    case_full_scale();
    case_layouts();
    case_back_to_back();
    case_random();

    $display("allocator: largest share error %.2f LSB, longest allocation %0d cycles",
             max_share_error, max_cycles);
    if (failures != 0) $fatal(1, "allocator: %0d checks failed", failures);
    $finish;
  end

endmodule
