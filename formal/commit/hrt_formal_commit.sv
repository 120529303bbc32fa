// Formal harness for the commit rules and APB timing of the configuration unit.
module hrt_formal_commit
  import hrt_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input hrt_apb_req_t    apb_req_i,
    input logic            t0_i,
    input hrt_status_t     status_i,
    input hrt_regbus_rsp_t mon_rsp_i
);

  hrt_seq_t              seq;
  hrt_apb_rsp_t          apb_rsp;
  hrt_regbus_req_t       mon_req;
  hrt_cfg_t              cfg;
  hrt_win_t              win;
  logic                  commit_applied;
  logic                  commit_reject;
  logic            [3:0] reject_code;

  always_comb begin
    seq    = '0;
    seq.t0 = t0_i;
  end

  hrt_config #(
      .apb_req_t(hrt_apb_req_t),
      .apb_rsp_t(hrt_apb_rsp_t),
      .cfg_t    (hrt_cfg_t),
      .win_t    (hrt_win_t)
  ) u_config (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp),
      .seq_i           (seq),
      .status_i        (status_i),
      .mon_req_o       (mon_req),
      .mon_rsp_i       (mon_rsp_i),
      .cfg_o           (cfg),
      .win_o           (win),
      .commit_applied_o(commit_applied),
      .commit_reject_o (commit_reject),
      .reject_code_o   (reject_code)
  );

  // SHADOW STATE
  hrt_cfg_t shadow_prev_q;  // shadow set of the previous cycle
  hrt_cfg_t active_prev_q;  // active set of the previous cycle
  logic     pending_prev_q;
  logic     t0_prev_q;
  logic     prev_valid_q;  // the copies above hold a cycle out of reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_prev_q  <= '0;
      active_prev_q  <= '0;
      pending_prev_q <= 1'b0;
      t0_prev_q      <= 1'b0;
      prev_valid_q   <= 1'b0;
    end else begin
      shadow_prev_q  <= u_config.shadow;
      active_prev_q  <= cfg;
      pending_prev_q <= u_config.pending;
      t0_prev_q      <= t0_i;
      prev_valid_q   <= 1'b1;
    end
  end

  // CHECK AGE
  // Cycles since the last accepted COMMIT write, 1 in w + 1, held at its top
  localparam int unsigned ResultCycles = 54;  // R - w
  localparam int unsigned LastStep = ResultCycles - 3;
  localparam int unsigned AgeW = 7;

  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (u_config.commit_request) begin
      age_q <= AgeW'(1);
    end else if (age_q != '0 && age_q != '1) begin
      age_q <= age_q + AgeW'(1);
    end
  end

