// Monitor: register block, interrupts, timestamp, event log and counters.
module hrt_monitor
  import hrt_pkg::*;
(
    input  logic                                                clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  interval_t                                           win_interval_i,
    input  logic            [NUM_CORES-1:0][    PART_IDX_W-1:0] win_core_part_i,
    input  hrt_seq_t                                            seq_i,
    input  hrt_regbus_req_t                                     reg_req_i,
    output hrt_regbus_rsp_t                                     reg_rsp_o,
    input  hrt_mon_events_t                                     events_i,
    input  level_t          [NUM_CORES-1:0]                     throttle_i,
    input  logic            [NUM_CORES-1:0]                     stretch_i,
    input  hrt_core_est_t   [NUM_CORES-1:0]                     est_i,
    input  logic            [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count_i,
    input  logic            [NUM_CORES-1:0][    PART_IDX_W-1:0] blamed_part_i,
    output logic                                                irq_o
);

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] AddrIrqStatus = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] AddrIrqEnable = 16'h1004;
  localparam logic [APB_ADDR_W-1:0] AddrLogStatus = 16'h1008;
  localparam logic [APB_ADDR_W-1:0] AddrLogPop = 16'h100C;
  localparam logic [APB_ADDR_W-1:0] AddrLogDataLo = 16'h1010;
  localparam logic [APB_ADDR_W-1:0] AddrLogDataHi = 16'h1014;
  localparam logic [APB_ADDR_W-1:0] AddrTimestamp = 16'h1018;
  localparam logic [APB_ADDR_W-1:0] AddrCounterBase = 16'h1100;
  localparam int unsigned Counters = 120;
  localparam logic [APB_ADDR_W-1:0] AddrCounterEnd = AddrCounterBase + 16'(8 * Counters);

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_LOG,
    BUS_COUNTER
  } bus_state_e;

  // TIMESTAMP
  logic [31:0] timestamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timestamp <= '0;
    end else begin
      timestamp <= timestamp + 1'b1;
    end
  end

  // EVENT LOG
  logic               log_pop;
  logic               log_read;
  logic               log_read_valid;
  logic [       63:0] log_read_data;
  logic [        7:0] log_count;
  logic [       15:0] log_dropped;
  logic [NUM_IRQ-1:0] irq_set;

  hrt_monitor_log u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .events_i    (events_i),
      .timestamp_i (timestamp),
      .pop_i       (log_pop),
      .read_i      (log_read),
      .read_valid_o(log_read_valid),
      .read_data_o (log_read_data),
      .count_o     (log_count),
      .dropped_o   (log_dropped),
      .irq_set_o   (irq_set)
  );

  // COUNTERS
  logic        counter_read;
  logic [ 6:0] counter_index;
  logic        counter_taken;
  logic        counter_valid;
  logic [63:0] counter_data;
  logic        counter_clearing;

  hrt_monitor_counters u_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .win_interval_i (win_interval_i),
      .win_core_part_i(win_core_part_i),
      .seq_i          (seq_i),
      .est_i          (est_i),
      .throttle_i     (throttle_i),
      .stretch_i      (stretch_i),
      .charge_count_i (charge_count_i),
      .blamed_part_i  (blamed_part_i),
      .read_i         (counter_read),
      .read_index_i   (counter_index),
      .read_taken_o   (counter_taken),
      .read_valid_o   (counter_valid),
      .read_data_o    (counter_data),
      .clearing_o     (counter_clearing)
  );

  // DECODE
  logic                  accept;
  logic [APB_ADDR_W-1:0] word_addr;
  logic                  is_counter;
  logic                  counter_high;
  logic                  mapped;
  logic                  writable;
  logic [          31:0] write_mask;
  logic [APB_ADDR_W-3:0] counter_offset;  // in words

  assign word_addr      = {reg_req_i.addr[APB_ADDR_W-1:2], 2'b00};
  assign counter_offset = reg_req_i.addr[APB_ADDR_W-1:2] - AddrCounterBase[APB_ADDR_W-1:2];
  assign is_counter     = word_addr >= AddrCounterBase && word_addr < AddrCounterEnd;
  assign counter_high   = counter_offset[0];

  always_comb begin
    unique case (word_addr)
      AddrIrqStatus, AddrIrqEnable, AddrLogPop: begin
        mapped   = 1'b1;
        writable = 1'b1;
      end
      AddrLogStatus, AddrLogDataLo, AddrLogDataHi, AddrTimestamp: begin
        mapped   = 1'b1;
        writable = 1'b0;
      end
      default: begin
        mapped   = is_counter;
        writable = 1'b0;
      end
    endcase
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      write_mask[8*lane+:8] = {8{reg_req_i.strb[lane]}};
    end
  end

  // REGISTER BUS
  // A request is taken in the cycle it is first seen. ready is registered,
  // and valid is still high in the ready cycle, so no request is taken then.
  bus_state_e               bus_state;
  logic       [NUM_IRQ-1:0] irq_status;
  logic       [NUM_IRQ-1:0] irq_enable;
  logic       [NUM_IRQ-1:0] irq_clear;
  logic       [       31:0] log_high;
  logic       [       31:0] counter_high_latch;
  logic                     counter_pending;

  assign accept = reg_req_i.valid && !reg_rsp_o.ready && bus_state == BUS_IDLE;

  assign log_read = accept && !reg_req_i.write && word_addr == AddrLogDataLo;
  assign log_pop = accept && reg_req_i.write && word_addr == AddrLogPop;
  assign counter_read  = counter_pending
                      || (accept && !reg_req_i.write && is_counter && !counter_high);
  assign counter_index = 7'(counter_offset[APB_ADDR_W-3:1]);
  assign irq_clear     = (accept && reg_req_i.write && word_addr == AddrIrqStatus)
                       ? NUM_IRQ'(reg_req_i.wdata & write_mask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state          <= BUS_IDLE;
      reg_rsp_o          <= '0;
      irq_enable         <= '0;
      log_high           <= '0;
      counter_high_latch <= '0;
      counter_pending    <= 1'b0;
    end else begin
      reg_rsp_o.ready <= 1'b0;
      if (counter_taken) counter_pending <= 1'b0;

      unique case (bus_state)
        BUS_IDLE: begin
          if (accept) begin
            reg_rsp_o.rdata <= '0;
            reg_rsp_o.error <= !mapped || (reg_req_i.write && !writable);
            if (!mapped || (reg_req_i.write && !writable)) begin
              reg_rsp_o.ready <= 1'b1;
              bus_state       <= BUS_IDLE;
            end else if (reg_req_i.write) begin
              if (word_addr == AddrIrqEnable) begin
                irq_enable <= (irq_enable & ~NUM_IRQ'(write_mask))
                            | NUM_IRQ'(reg_req_i.wdata & write_mask);
              end
              reg_rsp_o.ready <= 1'b1;
              bus_state       <= BUS_IDLE;
            end else if (word_addr == AddrLogDataLo) begin
              bus_state <= BUS_LOG;
            end else if (is_counter && !counter_high) begin
              bus_state       <= BUS_COUNTER;
              counter_pending <= !counter_taken;
            end else begin
              unique case (word_addr)
                AddrIrqStatus: reg_rsp_o.rdata <= 32'(irq_status);
                AddrIrqEnable: reg_rsp_o.rdata <= 32'(irq_enable);
                AddrLogStatus: reg_rsp_o.rdata <= {log_dropped, 8'd0, log_count};
                AddrLogDataHi: reg_rsp_o.rdata <= log_high;
                AddrTimestamp: reg_rsp_o.rdata <= timestamp;
                AddrLogPop:    reg_rsp_o.rdata <= '0;
                default:       reg_rsp_o.rdata <= counter_high_latch;
              endcase
              reg_rsp_o.ready <= 1'b1;
              bus_state       <= BUS_IDLE;
            end
          end
        end
        BUS_LOG: begin
          if (log_read_valid) begin
            reg_rsp_o.rdata <= log_read_data[31:0];
            reg_rsp_o.ready <= 1'b1;
            log_high        <= log_read_data[63:32];
            bus_state       <= BUS_IDLE;
          end
        end
        BUS_COUNTER: begin
          if (counter_valid) begin
            reg_rsp_o.rdata    <= counter_data[31:0];
            reg_rsp_o.ready    <= 1'b1;
            counter_high_latch <= counter_data[63:32];
            bus_state          <= BUS_IDLE;
          end
        end
        default: bus_state <= BUS_IDLE;
      endcase
    end
  end

  // INTERRUPTS
  // A set in the same cycle as a W1C clear wins. The non-empty bit follows
  // the log and ignores clears.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status <= '0;
      irq_o      <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_status[IRQ_LOG_NONEMPTY] <= irq_set[IRQ_LOG_NONEMPTY];
      irq_o <= |(irq_status & irq_enable);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Bound on the wait of a counter read outside the clearing walk
  localparam int unsigned CounterReadBound = 4;
  logic [7:0] wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles <= '0;
    end else if (!reg_req_i.valid || reg_rsp_o.ready || counter_clearing) begin
      wait_cycles <= '0;
    end else begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  a_ready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ready |=> !reg_rsp_o.ready);

  a_ready_only_for_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ready |-> reg_req_i.valid);

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_cycles < 8'(CounterReadBound));

  a_irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == $past(
      |(irq_status & irq_enable)
  ));
`endif

endmodule
