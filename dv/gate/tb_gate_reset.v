// Reset check of the synthesized netlist: every control output known after reset from unknown state.
`timescale 1ns / 1ps
module tb_gate_reset;
  localparam integer Cores = 32;
  localparam integer CoreReqW = `CORE_REQ_W / Cores;
  localparam integer CoreRspW = `CORE_RSP_W / Cores;
  localparam integer CodeW = 8;
  localparam integer ChecksAfterRelease = 64;

  reg                    clk = 1'b0;
  reg                    rst_n = 1'bx;
  reg [`APB_REQ_W-1:0]   apb_req = {`APB_REQ_W{1'bx}};
  reg [`CORE_REQ_W-1:0]  core_req = {`CORE_REQ_W{1'bx}};
  reg [`VR_W-1:0]        vr = {`VR_W{1'bx}};
  reg [`THERM_W-1:0]     therm = {`THERM_W{1'bx}};
  reg                    emergency = 1'bx;
  wire [`APB_RSP_W-1:0]  apb_rsp;
  wire [`CORE_RSP_W-1:0] core_rsp;
  wire                   irq;

  hrt_pmc u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .apb_req_i  (apb_req),
    .apb_rsp_o  (apb_rsp),
    .core_req_i (core_req),
    .core_rsp_o (core_rsp),
    .vr_i       (vr),
    .therm_i    (therm),
    .emergency_i(emergency),
    .irq_o      (irq)
  );

  always #1.111 clk = ~clk;

  // PREADY is the top bit of the response and PSLVERR the bottom one, and
  // every bit of a core response is a control output.
  integer unknown;
  integer cycle;
  integer core;
  integer bit_index;

  task check_outputs(input integer when);
    begin
      for (bit_index = 0; bit_index < `CORE_RSP_W; bit_index = bit_index + 1) begin
        if (core_rsp[bit_index] !== 1'b0 && core_rsp[bit_index] !== 1'b1) begin
          if (unknown < 20) begin
            $display("cycle %0d: core %0d response bit %0d is %b", when, bit_index / CoreRspW,
                     bit_index % CoreRspW, core_rsp[bit_index]);
          end
          unknown = unknown + 1;
        end
      end
      if (apb_rsp[`APB_RSP_W-1] !== 1'b0 && apb_rsp[`APB_RSP_W-1] !== 1'b1) begin
        $display("cycle %0d: PREADY is %b", when, apb_rsp[`APB_RSP_W-1]);
        unknown = unknown + 1;
      end
      if (apb_rsp[0] !== 1'b0 && apb_rsp[0] !== 1'b1) begin
        $display("cycle %0d: PSLVERR is %b", when, apb_rsp[0]);
        unknown = unknown + 1;
      end
      if (irq !== 1'b0 && irq !== 1'b1) begin
        $display("cycle %0d: irq is %b", when, irq);
        unknown = unknown + 1;
      end
    end
  endtask

  initial begin
    unknown = 0;

    // Inputs and reset unknown, then reset asserted with idle inputs
    #5;
    rst_n = 1'b0;
    #5;
    apb_req = {`APB_REQ_W{1'b0}};
    core_req = {`CORE_REQ_W{1'b0}};
    for (core = 0; core < Cores; core = core + 1) begin
      core_req[core*CoreReqW+CoreReqW-CodeW+:CodeW] = 8'd200;
    end
    vr = {`VR_W{1'b0}};
    therm = {`THERM_W{1'b0}};
    emergency = 1'b0;
    repeat (8) @(posedge clk);

    // Release away from the clock edge, then two edges through the synchronizer
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (cycle = 0; cycle < ChecksAfterRelease; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs(cycle);
    end

    if (unknown == 0) begin
      $display("RESULT gate_reset PASS (%0d cycles after release checked)", ChecksAfterRelease);
    end else begin
      $display("RESULT gate_reset FAIL (%0d unknown output bits)", unknown);
    end
    $finish;
  end
endmodule
