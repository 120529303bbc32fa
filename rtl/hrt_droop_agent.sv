// Droop agent of one core: sensor thresholds, hold and sensor fault checks.
module hrt_droop_agent
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_droop_cfg_t
) (
    input  logic                                   clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                                   cfg_i,
    input  logic           [           CODE_W-1:0] code_i,
    input  logic           [CORES_PER_CLUSTER-2:0] sib_deep_i,
    input  logic           [CORES_PER_CLUSTER-2:0] sib_shallow_i,
    input  logic           [CORES_PER_CLUSTER-2:0] sib_changed_i,
    output hrt_droop_rsp_t                         rsp_o
);

  localparam int unsigned FilterDepth = 4;
  localparam int unsigned HoldW = 8;
  localparam int unsigned TimeW = 16;
  localparam int unsigned QuietW = 7;

  // Hold after reset release, whatever the configuration says
  localparam logic [HoldW-1:0] ResetHold = 8'd255;

  // The code counts as changing while a change was seen within this many cycles
  localparam logic [QuietW-1:0] ChangeSpan = 7'd64;

  typedef logic [CODE_W-1:0] code_t;
  typedef logic [HoldW-1:0] hold_t;
  typedef logic [TimeW-1:0] time_t;

  // CODE REGISTERS
  code_t                   code_q;
  code_t [FilterDepth-2:0] history_q;
  logic  [            1:0] primed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q    <= '1;
      history_q <= '1;
      primed_q  <= '0;
    end else begin
      code_q    <= code_i;
      history_q <= {history_q[FilterDepth-3:0], code_q};
      primed_q  <= {primed_q[0], 1'b1};
    end
  end

  // Moving minimum over the last four registered codes
  code_t filtered;

  always_comb begin
    filtered = code_q;
    for (int i = 0; i < FilterDepth - 1; i++) begin
      if (history_q[i] < filtered) begin
        filtered = history_q[i];
      end
    end
  end

  // COMPARES
  function automatic code_t release_point(code_t threshold, code_t hysteresis);
    logic [CODE_W:0] sum;
    sum = {1'b0, threshold} + {1'b0, hysteresis};
    return sum[CODE_W] ? '1 : sum[CODE_W-1:0];
  endfunction

  logic  fault_q;
  logic  fault_d;
  code_t release_deep;
  code_t release_shallow;
  logic  below_deep;
  logic  above_deep;
  logic  below_shallow;
  logic  above_shallow;
  logic  raise_deep;
  logic  raise_shallow;

  assign release_deep    = release_point(cfg_i.droop_th2, cfg_i.droop_hyst2);
  assign release_shallow = release_point(cfg_i.droop_th1, cfg_i.droop_hyst1);

  // Threshold 2 uses the registered code so stretch lands two cycles after the port
  assign below_deep    = code_q < cfg_i.droop_th2;
  assign above_deep    = code_q >= release_deep;
  assign below_shallow = filtered < cfg_i.droop_th1;
  assign above_shallow = filtered >= release_shallow;

  assign raise_deep    = below_deep && !fault_q;
  assign raise_shallow = below_shallow && !fault_q;

  // COMPARE STATE TO SIBLINGS
  logic deep_q;
  logic shallow_q;
  logic event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deep_q    <= 1'b0;
      shallow_q <= 1'b0;
      event_q   <= 1'b0;
    end else begin
      deep_q    <= !fault_d && (raise_deep || (deep_q && !above_deep));
      shallow_q <= !fault_d && (raise_shallow || (shallow_q && !above_shallow));
      event_q   <= !fault_d && raise_deep && !deep_q;
    end
  end

  // REQUESTS AND HOLDS
  // Own requests release on the code and the hold, propagated ones on the
  // siblings' compare state and their own hold. A faulted agent no longer
  // trusts its code, so its own requests release when the hold runs out.
  typedef enum logic [1:0] {
    ReqOwnStretch  = 2'd0,
    ReqSibStretch  = 2'd1,
    ReqOwnThrottle = 2'd2,
    ReqSibThrottle = 2'd3
  } request_e;

  localparam int unsigned NumRequests = 4;

  logic  [NumRequests-1:0] req_q;
  logic  [NumRequests-1:0] req_d;
  hold_t [NumRequests-1:0] hold_q;
  logic  [NumRequests-1:0] raise;
  logic  [NumRequests-1:0] clear_ok;

  always_comb begin
    raise[ReqOwnStretch]     = raise_deep;
    raise[ReqSibStretch]     = |sib_deep_i;
    raise[ReqOwnThrottle]    = raise_shallow;
    raise[ReqSibThrottle]    = |sib_shallow_i;

    clear_ok[ReqOwnStretch]  = above_deep || fault_q;
    clear_ok[ReqSibStretch]  = 1'b1;
    clear_ok[ReqOwnThrottle] = above_shallow || fault_q;
    clear_ok[ReqSibThrottle] = 1'b1;
  end

  for (genvar r = 0; r < NumRequests; r++) begin : g_request
    logic expired;
    assign expired  = hold_q[r] <= hold_t'(1);
    assign req_d[r] = raise[r] || (req_q[r] && !(expired && clear_ok[r]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q                  <= '0;
      req_q[ReqOwnStretch]   <= 1'b1;
      req_q[ReqOwnThrottle]  <= 1'b1;
      hold_q                 <= '0;
      hold_q[ReqOwnStretch]  <= ResetHold;
      hold_q[ReqOwnThrottle] <= ResetHold;
    end else begin
      req_q <= req_d;
      for (int r = 0; r < NumRequests; r++) begin
        if (raise[r]) begin
          hold_q[r] <= cfg_i.droop_hold;
        end else if (hold_q[r] != '0) begin
          hold_q[r] <= hold_q[r] - hold_t'(1);
        end
      end
    end
  end

  // Output flops, so stretch and throttle leave the agent straight from a register
  logic stretch_q;
  logic throttle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stretch_q  <= 1'b1;
      throttle_q <= 1'b1;
    end else begin
      stretch_q  <= req_d[ReqOwnStretch] || req_d[ReqSibStretch];
      throttle_q <= req_d[ReqOwnThrottle] || req_d[ReqSibThrottle];
    end
  end

  // SENSOR HEALTH
  logic in_range;
  logic changed_now;
  logic changed_q;
  logic sibling_moved;
  logic changing;
  time_t range_count_q;
  time_t stuck_count_q;
  time_t clear_count_q;
  logic [QuietW-1:0] quiet_q;
  logic range_fault;
  logic stuck_fault;
  logic clear_fault;

  assign in_range = (code_q >= cfg_i.code_valid_min) && (code_q <= cfg_i.code_valid_max);
  assign changed_now = primed_q[1] && (code_q != history_q[0]);
  assign sibling_moved = |sib_changed_i;
  assign changing = changed_q || (quiet_q < ChangeSpan - QuietW'(1));

  // Out of range for more than fault_time cycles in a row
  assign range_fault = primed_q[0] && !in_range && (range_count_q >= cfg_i.fault_time);

  // Unchanged through stuck_time cycles in which a sibling changed
  assign stuck_fault = !changed_q && sibling_moved &&
                       ({1'b0, stuck_count_q} + 17'd1 >= {1'b0, cfg_i.stuck_time});

  // In range and changing for fault_clear_time cycles in a row
  assign clear_fault = in_range && changing &&
                       ({1'b0, clear_count_q} + 17'd1 >= {1'b0, cfg_i.fault_clear_time});

  assign fault_d = fault_q ? !clear_fault : (range_fault || stuck_fault);

  function automatic time_t step_up(time_t count);
    return (count == '1) ? count : count + time_t'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q     <= 1'b0;
      quiet_q       <= ChangeSpan;
      range_count_q <= '0;
      stuck_count_q <= '0;
      clear_count_q <= '0;
      fault_q       <= 1'b0;
    end else begin
      changed_q <= changed_now;
      fault_q   <= fault_d;

      if (changed_q) begin
        quiet_q <= '0;
      end else if (quiet_q < ChangeSpan) begin
        quiet_q <= quiet_q + QuietW'(1);
      end

      if (fault_q || !primed_q[0] || in_range) begin
        range_count_q <= '0;
      end else begin
        range_count_q <= step_up(range_count_q);
      end

      if (fault_q || changed_q) begin
        stuck_count_q <= '0;
      end else if (sibling_moved) begin
        stuck_count_q <= step_up(stuck_count_q);
      end

      if (!fault_q || !in_range || !changing) begin
        clear_count_q <= '0;
      end else begin
        clear_count_q <= step_up(clear_count_q);
      end
    end
  end

  // RESPONSE
  always_comb begin
    rsp_o             = '0;
    rsp_o.stretch     = stretch_q;
    rsp_o.throttle    = throttle_q;
    rsp_o.fault       = fault_q;
    rsp_o.droop_event = event_q;
    rsp_o.deep        = deep_q;
    rsp_o.shallow     = shallow_q;
    rsp_o.changed     = changed_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Independent record of the longest hold still owed to the stretch output
  hold_t owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= ResetHold;
    end else if (raise[ReqOwnStretch] || raise[ReqSibStretch]) begin
      owed_q <= cfg_i.droop_hold;
    end else if (owed_q != '0) begin
      owed_q <= owed_q - hold_t'(1);
    end
  end

  stretch_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.stretch && (owed_q > hold_t'(1)) |=> rsp_o.stretch)
  else $error("stretch released before its hold");

  own_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (code_q < cfg_i.droop_th2) && !fault_q |=> rsp_o.stretch)
  else $error("own stretch later than two cycles");

  sibling_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|sib_deep_i) |=> rsp_o.stretch)
  else $error("sibling stretch later than one cycle");

  fault_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.fault |-> !rsp_o.deep && !rsp_o.shallow && !rsp_o.droop_event)
  else $error("faulted agent still propagating");

  event_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.droop_event |=> !rsp_o.droop_event)
  else $error("droop event longer than one cycle");
`endif

endmodule
