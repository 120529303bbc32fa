// INTERRUPT SOURCES
// Every source the ports can reach is provoked with its enable clear, then
// enabled, stopped and cleared. The expected status is stepped in the model
// with every set the test causes, its own commits included. LOG_NONEMPTY
// follows LOG_STATUS. WATCHDOG cannot be reached, because every legal limit
// is at or above its stage's worst case.
localparam logic [15:0] MonPstateTimeout = 16'h064C;
localparam int MonFaultCore = 30;
localparam int MonTimeoutCore = 9;
localparam int MonTripRail = 1;
localparam int MonDropoutRail = 2;
localparam int MonInvalidHotspot = 3;

ref_irq_t    mon_irq;
logic [31:0] mon_irq_ignore = '0;  // side-effect bits a case cannot place in time
int          mon_write_land = -1;  // cycles from the setup of a monitor write to its effect

function automatic void mon_irq_set(input irq_e source);
  mon_irq.status[source] = 1'b1;
endfunction

task automatic mon_irq_compare(input string what);
  logic [31:0] status;
  logic [31:0] enable;
  int unsigned entries;
  int unsigned dropped;
  mon_log_status(entries, dropped);
  dir_read(REG_IRQ_STATUS, status);
  dir_read(REG_IRQ_ENABLE, enable);
  mon_irq.status[IRQ_LOG_NONEMPTY] = (entries != 0);
  test_check((status & ~mon_irq_ignore) == (mon_irq.status & ~mon_irq_ignore), $sformatf(
             "%s: IRQ_STATUS 0x%08h, model 0x%08h (ignoring 0x%08h)",
             what,
             status,
             mon_irq.status,
             mon_irq_ignore
             ));
  test_check(enable == mon_irq.enable, $sformatf(
             "%s: IRQ_ENABLE 0x%08h, model 0x%08h", what, enable, mon_irq.enable));
  mon_irq.status = (mon_irq.status & ~mon_irq_ignore) | (status & mon_irq_ignore);
endtask

