// Output pipeline shared by the eight clusters: estimate, full-rate figure and demand.
module hrt_estimator_post
  import hrt_pkg::*;
#(
    parameter int unsigned FACTOR_W = 26,  // full-rate factor, 16 fraction bits
    parameter int unsigned SLOTS_W  = 8    // slots a cycle, in 1/128 of peak
) (
    input  logic                                     clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     flush_i,
    input  logic                                     dynamic_valid_i,
    input  logic    [             1:0]               dynamic_core_i,
    input  dpower_t [NUM_CLUSTERS-1:0]               dynamic_i,
    input  power_t  [NUM_CLUSTERS-1:0]               leak_i,
    input  power_t  [NUM_CLUSTERS-1:0]               leak_cal_i,
    input  logic                                     leak_ready_i,
    input  logic    [   NUM_CORES-1:0][FACTOR_W-1:0] factor_i,
    input  logic    [   NUM_CORES-1:0]               factor_ready_i,
    input  rate_t   [   NUM_CORES-1:0]               rate_i,
    input  logic    [   NUM_CORES-1:0][ SLOTS_W-1:0] slots_i,
    output logic                                     result_valid_o,
    output logic    [  CORE_IDX_W-1:0]               result_index_o,
    output power_t                                   estimate_o,
    output dpower_t                                  dyn_full_o,
    output power_t                                   demand_o
);

  localparam int unsigned FactorHalfW = (FACTOR_W + 1) / 2;
  localparam int unsigned FullW = DPOWER_W + FACTOR_W;
  localparam int unsigned FullFrac = 16;
  localparam int unsigned ToPowerShift = DPOWER_FRAC - POWER_FRAC;

  typedef logic [CLUSTER_IDX_W-1:0] cluster_t;

  typedef struct packed {
    logic       valid;
    cluster_t   cluster;
    logic [1:0] core;
  } tag_t;

  // CLUSTER SWEEP
  // The clusters walk in lockstep, so all eight dynamic figures of a core
  // arrive in one cycle. They are taken one cluster a cycle, starting in the
  // arrival cycle. A MAC holds its figure for the 16 cycles of the next core's
  // walk, which covers the eight-cycle sweep.
  logic           sweep_active;
  cluster_t       sweep_cluster;
  logic     [1:0] sweep_core;
  tag_t           select;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active  <= 1'b0;
      sweep_cluster <= '0;
      sweep_core    <= '0;
    end else if (flush_i) begin
      sweep_active  <= 1'b0;
      sweep_cluster <= '0;
    end else if (dynamic_valid_i) begin
      sweep_active  <= 1'b1;
      sweep_cluster <= cluster_t'(1);
      sweep_core    <= dynamic_core_i;
    end else if (sweep_active) begin
      sweep_cluster <= sweep_cluster + 1'b1;
      sweep_active  <= (sweep_cluster != cluster_t'(NUM_CLUSTERS - 1));
    end
  end

  assign select.valid   = (dynamic_valid_i | sweep_active) & ~flush_i;
  assign select.cluster = dynamic_valid_i ? '0 : sweep_cluster;
  assign select.core    = dynamic_valid_i ? dynamic_core_i : sweep_core;

  // STAGE 0: CLUSTER SELECT
  // The selected figure and factor are registered ahead of the multiply,
  // because the select follows the MAC valid in the same cycle.
  tag_t                   tag0;
  dpower_t                dynamic0;
  logic    [FACTOR_W-1:0] factor0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag0     <= '0;
      dynamic0 <= '0;
      factor0  <= '0;
    end else begin
      tag0 <= select;
      if (select.valid) begin
        dynamic0 <= dynamic_i[select.cluster];
        factor0  <= factor_i[{select.cluster, select.core}];
      end
    end
  end

  // STAGE 1: FULL-RATE MULTIPLY AND POWER ROUNDING
  localparam int unsigned HalfProductW = DPOWER_W + FactorHalfW;

  tag_t                    tag1;
  logic [       POWER_W:0] dyn_power1;
  logic [HalfProductW-1:0] full_high1;
  logic [HalfProductW-1:0] full_low1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1       <= '0;
      dyn_power1 <= '0;
      full_high1 <= '0;
      full_low1  <= '0;
    end else begin
      tag1       <= tag0;
      tag1.valid <= tag0.valid & ~flush_i;
      if (tag0.valid) begin
        dyn_power1 <= (POWER_W + 1)'(({1'b0, dynamic0} + (DPOWER_W + 1)'(1 << (ToPowerShift - 1)))
                                     >> ToPowerShift);
        full_high1 <= dynamic0 * factor0[FACTOR_W-1:FactorHalfW];
        full_low1 <= dynamic0 * factor0[FactorHalfW-1:0];
      end
    end
  end

  // STAGE 2: ESTIMATE AND FULL-RATE SUM
  tag_t                 tag2;
  power_t               estimate2;
  // The rounding remainder below the kept bits is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [  FullW-1:0] full_sum2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [POWER_W+1:0] estimate_sum;

  assign estimate_sum = (POWER_W + 2)'(dyn_power1) + (POWER_W + 2)'(leak_i[tag1.cluster]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag2      <= '0;
      estimate2 <= '0;
      full_sum2 <= '0;
    end else begin
      tag2       <= tag1;
      tag2.valid <= tag1.valid & ~flush_i;
      if (tag1.valid) begin
        estimate2 <= (estimate_sum > (POWER_W + 2)'(POWER_MAX)) ? POWER_MAX : POWER_W'(estimate_sum);
        full_sum2 <= (FullW'(full_high1) << FactorHalfW) + FullW'(full_low1)
                     + FullW'(1 << (FullFrac - 1));
      end
    end
  end

  // STAGE 3: FULL-RATE SATURATION
  // The core's rate and non-budget slots are selected here, a stage ahead of
  // the demand multiply.
  localparam int unsigned FullIntW = FullW - FullFrac;

  tag_t                   tag3;
  power_t                 estimate3;
  dpower_t                dyn_full3;
  rate_t                  reach3;
  rate_t                  rate_sel;
  rate_t                  slots_rate;
  logic    [FullIntW-1:0] full_int;

  assign full_int   = full_sum2[FullW-1:FullFrac];
  assign rate_sel   = rate_i[{tag2.cluster, tag2.core}];
  assign slots_rate = rate_t'({slots_i[{tag2.cluster, tag2.core}], RATE_FRAC'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag3      <= '0;
      estimate3 <= '0;
      dyn_full3 <= '0;
      reach3    <= '0;
    end else begin
      tag3       <= tag2;
      tag3.valid <= tag2.valid & ~flush_i;
      if (tag2.valid) begin
        estimate3 <= estimate2;
        dyn_full3 <= (|full_int[FullIntW-1:DPOWER_W]) ? '1 : DPOWER_W'(full_int);
        reach3    <= (rate_sel < slots_rate) ? rate_sel : slots_rate;
      end
    end
  end

  // STAGE 4: DEMAND MULTIPLY
  // Reach is at most 2^15, so its high half has 8 bits with room.
  localparam int unsigned ReachHalfW = RATE_W / 2;
  localparam int unsigned ReachPartW = DPOWER_W + ReachHalfW;

  tag_t                     tag4;
  power_t                   estimate4;
  dpower_t                  dyn_full4;
  logic    [ReachPartW-1:0] reach_high4;
  logic    [ReachPartW-1:0] reach_low4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag4        <= '0;
      estimate4   <= '0;
      dyn_full4   <= '0;
      reach_high4 <= '0;
      reach_low4  <= '0;
    end else begin
      tag4       <= tag3;
      tag4.valid <= tag3.valid & ~flush_i;
      if (tag3.valid) begin
        estimate4   <= estimate3;
        dyn_full4   <= dyn_full3;
        reach_high4 <= dyn_full3 * reach3[RATE_W-1:ReachHalfW];
        reach_low4  <= dyn_full3 * reach3[ReachHalfW-1:0];
      end
    end
  end

  // STAGE 5: DEMAND
  // The leakage is added above the rounding point, so one sum rounds and adds.
  localparam int unsigned ReachShift = RATE_FRAC + $clog2(AVAIL_UNIT) + ToPowerShift;
  localparam int unsigned DemandSumW = DPOWER_W + RATE_W + 2;
  localparam int unsigned DemandW = DemandSumW - ReachShift;

  // The rounding remainder below the demand is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DemandSumW-1:0] demand_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   DemandW-1:0] demand_int;

  assign demand_sum = (DemandSumW'(leak_cal_i[tag4.cluster]) << ReachShift)
                      + (DemandSumW'(reach_high4) << ReachHalfW) + DemandSumW'(reach_low4)
                      + DemandSumW'(1 << (ReachShift - 1));
  assign demand_int = demand_sum[DemandSumW-1:ReachShift];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
      result_index_o <= '0;
      estimate_o     <= '0;
      dyn_full_o     <= '0;
      demand_o       <= '0;
    end else begin
      result_valid_o <= tag4.valid & ~flush_i;
      result_index_o <= {tag4.cluster, tag4.core};
      if (tag4.valid) begin
        estimate_o <= estimate4;
        dyn_full_o <= dyn_full4;
        demand_o   <= (demand_int > DemandW'(POWER_MAX)) ? POWER_MAX : POWER_W'(demand_int);
      end
    end
  end

`ifndef SYNTHESIS
  // OPERANDS READY WHEN USED
  // The leakage and the slot divisions run beside the walk, and these fix the
  // cycle margin that the walk order gives them.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select.valid |-> factor_ready_i[{select.cluster, select.core}]);

  assert property (@(posedge clk_i) disable iff (!rst_ni) tag1.valid |-> leak_ready_i);

  // REACH WITHIN THE FULL RATE
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag3.valid |-> reach3 <= RATE_FULL);

  // SWEEP FITS BETWEEN CORES
  assert property (@(posedge clk_i) disable iff (!rst_ni) dynamic_valid_i |-> !sweep_active);
`endif

endmodule