`ifdef FORMAL
  // INPUT CONSTRAINTS
  // The APB master follows the protocol. After a setup cycle, and after an
  // access cycle without pready, the next cycle is an access to the same
  // transfer, and penable is never raised outside one.
  logic         started_q = 1'b0;
  logic         apb_hold_q;
  hrt_apb_req_t apb_prev_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_hold_q <= 1'b0;
      apb_prev_q <= '0;
    end else begin
      apb_hold_q <= apb_req_i.psel && !(apb_req_i.penable && apb_rsp.pready);
      apb_prev_q <= apb_req_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (apb_hold_q) begin
      assume (apb_req_i.psel && apb_req_i.penable);
      assume (apb_req_i.pwrite == apb_prev_q.pwrite && apb_req_i.paddr == apb_prev_q.paddr);
      assume (apb_req_i.pwdata == apb_prev_q.pwdata && apb_req_i.pstrb == apb_prev_q.pstrb);
      assume (apb_req_i.pprot == apb_prev_q.pprot);
    end else begin
      assume (!apb_req_i.penable);
    end
  end

  // TRANSFER PHASE
  // Index of the access cycle (1 for A1) and the kind of the transfer. A
  // monitor transfer is answered one cycle after the monitor's ready.
  typedef enum logic [1:0] {
    KindWrite,
    KindRead,
    KindMonitor
  } kind_e;

  logic        access;
  logic        setup;
  logic        in_monitor;
  logic [1:0]  access_index_q;
  kind_e       kind_q;
  logic        answered_q;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign in_monitor = apb_req_i.paddr[APB_ADDR_W-1:12] == 4'h1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_index_q <= '0;
      kind_q         <= KindWrite;
      answered_q     <= 1'b0;
    end else begin
      answered_q <= mon_req.valid && mon_rsp_i.ready;
      if (setup) begin
        access_index_q <= 2'd1;
        kind_q         <= in_monitor ? KindMonitor : apb_req_i.pwrite ? KindWrite : KindRead;
        answered_q     <= 1'b0;
      end else if (access && !apb_rsp.pready) begin
        if (access_index_q != 2'd3) access_index_q <= access_index_q + 2'd1;
      end else begin
        access_index_q <= '0;
      end
    end
  end

  // INDUCTION LEMMAS
  // The check pipeline and the commit state agree, and the port registers
  // follow the phase of the transfer seen at the port.
  always_comb begin
    if (rst_ni) begin
      accepted_pending_l : assert (!u_config.u_port.accepted || u_config.pending);
      check_pending_l :
      assert (!(u_config.u_check.busy_q || u_config.check_done)
              || (u_config.pending && !u_config.u_port.accepted));
      check_single_l : assert (!(u_config.u_check.busy_q && u_config.check_done));
      check_busy_l :
      assert (u_config.u_check.busy_q
              == (u_config.pending && !u_config.u_port.accepted && age_q <= AgeW'(LastStep + 1)));
      check_step_l :
      assert (!u_config.u_check.busy_q || 32'(u_config.u_check.step_q) + 1 == 32'(age_q));
      check_done_l :
      assert (u_config.check_done
              == (u_config.pending && !u_config.u_port.accepted
                  && age_q == AgeW'(ResultCycles - 1)));
      check_age_l :
      assert (!u_config.pending || u_config.u_port.accepted
              || (age_q >= AgeW'(1) && age_q < AgeW'(ResultCycles)));
      accepted_age_l : assert (!u_config.u_port.accepted || age_q >= AgeW'(ResultCycles));
      write_unpending_l :
      assert (!(u_config.shadow_write || u_config.commit_request) || !u_config.pending);
      write_go_l :
      assert (!u_config.u_port.write_go || (access_index_q == 2'd1 && kind_q == KindWrite));
      read_go_l :
      assert (u_config.u_port.read_go == (access_index_q == 2'd1 && kind_q == KindRead));
      monitor_valid_l :
      assert (mon_req.valid == (access_index_q != 2'd0 && kind_q == KindMonitor && !answered_q));
      idle_ready_l : assert (access_index_q != 2'd0 || !apb_rsp.pready);
      read_index_l : assert (kind_q != KindRead || access_index_q <= 2'd2);
      write_index_l : assert (kind_q != KindWrite || access_index_q <= 2'd1);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && prev_valid_q) begin
      shadow_frozen_a : assert (!pending_prev_q || u_config.shadow == shadow_prev_q);
      active_at_t0_a : assert (t0_prev_q || cfg == active_prev_q);
    end
    if (rst_ni) begin
      reject_at_result_a : assert (!commit_reject || age_q == AgeW'(ResultCycles));
      apply_after_result_a : assert (!commit_applied || age_q > AgeW'(ResultCycles));
    end
    if (rst_ni && access) begin
      write_in_a1_a : assert (kind_q != KindWrite || apb_rsp.pready == (access_index_q == 2'd1));
      read_in_a2_a : assert (kind_q != KindRead || apb_rsp.pready == (access_index_q == 2'd2));
      monitor_answer_a : assert (kind_q != KindMonitor || apb_rsp.pready == answered_q);
    end
  end
`else
  // SIMULATION CHECKS
  shadow_frozen_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_config.pending |=> $stable(
      u_config.shadow
  ))
  else $error("shadow set changed while a commit was pending");

  active_at_t0_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !t0_i |=> $stable(cfg))
  else $error("active set changed outside a boundary");

  result_in_time_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_config.commit_request |-> ##ResultCycles (commit_reject || u_config.u_port.accepted))
  else $error("no commit result 54 cycles after the COMMIT write");

  reject_at_result_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_reject |-> age_q == AgeW'(ResultCycles))
  else $error("commit rejected outside its result cycle");

  apply_after_result_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_applied |-> age_q > AgeW'(ResultCycles))
  else $error("commit applied at a boundary before its result");
`endif

endmodule
