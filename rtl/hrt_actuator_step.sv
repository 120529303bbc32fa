// P-state step decision of one core at t0.
module hrt_actuator_step
  import hrt_pkg::*;
(
    input  logic    [3:0] high_run_i,         // windows in a row at or above PSTATE_LEVEL
    input  logic    [3:0] relief_run_i,       // windows in a row with room to step up
    input  logic    [3:0] down_intervals_i,
    input  logic    [3:0] up_intervals_i,
    input  pstate_t       firmware_target_i,
    input  pstate_t       current_i,
    input  logic          level_full_i,
    output logic          request_o,
    output logic          request_up_o,
    output pstate_t       request_target_o
);

  localparam pstate_t Slowest = pstate_t'(PSTATE_STEPS - 1);

  typedef logic [3:0] run_t;

  function automatic run_t at_least_one(run_t count);
    return (count == '0) ? run_t'(1) : count;
  endfunction

  logic step_down;
  logic step_up;
  logic firmware_slower;

  assign step_down = (high_run_i >= at_least_one(down_intervals_i)) && (current_i != Slowest);
  assign step_up = (relief_run_i >= at_least_one(up_intervals_i)) && (current_i > firmware_target_i);
  assign firmware_slower = firmware_target_i > current_i;

  // No level offsets a step up from level 15, so it waits with its counts kept
  always_comb begin
    request_o        = 1'b0;
    request_up_o     = 1'b0;
    request_target_o = current_i;
    if (step_down || firmware_slower) begin
      request_o        = 1'b1;
      request_target_o = current_i + pstate_t'(step_down);
      if (firmware_slower && firmware_target_i > request_target_o) begin
        request_target_o = firmware_target_i;
      end
    end else if (step_up && !level_full_i) begin
      request_o        = 1'b1;
      request_up_o     = 1'b1;
      request_target_o = current_i - pstate_t'(1);
    end
  end

endmodule
