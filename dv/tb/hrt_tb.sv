// Top-level testbench of Hirta-PMC with the closed-loop plant and the reference model.
module hrt_tb;
  import hrt_pkg::*;
  import hrt_ref_pkg::*;

  localparam int unsigned ApplySlack = 8;
  localparam int unsigned EstimateReadDelay = 100;  // cycles after a boundary
  localparam int unsigned AllocReadDelay = 440;  // after the worst-case sequence
  localparam longint DefaultMaxCycles = 400000;
  localparam longint SynchronizerEdges = 2;  // rst_ni rise to cycle 0
  localparam longint IssuedValidDelay = 1 + WC_ESTIMATE + 1;  // boundary to CORE_ISSUED

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n;
  logic plant_rst_n = 1'b0;

  always #1.1ns clk = ~clk;

  // Power-on reset. rst_ni is driven high and then low before the first
  // clock edge, so a reset synchronizer that starts at 1 sees a falling edge.
  // The simulator applies an asynchronous reset only on an edge, where
  // silicon holds the flop by the level. Behind a synchronizer that starts
  // at 0 no edge is possible before the first clock, and the logic keeps its
  // random state until that first rising edge applies the reset. Assertions
  // are off for that one edge only, as the droop scoreboard's reset check is.
  initial begin
    $assertoff;
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    @(posedge clk);
    #100ps;
    $asserton;
  end

  // DUT PORTS
  hrt_apb_req_t                      apb_req;
  hrt_apb_rsp_t                      apb_rsp;
  hrt_core_req_t     [NUM_CORES-1:0] core_req;
  hrt_core_rsp_t     [NUM_CORES-1:0] core_rsp;
  hrt_vr_sample_t    [NUM_RAILS-1:0] vr;
  hrt_therm_sample_t                 therm;
  logic                              emergency = 1'b0;
  logic                              irq;

  hrt_pmc u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .core_req_i (core_req),
      .core_rsp_o (core_rsp),
      .vr_i       (vr),
      .therm_i    (therm),
      .emergency_i(emergency),
      .irq_o      (irq)
  );

  hrt_apb_master u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  hrt_droop_scoreboard u_droop_scoreboard (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .apb_req_i (apb_req),
      .apb_rsp_i (apb_rsp),
      .core_req_i(core_req),
      .core_rsp_i(core_rsp)
  );

  // PLANT SETTINGS
  int                     core_workload        [   NUM_CORES];
  real                    core_rate            [   NUM_CORES];
  real                    core_mix_scale       [   NUM_CORES];
  real                    core_fill            [   NUM_CORES];
  logic [  NUM_CORES-1:0] core_ack_enable = '1;
  logic [  NUM_CORES-1:0] core_saturate = '0;
  real                    rail_droop           [   NUM_RAILS];
  int                     code_force           [   NUM_CORES];
  logic [  NUM_RAILS-1:0] rail_dropout = '0;
  logic [NUM_SENSORS-1:0] sensor_invalid = '0;
  logic [NUM_SENSORS-1:0] sensor_stale = '0;
  real                    cluster_heat         [NUM_CLUSTERS];

  initial begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_workload[c] = 0;
      core_rate[c] = -1.0;
      core_mix_scale[c] = 1.0;
      core_fill[c] = 0.95 + 0.03 * real'((7 * c) % NUM_CORES) / real'(NUM_CORES - 1);
      code_force[c] = -1;
    end
    for (int r = 0; r < NUM_RAILS; r++) rail_droop[r] = 0.0;
    for (int k = 0; k < NUM_CLUSTERS; k++) cluster_heat[k] = 0.0;
  end

  // PLANT
  real core_power[NUM_CORES];
  real core_current[NUM_CORES];
  real rail_load[NUM_RAILS];
  real rail_voltage[NUM_RAILS];
  real rail_regulator_current[NUM_RAILS];
  real cluster_power[NUM_CLUSTERS];
  real cluster_temp[NUM_CLUSTERS];
  logic [NUM_RAILS-1:0][CORES_PER_RAIL-1:0][CODE_W-1:0] rail_codes;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    logic [NUM_EVENTS-1:0][EVENT_W-1:0] events;
    logic                               pstate_ack;

    hrt_core_model #(
        .CoreIndex(c)
    ) u_core (
        .clk_i            (clk),
        .rst_ni           (plant_rst_n),
        .rsp_i            (core_rsp[c]),
        .voltage_i        (rail_voltage[c/CORES_PER_RAIL]),
        .temp_i           (cluster_temp[c/CORES_PER_CLUSTER]),
        .workload_i       (core_workload[c]),
        .rate_i           (core_rate[c]),
        .mix_scale_i      (core_mix_scale[c]),
        .fill_i           (core_fill[c]),
        .ack_enable_i     (core_ack_enable[c]),
        .saturate_events_i(core_saturate[c]),
        .events_o         (events),
        .pstate_ack_o     (pstate_ack),
        .power_o          (core_power[c]),
        .current_o        (core_current[c])
    );

    assign core_req[c].code = rail_codes[c/CORES_PER_RAIL][c%CORES_PER_RAIL];
    assign core_req[c].events = events;
    assign core_req[c].pstate_ack = pstate_ack;
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : gen_rail
    int force_codes[CORES_PER_RAIL];

    always_comb begin
      for (int i = 0; i < CORES_PER_RAIL; i++) force_codes[i] = code_force[r*CORES_PER_RAIL+i];
    end

    hrt_pdn_model #(
        .RailIndex(r)
    ) u_pdn (
        .clk_i              (clk),
        .rst_ni             (plant_rst_n),
        .load_current_i     (rail_load[r]),
        .droop_i            (rail_droop[r]),
        .force_code_i       (force_codes),
        .voltage_o          (rail_voltage[r]),
        .regulator_current_o(rail_regulator_current[r]),
        .code_o             (rail_codes[r])
    );

    // Phases 0, 23, 52 and 11 keep the rails apart
    hrt_vr_model #(
        .Phase((r * 23 + (r / 2) * 6) % 64)
    ) u_vr (
        .clk_i    (clk),
        .rst_ni   (plant_rst_n),
        .current_i(rail_regulator_current[r]),
        .voltage_i(rail_voltage[r]),
        .dropout_i(rail_dropout[r]),
        .sample_o (vr[r])
    );
  end

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) rail_load[r] = 0.0;
    for (int k = 0; k < NUM_CLUSTERS; k++) cluster_power[k] = 0.0;
    for (int c = 0; c < NUM_CORES; c++) begin
      rail_load[c/CORES_PER_RAIL] += core_current[c];
      cluster_power[c/CORES_PER_CLUSTER] += core_power[c];
    end
  end

  hrt_rc_thermal u_rc_thermal (
      .clk_i       (clk),
      .rst_ni      (plant_rst_n),
      .power_i     (cluster_power),
      .extra_heat_i(cluster_heat),
      .temp_o      (cluster_temp)
  );

  hrt_thermal_model u_thermal (
      .clk_i    (clk),
      .rst_ni   (plant_rst_n),
      .temp_i   (cluster_temp),
      .invalid_i(sensor_invalid),
      .stale_i  (sensor_stale),
      .sample_o (therm)
  );

  // TEST STATE
  string       test_name = "";
  longint      max_cycles = DefaultMaxCycles;
  bit          max_cycles_forced = 1'b0;
  bit          finished = 1'b0;
  longint      cycle = 0;
  longint      test_start_cycle = 0;

  // CONFIGURATION MIRRORS
  ref_cfg_t    shadow_cfg;
  ref_cfg_t    active_cfg;
  ref_cfg_t    commit_cfg;
  bit          commit_armed = 1'b0;

  // PORT MONITORS
  // Cumulative event counts as sampled by the DUT
  longint      cum_events                    [NUM_CORES] [NUM_EVENTS];

  // Plant power per core, summed over the present window
  real         core_energy                   [NUM_CORES];

  // Regulator samples seen at the port
  real         rail_power_sum                [NUM_RAILS];
  int unsigned rail_power_count              [NUM_RAILS];
  real         rail_last_power               [NUM_RAILS];
  int unsigned rail_last_voltage             [NUM_RAILS];
  int unsigned rail_over_run                 [NUM_RAILS];
  int unsigned rail_over_run_max             [NUM_RAILS];
  int unsigned rail_over_samples             [NUM_RAILS];
  int unsigned rail_samples                  [NUM_RAILS];

  // BOUNDARY TRACKING
  // Testbench cycle k lies between clock edges k and k+1. Cycle 0 of the
  // block is release_cycle + SynchronizerEdges, and boundary_cycle is the
  // testbench cycle of the last boundary T.
  bit          aligned = 1'b0;  // boundaries predicted, block out of reset
  longint      next_boundary = 0;
  longint      boundary_cycle = 0;
  longint      release_cycle = 0;
  longint      cycle0 = 0;
  int unsigned boundary_index = 0;  // boundaries since reset
  longint      boundary_history[$];
  event        boundary_event;

  // Issued counts of every closed window, by the issue event active in it
  typedef struct {
    longint boundary;
    longint issued[NUM_CORES];
  } window_issued_t;
  window_issued_t issued_history[$];

  // COMMIT TRACKING
  // The check mirror follows every write the port accepted. A commit is
  // written in cycle commit_write (w), decided in w + REF_COMMIT_RESULT and,
  // when accepted, applied at the boundary ref_commit_applies picks.
  ref_commit_set_t check_shadow;
  ref_commit_set_t check_active;
  ref_commit_set_t check_commit;
  bit              commit_seen = 1'b0;
  longint          commit_write = 0;
  int unsigned     commit_code = 0;
  longint          commit_apply = -1;
  logic     [31:0] status_base = '0;  // COMMIT_STATUS after the previous commit
  int unsigned     commit_codes_seen [REF_COMMIT_CODES+1];
  int unsigned     commits_checked = 0;
  int unsigned     boundary_reads_checked = 0;
  int unsigned     issued_reads_checked = 0;
  int unsigned     status_reads_checked = 0;

  // Figures of the last completed window, taken at its closing boundary
  longint      cum_at_boundary               [NUM_CORES] [NUM_EVENTS];
  longint      window_counts                 [NUM_CORES] [NUM_EVENTS];
  int unsigned window_interval = 0;
  int unsigned window_voltage                [NUM_RAILS];
  real         window_core_power             [NUM_CORES];
  real         window_plant_power = 0.0;
  real         window_package_power = 0.0;
  real         window_rail_power             [NUM_RAILS];
  ref_cfg_t    window_set;
  ref_cfg_t    window_active;

  // Issue-rate invariant on issued counts
  bit          issue_check_enable = 1'b1;
  bit          issue_have_previous = 1'b0;
  real         issue_rate_previous = 0.0;
  real         issue_rate = 0.0;
  real         issue_rise_max = -1.0e9;
  int unsigned issue_violations = 0;
  int unsigned issue_windows = 0;
  int unsigned issue_step = 0;

  // TEST SERVICES
  function automatic void test_fail(input string msg);
    if (finished) return;
    finished = 1'b1;
    $display("MEASURE %s droop_scoreboard_cycles %0d cycles", test_name,
             u_droop_scoreboard.cycles_checked);
    $display("RESULT %s FAIL %s", test_name, msg);
    $fatal(1, "test %s failed", test_name);
  endfunction

  function automatic void test_check(input bit condition, input string msg);
    if (!condition) test_fail(msg);
  endfunction

  function automatic void test_pass();
    if (finished) return;
    if (u_droop_scoreboard.failed) test_fail(u_droop_scoreboard.failure);
    test_check(u_droop_scoreboard.cycles_checked > 0, "droop scoreboard checked no cycle");
    measure("droop_scoreboard_cycles", real'(u_droop_scoreboard.cycles_checked), "cycles");
    finished = 1'b1;
    $display("RESULT %s PASS", test_name);
    $finish;
  endfunction

  function automatic void measure(input string name, input real value, input string unit);
    $display("MEASURE %s %s %0.4f %s", test_name, name, value, unit);
  endfunction

  // A +max_cycles given on the command line wins over the test's figure.
  function automatic void set_watchdog(input longint cycles);
    if (!max_cycles_forced) max_cycles = cycles;
  endfunction

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_until_cycle(input longint target);
    while (cycle < target) @(posedge clk);
  endtask

  // Holds the DUT in reset. The plant keeps running, so a reset in
  // mid-traffic sees live events, samples and readings.
  task automatic reset_dut(input int unsigned cycles);
    @(negedge clk);
    assert_reset();
    repeat (cycles) @(negedge clk);
    release_reset();
    repeat (3) @(posedge clk);
  endtask

  // Asserts rst_ni at any point in a cycle and clears the mirrors
  function automatic void assert_reset();
    rst_n = 1'b0;
    aligned = 1'b0;
    commit_armed = 1'b0;
    issue_have_previous = 1'b0;
    shadow_cfg = ref_reset_cfg();
    active_cfg = ref_reset_cfg();
    reset_tracking();
  endfunction

  // Releases rst_ni, called on a falling edge, and predicts cycle 0
  function automatic void release_reset();
    rst_n = 1'b1;
    release_cycle = cycle;
    cycle0 = release_cycle + SynchronizerEdges;
    boundary_cycle = cycle0;
    next_boundary = cycle0 + longint'(check_active.interval);
    aligned = 1'b1;
  endfunction

  task automatic plant_reset();
    plant_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    plant_rst_n = 1'b1;
  endtask

  // Asynchronous emergency pulse, placed off the clock edge.
  task automatic emergency_pulse(input real width_ns, input real offset_ns);
    #(offset_ns * 1ns);
    emergency = 1'b1;
    #(width_ns * 1ns);
    emergency = 1'b0;
  endtask

  // REGISTER ACCESS
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic err;
    u_apb.write(addr, data, 4'hF, err);
    if (err !== 1'b0) test_fail($sformatf("pslverr on write of 0x%08h to 0x%04h", data, addr));
    if (addr >= 16'h0100 && addr < 16'h0800) ref_cfg_write(shadow_cfg, addr, data);
  endtask

  task automatic reg_write_status(input logic [15:0] addr, input logic [31:0] data,
                                  output logic err);
    u_apb.write(addr, data, 4'hF, err);
    if (err === 1'b0 && addr >= 16'h0100 && addr < 16'h0800) ref_cfg_write(shadow_cfg, addr, data);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    u_apb.read(addr, data, err);
    if (err !== 1'b0) test_fail($sformatf("pslverr on read of 0x%04h", addr));
    if ($isunknown(data)) test_fail($sformatf("unknown read data at 0x%04h", addr));
  endtask

  // Requests a commit of the shadow set. The APB monitor hands it to the
  // commit model at the write, and the task reads COMMIT_STATUS once the
  // check has ended and compares the verdict with the model's. An accepted
  // commit is mirrored at the boundary that applies it, and with wait_apply
  // the task waits for that boundary and checks that it was applied.
  task automatic commit_config(input bit wait_apply, output bit accepted);
    logic   [31:0] status;
    longint        written;

    if ((cycle - boundary_cycle) > longint'(check_active.interval) - 200) wait_boundary();
    reg_write(REG_COMMIT, 32'h1);
    @(negedge clk);
    test_check(commit_seen && commit_write >= cycle - 4, "COMMIT write not seen by the monitor");
    written = commit_write;
    wait_until_cycle(written + REF_COMMIT_RESULT + 1);
    reg_read(REG_COMMIT_STATUS, status);
    accepted = (commit_code == 0);
    if (accepted) begin
      test_check(status[COMMIT_ACCEPTED_BIT] || status[COMMIT_APPLIED_BIT], $sformatf(
                 "commit rejected with code %0d, model accepts it (COMMIT_STATUS 0x%08h)",
                 status[7:4],
                 status
                 ));
    end else begin
      test_check(status[COMMIT_REJECTED_BIT] && status[7:4] == 4'(commit_code), $sformatf(
                 "COMMIT_STATUS 0x%08h, model rejects with code %0d (%s)",
                 status,
                 commit_code,
                 ref_commit_name(commit_code)
                 ));
    end
    if (!accepted || !wait_apply) return;
    while (commit_armed) wait_boundary();
    wait_cycles(ApplySlack);
    reg_read(REG_COMMIT_STATUS, status);
    test_check(!status[COMMIT_PENDING_BIT] && status[COMMIT_APPLIED_BIT], $sformatf(
               "commit not applied at the boundary, COMMIT_STATUS 0x%08h", status));
  endtask

  task automatic commit_or_fail();
    bit accepted;
    commit_config(1'b1, accepted);
    if (!accepted) test_fail("commit rejected");
  endtask

  // PORT MONITORS
  initial begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_energy[c] = 0.0;
      for (int e = 0; e < NUM_EVENTS; e++) cum_events[c][e] = 0;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_power_sum[r] = 0.0;
      rail_power_count[r] = 0;
      rail_last_power[r] = 0.0;
      rail_last_voltage[r] = 0;
      rail_over_run[r] = 0;
      rail_over_run_max[r] = 0;
      rail_over_samples[r] = 0;
      rail_samples[r] = 0;
    end
  end

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vr[r].valid) begin
        rail_last_power[r]   = real'(vr[r].current) * real'(vr[r].voltage) / 131072.0;
        rail_last_voltage[r] = vr[r].voltage;
        rail_power_sum[r] += rail_last_power[r];
        rail_power_count[r]++;
        rail_samples[r]++;
        if (int'(vr[r].current) > int'(active_cfg.rail_current_limit[r])) begin
          rail_over_run[r]++;
          rail_over_samples[r]++;
          if (rail_over_run[r] > rail_over_run_max[r]) rail_over_run_max[r] = rail_over_run[r];
        end else begin
          rail_over_run[r] = 0;
        end
      end
    end
  end

  // Short-window average of package power, updated at every rail sample
  // with alpha 2^-shift like the PL2 average.
  int unsigned short_shift = 2;
  real         short_average = 0.0;
  real         short_average_max = 0.0;

  // Every new average with the testbench cycle it lands in, while on
  typedef struct {
    longint cycle;
    real    average;
  } short_sample_t;
  bit            short_trace_on = 1'b0;
  short_sample_t short_trace[$];

  always @(posedge clk) begin
    if (|{vr[0].valid, vr[1].valid, vr[2].valid, vr[3].valid}) begin
      real average;
      average = short_average + (package_power_now() - short_average) / real'(1 << short_shift);
      short_average <= average;
      if (short_average > short_average_max) short_average_max <= short_average;
      if (short_trace_on) short_trace.push_back('{cycle + 1, average});
    end
  end

  function automatic void short_trace_start();
    short_trace.delete();
    short_trace_on = 1'b1;
  endfunction

  // Largest short-window average above a reference, as a fraction of it,
  // counted from the first traced sample at or after cycle from that lies
  // within band of the reference. armed_at is that sample's cycle, or -1
  // when no sample comes within the band, and the result is then -1.
  function automatic real short_trace_overshoot(input real reference, input real band,
                                                input longint from, output longint armed_at);
    real overshoot;
    overshoot = -1.0;
    armed_at = -1;
    foreach (short_trace[i]) begin
      real error;
      if (short_trace[i].cycle < from) continue;
      error = (short_trace[i].average - reference) / reference;
      if (armed_at < 0 && error <= band && error >= -band) armed_at = short_trace[i].cycle;
      if (armed_at >= 0 && error > overshoot) overshoot = error;
    end
    return overshoot;
  endfunction

  // Output levels fall only where grants land, from the boundary through
  // the staggered application. A fall anywhere else is counted.
  int unsigned stagger = 1;
  int unsigned level_drop_violations = 0;
  level_t      level_previous            [NUM_CORES];

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (rst_n && aligned && core_rsp[c].throttle < level_previous[c]) begin
        longint since;
        since = cycle - boundary_cycle;
        if (since > longint'(8 + c * stagger) && since < longint'(active_cfg.interval) - 4) begin
          level_drop_violations++;
          $display("LEVEL_DROP %s core %0d from %0d to %0d, %0d cycles after a boundary",
                   test_name, c, level_previous[c], core_rsp[c].throttle, since);
        end
      end
      level_previous[c] <= core_rsp[c].throttle;
    end
  end

  // MONITOR HOOKS
  // Cycle numbers here are the DUT's. Cycle 0 is the first cycle after the
  // internal reset is released, which ends at the third edge after rst_ni
  // rises, and mon_now is the cycle that ended at the last edge. Read it
  // between edges (after a falling edge) to avoid racing this block.
  localparam int unsigned MonHistory = 4096;
  localparam int unsigned MonPreBucket = NUM_PARTS;  // tally of stretch before a core's first droop

  typedef struct {
    logic [15:0] addr;
    bit          write;
    logic [31:0] data;
    logic        err;
    longint      setup;
    int unsigned waits;
  } mon_apb_t;

  int unsigned    mon_release_edges = 0;
  bit             mon_live = 1'b0;
  longint         mon_now = -1;

  // APB transfers at the port, with wait states checked against the bound
  bit             mon_apb_check = 1'b0;
  bit             mon_apb_on_bus = 1'b0;
  longint         mon_apb_setup = 0;
  int unsigned    mon_apb_waits = 0;
  mon_apb_t       mon_apb_done[$];

  // Droops seen at the ports and the partitions they are charged to
  int unsigned    mon_th2 = 64;
  int unsigned    mon_r2 = 72;
  int             mon_charge_part[NUM_CORES];
  bit             mon_deep[NUM_CORES];
  int             mon_blamed[NUM_CORES];
  int             mon_blame_next[NUM_CORES];
  longint         mon_blame_from[NUM_CORES];
  ref_log_event_t mon_droops[$];

  // Per-cycle counts, cumulative from cycle 0, with a history by cycle
  longint         mon_level_cycles[NUM_CORES];
  longint         mon_stretch_cycles[NUM_CORES];
  longint         mon_part_droops[NUM_PARTS];
  longint         mon_part_stretch[NUM_PARTS+1];
  longint         mon_level_ring[MonHistory][NUM_CORES];
  longint         mon_stretch_ring[MonHistory][NUM_CORES];
  longint         mon_droop_ring[MonHistory][NUM_PARTS];
  longint         mon_part_stretch_ring[MonHistory][NUM_PARTS+1];
  logic           mon_irq_ring[MonHistory];
  longint         mon_vr_last[NUM_RAILS];  // last cycle with a valid sample at the port

  function automatic void mon_clear_counts();
    for (int c = 0; c < NUM_CORES; c++) begin
      mon_level_cycles[c] = 0;
      mon_stretch_cycles[c] = 0;
      mon_deep[c] = 1'b0;
      mon_blamed[c] = MonPreBucket;
      mon_blame_from[c] = -1;
    end
    for (int p = 0; p < NUM_PARTS; p++) mon_part_droops[p] = 0;
    for (int p = 0; p <= NUM_PARTS; p++) mon_part_stretch[p] = 0;
    mon_droops.delete();
  endfunction

  initial begin
    for (int c = 0; c < NUM_CORES; c++) mon_charge_part[c] = -1;
    mon_clear_counts();
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      mon_release_edges = 0;
      mon_live = 1'b0;
      mon_apb_on_bus = 1'b0;
    end else if (mon_release_edges < 3) begin
      mon_release_edges++;
      if (mon_release_edges == 3) begin
        mon_live = 1'b1;
        mon_now = -1;
        mon_clear_counts();
      end
    end

    if (mon_live) begin
      int slot;
      mon_now++;
      slot = int'(mon_now % MonHistory);

      // Wait states of every transfer
      if (apb_req.psel && !apb_req.penable) begin
        mon_apb_on_bus = 1'b1;
        mon_apb_setup = mon_now;
        mon_apb_waits = 0;
      end else if (apb_req.psel && apb_req.penable && mon_apb_on_bus) begin
        if (apb_rsp.pready === 1'b1) begin
          mon_apb_done.push_back('{apb_req.paddr, apb_req.pwrite,
                                   apb_req.pwrite ? apb_req.pwdata : apb_rsp.prdata,
                                   apb_rsp.pslverr, mon_apb_setup, mon_apb_waits});
          mon_apb_on_bus = 1'b0;
        end else begin
          int unsigned bound;
          mon_apb_waits++;
          bound = ref_apb_wait_bound(apb_req.paddr, apb_req.pwrite, mon_apb_setup + 1);
          if (mon_apb_check && mon_apb_waits > bound) begin
            test_fail($sformatf(
                      "APB %s of 0x%04h set up in cycle %0d has no pready after %0d wait states, bound %0d",
                      apb_req.pwrite ? "write" : "read", apb_req.paddr, mon_apb_setup,
                      mon_apb_waits, bound));
          end
        end
      end

      // Droop events from the registered code, as the agent forms them
      for (int c = 0; c < NUM_CORES; c++) begin
        int unsigned code;
        code = core_req[c].code;
        if (mon_blame_from[c] >= 0 && mon_now >= mon_blame_from[c]) begin
          mon_blamed[c] = mon_blame_next[c];
          mon_blame_from[c] = -1;
        end
        if (code < mon_th2 && !mon_deep[c]) begin
          mon_droops.push_back('{EV_DROOP, c, 0, mon_now + 2, 0});
          if (mon_charge_part[c] >= 0) begin
            mon_part_droops[mon_charge_part[c]]++;
            mon_blame_next[c] = mon_charge_part[c];
            mon_blame_from[c] = mon_now + 3;
          end
        end
        mon_deep[c] = (code < mon_th2) || (mon_deep[c] && code < mon_r2);

        if (core_rsp[c].throttle != '0) mon_level_cycles[c]++;
        if (core_rsp[c].stretch === 1'b1) begin
          mon_stretch_cycles[c]++;
          if (mon_blamed[c] == MonPreBucket) begin
            mon_part_stretch[REF_BLAME_RESET_PART]++;
            mon_part_stretch[MonPreBucket]++;
          end else begin
            mon_part_stretch[mon_blamed[c]]++;
          end
        end
      end

      mon_level_ring[slot] = mon_level_cycles;
      mon_stretch_ring[slot] = mon_stretch_cycles;
      mon_droop_ring[slot] = mon_part_droops;
      mon_part_stretch_ring[slot] = mon_part_stretch;
      mon_irq_ring[slot] = irq;
      for (int r = 0; r < NUM_RAILS; r++) if (vr[r].valid) mon_vr_last[r] = mon_now;
    end
  end

  function automatic void clear_rail_overruns();
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_over_run[r] = 0;
      rail_over_run_max[r] = 0;
      rail_over_samples[r] = 0;
    end
  endfunction

  // Sum of the latest sample of every rail
  function automatic real package_power_now();
    real total = 0.0;
    for (int r = 0; r < NUM_RAILS; r++) total += rail_last_power[r];
    return total;
  endfunction

  // EVENT COUNTS AND BOUNDARY SNAPSHOT
  // Event counts are summed as the DUT samples them. The edge that opens a
  // predicted boundary cycle T has just sampled the events of cycle T - 1,
  // the last cycle of the closing window. At each boundary the window's
  // counts and figures are taken, the window set is copied from the active
  // mirror before a commit is applied, and the issue-rate invariant is
  // checked against the previous window.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < NUM_CORES; c++) begin
      core_energy[c] += core_power[c];
      for (int e = 0; e < NUM_EVENTS; e++) begin
        cum_events[c][e] = cum_events[c][e] + longint'(core_req[c].events[e]);
      end
    end

    // First window opens in cycle 0
    if (aligned && rst_n && cycle + 1 == cycle0) begin
      cum_at_boundary = cum_events;
      for (int c = 0; c < NUM_CORES; c++) core_energy[c] = 0.0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_power_sum[r]   = 0.0;
        rail_power_count[r] = 0;
      end
    end

    if (aligned && rst_n && cycle + 1 == next_boundary) begin
      longint         issued;
      real            tolerance;
      window_issued_t closed;

      issued = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          window_counts[c][e]   = cum_events[c][e] - cum_at_boundary[c][e];
          cum_at_boundary[c][e] = cum_events[c][e];
        end
        issued += window_counts[c][0];
      end
      window_interval = check_active.interval;
      window_plant_power = 0.0;
      for (int c = 0; c < NUM_CORES; c++) begin
        window_core_power[c] = core_energy[c] / real'(window_interval);
        window_plant_power += window_core_power[c];
        core_energy[c] = 0.0;
      end
      window_package_power = 0.0;
      // Stage E takes the last sample at the port up to T - 1, which is the
      // one this edge sees. Read the port here, because the sample block
      // runs on the same edge in no set order.
      for (int r = 0; r < NUM_RAILS; r++) begin
        window_voltage[r] = (vr[r].valid === 1'b1) ? vr[r].voltage : rail_last_voltage[r];
        window_rail_power[r] = (rail_power_count[r] != 0) ?
            rail_power_sum[r] / real'(rail_power_count[r]) : rail_last_power[r];
        window_package_power += window_rail_power[r];
        rail_power_sum[r]   = 0.0;
        rail_power_count[r] = 0;
      end

      // Grants of this window were computed under the step active before it
      issue_step = active_cfg.ramp_step;
      issue_rate = ref_issue_rate(issued, window_interval);
      tolerance  = ref_issue_rate(longint'(ISSUE_PEAK * NUM_CORES), window_interval);
      if (issue_check_enable && issue_have_previous) begin
        issue_windows++;
        if (issue_rate - issue_rate_previous > issue_rise_max) begin
          issue_rise_max = issue_rate - issue_rate_previous;
        end
        if (issue_rate > issue_rate_previous + real'(issue_step) + tolerance) begin
          issue_violations++;
          $display("ISSUE_RATE %s window %0d rate %0.2f previous %0.2f step %0d", test_name,
                   boundary_index, issue_rate, issue_rate_previous, issue_step);
        end
      end
      issue_rate_previous = issue_rate;
      issue_have_previous = 1'b1;

      // Issued counts by the event active in the window
      closed.boundary = cycle + 1;
      for (int c = 0; c < NUM_CORES; c++) begin
        closed.issued[c] = window_counts[c][check_active.issue_event];
      end
      issued_history.push_back(closed);
      if (issued_history.size() > 4) void'(issued_history.pop_front());

      window_set = active_cfg;
      if (commit_armed && ref_commit_applies(commit_write, cycle + 1)) begin
        active_cfg   = commit_cfg;
        check_active = check_commit;
        commit_armed = 1'b0;
        commit_apply = cycle + 1;
      end
      window_active  = active_cfg;
      boundary_cycle = cycle + 1;
      boundary_index++;
      boundary_history.push_back(boundary_cycle);
      next_boundary = boundary_cycle + longint'(check_active.interval);
      ->boundary_event;
    end
  end

  // BOUNDARY PREDICTION
  // Boundaries follow from the reset release and the mirrored interval, and
  // the block's view is compared with them on every read that shows it.
  // INTERVAL_COUNT read with its setup in cycle S counts the boundaries
  // T < S, because the count takes its new value in T + 1.
  function automatic int unsigned predicted_count(input longint setup);
    int unsigned count = 0;
    foreach (boundary_history[i]) if (boundary_history[i] < setup) count++;
    return count;
  endfunction

  // COMMIT_STATUS as shown by a read with its setup in cycle S
  function automatic logic [31:0] predicted_status(input longint setup);
    logic [31:0] status;
    status = status_base;
    if (!commit_seen || setup <= commit_write) return status;
    if (setup < commit_write + REF_COMMIT_RESULT) return status | 32'h1;
    if (commit_code != 0) begin
      status = '0;
      status[7:4] = 4'(commit_code);
      status[COMMIT_REJECTED_BIT] = 1'b1;
      return status;
    end
    if (commit_apply < 0 || setup <= commit_apply) return status | 32'h3;
    status[COMMIT_REJECTED_BIT] = 1'b0;
    status[COMMIT_APPLIED_BIT]  = 1'b1;
    return status;
  endfunction

  function automatic void reset_tracking();
    boundary_history.delete();
    issued_history.delete();
    boundary_index = 0;
    check_shadow = ref_commit_reset();
    check_active = check_shadow;
    check_commit = check_shadow;
    commit_seen = 1'b0;
    commit_apply = -1;
    status_base = '0;
  endfunction

  // The model decides a commit written in cycle w
  function automatic void take_commit(input longint written);
    status_base = predicted_status(written);
    commit_seen = 1'b1;
    commit_write = written;
    commit_apply = -1;
    commit_code = ref_commit_check(check_shadow);
    check_commit = check_shadow;
    commit_cfg = shadow_cfg;
    commit_armed = (commit_code == 0);
    commit_codes_seen[commit_code]++;
    commits_checked++;
  endfunction

  function automatic void check_write(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb, input bit refused,
                                      input longint setup, input longint access);
    logic [15:0] word;
    logic [31:0] status;
    bit          shadow;
    word = {addr[15:2], 2'b00};
    status = predicted_status(setup);
    shadow = word >= REG_INTERVAL && word < 16'h0800;
    if ((shadow || word == REG_COMMIT) && status[COMMIT_PENDING_BIT] && !refused) begin
      test_fail($sformatf("write to 0x%04h with setup in cycle %0d accepted while a commit is pending",
                          addr, setup - cycle0));
    end
    if (refused) return;
    if (shadow) ref_commit_write(check_shadow, addr, data, strb);
    if (word == REG_COMMIT && data[0] && strb[0]) take_commit(access);
  endfunction

  function automatic void check_read(input logic [15:0] addr, input logic [31:0] data,
                                     input longint setup);
    logic [15:0] word;
    int unsigned core;
    word = {addr[15:2], 2'b00};

    if (word == REG_INTERVAL_COUNT) begin
      boundary_reads_checked++;
      if (data != 32'(predicted_count(setup))) begin
        test_fail($sformatf(
                  "INTERVAL_COUNT %0d with setup in cycle %0d, predicted %0d (last boundary in cycle %0d)",
                  data, setup - cycle0, predicted_count(setup),
                  (boundary_history.size() > 0) ? boundary_history[$] - cycle0 : -1));
      end
    end

    if (word == REG_COMMIT_STATUS) begin
      status_reads_checked++;
      if (data != predicted_status(setup)) begin
        test_fail($sformatf(
                  "COMMIT_STATUS 0x%08h with setup in cycle %0d, model 0x%08h (%s, written in cycle %0d)",
                  data, setup - cycle0, predicted_status(setup), ref_commit_name(commit_code),
                  commit_write - cycle0));
      end
    end

    // CORE_ISSUED between the end of stage E and the next boundary
    if (in_array(word, REG_CORE_ISSUED, NUM_CORES, core)) begin
      foreach (issued_history[i]) begin
        longint closing;
        longint expected;
        closing = (i + 1 < issued_history.size()) ? issued_history[i+1].boundary : next_boundary;
        if (setup < issued_history[i].boundary + IssuedValidDelay || setup > closing) continue;
        expected = issued_history[i].issued[core];
        if (expected > longint'((1 << COUNT_W) - 1)) expected = longint'((1 << COUNT_W) - 1);
        issued_reads_checked++;
        if (longint'(data) != expected) begin
          test_fail($sformatf(
                    "CORE_ISSUED %0d of core %0d, plant %0d over the window ending in cycle %0d",
                    data, core, expected, issued_history[i].boundary - cycle0));
        end
      end
    end
  endfunction

  // APB MONITOR
  longint apb_setup = 0;

  initial begin
    foreach (commit_codes_seen[code]) commit_codes_seen[code] = 0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && aligned) begin
      if (apb_req.psel && !apb_req.penable) apb_setup = cycle;
      if (apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1) begin
        if (apb_req.pwrite) begin
          check_write(apb_req.paddr, apb_req.pwdata, apb_req.pstrb, apb_rsp.pslverr, apb_setup,
                      cycle);
        end else if (!apb_rsp.pslverr) begin
          check_read(apb_req.paddr, apb_rsp.prdata, apb_setup);
        end
      end
    end
  end

  // Transfers with the setup phase in a given testbench cycle. The master
  // drives the setup phase at the next falling edge, so the call is placed
  // in the second half of the cycle before or the first half of the cycle.
  task automatic access_at(input longint setup, input bit write, input logic [15:0] addr,
                           inout logic [31:0] data);
    int unsigned idle_min;
    int unsigned idle_max;
    #1ps;
    while (!((cycle == setup && clk) || (cycle == setup - 1 && !clk))) begin
      if (cycle > setup || (cycle == setup && !clk)) begin
        test_fail($sformatf("access to 0x%04h for cycle %0d requested too late", addr,
                            setup - cycle0));
      end
      @(clk);
      #1ps;
    end
    idle_min = u_apb.idle_min;
    idle_max = u_apb.idle_max;
    u_apb.idle_min = 0;
    u_apb.idle_max = 0;
    if (write) reg_write(addr, data);
    else reg_read(addr, data);
    u_apb.idle_min = idle_min;
    u_apb.idle_max = idle_max;
    if (apb_setup != setup) begin
      test_fail($sformatf("access to 0x%04h set up in cycle %0d, not %0d", addr,
                          apb_setup - cycle0, setup - cycle0));
    end
  endtask

  task automatic read_at(input longint setup, input logic [15:0] addr, output logic [31:0] data);
    data = '0;
    access_at(setup, 1'b0, addr, data);
  endtask

  task automatic write_at(input longint setup, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] value;
    value = data;
    access_at(setup, 1'b1, addr, value);
  endtask

  // Waits for the next boundary. INTERVAL_COUNT is then read with its setup
  // in the boundary cycle or, on alternate boundaries, in the cycle after,
  // so that a boundary one cycle early or late is seen.
  task automatic wait_boundary();
    logic [31:0] count;
    @(boundary_event);
    read_at(boundary_cycle + longint'(boundary_index % 2), REG_INTERVAL_COUNT, count);
  endtask

  // The first two boundaries after release, from the count on either side
  task automatic check_first_boundaries();
    logic [31:0] count;
    read_at(cycle0 + longint'(INTERVAL_MIN), REG_INTERVAL_COUNT, count);
    test_check(count == 0, $sformatf("INTERVAL_COUNT %0d in boundary cycle 512", count));
    read_at(cycle0 + 2 * longint'(INTERVAL_MIN) + 1, REG_INTERVAL_COUNT, count);
    test_check(count == 2, $sformatf("INTERVAL_COUNT %0d in cycle 1025", count));
  endtask

  // SCOREBOARD
  real est_error_max = 0.0;     // fraction of full scale
  real share_error_max = 0.0;   // fraction of the model's share
  int unsigned est_checks = 0;
  int unsigned share_checks = 0;
  int unsigned budget_checks = 0;
  real budget_error_max = 0.0;

  logic [31:0] read_issued[NUM_CORES];
  logic [31:0] read_estimate[NUM_CORES];
  logic [31:0] read_demand[NUM_CORES];
  logic [31:0] read_budget[NUM_CORES];
  logic [31:0] read_share[NUM_PARTS];
  logic [31:0] read_hotspot[NUM_HOTSPOTS];
  logic [31:0] read_package_budget;
  logic [31:0] captured_rail_budget[NUM_RAILS];

  // RAIL BUDGET AT THE ALLOCATION START
  // The allocator captures the rail budgets in its start cycle, and a rail
  // budget moves RailBudgetLatency cycles after each regulator sample. The
  // budgets are read over the cycles where stage A can start, and after the
  // sequence the read that shares the start cycle's value is picked.
  localparam longint RailBudgetLatency = 10;
  localparam longint RailSampleSpacing = 64;  // regulator model period
  localparam longint AllocStartEarliest = 4 + 85 + 13 + 9;  // fixed E, C and L figures
  localparam longint AllocStartLatest = 4 + longint'(WC_ESTIMATE + WC_CALIBRATE + WC_LIMITS);

  typedef struct {
    int unsigned rail;
    longint      setup;
    logic [31:0] data;
  } rail_budget_read_t;

  longint            rail_sample_cycles[NUM_RAILS][$];
  rail_budget_read_t rail_budget_reads[$];
  bit                rail_budget_sampling = 1'b0;

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vr[r].valid === 1'b1) begin
        rail_sample_cycles[r].push_back(cycle);
        if (rail_sample_cycles[r].size() > 32) void'(rail_sample_cycles[r].pop_front());
      end
    end
  end

  // Reads every rail budget in turn over a span of cycles
  task automatic sample_rail_budgets(input longint from_cycle, input longint to_cycle);
    rail_budget_sampling = 1'b1;
    rail_budget_reads.delete();
    wait_until_cycle(from_cycle);
    while (cycle < to_cycle) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_budget_read_t entry;
        entry.rail = r;
        reg_read(REG_RAIL_BUDGET + 16'(4 * r), entry.data);
        entry.setup = apb_setup;
        rail_budget_reads.push_back(entry);
      end
    end
    rail_budget_sampling = 1'b0;
  endtask

  // True when no rail budget update lands between two cycles
  function automatic bit rail_budget_steady(input int unsigned rail, input longint first,
                                            input longint second);
    longint low;
    longint high;
    low  = (first < second) ? first : second;
    high = (first < second) ? second : first;
    foreach (rail_sample_cycles[rail][i]) begin
      longint update;
      update = rail_sample_cycles[rail][i] + RailBudgetLatency;
      if (update > low && update <= high) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Picks the captured budget of every rail for an allocation started in
  // cycle start, from the reads with no update between them and the start.
  // Those reads must agree, or the update timing is not the one modelled.
  function automatic void pick_captured_budgets(input int unsigned index, input longint start);
    for (int r = 0; r < NUM_RAILS; r++) begin
      bit     found;
      longint found_setup;
      found = 1'b0;
      foreach (rail_budget_reads[i]) begin
        if (rail_budget_reads[i].rail != r) continue;
        if (!rail_budget_steady(r, rail_budget_reads[i].setup, start)) continue;
        if (found) begin
          test_check(rail_budget_reads[i].data == captured_rail_budget[r], $sformatf(
                     "rail %0d RAIL_BUDGET 0x%05h in cycle %0d and 0x%05h in cycle %0d, no sample due between",
                     r, captured_rail_budget[r], found_setup - cycle0, rail_budget_reads[i].data,
                     rail_budget_reads[i].setup - cycle0));
          continue;
        end
        captured_rail_budget[r] = rail_budget_reads[i].data;
        found_setup = rail_budget_reads[i].setup;
        found = 1'b1;
      end
      test_check(found, $sformatf(
                 "sequence %0d rail %0d: no RAIL_BUDGET read shares the value of cycle %0d where stage A started",
                 index, r, start - cycle0));
    end
  endfunction

  // Observes the window that closed at the last boundary. With check_estimate
  // the estimates are compared with the reference model. With check_alloc at
  // 1 the sum of the shares of the same sequence is checked against
  // PACKAGE_BUDGET, and at 2 every share and core budget is compared with
  // the reference model as well.
  task automatic observe_interval(input bit check_estimate, input int check_alloc);
    longint base;
    ref_cfg_t win;
    ref_cfg_t act;
    longint counts[NUM_EVENTS];
    longint window[NUM_CORES][NUM_EVENTS];
    int unsigned index;

    base = boundary_cycle;
    index = boundary_index;
    win = window_set;
    act = window_active;
    window = window_counts;

    if (check_alloc >= 2) begin
      fork
        sample_rail_budgets(base + AllocStartEarliest - RailSampleSpacing,
                            base + AllocStartLatest + RailSampleSpacing);
      join_none
    end

    wait_until_cycle(base + EstimateReadDelay);
    for (int c = 0; c < NUM_CORES; c++) reg_read(REG_CORE_ISSUED + 16'(4 * c), read_issued[c]);
    for (int c = 0; c < NUM_CORES; c++) begin
      test_check(COUNT_W'(read_issued[c]) == COUNT_W'(window[c][win.issue_event]), $sformatf(
                 "window %0d core %0d CORE_ISSUED %0d, plant issued %0d",
                 index,
                 c,
                 read_issued[c],
                 window[c][win.issue_event]
                 ));
    end

    if (check_estimate) begin
      for (int k = 0; k < NUM_HOTSPOTS; k++)
      reg_read(REG_HOTSPOT_TEMP + 16'(4 * k), read_hotspot[k]);
      for (int c = 0; c < NUM_CORES; c++)
      reg_read(REG_CORE_ESTIMATE + 16'(4 * c), read_estimate[c]);
      for (int c = 0; c < NUM_CORES; c++) begin
        real expected;
        real seen;
        real error;
        counts = window[c];
        expected = ref_estimate(
            win,
            act,
            counts,
            window_voltage[c/CORES_PER_RAIL],
            read_hotspot[c/CORES_PER_CLUSTER][TEMP_W-1:0]
        );
        seen = real'(read_estimate[c][POWER_W-1:0]) * POWER_LSB;
        error = (seen - expected) / CORE_FULL_SCALE;
        if (error < 0.0) error = -error;
        if (error > est_error_max) est_error_max = error;
        est_checks++;
        if (error > 0.0025) begin
          $display(
              "ESTIMATE window %0d core %0d issued %0d dynamic %0.4f W leakage %0.4f W at %0d, %0d",
              index, c, counts[0], ref_dynamic(win, counts), ref_leakage(
              act, window_voltage[c/CORES_PER_RAIL], read_hotspot[c/CORES_PER_CLUSTER][TEMP_W-1:0]
              ), window_voltage[c/CORES_PER_RAIL], read_hotspot[c/CORES_PER_CLUSTER][TEMP_W-1:0]);
        end
        test_check(error <= 0.0025, $sformatf(
                   "window %0d core %0d estimate %0.4f W, model %0.4f W (%0.3f%% of full scale)",
                   index,
                   c,
                   seen,
                   expected,
                   100.0 * error
                   ));
      end
    end

    if (check_alloc > 0) begin
      real demand[NUM_CORES];
      real part_demand[NUM_PARTS];
      real share[NUM_PARTS];
      real core_budget[NUM_CORES];
      real budget;
      real share_sum;
      longint share_code_sum;

      for (int c = 0; c < NUM_CORES; c++) reg_read(REG_CORE_DEMAND + 16'(4 * c), read_demand[c]);

      // Stage A start from the E, C and L figures of this sequence
      if (check_alloc >= 2) begin
        logic [31:0] stage_cycles;
        longint start;
        start = base + 1;
        for (int s = STAGE_ESTIMATE; s < STAGE_ALLOCATE; s++) begin
          reg_read(REG_STAGE_CYCLES + 16'(4 * s), stage_cycles);
          start += longint'(stage_cycles[WD_LIMIT_W-1:0]) + 1;
        end
        wait (!rail_budget_sampling);
        pick_captured_budgets(index, start);
      end

      wait_until_cycle(base + AllocReadDelay);
      reg_read(REG_PACKAGE_BUDGET, read_package_budget);
      for (int p = 0; p < NUM_PARTS; p++) reg_read(REG_PART_SHARE + 16'(4 * p), read_share[p]);
      for (int c = 0; c < NUM_CORES; c++) reg_read(REG_CORE_BUDGET + 16'(4 * c), read_budget[c]);

      for (int p = 0; p < NUM_PARTS; p++) part_demand[p] = 0.0;
      for (int c = 0; c < NUM_CORES; c++) begin
        demand[c] = real'(read_demand[c][POWER_W-1:0]) * POWER_LSB;
        part_demand[act.core_part[c]] += demand[c];
      end
      budget = real'(read_package_budget[POWER_W-1:0]) * POWER_LSB;
      void'(ref_shares(act, part_demand, budget, share));
      ref_split(act, share, demand, core_budget);

      share_code_sum = 0;
      for (int p = 0; p < NUM_PARTS; p++) begin
        real seen;
        real error;
        seen = real'(read_share[p][POWER_W-1:0]) * POWER_LSB;
        share_code_sum += longint'(read_share[p][POWER_W-1:0]);
        error = seen - share[p];
        if (error < 0.0) error = -error;
        if (check_alloc < 2) continue;
        if (share[p] > 0.0 && error / share[p] > share_error_max)
          share_error_max = error / share[p];
        share_checks++;
        test_check(error <= 0.01 * share[p] + POWER_LSB, $sformatf(
                   "sequence %0d partition %0d share %0.4f W, model %0.4f W, budget %0.4f W",
                   index,
                   p,
                   seen,
                   share[p],
                   budget
                   ));
      end
      test_check(share_code_sum <= longint'(read_package_budget[POWER_W-1:0]), $sformatf(
                 "sequence %0d shares sum to %0d, above PACKAGE_BUDGET %0d",
                 index,
                 share_code_sum,
                 read_package_budget[POWER_W-1:0]
                 ));

      // Core budgets against the rail budget captured at the stage A start.
      // A rail that does not cut is compared core by core with the model. On
      // a rail that cuts, the cut only lowers budgets, so each core is held
      // at or below its uncut model budget, and the rail sum at or below the
      // captured budget.
      for (int r = 0; r < NUM_RAILS && check_alloc >= 2; r++) begin
        real    rail_sum;
        real    captured;
        longint seen_sum;
        bit     cut;
        rail_sum = 0.0;
        seen_sum = 0;
        captured = real'(captured_rail_budget[r][POWER_W-1:0]) * POWER_LSB;
        for (int i = 0; i < CORES_PER_RAIL; i++) begin
          rail_sum += core_budget[r*CORES_PER_RAIL+i];
          seen_sum += longint'(read_budget[r*CORES_PER_RAIL+i][POWER_W-1:0]);
        end
        cut = rail_sum >= 0.99 * captured;
        test_check(seen_sum <= longint'(captured_rail_budget[r][POWER_W-1:0]), $sformatf(
                   "sequence %0d rail %0d core budgets sum to %0.4f W, above the captured rail budget %0.4f W",
                   index,
                   r,
                   real'(seen_sum) * POWER_LSB,
                   captured
                   ));
        for (int i = 0; i < CORES_PER_RAIL; i++) begin
          int  c;
          real seen;
          real error;
          c = r * CORES_PER_RAIL + i;
          seen = real'(read_budget[c][POWER_W-1:0]) * POWER_LSB;
          error = seen - core_budget[c];
          if (cut) begin
            test_check(error <= 0.01 * core_budget[c] + 2.0 * POWER_LSB, $sformatf(
                       "sequence %0d core %0d budget %0.4f W, above the uncut model %0.4f W (rail %0d cut at a captured %0.4f W)",
                       index,
                       c,
                       seen,
                       core_budget[c],
                       r,
                       captured
                       ));
            continue;
          end
          if (error < 0.0) error = -error;
          if (core_budget[c] > 0.0 && error / core_budget[c] > budget_error_max) begin
            budget_error_max = error / core_budget[c];
          end
          budget_checks++;
          test_check(error <= 0.01 * core_budget[c] + 2.0 * POWER_LSB, $sformatf(
                     "sequence %0d core %0d budget %0.4f W, model %0.4f W (rail %0d captured at %0.4f W)",
                     index,
                     c,
                     seen,
                     core_budget[c],
                     r,
                     captured
                     ));
        end
      end
    end
  endtask

  // DROOP SCOREBOARD
  always @(posedge clk) begin
    if (u_droop_scoreboard.failed) test_fail(u_droop_scoreboard.failure);
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (!finished && cycle - test_start_cycle > max_cycles) begin
      test_fail($sformatf("watchdog after %0d cycles", max_cycles));
    end
  end

  // TESTS
  `include "hrt_tests_closed.svh"
  `include "hrt_tests_directed.svh"

  initial begin : main
    int unsigned seed;
    bit          found;

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("max_cycles=%d", max_cycles)) max_cycles_forced = 1'b1;
    void'($urandom(seed));

    plant_reset();
    reset_dut(8);
    check_first_boundaries();
    test_start_cycle = cycle;

    found = 1'b0;
    if (test_name != "") run_closed_test(test_name, found);
    if (!found && test_name != "") run_directed_test(test_name, found);
    if (!found) test_fail("unknown test");
    test_pass();
  end

endmodule
