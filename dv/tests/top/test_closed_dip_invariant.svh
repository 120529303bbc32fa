// All 32 cores at full work dip for single intervals: once to idle, once to
// half their work, then in random dips drawn on a fixed seed, each followed by
// full work. The total issue rate of every window may exceed the previous
// one by at most RAMP_STEP, on issued counts.
localparam real DipFullIssue = 3.0;
localparam real DipIdleIssue = 0.05;
localparam int DipRecoverWindows = 4;
localparam int DipRandomCount = 16;
localparam int unsigned DipSeed = 32'h5EED_D1B5;

// Draws of a fixed sequence, the same whatever the run's seed
int unsigned dip_state = DipSeed;

function automatic int unsigned dip_draw(input int unsigned range);
  dip_state = dip_state * 32'd1664525 + 32'd1013904223;
  return (dip_state >> 8) % range;
endfunction

function automatic void dip_all(input real issue);
  for (int c = 0; c < NUM_CORES; c++) core_rate[c] = issue;
endfunction

// Ends a dip set just after a boundary, so that it fills one window, and
// runs full work for a number of windows
task automatic dip_window(input string label, input int recover);
  wait_boundary();
  measure({label, "_dip_issue_rate"}, issue_rate, "sixteenths");
  dip_all(DipFullIssue);
  for (int window = 0; window < recover; window++) wait_boundary();
  measure({label, "_recovered_issue_rate"}, issue_rate, "sixteenths");
endtask

task automatic test_closed_dip_invariant();
  int unsigned windows_before;

  set_watchdog(200_000);
  set_workloads(0, 31, WorkHeavy);
  dip_all(DipFullIssue);
  dip_state = DipSeed;

  // SETUP
  write_plant_model(512);
  write_package_loops();
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < 8; window++) wait_boundary();
  measure("full_issue_rate", issue_rate, "sixteenths");
  measure("ramp_step", real'(active_cfg.ramp_step), "sixteenths");
  windows_before = issue_windows;
  fill_rise_start();

  // IDLE INTERVAL
  wait_boundary();
  dip_all(DipIdleIssue);
  dip_window("idle", DipRecoverWindows);

  // HALF-WORK INTERVAL
  dip_all(DipFullIssue / 2.0);
  dip_window("half", DipRecoverWindows);

  // RANDOM DIPS
  // Each dip takes a random half of the cores on average to a random part
  // of their work, and full work returns for one to three windows.
  for (int dip = 0; dip < DipRandomCount; dip++) begin
    int unsigned depth;
    int unsigned cores;
    cores = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      depth = dip_draw(20);
      if (dip_draw(2) == 0) begin
        core_rate[c] = DipIdleIssue + real'(depth) * (DipFullIssue - DipIdleIssue) / 20.0;
        cores++;
      end
    end
    $display("DIP %s random dip %0d on %0d cores", test_name, dip, cores);
    dip_window($sformatf("random%0d", dip), 1 + int'(dip_draw(3)));
  end

  measure("windows_checked", real'(issue_windows - windows_before), "windows");
  fill_rise_report("dips");
  report_invariants();
endtask
