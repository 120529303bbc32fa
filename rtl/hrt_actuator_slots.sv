// Available slots of every core, summed over each window.
module hrt_actuator_slots
  import hrt_pkg::*;
(
    input  logic                    clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    t0_i,
    input  level_t  [NUM_CORES-1:0] level_i,           // slow and output level
    input  pstate_t [NUM_CORES-1:0] pstate_current_i,
    input  logic    [NUM_CORES-1:0] stretch_i,
    output avail_t  [NUM_CORES-1:0] avail_o
);

  typedef logic [$clog2(AVAIL_UNIT+1)-1:0] slots_t;

  function automatic slots_t slots_of(level_t level, pstate_t pstate);
    return (slots_t'(CAP_FULL) - slots_t'(level)) * (slots_t'(PSTATE_STEPS) - slots_t'(pstate));
  endfunction

  // WINDOW SUMS
  // The product is registered first, so a t0 capture adds the last cycle of
  // the old window while the t0 cycle's own slots start the new one. A
  // stretched cycle registers no slots, because the core's clock runs slow.
  slots_t [NUM_CORES-1:0] slots_q;
  avail_t [NUM_CORES-1:0] window_q;
  avail_t [NUM_CORES-1:0] avail_q;
  logic                   t0_q;

  function automatic avail_t add_saturated(avail_t sum, slots_t slots);
    logic [AVAIL_W:0] total;
    total = {1'b0, sum} + (AVAIL_W + 1)'(slots);
    return total[AVAIL_W] ? '1 : total[AVAIL_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q  <= '0;
      window_q <= '0;
      avail_q  <= '0;
      t0_q     <= 1'b0;
    end else begin
      t0_q <= t0_i;
      for (int c = 0; c < NUM_CORES; c++) begin
        slots_q[c] <= stretch_i[c] ? '0 : slots_of(level_i[c], pstate_current_i[c]);
        if (t0_q) begin
          window_q[c] <= avail_t'(slots_q[c]);
        end else begin
          window_q[c] <= add_saturated(window_q[c], slots_q[c]);
        end
        if (t0_i) begin
          avail_q[c] <= add_saturated(window_q[c], slots_q[c]);
        end
      end
    end
  end

  assign avail_o = avail_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_slot_checks
    window_grows_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !t0_q |=> window_q[c] >= $past(window_q[c]))
    else $error("window slots of core %0d fell inside a window", c);

    avail_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !t0_i |=> avail_q[c] == $past(avail_q[c]))
    else $error("available slots of core %0d changed outside t0", c);
  end
`endif

endmodule
