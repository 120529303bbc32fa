// Runs one PL1 phase and measures package power per window against the
// limit. Settling is the first window from which every later window stays
// within 2% of the limit. Overshoot is the largest short-window average
// above the limit, over the whole phase when the limit steps up and from
// the settling window on when it steps down.
task automatic limit_phase(input string label, input real limit, input bit step_up,
                           input int windows, output int settle, output real overshoot);
  real power[$];
  real peak [$];

  for (int window = 0; window < windows; window++) begin
    short_average_max = 0.0;
    wait_boundary();
    power.push_back(window_package_power);
    peak.push_back(short_average_max);
  end

  settle = windows;
  for (int window = windows - 1; window >= 0; window--) begin
    real error;
    error = (power[window] - limit) / limit;
    if (error < 0.0) error = -error;
    if (error > 0.02) break;
    settle = window;
  end

  overshoot = -1.0;
  for (int window = step_up ? 0 : settle; window < windows; window++) begin
    if ((peak[window] - limit) / limit > overshoot) overshoot = (peak[window] - limit) / limit;
  end
  measure({label, "_settle"}, real'(settle), "intervals");
  measure({label, "_overshoot"}, 100.0 * overshoot, "% of limit");
  measure({label, "_final_power"}, power[windows-1], "W");
endtask

// PL1 steps down by 30% and back up under a load well above both limits.
task automatic test_closed_limit_step();
  int  settle;
  real overshoot;
  real high_limit;
  real low_limit;

  set_watchdog(100_000);
  set_workloads(0, 15, WorkHeavy);
  set_workloads(16, 31, WorkVirus);
  high_limit = 110.0;
  low_limit  = 77.0;

  // SETUP
  write_plant_model(512);
  write_limits(high_limit, 1.3 * high_limit);
  wait_boundary();
  commit_or_fail();
  limit_phase("initial", high_limit, 1'b1, 25, settle, overshoot);

  // STEP DOWN
  write_limits(low_limit, 1.3 * high_limit);
  commit_or_fail();
  limit_phase("down", low_limit, 1'b0, 25, settle, overshoot);
  test_check(settle <= 20, $sformatf("PL1 step down settled after %0d intervals", settle));
  test_check(overshoot <= 0.05, $sformatf(
             "short-window overshoot %0.2f%% after the step down", 100.0 * overshoot));

  // STEP UP
  write_limits(high_limit, 1.3 * high_limit);
  commit_or_fail();
  limit_phase("up", high_limit, 1'b1, 25, settle, overshoot);
  test_check(settle <= 20, $sformatf("PL1 step up settled after %0d intervals", settle));
  test_check(overshoot <= 0.05, $sformatf(
             "short-window overshoot %0.2f%% after the step up", 100.0 * overshoot));
  report_invariants();
endtask
