// Monitor event log: source edges, pending bits, round-robin drain and the log RAM.
module hrt_monitor_log
  import hrt_pkg::*;
(
    input  logic                          clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  hrt_mon_events_t               events_i,
    input  logic            [       31:0] timestamp_i,
    input  logic                          pop_i,
    input  logic                          read_i,
    output logic                          read_valid_o,
    output logic            [       63:0] read_data_o,
    output logic            [        7:0] count_o,
    output logic            [       15:0] dropped_o,
    output logic            [NUM_IRQ-1:0] irq_set_o
);

  localparam int unsigned Depth = 128;
  localparam int unsigned PtrW = $clog2(Depth);

  // SOURCE INDICES
  localparam int unsigned SrcDroop = 0;
  localparam int unsigned SrcFaultSet = SrcDroop + NUM_CORES;
  localparam int unsigned SrcFaultClear = SrcFaultSet + NUM_CORES;
  localparam int unsigned SrcTrip = SrcFaultClear + NUM_CORES;
  localparam int unsigned SrcDropoutSet = SrcTrip + NUM_RAILS;
  localparam int unsigned SrcDropoutClear = SrcDropoutSet + NUM_RAILS;
  localparam int unsigned SrcCritical = SrcDropoutClear + NUM_RAILS;
  localparam int unsigned SrcEmergency = SrcCritical + 1;
  localparam int unsigned SrcHotspotOver = SrcEmergency + 1;
  localparam int unsigned SrcHotspotInvalid = SrcHotspotOver + NUM_HOTSPOTS;
  localparam int unsigned SrcMinScaled = SrcHotspotInvalid + NUM_HOTSPOTS;
  localparam int unsigned SrcPenalty = SrcMinScaled + 1;
  localparam int unsigned SrcWatchdog = SrcPenalty + NUM_PARTS;
  localparam int unsigned SrcCommitApplied = SrcWatchdog + 1;
  localparam int unsigned SrcCommitReject = SrcCommitApplied + 1;
  localparam int unsigned SrcPstate = SrcCommitReject + 1;
  localparam int unsigned SrcRailGuard = SrcPstate + NUM_CORES;
  localparam int unsigned SrcHotspotGuard = SrcRailGuard + NUM_RAILS;
  localparam int unsigned SrcBinding = SrcHotspotGuard + NUM_HOTSPOTS;
  localparam int unsigned Sources = SrcBinding + 1;
  localparam int unsigned SrcIdxW = $clog2(Sources);

  typedef logic [SrcIdxW-1:0] src_idx_t;

  // Code and source field of every pending bit
  function automatic logic [15:0] entry_tag(input src_idx_t index);
    int unsigned i;
    i = int'(index);
    if (i < SrcFaultSet) return {EV_DROOP, 8'(i - SrcDroop)};
    if (i < SrcFaultClear) return {EV_SENSOR_FAULT, 8'(i - SrcFaultSet)};
    if (i < SrcTrip) return {EV_SENSOR_CLEAR, 8'(i - SrcFaultClear)};
    if (i < SrcDropoutSet) return {EV_RAIL_TRIP, 8'(i - SrcTrip)};
    if (i < SrcDropoutClear) return {EV_DROPOUT, 8'(i - SrcDropoutSet)};
    if (i < SrcCritical) return {EV_DROPOUT_CLEAR, 8'(i - SrcDropoutClear)};
    if (i < SrcEmergency) return {EV_CRITICAL, 8'd0};
    if (i < SrcHotspotOver) return {EV_EMERGENCY, 8'd0};
    if (i < SrcHotspotInvalid) return {EV_HOTSPOT_LIMIT, 8'(i - SrcHotspotOver)};
    if (i < SrcMinScaled) return {EV_HOTSPOT_SAFE, 8'(i - SrcHotspotInvalid)};
    if (i < SrcPenalty) return {EV_MIN_SCALED, 8'd0};
    if (i < SrcWatchdog) return {EV_DROOP_PENALTY, 8'(i - SrcPenalty)};
    if (i < SrcCommitApplied) return {EV_WATCHDOG, 8'd0};
    if (i < SrcCommitReject) return {EV_COMMIT_APPLIED, 8'd0};
    if (i < SrcPstate) return {EV_COMMIT_REJECT, 8'd0};
    if (i < SrcRailGuard) return {EV_PSTATE_TIMEOUT, 8'(i - SrcPstate)};
    if (i < SrcHotspotGuard) return {EV_RAIL_GUARD, 8'(i - SrcRailGuard)};
    if (i < SrcBinding) return {EV_HOTSPOT_GUARD, 8'(i - SrcHotspotGuard)};
    return {EV_LIMIT_BINDING, 8'd0};
  endfunction

  // EDGES
  logic [   NUM_CORES-1:0] fault_last;
  logic [   NUM_RAILS-1:0] dropout_last;
  logic                    critical_last;
  logic                    emergency_last;
  logic [NUM_HOTSPOTS-1:0] over_last;
  logic [NUM_HOTSPOTS-1:0] invalid_last;
  logic [             1:0] binding_last;
  logic [     Sources-1:0] raised;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_last     <= '0;
      dropout_last   <= '0;
      critical_last  <= 1'b0;
      emergency_last <= 1'b0;
      over_last      <= '0;
      invalid_last   <= '0;
      binding_last   <= '0;
    end else begin
      fault_last     <= events_i.fault;
      dropout_last   <= events_i.dropout;
      critical_last  <= events_i.critical;
      emergency_last <= events_i.emergency;
      over_last      <= events_i.hotspot_over;
      invalid_last   <= events_i.hotspot_invalid;
      binding_last   <= events_i.binding;
    end
  end

  always_comb begin
    raised                                  = '0;
    raised[SrcDroop+:NUM_CORES]             = events_i.droop;
    raised[SrcFaultSet+:NUM_CORES]          = events_i.fault & ~fault_last;
    raised[SrcFaultClear+:NUM_CORES]        = ~events_i.fault & fault_last;
    raised[SrcTrip+:NUM_RAILS]              = events_i.rail_trip;
    raised[SrcDropoutSet+:NUM_RAILS]        = events_i.dropout & ~dropout_last;
    raised[SrcDropoutClear+:NUM_RAILS]      = ~events_i.dropout & dropout_last;
    raised[SrcCritical]                     = events_i.critical && !critical_last;
    raised[SrcEmergency]                    = events_i.emergency && !emergency_last;
    raised[SrcHotspotOver+:NUM_HOTSPOTS]    = events_i.hotspot_over & ~over_last;
    raised[SrcHotspotInvalid+:NUM_HOTSPOTS] = events_i.hotspot_invalid & ~invalid_last;
    raised[SrcMinScaled]                    = events_i.min_scaled;
    raised[SrcPenalty+:NUM_PARTS]           = events_i.penalty;
    raised[SrcWatchdog]                     = events_i.watchdog;
    raised[SrcCommitApplied]                = events_i.commit_applied;
    raised[SrcCommitReject]                 = events_i.commit_reject;
    raised[SrcPstate+:NUM_CORES]            = events_i.pstate_timeout;
    raised[SrcRailGuard+:NUM_RAILS]         = events_i.rail_guard;
    raised[SrcHotspotGuard+:NUM_HOTSPOTS]   = events_i.hotspot_guard;
    raised[SrcBinding]                      = events_i.binding != binding_last;
  end

  // INTERRUPT SETS
  logic drop;

  always_comb begin
    irq_set_o                      = '0;
    irq_set_o[IRQ_COMMIT_REJECT]   = events_i.commit_reject;
    irq_set_o[IRQ_COMMIT_APPLIED]  = events_i.commit_applied;
    irq_set_o[IRQ_WATCHDOG]        = events_i.watchdog;
    irq_set_o[IRQ_MIN_SCALED]      = events_i.min_scaled;
    irq_set_o[IRQ_SENSOR_FAULT]    = |raised[SrcFaultSet+:NUM_CORES];
    irq_set_o[IRQ_DROPOUT]         = |raised[SrcDropoutSet+:NUM_RAILS];
    irq_set_o[IRQ_RAIL_TRIP]       = |events_i.rail_trip;
    irq_set_o[IRQ_CRITICAL]        = raised[SrcCritical];
    irq_set_o[IRQ_EMERGENCY]       = raised[SrcEmergency];
    irq_set_o[IRQ_HOTSPOT_INVALID] = |raised[SrcHotspotInvalid+:NUM_HOTSPOTS];
    irq_set_o[IRQ_PSTATE_TIMEOUT]  = |events_i.pstate_timeout;
    irq_set_o[IRQ_LOG_OVERFLOW]    = drop;
    irq_set_o[IRQ_DROOP_PENALTY]   = |events_i.penalty;
    irq_set_o[IRQ_LOG_NONEMPTY]    = count_o != '0;
    irq_set_o[IRQ_GUARD_BREAK]     = |events_i.rail_guard || |events_i.hotspot_guard;
  end

  // PENDING BITS
  // A source that fires again before its entry is drained is counted as a
  // dropped entry, the same as a write to a full log.
  logic     [Sources-1:0] pending;
  logic     [Sources-1:0] drained;
  logic     [        2:0] watchdog_stage;
  logic     [        3:0] reject_code;
  logic     [        1:0] binding_value;
  logic                   refired;
  logic                   choose;
  src_idx_t               choice;
  logic                   choice_found;
  src_idx_t               last_choice;
  logic                   stage_valid;
  src_idx_t               stage_index;
  logic                   ram_busy;

  assign refired = |(raised & pending & ~drained);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending        <= '0;
      watchdog_stage <= '0;
      reject_code    <= '0;
      binding_value  <= '0;
    end else begin
      pending <= (pending & ~drained) | raised;
      if (events_i.watchdog) watchdog_stage <= events_i.watchdog_stage;
      if (events_i.commit_reject) reject_code <= events_i.reject_code;
      if (raised[SrcBinding]) binding_value <= events_i.binding;
    end
  end

  // ROUND-ROBIN ARBITER
  // The choice is registered, and the entry is built and written in the
  // cycle after, which keeps the wide priority encoder off the RAM inputs.
  always_comb begin
    automatic logic upper_found = 1'b0;
    automatic src_idx_t upper = '0;
    automatic logic lower_found = 1'b0;
    automatic src_idx_t lower = '0;
    for (int i = Sources - 1; i >= 0; i--) begin
      if (pending[i]) begin
        if (i > int'(last_choice)) begin
          upper_found = 1'b1;
          upper = src_idx_t'(i);
        end
        lower_found = 1'b1;
        lower = src_idx_t'(i);
      end
    end
    choice_found = upper_found || lower_found;
    choice       = upper_found ? upper : lower;
  end

  // The staged entry waits while APB reads the RAM
  assign choose = choice_found && !(stage_valid && ram_busy);

  always_comb begin
    drained = '0;
    if (choose) drained[choice] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_choice <= src_idx_t'(Sources - 1);
      stage_valid <= 1'b0;
      stage_index <= '0;
    end else begin
      if (choose) begin
        last_choice <= choice;
        stage_valid <= 1'b1;
        stage_index <= choice;
      end else if (!ram_busy) begin
        stage_valid <= 1'b0;
      end
    end
  end

  // LOG RAM
  logic [PtrW-1:0] head;
  logic [PtrW-1:0] tail;
  logic            push;
  logic            pop;
  logic [    63:0] entry;
  logic [    15:0] entry_data;
  logic            ram_req;
  logic            ram_we;
  logic [PtrW-1:0] ram_addr;
  logic [    63:0] ram_rdata;
  logic            read_empty;
  logic            full;

  assign ram_busy = read_i;
  assign full     = count_o == 8'(Depth);
  assign push     = stage_valid && !ram_busy && !full;
  assign drop     = (stage_valid && !ram_busy && full) || refired;
  assign pop      = pop_i && count_o != '0;

  always_comb begin
    unique case (int'(stage_index))
      SrcWatchdog:     entry_data = 16'(watchdog_stage);
      SrcCommitReject: entry_data = 16'(reject_code);
      SrcBinding:      entry_data = 16'(binding_value);
      default:         entry_data = '0;
    endcase
  end

  assign entry    = {timestamp_i, entry_tag(stage_index), entry_data};
  assign ram_req  = read_i || push;
  assign ram_we   = !read_i;
  assign ram_addr = read_i ? head : tail;

  hrt_ram_sp #(
      .Depth(Depth),
      .Width(64)
  ) u_log_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(entry),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head         <= '0;
      tail         <= '0;
      count_o      <= '0;
      read_valid_o <= 1'b0;
      read_empty   <= 1'b0;
    end else begin
      if (push) tail <= tail + 1'b1;
      if (pop) head <= head + 1'b1;
      count_o      <= count_o + 8'(push) - 8'(pop);
      read_valid_o <= read_i;
      read_empty   <= count_o == '0;
    end
  end

  assign read_data_o = read_empty ? '0 : ram_rdata;

  // DROP COUNT
  // The re-fired sources are counted in groups of 32 into flops, and the one
  // drained in that cycle is taken back out in the next. This keeps the count
  // off the arbiter path, so LOG_STATUS takes a drop one cycle after
  // LOG_OVERFLOW is set.
  localparam int unsigned GroupW = 32;
  localparam int unsigned Groups = (Sources + GroupW - 1) / GroupW;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);
  localparam int unsigned DropTotalW = $clog2(Groups * GroupW + 2);

  logic [Groups*GroupW-1:0]                  refire_candidates;
  logic [       Groups-1:0][GroupCountW-1:0] group_refired;
  logic [       Groups-1:0][GroupCountW-1:0] group_count;
  logic                                      refire_drained;
  logic                                      full_drop;
  logic [   DropTotalW-1:0]                  drop_total;
  logic [             16:0]                  dropped_sum;

  assign refire_candidates = (Groups * GroupW)'(raised & pending);

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_count[group] = '0;
      for (int bit_index = 0; bit_index < GroupW; bit_index++) begin
        group_count[group] += GroupCountW'(refire_candidates[group*GroupW+bit_index]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_refired  <= '0;
      refire_drained <= 1'b0;
      full_drop      <= 1'b0;
    end else begin
      group_refired  <= group_count;
      refire_drained <= |(raised & pending & drained);
      full_drop      <= stage_valid && !ram_busy && full;
    end
  end

  always_comb begin
    drop_total = DropTotalW'(full_drop) - DropTotalW'(refire_drained);
    for (int group = 0; group < Groups; group++) begin
      drop_total += DropTotalW'(group_refired[group]);
    end
  end

  assign dropped_sum = 17'(dropped_o) + 17'(drop_total);

  // Saturates at 0xFFFF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_o <= '0;
    end else begin
      dropped_o <= dropped_sum[16] ? '1 : dropped_sum[15:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= 8'(Depth));

  a_pointers_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_o == 8'(Depth)) || (PtrW'(tail - head) == count_o[PtrW-1:0]));

  a_no_read_and_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_i && pop_i));

  a_dropped_never_falls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_o >= $past(dropped_o));

  a_drain_from_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) choose |-> pending[choice]);
`endif

endmodule
