// Formal harness for the droop agent stretch hold and threshold 2 latency.
module hrt_formal_hold
  import hrt_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input hrt_droop_cfg_t                         cfg_i,
    input logic           [           CODE_W-1:0] code_i,
    input logic           [CORES_PER_CLUSTER-2:0] sib_deep_i,
    input logic           [CORES_PER_CLUSTER-2:0] sib_shallow_i,
    input logic           [CORES_PER_CLUSTER-2:0] sib_changed_i
);

  localparam int unsigned HoldMin = 8;
  localparam int unsigned HoldMax = 255;
  localparam int unsigned HeldW = 9;
  localparam logic [7:0] ResetHold = 8'd255;

  typedef logic [HeldW-1:0] held_t;

  hrt_droop_rsp_t rsp;

  hrt_droop_agent #(
      .cfg_t(hrt_droop_cfg_t)
  ) u_agent (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .code_i       (code_i),
      .sib_deep_i   (sib_deep_i),
      .sib_shallow_i(sib_shallow_i),
      .sib_changed_i(sib_changed_i),
      .rsp_o        (rsp)
  );

  // SHADOW STATE
  logic  [CODE_W-1:0] code_prev_q;  // code seen at the port one cycle ago
  logic               low_prev_q;  // that code was below threshold 2 then
  logic               stretch_due_q;  // threshold 2 crossing owed a stretch now
  logic               raise;
  held_t              held_q;  // cycles since the last raise, saturating
  logic  [       7:0] owed_q;  // hold taken at the last raise

  // Own stretch is raised on the registered code against the present
  // threshold, a sibling stretch on any sibling's deep compare.
  assign raise = ((code_prev_q < cfg_i.droop_th2) && !rsp.fault) || (|sib_deep_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_prev_q   <= '1;
      low_prev_q    <= 1'b0;
      stretch_due_q <= 1'b0;
      held_q        <= held_t'(1);
      owed_q        <= ResetHold;
    end else begin
      code_prev_q   <= code_i;
      low_prev_q    <= code_i < cfg_i.droop_th2;
      stretch_due_q <= low_prev_q && (code_prev_q < cfg_i.droop_th2) && !rsp.fault;
      if (raise) begin
        held_q <= held_t'(1);
        owed_q <= cfg_i.droop_hold;
      end else if (held_q != '1) begin
        held_q <= held_q + held_t'(1);
      end
    end
  end

`ifdef FORMAL
  // INPUT CONSTRAINTS
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (cfg_i.droop_hold >= 8'(HoldMin) && cfg_i.droop_hold <= 8'(HoldMax));
    assume (cfg_i.fault_time > 16'(cfg_i.droop_hold));
  end

  // INDUCTION LEMMAS
  // These tie the shadow state to the agent's own registers so that
  // induction does not start from states the agent cannot reach.
  held_t owed_left;

  assign owed_left = held_t'(owed_q) + held_t'(1) - held_q;

  always_comb begin
    if (rst_ni) begin
      code_copy_l : assert (code_prev_q == u_agent.code_q);
      stretch_copy_l : assert (rsp.stretch == (u_agent.req_q[0] || u_agent.req_q[1]));
      hold_left_l :
      assert (held_q > held_t'(owed_q)
              || (u_agent.req_q[0] && held_t'(u_agent.hold_q[0]) >= owed_left)
              || (u_agent.req_q[1] && held_t'(u_agent.hold_q[1]) >= owed_left));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      hold_held_a : assert (rsp.stretch || (held_q > held_t'(owed_q)));
      deep_latency_a : assert (!stretch_due_q || rsp.stretch);
    end
  end
`else
  // SIMULATION CHECKS
  hold_held_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= held_t'(owed_q) |-> rsp.stretch)
  else $error("stretch released before its hold");

  deep_latency_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (code_i < cfg_i.droop_th2) ##1 ((code_prev_q < cfg_i.droop_th2) && !rsp.fault) |=> rsp.stretch)
  else $error("stretch later than two cycles after a deep code");
`endif

endmodule
