// Formal harness for the read latency of the monitor register port.
module hrt_formal_monitor
  import hrt_pkg::*;
(
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input interval_t                                           win_interval_i,
    input logic            [NUM_CORES-1:0][    PART_IDX_W-1:0] win_core_part_i,
    input hrt_seq_t                                            seq_i,
    input hrt_regbus_req_t                                     reg_req_i,
    input hrt_mon_events_t                                     events_i,
    input level_t          [NUM_CORES-1:0]                     throttle_i,
    input logic            [NUM_CORES-1:0]                     stretch_i,
    input hrt_core_est_t   [NUM_CORES-1:0]                     est_i,
    input logic            [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count_i,
    input logic            [NUM_CORES-1:0][    PART_IDX_W-1:0] blamed_part_i
);

  // Latency bounds, in cycles after the first cycle of a request
  localparam int unsigned SimpleBound = 1;
  localparam int unsigned LogBound = 2;
  localparam int unsigned CounterBound = 3;
  localparam int unsigned ClearSlots = 128;
  localparam int unsigned ClearReadBound = 131;  // cycles after reset

  localparam logic [APB_ADDR_W-1:0] AddrLogDataLo = 16'h1010;
  localparam logic [APB_ADDR_W-1:0] AddrCounterBase = 16'h1100;
  localparam logic [APB_ADDR_W-1:0] AddrCounterEnd = 16'h1100 + 16'(8 * 120);

  // Monitor state encodings, by value because the front end cannot reach a local enum
  localparam logic [1:0] BusIdle = 2'd0;
  localparam logic [1:0] BusLog = 2'd1;
  localparam logic [1:0] BusCounter = 2'd2;
  localparam logic [1:0] WalkClear = 2'd0;
  localparam logic [1:0] WalkWrite = 2'd3;

  typedef enum logic [1:0] {
    KindSimple,
    KindLog,
    KindCounter
  } kind_e;

  hrt_regbus_rsp_t reg_rsp;
  logic            irq;

  hrt_monitor u_mon (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .win_interval_i (win_interval_i),
      .win_core_part_i(win_core_part_i),
      .seq_i          (seq_i),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp),
      .events_i       (events_i),
      .throttle_i     (throttle_i),
      .stretch_i      (stretch_i),
      .est_i          (est_i),
      .charge_count_i (charge_count_i),
      .blamed_part_i  (blamed_part_i),
      .irq_o          (irq)
  );

  // REQUEST CLASS
  logic  [APB_ADDR_W-1:0] word_addr;
  logic                   counter_low;
  kind_e                  kind;

  assign word_addr   = {reg_req_i.addr[APB_ADDR_W-1:2], 2'b00};
  assign counter_low = word_addr >= AddrCounterBase && word_addr < AddrCounterEnd && !word_addr[2];

  always_comb begin
    if (reg_req_i.write) begin
      kind = KindSimple;
    end else if (word_addr == AddrLogDataLo) begin
      kind = KindLog;
    end else if (counter_low) begin
      kind = KindCounter;
    end else begin
      kind = KindSimple;
    end
  end

  // SHADOW STATE
  logic                  pending_q;  // a request was seen and not answered
  kind_e                 kind_q;
  logic            [7:0] age_q;  // cycles since its first cycle
  logic            [7:0] since_reset_q;  // saturating
  logic                  early_q;  // the request began inside the clearing walk
  logic                  first;
  logic            [7:0] age;
  logic                  early;
  kind_e                 kind_now;
  logic                  ready_prev_q;
  hrt_regbus_req_t       req_q;

  assign first    = reg_req_i.valid && !pending_q;
  assign age      = pending_q ? age_q : '0;
  assign early    = pending_q ? early_q : since_reset_q < 8'(ClearSlots);
  assign kind_now = pending_q ? kind_q : kind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      kind_q        <= KindSimple;
      age_q         <= '0;
      since_reset_q <= '0;
      early_q       <= 1'b0;
      ready_prev_q  <= 1'b0;
      req_q         <= '0;
    end else begin
      ready_prev_q <= reg_rsp.ready;
      req_q        <= reg_req_i;
      if (since_reset_q != '1) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
      if (reg_rsp.ready) begin
        pending_q <= 1'b0;
      end else if (reg_req_i.valid) begin
        pending_q <= 1'b1;
        kind_q    <= kind_now;
        early_q   <= early;
        age_q     <= (age == '1) ? age : age + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // INPUT CONSTRAINTS
  // The configuration unit holds a request with its fields until the cycle of
  // ready and drops valid in the cycle after it.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (rst_ni && started_q) begin
      if (req_q.valid && !ready_prev_q) begin
        assume (reg_req_i == req_q);
      end
      if (ready_prev_q) begin
        assume (!reg_req_i.valid);
      end
    end
  end

  // INDUCTION LEMMAS
  always_comb begin
    if (rst_ni) begin
      clear_l : assert ((u_mon.u_counters.state == WalkClear) == (since_reset_q < 8'(ClearSlots)));
      clear_index_l :
      assert (u_mon.u_counters.state != WalkClear || u_mon.u_counters.index == since_reset_q[6:0]);
      idle_l : assert (pending_q || (u_mon.bus_state == BusIdle && !u_mon.counter_pending));
      ready_l : assert (!reg_rsp.ready || pending_q);
      ready_idle_l :
      assert (!reg_rsp.ready || (u_mon.bus_state == BusIdle && !u_mon.counter_pending));
      held_l : assert (!pending_q || reg_req_i.valid);
      early_l : assert (!pending_q || !early_q || age_q <= since_reset_q);
      log_l :
      assert (!pending_q || kind_q != KindLog || reg_rsp.ready
              || (u_mon.bus_state == BusLog && age_q == 8'd1 && u_mon.log_read_valid));
      counter_l :
      assert (!pending_q || kind_q != KindCounter || reg_rsp.ready
              || (u_mon.bus_state == BusCounter
                  && (u_mon.counter_pending || u_mon.counter_valid)));
      counter_wait_l :
      assert (!pending_q || kind_q != KindCounter || early_q || reg_rsp.ready
              || age_q == 8'd1
              || (age_q == 8'd2 && u_mon.counter_valid));
      simple_l : assert (!pending_q || kind_q != KindSimple || reg_rsp.ready);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && reg_req_i.valid && !reg_rsp.ready) begin
      simple_latency_a : assert (kind_now != KindSimple || age < 8'(SimpleBound));
      log_latency_a : assert (kind_now != KindLog || age < 8'(LogBound));
      counter_latency_a : assert (kind_now != KindCounter || early || age < 8'(CounterBound));
      clear_latency_a :
      assert (kind_now != KindCounter || !early || since_reset_q < 8'(ClearReadBound));
    end
  end
`else
  // SIMULATION CHECKS
  logic waiting;

  assign waiting = reg_req_i.valid && !reg_rsp.ready;

  simple_latency_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting && kind_now == KindSimple |-> age < 8'(SimpleBound))
  else $error("register access answered late");

  log_latency_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting && kind_now == KindLog |-> age < 8'(LogBound))
  else $error("log read answered late");

  counter_latency_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting && kind_now == KindCounter && !early |-> age < 8'(CounterBound))
  else $error("counter read answered late");

  clear_latency_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting && kind_now == KindCounter && early |-> since_reset_q < 8'(ClearReadBound))
  else $error("counter read in the clearing walk answered late");
`endif

endmodule
