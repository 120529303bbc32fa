// P-state policy and request handshake of one core.
module hrt_actuator_pstate
  import hrt_pkg::*;
(
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic           clk_i,
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           t0_i,
    input  level_t         level_i,            // target level of the core this cycle
    input  level_t         pstate_level_i,
    input  logic    [ 3:0] down_intervals_i,
    input  logic    [ 3:0] up_intervals_i,
    input  logic    [15:0] timeout_i,
    input  pstate_t        firmware_target_i,
    input  logic           ack_i,
    input  logic           level_full_i,       // output level of the core at 15
    output logic           valid_o,
    output pstate_t        target_o,
    output pstate_t        current_o,
    output pstate_t        slot_o,
    output logic           step_up_o,
    output logic    [ 3:0] high_run_o,
    output logic    [ 3:0] relief_run_o,
    output logic           timeout_o
);

  typedef logic [3:0] run_t;
  typedef logic [15:0] wait_t;

  // WINDOW FLAGS
  // Each flag covers one window, from its t0 to the cycle before the next t0.
  // Both reset low so the part window after reset never counts.
  localparam int unsigned ReliefMargin = 3;  // levels below PSTATE_LEVEL one step faster

  typedef logic [7:0] rate_t;  // slots per cycle, (16 - level) x (8 - P-state)

  logic  high_window_q;
  logic  relief_window_q;
  logic  level_high;
  logic  level_relief;
  rate_t present_rate;
  rate_t relief_rate;
  pstate_t current_q;

  // The slot rate of the target level at the present P-state is compared with
  // the rate of level PSTATE_LEVEL - 3 one P-state faster. A step up then
  // leaves the core below PSTATE_LEVEL even when stage X rounds by a level.
  assign present_rate = rate_t'(CAP_FULL - 32'(level_i)) * rate_t'(PSTATE_STEPS - 32'(current_q));
  assign relief_rate  = rate_t'(CAP_FULL + ReliefMargin - 32'(pstate_level_i))
                      * rate_t'(PSTATE_STEPS + 1 - 32'(current_q));
  assign level_high   = level_i >= pstate_level_i;
  assign level_relief = present_rate >= relief_rate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_window_q   <= 1'b0;
      relief_window_q <= 1'b0;
    end else if (t0_i) begin
      high_window_q   <= level_high;
      relief_window_q <= level_relief;
    end else begin
      high_window_q   <= high_window_q && level_high;
      relief_window_q <= relief_window_q && level_relief;
    end
  end

  // POLICY AT T0
  function automatic run_t count_up(run_t count);
    return (count == '1) ? count : count + run_t'(1);
  endfunction

  run_t    high_run_q;
  run_t    relief_run_q;
  run_t    high_run;
  run_t    relief_run;
  logic    valid_q;
  pstate_t target_q;
  logic    request;
  logic    request_up;
  pstate_t request_target;

  assign high_run = high_window_q ? count_up(high_run_q) : '0;
  assign relief_run = relief_window_q ? count_up(relief_run_q) : '0;

  hrt_actuator_step u_step (
      .high_run_i       (high_run),
      .relief_run_i     (relief_run),
      .down_intervals_i (down_intervals_i),
      .up_intervals_i   (up_intervals_i),
      .firmware_target_i(firmware_target_i),
      .current_i        (current_q),
      .level_full_i     (level_full_i),
      .request_o        (request),
      .request_up_o     (request_up),
      .request_target_o (request_target)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_run_q   <= '0;
      relief_run_q <= '0;
    end else if (t0_i) begin
      if (!valid_q && request) begin
        high_run_q   <= '0;
        relief_run_q <= '0;
      end else begin
        high_run_q   <= high_run;
        relief_run_q <= relief_run;
      end
    end
  end

  // HANDSHAKE
  wait_t wait_q;
  logic  timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      target_q  <= '0;
      current_q <= '0;
      wait_q    <= '0;
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= valid_q && !ack_i && ({1'b0, wait_q} + 17'd1 == {1'b0, timeout_i});
      if (valid_q) begin
        if (ack_i) begin
          valid_q   <= 1'b0;
          current_q <= target_q;
        end else if (wait_q != '1) begin
          wait_q <= wait_q + wait_t'(1);
        end
      end else if (t0_i && request) begin
        valid_q  <= 1'b1;
        target_q <= request_target;
        wait_q   <= '0;
      end
    end
  end

  assign valid_o   = valid_q;
  assign target_o  = target_q;
  assign current_o = current_q;
  assign timeout_o = timeout_q;
  assign step_up_o    = t0_i && !valid_q && request_up;
  assign slot_o       = (valid_q && target_q < current_q) ? target_q : current_q;
  assign high_run_o   = high_run;
  assign relief_run_o = relief_run;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Last cycle's request, kept here so the properties read plainly
  logic    asked_q;
  logic    acked_q;
  pstate_t asked_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q        <= 1'b0;
      acked_q        <= 1'b0;
      asked_target_q <= '0;
    end else begin
      asked_q        <= valid_o;
      acked_q        <= valid_o && ack_i;
      asked_target_q <= target_o;
    end
  end

  request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    asked_q && !acked_q |-> valid_o && (target_o == asked_target_q))
  else $error("P-state request dropped or changed before its acknowledge");

  request_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acked_q |-> !valid_o && (current_o == asked_target_q))
  else $error("P-state acknowledge not taken");

  timeout_keeps_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |-> valid_o)
  else $error("P-state timeout without a request");

  timeout_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |=> !timeout_o)
  else $error("P-state timeout longer than one cycle");
`endif

endmodule
