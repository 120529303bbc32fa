// APB4 slave of the configuration unit: address decode, read map, commit state and locks.
module hrt_config_port
  import hrt_pkg::*;
#(
    parameter type apb_req_t = hrt_apb_req_t,
    parameter type apb_rsp_t = hrt_apb_rsp_t,
    parameter int unsigned ShadowWords = 354,
    parameter int unsigned ShadowIndexW = $clog2(ShadowWords)
) (
    input  logic                                   clk_i,
    // The reset assertion is checked without a disable, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // pprot is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                               apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                               apb_rsp_o,
    input  logic                                   t0_i,
    input  hrt_status_t                            status_i,
    output hrt_regbus_req_t                        mon_req_o,
    input  hrt_regbus_rsp_t                        mon_rsp_i,
    input  logic [ShadowWords-1:0][APB_DATA_W-1:0] shadow_words_i,
    output logic                                   shadow_write_o,
    output logic [ShadowIndexW-1:0]                shadow_index_o,
    output logic                                   apply_o,           // apply at the next t0
    output logic                                   commit_request_o,  // starts the commit check
    input  logic                                   check_done_i,
    input  logic [             3:0]                check_code_i,
    output logic                                   pending_o,
    output logic                                   commit_applied_o,
    output logic                                   commit_reject_o,
    output logic [             3:0]                reject_code_o
);


  // ADDRESS MAP
  localparam int unsigned WordW = APB_ADDR_W - 2;
  localparam int unsigned BlockWords = 32;
  localparam int unsigned MapBlocks = 24;  // 0x0000 to 0x0BFF
  localparam int unsigned MapWords = MapBlocks * BlockWords;
  localparam int unsigned BlockW = $clog2(MapBlocks);
  localparam int unsigned OffsetW = $clog2(BlockWords);

  localparam int unsigned WordId = 'h0000 >> 2;
  localparam int unsigned WordVersion = 'h0004 >> 2;
  localparam int unsigned WordCommit = 'h0008 >> 2;
  localparam int unsigned WordCommitStatus = 'h000C >> 2;
  localparam int unsigned WordLock = 'h0010 >> 2;

  localparam int unsigned ShadowFirst = 'h0100 >> 2;

  localparam int unsigned WordPl1Limit = 'h0380 >> 2;
  localparam int unsigned WordPl2Limit = 'h0384 >> 2;
  localparam int unsigned WordReserve = 'h0388 >> 2;
  localparam int unsigned WordRailCurrentLimit = 'h03A4 >> 2;
  localparam int unsigned WordThermalLimit = 'h0480 >> 2;
  localparam int unsigned WordCriticalLimit = 'h0488 >> 2;

  localparam int unsigned WordCoreLevel = 'h0800 >> 2;
  localparam int unsigned WordCoreEstimate = 'h0880 >> 2;
  localparam int unsigned WordCoreDemand = 'h0900 >> 2;
  localparam int unsigned WordCoreBudget = 'h0980 >> 2;
  localparam int unsigned WordCoreIssued = 'h0A00 >> 2;
  localparam int unsigned WordPartShare = 'h0A80 >> 2;
  localparam int unsigned WordPackageBudget = 'h0AA0 >> 2;
  localparam int unsigned WordPl1Budget = 'h0AA4 >> 2;
  localparam int unsigned WordPl2Budget = 'h0AA8 >> 2;
  localparam int unsigned WordPl1Power = 'h0AAC >> 2;
  localparam int unsigned WordPl2Power = 'h0AB0 >> 2;
  localparam int unsigned WordRailPower = 'h0AC0 >> 2;
  localparam int unsigned WordRailBudget = 'h0AD0 >> 2;
  localparam int unsigned WordCalGain = 'h0AE0 >> 2;
  localparam int unsigned WordCalOffset = 'h0AF0 >> 2;
  localparam int unsigned WordHotspotTemp = 'h0B00 >> 2;
  localparam int unsigned WordFlags = 'h0B20 >> 2;
  localparam int unsigned WordIntervalCount = 'h0B24 >> 2;
  localparam int unsigned WordStageCycles = 'h0B40 >> 2;

  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4852_5450;
  localparam logic [APB_DATA_W-1:0] VersionValue = 32'h0001_0000;

  localparam int unsigned LockBits = 5;

  // COMMIT STATE
  logic                pending;
  logic                accepted;
  logic                last_rejected;
  logic                last_applied;
  logic [         3:0] last_code;
  logic [LockBits-1:0] lock;
  logic                apply;

  // The active block takes the t0 term itself, which keeps t0_i out of a
  // path from port to port
  assign apply   = t0_i && accepted;
  assign apply_o = accepted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending          <= 1'b0;
      accepted         <= 1'b0;
      last_rejected    <= 1'b0;
      last_applied     <= 1'b0;
      last_code        <= REJECT_NONE;
      commit_applied_o <= 1'b0;
      commit_reject_o  <= 1'b0;
      reject_code_o    <= REJECT_NONE;
    end else begin
      commit_applied_o <= 1'b0;
      commit_reject_o  <= 1'b0;

      if (commit_request_o) begin
        pending <= 1'b1;
      end

      if (check_done_i) begin
        if (check_code_i == REJECT_NONE) begin
          accepted <= 1'b1;
        end else begin
          pending         <= 1'b0;
          commit_reject_o <= 1'b1;
          reject_code_o   <= check_code_i;
          last_code       <= check_code_i;
          last_rejected   <= 1'b1;
          last_applied    <= 1'b0;
        end
      end

      if (apply) begin
        pending          <= 1'b0;
        accepted         <= 1'b0;
        commit_applied_o <= 1'b1;
        last_rejected    <= 1'b0;
        last_applied     <= 1'b1;
      end
    end
  end

  // ADDRESS DECODE
  logic [WordW-1:0] word;
  logic             in_control;
  logic             in_shadow;
  logic             in_status;
  logic             in_monitor;
  logic             control_mapped;
  logic             control_writable;
  logic             status_mapped;
  logic             locked;
  logic             write_error;
  logic             read_error;

  assign word = apb_req_i.paddr[APB_ADDR_W-1:2];
  assign in_control = word <= WordW'(WordLock);
  assign in_shadow = (word >= WordW'(ShadowFirst)) && (word < WordW'(ShadowFirst + ShadowWords));
  assign in_monitor = apb_req_i.paddr[APB_ADDR_W-1:12] == 4'h1;

  assign control_mapped = in_control;
  assign control_writable = (word == WordW'(WordCommit)) || (word == WordW'(WordLock));

  always_comb begin
    in_status = 1'b0;
    if ((word >= WordW'(WordCoreLevel)) && (word < WordW'(WordPartShare + NUM_PARTS))) begin
      in_status = 1'b1;
    end
    if ((word >= WordW'(WordPackageBudget)) && (word <= WordW'(WordPl2Power))) begin
      in_status = 1'b1;
    end
    if ((word >= WordW'(WordRailPower)) && (word < WordW'(WordHotspotTemp + NUM_HOTSPOTS))) begin
      in_status = 1'b1;
    end
    if ((word == WordW'(WordFlags)) || (word == WordW'(WordIntervalCount))) begin
      in_status = 1'b1;
    end
    if ((word >= WordW'(WordStageCycles)) && (word < WordW'(WordStageCycles + NUM_STAGES))) begin
      in_status = 1'b1;
    end
  end

  assign status_mapped = in_status;

  always_comb begin
    locked = 1'b0;
    if (lock[0] && (word == WordW'(WordPl1Limit))) locked = 1'b1;
    if (lock[1] && (word == WordW'(WordPl2Limit))) locked = 1'b1;
    if (lock[2] && (word == WordW'(WordReserve))) locked = 1'b1;
    if (lock[3] && (word >= WordW'(WordRailCurrentLimit))
        && (word < WordW'(WordRailCurrentLimit + NUM_RAILS))) begin
      locked = 1'b1;
    end
    if (lock[4] && ((word == WordW'(WordThermalLimit)) || (word == WordW'(WordCriticalLimit)))) begin
      locked = 1'b1;
    end
  end

  assign read_error = !(control_mapped || in_shadow || status_mapped);

  always_comb begin
    write_error = 1'b0;
    if (read_error || status_mapped) write_error = 1'b1;
    if (control_mapped && !control_writable) write_error = 1'b1;
    if (in_shadow && (pending || locked)) write_error = 1'b1;
    if ((word == WordW'(WordCommit)) && pending) write_error = 1'b1;
  end

  // READ WORDS
  logic [MapWords-1:0][APB_DATA_W-1:0] map_words;

  always_comb begin
    for (int unsigned i = 0; i < MapWords; i++) begin
      map_words[i] = '0;
    end

    // Control
    map_words[WordId] = IdValue;
    map_words[WordVersion] = VersionValue;
    map_words[WordCommitStatus] = {
      22'd0, last_applied, last_rejected, last_code, 2'd0, accepted, pending
    };
    map_words[WordLock] = 32'(lock);

    // Shadow set
    for (int unsigned i = 0; i < ShadowWords; i++) begin
      map_words[ShadowFirst+i] = shadow_words_i[i];
    end

    // Status
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      map_words[WordCoreLevel+c] = {
        15'd0,
        status_i.sensor_fault[c],
        1'b0,
        status_i.pstate[c],
        status_i.target_level[c],
        status_i.slow_level[c],
        status_i.level[c]
      };
      map_words[WordCoreEstimate+c] = 32'(status_i.estimate[c]);
      map_words[WordCoreDemand+c] = 32'(status_i.demand[c]);
      map_words[WordCoreBudget+c] = 32'(status_i.budget[c]);
      map_words[WordCoreIssued+c] = 32'(status_i.issued[c]);
    end
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      map_words[WordPartShare+p] = 32'(status_i.share[p]);
    end
    map_words[WordPackageBudget] = 32'(status_i.package_budget);
    map_words[WordPl1Budget]     = 32'(status_i.pl1_budget);
    map_words[WordPl2Budget]     = 32'(status_i.pl2_budget);
    map_words[WordPl1Power]      = 32'(status_i.pl1_power);
    map_words[WordPl2Power]      = 32'(status_i.pl2_power);
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      map_words[WordRailPower+r]  = 32'(status_i.rail_power[r]);
      map_words[WordRailBudget+r] = 32'(status_i.rail_budget[r]);
      map_words[WordCalGain+r]    = 32'(status_i.cal_gain[r]);
      map_words[WordCalOffset+r]  = 32'(signed'(status_i.cal_offset[r]));
    end
    for (int unsigned h = 0; h < NUM_HOTSPOTS; h++) begin
      map_words[WordHotspotTemp+h] = 32'(status_i.hotspot_temp[h]);
    end
    map_words[WordFlags] = {
      10'd0,
      status_i.min_scaled,
      status_i.withheld,
      status_i.penalized,
      status_i.hotspot_invalid,
      status_i.dropout
    };
    map_words[WordIntervalCount] = status_i.interval_count;
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      map_words[WordStageCycles+s] = 32'(status_i.stage_cycles[s]);
    end
  end

  // The first mux level picks the word within each 32-word block from the
  // setup-phase address, and the second picks the block in the first access
  // cycle, so neither level sees the whole map.
  logic [MapBlocks-1:0][APB_DATA_W-1:0] block_words;

  always_comb begin
    for (int unsigned b = 0; b < MapBlocks; b++) begin
      block_words[b] = map_words[b*BlockWords+int'(word[OffsetW-1:0])];
    end
  end

  // APB4 PORT
  logic                                 setup;
  logic                                 local_setup;
  logic                                 write_go;
  logic                                 commit_bit;
  logic                                 commit_go;
  logic                                 read_go;
  logic                                 read_error_q;
  logic [    WordW-1:0]                 word_q;
  logic [   BlockW-1:0]                 block_q;
  logic [MapBlocks-1:0][APB_DATA_W-1:0] block_words_q;

  assign setup       = apb_req_i.psel && !apb_req_i.penable;
  assign local_setup = setup && !in_monitor;
  assign commit_bit  = (word == WordW'(WordCommit)) && apb_req_i.pstrb[0] && apb_req_i.pwdata[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_rsp_o     <= '0;
      write_go      <= 1'b0;
      commit_go     <= 1'b0;
      read_go       <= 1'b0;
      read_error_q  <= 1'b0;
      word_q        <= '0;
      block_q       <= '0;
      block_words_q <= '0;
      mon_req_o     <= '0;
    end else begin
      apb_rsp_o <= '0;
      write_go  <= 1'b0;
      commit_go <= 1'b0;
      read_go   <= 1'b0;

      // Writes answer in the first access cycle
      if (local_setup && apb_req_i.pwrite) begin
        apb_rsp_o.pready  <= 1'b1;
        apb_rsp_o.pslverr <= write_error;
        write_go          <= !write_error;
        commit_go         <= !write_error && commit_bit;
        word_q            <= word;
      end

      // Reads answer in the second access cycle
      if (local_setup && !apb_req_i.pwrite) begin
        read_go       <= 1'b1;
        read_error_q  <= read_error;
        block_q       <= BlockW'(word[WordW-1:OffsetW]);
        block_words_q <= block_words;
      end
      if (read_go) begin
        apb_rsp_o.pready  <= 1'b1;
        apb_rsp_o.pslverr <= read_error_q;
        apb_rsp_o.prdata  <= read_error_q ? '0 : block_words_q[block_q];
      end

      // Monitor range, one cycle after the monitor answers
      if (setup && in_monitor) begin
        mon_req_o.valid <= 1'b1;
        mon_req_o.write <= apb_req_i.pwrite;
        mon_req_o.addr  <= apb_req_i.paddr;
        mon_req_o.wdata <= apb_req_i.pwdata;
        mon_req_o.strb  <= apb_req_i.pwrite ? apb_req_i.pstrb : '0;
      end
      if (mon_req_o.valid && mon_rsp_i.ready) begin
        mon_req_o.valid   <= 1'b0;
        apb_rsp_o.pready  <= 1'b1;
        apb_rsp_o.pslverr <= mon_rsp_i.error;
        apb_rsp_o.prdata  <= (mon_req_o.write || mon_rsp_i.error) ? '0 : mon_rsp_i.rdata;
      end
    end
  end

  // Write effects take the data and strobes of the first access cycle. The
  // COMMIT bit is taken in the setup cycle instead, which keeps the bus out
  // of a path from port to port. APB holds both phases equal.
  assign shadow_write_o   = write_go && (word_q >= WordW'(ShadowFirst));
  assign shadow_index_o   = ShadowIndexW'(word_q - WordW'(ShadowFirst));
  assign commit_request_o = commit_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock <= '0;
    end else if (write_go && (word_q == WordW'(WordLock)) && apb_req_i.pstrb[0]) begin
      lock <= lock | apb_req_i.pwdata[LockBits-1:0];
    end
  end

  assign pending_o = pending;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic access;
  logic waiting;

  assign access  = apb_req_i.psel && apb_req_i.penable;
  assign waiting = access && !apb_rsp_o.pready;

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (access && !$past(
      waiting
  )) |-> $past(
      setup
  ));

  a_penable_with_psel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> access && $stable(
      {apb_req_i.pwrite, apb_req_i.paddr, apb_req_i.pwdata, apb_req_i.pstrb}
  ));

  a_no_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready);

  a_pready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> access);

  a_pslverr_with_pready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready);

  a_monitor_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mon_req_o.valid && !mon_rsp_i.ready) |=> mon_req_o.valid && $stable(
      mon_req_o
  ));

  a_write_ready_in_a1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup && !in_monitor && apb_req_i.pwrite |=> apb_rsp_o.pready);

  a_read_ready_in_a2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup && !in_monitor && !apb_req_i.pwrite |=> !apb_rsp_o.pready ##1 apb_rsp_o.pready);

  a_monitor_ready_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mon_req_o.valid && mon_rsp_i.ready |=> apb_rsp_o.pready);

  a_commit_outcome_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_applied_o && commit_reject_o));

  a_commit_needs_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (check_done_i || apply) |-> pending);

  a_no_commit_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_request_o |-> !pending);
`endif

endmodule
