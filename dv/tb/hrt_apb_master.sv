// APB4 master bus-functional model for the Hirta-PMC register port.
module hrt_apb_master
  import hrt_pkg::*;
#(
    parameter type apb_req_t = hrt_apb_req_t,
    parameter type apb_rsp_t = hrt_apb_rsp_t,
    parameter int unsigned Timeout = 2000
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  // SETTINGS
  int unsigned idle_min = 0;
  int unsigned idle_max = 0;
  logic [2:0] pprot = 3'b000;

  // STATISTICS
  int unsigned transfers = 0;
  int unsigned errors = 0;
  int unsigned aborts = 0;
  int unsigned last_wait = 0;  // wait states of the last completed transfer

  apb_req_t req_q;
  bit busy;
  bit release_pending;
  assign req_o = req_q;

  initial begin
    req_q = '0;
    busy = 1'b0;
    release_pending = 1'b0;
  end

  // The request is driven on the falling edge, half a cycle ahead of the
  // edge where the slave samples it, which keeps it clear of races with the
  // slave's flops. A finished transfer leaves the bus idle on the next
  // falling edge unless another transfer has started by then.
  // verilator lint_off BLKSEQ
  always @(negedge clk_i) begin
    if (release_pending) begin
      req_q.psel = 1'b0;
      req_q.penable = 1'b0;
      release_pending = 1'b0;
    end
  end
  // verilator lint_on BLKSEQ

  // TRANSFER CORE
  task automatic transfer(input logic write_en, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output logic err);
    int unsigned idle;
    int unsigned waited;

    rdata = '0;
    err   = 1'b1;

    // Transfers from forked processes are served one at a time
    while (busy) @(posedge clk_i);
    busy = 1'b1;

    idle = (idle_max > idle_min) ? $urandom_range(idle_max, idle_min) : idle_min;
    repeat (idle) @(posedge clk_i);

    // A master in reset starts nothing and drops a transfer under way, so the
    // slave never sees a stale access phase once it leaves reset.
    if (rst_ni !== 1'b1) begin
      @(posedge clk_i);
      aborts++;
      busy = 1'b0;
      return;
    end

    // Setup phase
    @(negedge clk_i);
    release_pending = 1'b0;
    req_q.psel    = 1'b1;
    req_q.penable = 1'b0;
    req_q.pwrite  = write_en;
    req_q.paddr   = addr;
    req_q.pwdata  = write_en ? wdata : '0;
    req_q.pstrb   = write_en ? strb : '0;
    req_q.pprot   = pprot;
    @(posedge clk_i);

    // Access phase
    waited = 0;
    if (rst_ni === 1'b1) begin
      @(negedge clk_i);
      req_q.penable = 1'b1;
    end
    forever begin
      if (rst_ni !== 1'b1) begin
        aborts++;
        release_pending = 1'b1;
        busy = 1'b0;
        return;
      end
      @(posedge clk_i);
      if (rst_ni !== 1'b1) continue;
      if (rsp_i.pready === 1'b1) break;
      waited++;
      if (waited >= Timeout) begin
        $fatal(1, "hrt_apb_master: no pready within %0d cycles at 0x%04h", Timeout, addr);
      end
    end

    rdata = write_en ? '0 : rsp_i.prdata;
    err = rsp_i.pslverr;
    last_wait = waited;
    transfers++;
    if (err) errors++;
    release_pending = 1'b1;
    busy = 1'b0;
  endtask

  // USER TASKS
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic err);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    transfer(1'b0, addr, '0, '0, data, err);
  endtask

  // Holds a read in its access phase for a number of cycles whatever the
  // reset state, and counts the cycles with pready high. Used to probe the
  // port while the block is in reset.
  task automatic probe(input logic [15:0] addr, input int unsigned cycles,
                       output int unsigned ready_cycles);
    ready_cycles = 0;
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    @(negedge clk_i);
    release_pending = 1'b0;
    req_q.psel    = 1'b1;
    req_q.penable = 1'b0;
    req_q.pwrite  = 1'b0;
    req_q.paddr   = addr;
    req_q.pwdata  = '0;
    req_q.pstrb   = '0;
    req_q.pprot   = pprot;
    @(negedge clk_i);
    req_q.penable = 1'b1;
    repeat (cycles) begin
      @(posedge clk_i);
      if (rsp_i.pready === 1'b1) ready_cycles++;
    end
    release_pending = 1'b1;
    busy = 1'b0;
  endtask

  // ASSERTIONS
`ifndef SYNTHESIS
  logic access_phase;
  assign access_phase = req_o.psel && req_o.penable;

  // Checked in reset as well, so not disabled by it
  pready_in_reset_a :
  assert property (@(posedge clk_i) (rst_ni === 1'b0) |-> (rsp_i.pready !== 1'b1))
  else $error("hrt_apb_master: pready high while reset is asserted");

  pslverr_needs_pready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_i.pslverr |-> rsp_i.pready)
  else $error("hrt_apb_master: pslverr without pready");

  response_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (access_phase && !req_o.pwrite && rsp_i.pready) |-> !$isunknown(
      {rsp_i.prdata, rsp_i.pslverr}
  ))
  else $error("hrt_apb_master: unknown prdata or pslverr at a read completion");

  pready_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_phase |-> !$isunknown(
      rsp_i.pready
  ))
  else $error("hrt_apb_master: unknown pready in an access phase");

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (access_phase && !rsp_i.pready) |=> (req_o.psel && $stable(
      {req_o.paddr, req_o.pwrite, req_o.pwdata, req_o.pstrb}
  )))
  else $error("hrt_apb_master: request changed during wait states");
`endif

endmodule
