// Core plant: workload demand, throttled issue, event mix and core power.
module hrt_core_model
  import hrt_pkg::*;
#(
    parameter int unsigned CoreIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input hrt_core_rsp_t rsp_i,
    input real voltage_i,
    input real temp_i,
    input int workload_i,
    input real rate_i,  // issues per cycle, below 0 keeps the workload's
    input real mix_scale_i,  // scales events 1 to 14 per issued instruction
    input real fill_i,  // part of the offered slots a cut core issues
    input logic ack_enable_i,
    input logic saturate_events_i,  // every event at 3 counts, unthrottled
    output logic [NUM_EVENTS-1:0][EVENT_W-1:0] events_o,
    output logic pstate_ack_o,
    output real power_o,
    output real current_o
);

  // WORKLOADS
  typedef enum int {
    WL_IDLE   = 0,
    WL_LIGHT  = 1,
    WL_HEAVY  = 2,
    WL_VIRUS  = 3,
    WL_VECTOR = 4
  } workload_e;

  localparam real VoltageNominal = 0.85;
  localparam real LeakageNominal = 0.6;  // watts at nominal voltage and 60 C

  // Watts drawn by one count per cycle of each event at nominal voltage
  localparam real EventPower[NUM_EVENTS] = '{
      1.10,
      0.30,
      0.55,
      0.45,
      0.90,
      0.90,
      0.90,
      0.90,
      0.20,
      0.70,
      1.30,
      0.75,
      0.60,
      0.95,
      0.30,
      0.10
  };

  // SETTINGS
  workload_e workload;
  real demand_rate;
  real event_mix[NUM_EVENTS];  // events per issued instruction
  int unsigned ack_delay = 16;

  localparam int unsigned BacklogDepth = 16;  // instructions waiting to issue

  // STATE
  real credit;
  int unsigned backlog;
  pstate_t pstate;
  int unsigned ack_count;
  longint stretched_cycles;
  logic [NUM_EVENTS-1:0][EVENT_W-1:0] events_q;
  bit ack_q;

  assign events_o = events_q;
  assign pstate_ack_o = ack_q;

  function automatic void set_workload(input int kind);
    workload = workload_e'(kind);
    for (int e = 1; e < NUM_EVENTS; e++) event_mix[e] = 0.0;
    event_mix[0]  = 1.0;
    event_mix[1]  = 0.50;
    event_mix[2]  = 0.30;
    event_mix[3]  = 0.15;
    event_mix[8]  = 0.15;
    event_mix[9]  = 0.05;
    event_mix[10] = 0.02;
    event_mix[11] = 0.10;
    event_mix[12] = 0.05;
    event_mix[13] = 0.01;
    event_mix[14] = 0.05;
    for (int e = 4; e < 8; e++) event_mix[e] = 0.05;
    case (workload)
      WL_IDLE:  demand_rate = 0.05;
      WL_LIGHT: demand_rate = 0.60;
      WL_HEAVY: demand_rate = 2.40;
      WL_VIRUS: begin
        demand_rate = 2.9;
        for (int e = 1; e < 15; e++) event_mix[e] = 0.55;
      end
      WL_VECTOR: begin
        demand_rate = 1.50;
        for (int e = 4; e < 8; e++) event_mix[e] = 0.70;
      end
      default:  demand_rate = 0.0;
    endcase
    if (rate_i >= 0.0) demand_rate = rate_i;
    for (int e = 1; e < NUM_EVENTS - 1; e++) event_mix[e] *= mix_scale_i;
  endfunction

  always @(workload_i or rate_i or mix_scale_i) set_workload(workload_i);

  // ISSUE AND EVENTS
  // The throttle cap and the P-state feed a credit bucket one issue deep
  // beyond a cycle's peak, so the issued count of any window stays within
  // four of the integrated cap. A real core never fills every slot a cap
  // offers, so the credit only gets fill_i of them. Work the core wants but
  // cannot issue waits in a short backlog, so a core cut below its demand
  // issues fill_i of its slots and not fewer.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit <= 0.0;
      backlog <= 0;
      events_q <= '0;
      stretched_cycles <= 0;
    end else begin
      real                                allowed;
      real                                next_credit;
      int                                 wanted;
      int                                 waiting;
      int                                 issue;
      int                                 count;
      logic [NUM_EVENTS-1:0][EVENT_W-1:0] next_events;

      allowed = real'(CAP_FULL - int'(rsp_i.throttle)) / real'(CAP_FULL) * real'(ISSUE_PEAK)
              * real'(PSTATE_STEPS - int'(pstate)) / real'(PSTATE_STEPS) * fill_i;

      // Half clock while stretched
      if (rsp_i.stretch) begin
        allowed = 0.5 * allowed;
        stretched_cycles <= stretched_cycles + 1;
      end
      next_credit = credit + allowed;
      if (next_credit > real'(ISSUE_PEAK + 1)) next_credit = real'(ISSUE_PEAK + 1);

      // Demand draw: three issue slots, each wanted with probability rate / 3
      wanted = 0;
      for (int slot = 0; slot < ISSUE_PEAK; slot++) begin
        if (real'($urandom_range(65535)) / 65536.0 < demand_rate / real'(ISSUE_PEAK)) wanted++;
      end
      waiting = int'(backlog) + wanted;
      if (waiting > int'(BacklogDepth)) waiting = int'(BacklogDepth);
      issue = int'($floor(next_credit));
      if (issue > waiting) issue = waiting;
      if (issue > int'(ISSUE_PEAK)) issue = int'(ISSUE_PEAK);
      credit <= next_credit - real'(issue);
      backlog <= waiting - issue;

      next_events = '0;
      next_events[0] = EVENT_W'(issue);
      for (int e = 1; e < NUM_EVENTS - 1; e++) begin
        count = int'($floor(real'(issue) * event_mix[e] + real'($urandom_range(65535)) / 65536.0));
        if (count > ISSUE_PEAK) count = ISSUE_PEAK;
        next_events[e] = EVENT_W'(count);
      end
      next_events[NUM_EVENTS-1] = (issue == 0 && waiting > 0) ? EVENT_W'(1) : '0;
      if (saturate_events_i) next_events = '1;
      events_q <= next_events;
    end
  end

  // P-STATE HANDSHAKE
  // The acknowledge is a one-cycle pulse after ack_delay cycles of a valid
  // request, and the target becomes the present P-state with it.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pstate <= '0;
      ack_count <= 0;
      ack_q <= 1'b0;
    end else begin
      ack_q <= 1'b0;
      if (rsp_i.pstate_valid === 1'b1 && !ack_q && ack_enable_i) begin
        if (ack_count + 1 >= ack_delay) begin
          ack_q <= 1'b1;
          pstate <= rsp_i.pstate_target;
          ack_count <= 0;
        end else begin
          ack_count <= ack_count + 1;
        end
      end else begin
        ack_count <= 0;
      end
    end
  end

  // POWER
  always_comb begin
    real dynamic;
    real leakage;
    real scale;
    scale   = (voltage_i / VoltageNominal) * (voltage_i / VoltageNominal);
    dynamic = 0.0;
    for (int e = 0; e < NUM_EVENTS; e++) dynamic += EventPower[e] * real'(events_q[e]);
    leakage = LeakageNominal * scale * (voltage_i / VoltageNominal) * $exp(0.02 * (temp_i - 60.0));
    power_o = dynamic * scale + leakage;
    current_o = (voltage_i > 0.1) ? power_o / voltage_i : 0.0;
  end

endmodule
