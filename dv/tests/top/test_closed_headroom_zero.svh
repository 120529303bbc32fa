// A core issuing 1.0 of its 3 instructions a cycle at RAMP_HEADROOM 0, with
// no limit binding. Its caps sit on its usage, so it must read held or under
// and never filled in 20 intervals. No register shows the band, so it is
// taken from the issued count and the available slots at the ports, and the
// core must also never get a grant, seen as an output level that never falls.
localparam int unsigned HeadroomCore = 0;
localparam real HeadroomIssue = 1.0;
localparam int HeadroomSettleWindows = 6;
localparam int HeadroomWindows = 20;

task automatic test_closed_headroom_zero();
  int unsigned filled;
  int unsigned held;
  real         ratio_min;
  real         ratio_max;
  int          level_min;
  int          level_max;
  int          falls;

  set_watchdog(60_000);
  set_workloads(0, 31, WorkLight);
  set_workloads(HeadroomCore, HeadroomCore, WorkHeavy);
  core_rate[HeadroomCore] = HeadroomIssue;

  // SETUP
  write_plant_model(512);
  write_package_loops();
  reg_write(REG_RAMP_HEADROOM, 0);
  reg_write(REG_RAMP_STEP, 128);
  wait_boundary();
  commit_or_fail();
  for (int window = 0; window < HeadroomSettleWindows; window++) wait_boundary();
  fill_rise_start();

  // OBSERVATION
  // The grant of a filled window is applied just after the next boundary,
  // so the levels are watched from the first window to one boundary past
  // the last.
  filled = 0;
  held = 0;
  ratio_min = 1.0e9;
  ratio_max = 0.0;
  level_min = 15;
  level_max = 0;
  falls = 0;
  for (int window = 0; window < HeadroomWindows; window++) begin
    wait_boundary();
    if (window == 0) fill_watch_cores(HeadroomCore, HeadroomCore);
    if (fill_band(HeadroomCore) == BAND_FILLED) filled++;
    if (fill_band(HeadroomCore) == BAND_HELD) held++;
    if (fill_ratio(HeadroomCore) < ratio_min) ratio_min = fill_ratio(HeadroomCore);
    if (fill_ratio(HeadroomCore) > ratio_max) ratio_max = fill_ratio(HeadroomCore);
    if (fill_end_level[HeadroomCore] < level_min) level_min = fill_end_level[HeadroomCore];
    if (fill_end_level[HeadroomCore] > level_max) level_max = fill_end_level[HeadroomCore];
    $display("HEADROOM %s window %0d core %0d level %0d issued %0d of %0d available, fill %0.4f, %s",
             test_name, window, HeadroomCore, fill_end_level[HeadroomCore],
             fill_issued(HeadroomCore), 3 * fill_avail[HeadroomCore] / 128,
             fill_ratio(HeadroomCore), fill_band_name(fill_band(HeadroomCore)));
  end
  wait_boundary();
  falls = fill_falls[HeadroomCore];
  fill_watch_cores(1, 0);

  measure("filled_windows", real'(filled), "windows");
  measure("held_windows", real'(held), "windows");
  measure("fill_min", ratio_min, "of the available slots");
  measure("fill_max", ratio_max, "of the available slots");
  measure("level_min", real'(level_min), "level");
  measure("level_max", real'(level_max), "level");
  measure("level_falls", real'(falls), "falls");
  fill_rise_report("headroom");
  test_check(level_min > 0, $sformatf("core %0d never left level 0, so its cap was not on its usage",
                                      HeadroomCore));
  test_check(filled == 0, $sformatf("core %0d filled in %0d of %0d windows at headroom 0",
                                    HeadroomCore, filled, HeadroomWindows));
  test_check(falls == 0, $sformatf("core %0d output level fell %0d times, so it was granted",
                                   HeadroomCore, falls));
  report_invariants();
endtask
