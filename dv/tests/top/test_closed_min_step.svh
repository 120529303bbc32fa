// RAMP_STEP at the lowest value the commit check accepts, 32 x (headroom + 1
// + B), at the reset headroom of 1 and at headroom 0, both at the reset
// tolerance. In each, 32 cores at 87% of their peak step to full work. The
// total issue rate of every window may exceed the previous one by at most the
// step, and the cores must still reach full work.
localparam real MinStepPartIssue = 0.87 * 3.0;
localparam real MinStepFullIssue = 3.0;
localparam int unsigned MinStepShift = 3;
localparam int unsigned MinStepBand = 2;  // B at shifts 3 and 4
localparam int unsigned MinStepHeadrooms[2] = '{1, 0};
localparam int MinStepPartWindows = 10;
localparam int MinStepFullWindows = 16;
localparam real MinStepReached = 0.9;  // of the die's peak in sixteenths

task automatic test_closed_min_step();
  real reached_min;

  set_watchdog(150_000);
  set_workloads(0, 31, WorkHeavy);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = MinStepPartIssue;
  reached_min = 1.0e9;

  // SETUP
  write_plant_model(512);
  write_package_loops();
  wait_boundary();
  commit_or_fail();

  foreach (MinStepHeadrooms[run]) begin
    int unsigned headroom;
    int unsigned step;
    string       label;

    headroom = MinStepHeadrooms[run];
    step = 32 * (headroom + 1 + MinStepBand);
    label = $sformatf("headroom%0d", headroom);

    // PART WORK
    // The step is lowered once the issue rate is steady. The testbench takes
    // the step of a window from the set active in it, while the grants that
    // opened the window were computed under the set before, so a lower step
    // committed during a ramp would be checked one window early.
    for (int c = 0; c < NUM_CORES; c++) core_rate[c] = MinStepPartIssue;
    for (int window = 0; window < MinStepPartWindows; window++) wait_boundary();
    reg_write(REG_RAMP_HEADROOM, headroom);
    reg_write(REG_CAP_TOL_SHIFT, MinStepShift);
    reg_write(REG_RAMP_STEP, step);
    commit_or_fail();
    fill_rise_start();
    measure({label, "_ramp_step"}, real'(active_cfg.ramp_step), "sixteenths");
    for (int window = 0; window < MinStepPartWindows; window++) wait_boundary();
    measure({label, "_part_issue_rate"}, issue_rate, "sixteenths");

    // FULL WORK
    for (int c = 0; c < NUM_CORES; c++) core_rate[c] = MinStepFullIssue;
    for (int window = 0; window < MinStepFullWindows; window++) begin
      wait_boundary();
      $display("STEP %s %s window %0d issue rate %0.2f sixteenths, rise max %0.2f", test_name,
               label, window, issue_rate, issue_rise_max);
    end
    measure({label, "_full_issue_rate"}, issue_rate, "sixteenths");
    fill_rise_report(label);
    if (issue_rate < reached_min) reached_min = issue_rate;
  end

  measure("full_issue_rate_min", reached_min, "sixteenths");
  test_check(reached_min >= MinStepReached * real'(NUM_CORES * CAP_FULL), $sformatf(
             "issue rate %0.1f sixteenths after %0d windows of full work, under %0.0f%% of the peak",
             reached_min, MinStepFullWindows, 100.0 * MinStepReached));
  report_invariants();
endtask
