// Formal harness for the P-state request handshake of one core.
module hrt_formal_pstate
  import hrt_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              t0_i,
    input level_t            level_i,
    input level_t            pstate_level_i,
    input logic     [   3:0] down_intervals_i,
    input logic     [   3:0] up_intervals_i,
    input logic     [  15:0] timeout_i,
    input pstate_t           firmware_target_i,
    input logic              ack_i,
    input logic              level_full_i
);

  logic    valid;
  pstate_t target;
  pstate_t current;
  logic    timeout;
  pstate_t slot;
  logic    step_up;
  // The run counts are for the actuator's levels block
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [3:0] high_run;
  logic    [3:0] relief_run;
  /* verilator lint_on UNUSEDSIGNAL */

  hrt_actuator_pstate u_pstate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .t0_i             (t0_i),
      .level_i          (level_i),
      .pstate_level_i   (pstate_level_i),
      .down_intervals_i (down_intervals_i),
      .up_intervals_i   (up_intervals_i),
      .timeout_i        (timeout_i),
      .firmware_target_i(firmware_target_i),
      .ack_i            (ack_i),
      .level_full_i     (level_full_i),
      .valid_o          (valid),
      .target_o         (target),
      .current_o        (current),
      .slot_o           (slot),
      .step_up_o        (step_up),
      .high_run_o       (high_run),
      .relief_run_o     (relief_run),
      .timeout_o        (timeout)
  );

  // SHADOW STATE
  logic    valid_prev_q;  // request valid last cycle
  logic    acked_prev_q;  // and acknowledged then
  pstate_t target_prev_q;
  logic    step_up_prev_q;
  logic    full_prev_q;  // output level at 15 last cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prev_q   <= 1'b0;
      acked_prev_q   <= 1'b0;
      target_prev_q  <= '0;
      step_up_prev_q <= 1'b0;
      full_prev_q    <= 1'b0;
    end else begin
      valid_prev_q   <= valid;
      acked_prev_q   <= valid && ack_i;
      target_prev_q  <= target;
      step_up_prev_q <= step_up;
      full_prev_q    <= level_full_i;
    end
  end

`ifdef FORMAL
  // INPUT CONSTRAINTS
  // Every input, the acknowledge included, is free after reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // INDUCTION LEMMAS
  always_comb begin
    if (rst_ni) begin
      valid_copy_l : assert (valid_prev_q || !acked_prev_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      request_held_a : assert (!valid_prev_q || acked_prev_q || (valid && target == target_prev_q));
      request_done_a : assert (!acked_prev_q || (!valid && current == target_prev_q));
      timeout_keeps_a : assert (!timeout || valid);
      // A faster request shows only after a step-up issue, and never from level 15
      step_up_shown_a : assert (valid_prev_q || !valid || target >= current || step_up_prev_q);
      step_up_issued_a : assert (!step_up_prev_q || (valid && target + 3'd1 == current));
      step_up_not_full_a : assert (!step_up_prev_q || !full_prev_q);
      slot_a : assert (slot <= current && (valid || slot == current) && (!valid || slot <= target));
    end
  end
`endif

endmodule
