// INTERRUPTS
localparam logic [15:0] ADDR_IRQ_STATUS = 16'h1000;
localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h1004;
localparam logic [31:0] IRQ_MASK = (32'd1 << NUM_IRQ) - 1;

// Cycle after reset of the first edge from a given cycle on at which irq_o
// shows the wanted value, or -1 after a limit
task automatic dir_wait_irq(input logic value, input int limit, output longint seen);
  seen = -1;
  for (int step = 0; step < limit; step++) begin
    @(posedge clk);
    if (irq === value) begin
      seen = cycle - dir_cycle0;
      return;
    end
  end
endtask

// Writes IRQ_STATUS with its setup phase in a given cycle after reset
task automatic dir_clear_at(input longint setup_cycle, input logic [31:0] bits);
  dir_wait_until(dir_cycle0 + setup_cycle - 1);
  dir_write(ADDR_IRQ_STATUS, bits);
endtask

task automatic test_dir_irq_log();
  logic [31:0] data;
  logic [31:0] status;
  longint rise;
  longint fall;
  longint set_delay;
  longint clear_delay;
  longint boundary;
  int land;
  logic err;

  set_watchdog(200000);
  mon_apb_check = 1'b1;
  dir_force_codes(DirCodeHigh);
  dir_reset(8);

  // Reset state and the enable register
  dir_expect(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
  dir_expect(ADDR_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
  dir_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
  dir_expect(ADDR_IRQ_ENABLE, IRQ_MASK, "IRQ_ENABLE after all ones");
  dir_write(ADDR_IRQ_ENABLE, 32'h0);
  test_check(irq === 1'b0, "irq_o high with nothing pending");

  // A rejected commit sets its bit, which irq_o shows only when enabled
  dir_write(ADDR_DROOP_HOLD, 32'd7);
  dir_commit_and_check(status);
  wait_cycles(20);
  dir_read(ADDR_IRQ_STATUS, data);
  test_check(data[IRQ_COMMIT_REJECT] === 1'b1 && data[IRQ_COMMIT_APPLIED] === 1'b0, $sformatf(
             "IRQ_STATUS 0x%08h after a rejected commit", data));
  test_check(irq === 1'b0, "irq_o high while every enable is clear");
  dir_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_APPLIED);
  wait_cycles(4);
  test_check(irq === 1'b0, "irq_o high with only another bit enabled");
  dir_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_REJECT);
  dir_wait_irq(1'b1, 8, rise);
  test_check(rise >= 0, "irq_o not raised after enabling a pending bit");

  // Write one to clear, and zeros clear nothing
  dir_write(ADDR_IRQ_STATUS, ~(32'(1) << IRQ_COMMIT_REJECT));
  dir_read(ADDR_IRQ_STATUS, data);
  test_check(data[IRQ_COMMIT_REJECT] === 1'b1, $sformatf(
             "IRQ_STATUS 0x%08h after writing zero to the bit", data));
  u_apb.write(ADDR_IRQ_STATUS, 32'(1) << IRQ_COMMIT_REJECT, 4'h0, err);
  dir_read(ADDR_IRQ_STATUS, data);
  test_check(data[IRQ_COMMIT_REJECT] === 1'b1, $sformatf(
             "IRQ_STATUS 0x%08h after a write with no strobe", data));
  dir_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_COMMIT_REJECT);
  dir_read(ADDR_IRQ_STATUS, data);
  test_check(data[IRQ_COMMIT_REJECT] === 1'b0, $sformatf("IRQ_STATUS 0x%08h after the clear", data
             ));
  dir_wait_irq(1'b0, 8, fall);
  test_check(fall >= 0, "irq_o still high after the clear");
  dir_write(ADDR_DROOP_HOLD, 32'd255);

  // Delay from a boundary to irq_o for an applied commit
  dir_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_APPLIED);
  boundary = 4 * INTERVAL_MIN;
  dir_commit_at(boundary - 100);
  dir_wait_until(dir_cycle0 + boundary);
  dir_wait_irq(1'b1, 40, rise);
  test_check(rise > boundary, "irq_o not raised by the applied commit");
  set_delay = rise - boundary;

  // Delay from a clear in setup cycle S to the fall of irq_o. The hook's
  // cycles give the cycle in which the W1C lands, two before irq_o falls.
  dir_clear_at(boundary + 200, 32'(1) << IRQ_COMMIT_APPLIED);
  dir_wait_irq(1'b0, 40, fall);
  test_check(fall > boundary + 200, "irq_o not lowered by the clear");
  clear_delay = fall - (boundary + 200);
  @(negedge clk);
  land = -1;
  for (longint t = mon_now; t > mon_last().setup; t--) begin
    if (mon_irq_ring[t%MonHistory] === 1'b0) land = int'(t - mon_last().setup - 2);
  end
  test_check(land == 1 || land == 2, $sformatf(
             "W1C reaches irq_o in S + %0d, outside A1 to the monitor's answer", land + 2));
  $display(
      "DIR irq_o rises %0d cycles after the boundary and falls %0d cycles after the clear setup",
      set_delay, clear_delay);

  // A set and a clear of the same bit in one cycle: the set wins, so irq_o
  // never falls. A clear one cycle earlier is undone by the set, and one
  // cycle later it stands. The set cycle of the second commit is one
  // interval after that of the first, which irq_o shows two cycles late.
  for (int shift = -1; shift <= 1; shift++) begin
    longint set_cycle;
    // Cast first, so that a negative shift is not zero-extended into an
    // unsigned product with INTERVAL_MIN
    boundary = longint'(6 + 2 * (shift + 1)) * longint'(INTERVAL_MIN);
    dir_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_COMMIT_APPLIED);
    dir_commit_at(boundary - 300);
    dir_wait_until(dir_cycle0 + boundary + set_delay + 8);
    test_check(irq === 1'b1, $sformatf("irq_o low after the commit at boundary %0d", boundary));
    @(negedge clk);
    set_cycle = -1;
    for (longint t = mon_now; t > mon_now - 30; t--) begin
      if (mon_irq_ring[t%MonHistory] === 1'b1 && mon_irq_ring[(t-1)%MonHistory] === 1'b0) begin
        set_cycle = t - 2;
      end
    end
    test_check(set_cycle >= 0, "rise of irq_o after the first commit not seen");

    // Second applied commit with a clear landing around its set
    boundary += INTERVAL_MIN;
    dir_commit_at(boundary - 300);
    set_cycle += longint'(INTERVAL_MIN);
    mon_write_at(set_cycle + shift - land, ADDR_IRQ_STATUS, 32'(1) << IRQ_COMMIT_APPLIED,
                 "W1C around an applied commit");
    mon_irq_race_check(IRQ_COMMIT_APPLIED, set_cycle, shift);
  end
endtask