// Writes IRQ_STATUS or IRQ_ENABLE two cycles ahead and returns its setup cycle
task automatic mon_irq_write(input logic [15:0] addr, input logic [31:0] data, input string what,
                             output longint setup);
  @(negedge clk);
  setup = mon_cycle() + 2;
  mon_write_at(setup, addr, data, what);
  if (addr == REG_IRQ_ENABLE) ref_irq_write_enable(mon_irq, data, 4'hF);
  else ref_irq_cycle(mon_irq, '0, 1'b1, data, 4'hF, mon_irq.status[IRQ_LOG_NONEMPTY]);
endtask

// Stage L may change binding_o, and with it log EV_LIMIT_BINDING, in every
// interval (the rail sum binds from the first stage L at the rail reset
// values). The quiet check therefore drains and compares after that entry
// can have been written and ends before the next stage L.
localparam longint MonQuietStart = longint'(WC_ESTIMATE + WC_CALIBRATE + WC_LIMITS + 3 + LOG_WAIT_MAX + 2);
localparam longint MonQuietSpan = 160;  // cycles the quiet check needs at most

task automatic mon_irq_quiet(input string what);
  longint setup;
  longint start;
  int unsigned drained;
  start = boundary_cycle + MonQuietStart;
  if (cycle > boundary_cycle + longint'(check_active.interval) - MonQuietSpan) begin
    start += longint'(check_active.interval);
  end
  wait_until_cycle(start);
  mon_irq_write(REG_IRQ_ENABLE, '0, what, setup);
  mon_log_drain(what, drained);
  mon_irq_write(REG_IRQ_STATUS, IRQ_ALL, what, setup);
  wait_cycles(4);
  mon_irq_compare({what, ", quiet"});
endtask

// Provokes one source and steps the model with every set it causes
task automatic mon_irq_provoke(input irq_e source);
  logic [31:0] status;
  int cores[$];
  case (source)
    IRQ_COMMIT_REJECT: begin
      dir_write(ADDR_DROOP_HOLD, 32'd7);
      dir_commit_and_check(status);
      test_check(status[STATUS_REJECTED] === 1'b1, $sformatf(
                 "hold of 7 not rejected, COMMIT_STATUS 0x%08h", status));
      dir_write(ADDR_DROOP_HOLD, 32'd255);
      mon_irq_set(IRQ_COMMIT_REJECT);
    end
    IRQ_COMMIT_APPLIED: begin
      dir_commit_applied("unchanged set");
      mon_irq_set(IRQ_COMMIT_APPLIED);
    end
    IRQ_MIN_SCALED: begin
      // Four 1 W rail budgets under an 8 W minimum of a 32 W partition
      dir_write(REG_EST_BIAS, 32'd4096);
      dir_write(REG_PART_MIN, 32'h800);
      dir_write(REG_RAIL_BUDGET_MAX, 32'h100);
      dir_commit_applied("minimum above the rail budgets");
      mon_irq_set(IRQ_COMMIT_APPLIED);
      wait_cycles(3 * INTERVAL_MIN);
      mon_irq_set(IRQ_MIN_SCALED);
    end
    IRQ_SENSOR_FAULT: begin
      code_force[MonFaultCore] = 252;
      wait_cycles(1100);
      mon_irq_set(IRQ_SENSOR_FAULT);
    end
    IRQ_DROPOUT: begin
      rail_dropout[MonDropoutRail] = 1'b1;
      wait_cycles(300);
      mon_irq_set(IRQ_DROPOUT);
    end
    IRQ_RAIL_TRIP: begin
      // A limit of 1 leaves no flagged core to raise, so the trip also
      // escalates past the guard levels at a time the test does not place
      mon_irq_ignore[IRQ_GUARD_BREAK] = 1'b1;
      dir_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * MonTripRail), 32'd1);
      dir_commit_applied("rail current limit of 1");
      mon_irq_set(IRQ_COMMIT_APPLIED);
      wait_cycles(150);
      mon_irq_set(IRQ_RAIL_TRIP);
    end
    IRQ_CRITICAL: begin
      // A critical reading sets CRITICAL alone, not EMERGENCY
      dir_write(REG_CRITICAL_LIMIT, 32'h100);
      dir_commit_applied("critical limit of 16 C");
      mon_irq_set(IRQ_COMMIT_APPLIED);
      wait_cycles(200);
      mon_irq_set(IRQ_CRITICAL);
    end
    IRQ_EMERGENCY: begin
      @(negedge clk);
      emergency = 1'b1;
      repeat (8) @(negedge clk);
      emergency = 1'b0;
      wait_cycles(10);
      mon_irq_set(IRQ_EMERGENCY);
    end
    IRQ_HOTSPOT_INVALID: begin
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (s / 5 == MonInvalidHotspot) sensor_invalid[s] = 1'b1;
      end
      wait_cycles(2 * INTERVAL_MIN + 100);
      mon_irq_set(IRQ_HOTSPOT_INVALID);
    end
    IRQ_PSTATE_TIMEOUT: begin
      core_ack_enable[MonTimeoutCore] = 1'b0;
      dir_write(REG_PSTATE_TARGET + 16'(4 * MonTimeoutCore), 32'd2);
      dir_write(MonPstateTimeout, 32'd32);
      dir_commit_applied("firmware P-state target with acknowledges withheld");
      mon_irq_set(IRQ_COMMIT_APPLIED);
      wait_cycles(2 * INTERVAL_MIN + 100);
      mon_irq_set(IRQ_PSTATE_TIMEOUT);
    end
    IRQ_DROOP_PENALTY: begin
      // BLAME_COUNT droops of core 0 within the blame window
      cores = '{0};
      repeat (4) begin
        mon_dip(cores, 30, 3);
        wait_cycles(40);
      end
      wait_cycles(100);
      mon_irq_set(IRQ_DROOP_PENALTY);
    end
    IRQ_LOG_OVERFLOW: begin
      // 160 droops into an empty log
      mon_irq_ignore[IRQ_DROOP_PENALTY] = 1'b1;
      mon_all_cores(cores);
      repeat (5) begin
        mon_dip(cores, 30, 3);
        wait_cycles(300);
      end
      mon_irq_set(IRQ_LOG_OVERFLOW);
    end
    IRQ_LOG_NONEMPTY: begin
      mon_irq_ignore[IRQ_DROOP_PENALTY] = 1'b1;
      cores = '{1};
      mon_dip(cores, 30, 3);
      wait_cycles(50);
    end
    default: test_fail($sformatf("no stimulus for %s", source.name()));
  endcase
endtask

// Stops a source that would set its bit again
task automatic mon_irq_stop(input irq_e source);
  int unsigned drained;
  case (source)
    IRQ_MIN_SCALED: begin
      dir_write(REG_EST_BIAS, 32'd0);
      dir_write(REG_PART_MIN, 32'd0);
      dir_write(REG_RAIL_BUDGET_MAX, 32'hFFFFF);
      dir_commit_applied("minimum back to 0");
      mon_irq_set(IRQ_COMMIT_APPLIED);
      wait_cycles(INTERVAL_MIN);
    end
    IRQ_SENSOR_FAULT: code_force[MonFaultCore] = DirCodeHigh;
    IRQ_DROPOUT: begin
      rail_dropout[MonDropoutRail] = 1'b0;
      wait_cycles(200);
    end
    IRQ_RAIL_TRIP: begin
      dir_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * MonTripRail), 32'hFFFF);
      dir_commit_applied("rail current limit restored");
      mon_irq_set(IRQ_COMMIT_APPLIED);
      wait_cycles(100);
    end
    IRQ_CRITICAL: begin
      dir_write(REG_CRITICAL_LIMIT, 32'h6E0);
      dir_commit_applied("critical limit restored");
      mon_irq_set(IRQ_COMMIT_APPLIED);
      wait_cycles(200);
    end
    IRQ_HOTSPOT_INVALID: begin
      sensor_invalid = '0;
      wait_cycles(2 * INTERVAL_MIN + 100);
    end
    IRQ_PSTATE_TIMEOUT: begin
      core_ack_enable[MonTimeoutCore] = 1'b1;
      wait_cycles(100);
    end
    IRQ_LOG_OVERFLOW: mon_log_drain("overflow stopped", drained);
    default: ;
  endcase
endtask

// Set with the enable clear, enabled, stopped and cleared by W1C. irq_o is
// registered from status and enable, so a write that lands at the end of
// cycle S + L shows on irq_o in S + L + 2. The first enable write measures
// L against REF_MON_WRITE_LAND (A1), and every later write must show it.
task automatic mon_irq_case(input irq_e source);
  logic [31:0] mask;
  longint start;
  longint setup;
  string what;

  what = source.name();
  mask = 32'(1) << source;
  mon_irq_ignore = '0;
  mon_irq_quiet(what);

  @(negedge clk);
  start = mon_cycle();
  mon_irq_provoke(source);
  mon_irq_compare({what, " set with every enable clear"});
  test_check(mon_irq.status[source] === 1'b1 || source == IRQ_LOG_NONEMPTY, $sformatf(
             "%s: not set", what));
  test_check(mon_irq_held(start, mon_now, 1'b0), {what, ": irq_o high with every enable clear"});

  mon_irq_write(REG_IRQ_ENABLE, mask, what, setup);
  mon_until(setup + 10);
  if (mon_write_land < 0) begin
    for (longint t = setup + 9; t >= setup; t--) begin
      if (mon_irq_ring[t%MonHistory] === 1'b1) mon_write_land = int'(t - setup - 2);
    end
    measure("write_effect_after_setup", real'(mon_write_land), "cycles");
    test_check(mon_write_land == REF_MON_WRITE_LAND, $sformatf(
               "%s: irq_o %s from the enable write's setup, write effect in S + %0d",
               what, mon_irq_trace(setup, setup + 9), mon_write_land));
  end
  test_check(mon_irq_held(setup, setup + mon_write_land + 1, 1'b0) &&
             mon_irq_held(setup + mon_write_land + 2, setup + 9, 1'b1), $sformatf(
             "%s: irq_o %s from the enable write's setup, expected a rise in S + %0d",
             what, mon_irq_trace(setup, setup + 9), mon_write_land + 2));

  mon_irq_stop(source);
  mon_irq_write(REG_IRQ_STATUS, mask, what, setup);
  mon_until(setup + 30);
  if (source == IRQ_LOG_NONEMPTY) begin
    int unsigned drained;
    test_check(mon_irq_held(setup, setup + 29, 1'b1), {what, ": W1C cleared the log level"});
    mon_irq_compare({what, " after W1C"});
    mon_log_drain(what, drained);
    wait_cycles(8);
    test_check(irq === 1'b0, {what, ": irq_o high with the log empty"});
  end else begin
    test_check(mon_irq_held(setup, setup + mon_write_land + 1, 1'b1) &&
               mon_irq_held(setup + mon_write_land + 2, setup + 29, 1'b0), $sformatf(
               "%s: irq_o %s from the W1C write's setup, expected a fall in S + %0d",
               what, mon_irq_trace(setup, setup + 12), mon_write_land + 2));
  end
  mon_irq_compare({what, " cleared"});
  $display("MON %s set, masked, enabled and cleared", what);
endtask

// A set in the cycle of a W1C of the same bit wins. The W1C lands in
// S + L, as measured by the first enable write. With the bit already set, a clear one
// cycle before the set shows as a one-cycle dip of irq_o, a clear in the set
// cycle shows nothing, and a clear one cycle after stands.
task automatic mon_irq_race_check(input irq_e source, input longint set_cycle, input int offset);
  longint land;
  land = set_cycle + offset;
  mon_until(set_cycle + 12);
  case (offset)
    -1: test_check(mon_irq_held(land - 2, land + 1, 1'b1) &&
                   mon_irq_held(land + 2, land + 2, 1'b0) &&
                   mon_irq_held(land + 3, set_cycle + 10, 1'b1), $sformatf(
                   "%s: W1C one cycle before the set in cycle %0d, irq_o %s from %0d",
                   source.name(), set_cycle, mon_irq_trace(land - 2, set_cycle + 10), land - 2));
    0: test_check(mon_irq_held(land - 2, set_cycle + 10, 1'b1), $sformatf(
                  "%s: W1C in the set cycle %0d won over the set, irq_o %s from %0d",
                  source.name(), set_cycle, mon_irq_trace(land - 2, set_cycle + 10), land - 2));
    default: test_check(mon_irq_held(land - 2, land + 1, 1'b1) &&
                        mon_irq_held(land + 2, set_cycle + 10, 1'b0), $sformatf(
                        "%s: W1C one cycle after the set in cycle %0d, irq_o %s from %0d",
                        source.name(), set_cycle, mon_irq_trace(land - 2, set_cycle + 10),
                        land - 2));
  endcase
endtask

// Rejects pulse in w + REF_COMMIT_RESULT for a COMMIT write whose access cycle is w
task automatic mon_irq_race_reject();
  logic [31:0] status;
  logic [31:0] mask;
  longint setup;

  mask = 32'(1) << IRQ_COMMIT_REJECT;
  mon_irq_write(REG_IRQ_ENABLE, mask, "reject race", setup);
  dir_write(ADDR_DROOP_HOLD, 32'd7);
  dir_commit_and_check(status);
  for (int offset = -1; offset <= 1; offset++) begin
    longint access;
    wait_cycles(20);
    dir_write(ADDR_COMMIT, 32'h1);
    @(negedge clk);
    access = mon_last().setup + 1;
    mon_write_at(access + REF_COMMIT_RESULT + offset - mon_write_land, REG_IRQ_STATUS, mask,
                 "W1C around a reject");
    mon_irq_race_check(IRQ_COMMIT_REJECT, access + REF_COMMIT_RESULT, offset);
  end
  dir_write(ADDR_DROOP_HOLD, 32'd255);
  mon_irq_write(REG_IRQ_ENABLE, '0, "reject race", setup);
endtask

// A rail that stays over its limit trips on every second evaluation. The
// evaluation is in phase 31 of the 32-cycle frame that starts in cycle 0,
// and rail_trip pulses in the phase 0 after it. A limit of 1 applied at
// boundary T is over from the first phase 31 after T, so the pulses fall in
// that cycle plus 1 and every 64 cycles on.
localparam int MonTripFrame = 32;

function automatic longint mon_trip_first(input longint applied);
  longint evaluation;
  evaluation = applied + 1;
  while (evaluation % MonTripFrame != MonTripFrame - 1) evaluation++;
  return evaluation + 1;
endfunction

// First predicted pulse whose W1C can still be set up from the cycle in progress
function automatic longint mon_trip_next(input longint first, input longint margin);
  longint pulse = first;
  while (pulse - margin <= mon_cycle() + 2) pulse += 2 * MonTripFrame;
  return pulse;
endfunction

task automatic mon_irq_race_trip();
  logic [31:0] mask;
  longint setup;
  longint first;
  longint seen;
  longint pulse;

  mask = 32'(1) << IRQ_RAIL_TRIP;
  mon_irq_write(REG_IRQ_STATUS, mask, "trip race", setup);
  mon_irq_write(REG_IRQ_ENABLE, mask, "trip race", setup);
  mon_until(setup + 8);
  test_check(mon_irq_held(setup + 4, setup + 7, 1'b0), $sformatf(
             "trip race: irq_o %s with RAIL_TRIP cleared before the limit", mon_irq_trace(
             setup + 4, setup + 7)));

  // First pulse after the limit is applied
  dir_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * MonTripRail), 32'd1);
  dir_commit_applied("rail current limit of 1 for the race");
  first = mon_trip_first(commit_apply - cycle0);
  mon_until(first + 2 * MonTripFrame + 4);
  seen = -1;
  for (longint t = commit_apply - cycle0; t <= first + 2 * MonTripFrame + 2; t++) begin
    if (seen < 0 && mon_irq_ring[t%MonHistory] === 1'b1) seen = t - 2;
  end
  measure("trip_first_pulse_after_boundary", real'(seen - (commit_apply - cycle0)), "cycles");
  test_check(seen == first, $sformatf(
             "trip race: first RAIL_TRIP set in cycle %0d (phase %0d), expected %0d, %0d cycles after boundary %0d",
             seen, seen % MonTripFrame, first, first - (commit_apply - cycle0),
             commit_apply - cycle0));

  // W1C one cycle before, in and one cycle after a pulse
  for (int offset = -1; offset <= 1; offset++) begin
    @(negedge clk);
    pulse = mon_trip_next(first, mon_write_land + 1);
    mon_write_at(pulse + offset - mon_write_land, REG_IRQ_STATUS, mask, "W1C around a trip");
    mon_irq_race_check(IRQ_RAIL_TRIP, pulse, offset);
  end

  // The cleared bit stays clear through the frame between two pulses
  mon_until(pulse + 2 * MonTripFrame + 4);
  test_check(mon_irq_held(pulse + 3, pulse + 2 * MonTripFrame + 1, 1'b0) &&
             mon_irq_held(pulse + 2 * MonTripFrame + 2, pulse + 2 * MonTripFrame + 3, 1'b1),
             $sformatf("trip race: irq_o %s from cycle %0d, expected the next set in %0d only",
                       mon_irq_trace(pulse + 3, pulse + 2 * MonTripFrame + 3), pulse + 3,
                       pulse + 2 * MonTripFrame));

  dir_write(REG_RAIL_CURRENT_LIMIT + 16'(4 * MonTripRail), 32'hFFFF);
  dir_commit_applied("rail current limit restored after the race");
  mon_irq_write(REG_IRQ_ENABLE, '0, "trip race", setup);
endtask

task automatic test_dir_mon_irq();
  irq_e sources[$];
  logic [31:0] status;
  longint setup;

  set_watchdog(120000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);
  ref_irq_reset(mon_irq);

  // Reset values and the enable register with strobes
  dir_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
  dir_read(REG_IRQ_STATUS, status);
  test_check((status & ~(32'(1) << IRQ_LOG_NONEMPTY)) == 32'h0, $sformatf(
             "IRQ_STATUS 0x%08h after reset", status));
  mon_irq_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, "enable all", setup);
  dir_expect(REG_IRQ_ENABLE, IRQ_ALL, "IRQ_ENABLE after all ones");
  begin
    logic err;
    u_apb.write(REG_IRQ_ENABLE, 32'h0, 4'b0010, err);
    test_check(err === 1'b0, "pslverr on an IRQ_ENABLE write with one strobe");
    ref_irq_write_enable(mon_irq, 32'h0, 4'b0010);
  end
  dir_expect(REG_IRQ_ENABLE, mon_irq.enable, "IRQ_ENABLE after clearing byte 1");
  mon_irq_write(REG_IRQ_ENABLE, '0, "enable none", setup);

  sources = '{
      IRQ_COMMIT_REJECT,
      IRQ_COMMIT_APPLIED,
      IRQ_SENSOR_FAULT,
      IRQ_DROPOUT,
      IRQ_EMERGENCY,
      IRQ_CRITICAL,
      IRQ_RAIL_TRIP,
      IRQ_HOTSPOT_INVALID,
      IRQ_PSTATE_TIMEOUT,
      IRQ_MIN_SCALED,
      IRQ_DROOP_PENALTY,
      IRQ_LOG_NONEMPTY,
      IRQ_LOG_OVERFLOW
  };
  foreach (sources[index]) mon_irq_case(sources[index]);

  mon_irq_race_reject();
  mon_irq_race_trip();
  measure("irq_sources", real'(sources.size()), "sources");
endtask
