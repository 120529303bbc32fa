// Partition demand, bounds, normalized demand and reciprocals of the allocator.
module hrt_allocator_demand
  import hrt_pkg::*;
#(
    parameter  int unsigned NumCores  = NUM_CORES,
    parameter  int unsigned NumParts  = NUM_PARTS,
    parameter  int unsigned NumRails  = NUM_RAILS,
    parameter  int unsigned PowerW    = POWER_W,
    localparam int unsigned PartIdxW  = $clog2(NumParts),
    localparam int unsigned DemandW   = PowerW + $clog2(NumCores),
    localparam int unsigned ShiftW    = $clog2(DemandW + 1),
    localparam int unsigned QuotientW = PowerW,
    localparam int unsigned CountW    = 3
) (
    input  logic                               clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               clear_i,        // stage start
    input  logic                               accumulate_i,
    input  logic                               combine_i,
    input  logic                               bounds_i,
    input  logic                               recip_write_i,
    input  logic [  CountW-1:0]                count_i,
    input  logic [NumCores-1:0][ PartIdxW-1:0] core_part_i,
    input  logic [NumParts-1:0]                part_enable_i,
    input  logic [NumParts-1:0][   PowerW-1:0] part_min_i,
    input  logic [NumParts-1:0][   PowerW-1:0] part_cap_i,
    input  logic [NumCores-1:0][   PowerW-1:0] demand_i,
    input  logic [NumRails-1:0][QuotientW-1:0] quotient_i,
    output logic [NumParts-1:0][   PowerW-1:0] lo_o,
    output logic [NumParts-1:0][   PowerW-1:0] hi_o,
    output logic [NumParts-1:0][  DemandW-1:0] norm_o,
    output logic [NumParts-1:0][   ShiftW-1:0] zeros_o,
    output logic [NumParts-1:0][QuotientW-1:0] recip_o
);

  localparam int unsigned CoresPerRail = NumCores / NumRails;
  localparam int unsigned SumLanes = 4;  // inputs of the lane combine, unused ones stay at zero

  typedef logic [PowerW-1:0] power_t;
  typedef logic [DemandW-1:0] demand_t;
  typedef logic [QuotientW-1:0] quotient_t;
  typedef logic [CountW-1:0] count_t;

  // PARTITION DEMAND
  // One accumulator set per rail takes one core of that rail each cycle, and
  // the four sets are added in two further cycles.
  demand_t [SumLanes-1:0][NumParts-1:0] lane_sum_q;
  demand_t [NumParts-1:0]               demand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_sum_q <= '0;
      demand_q   <= '0;
    end else if (clear_i) begin
      lane_sum_q <= '0;
    end else if (accumulate_i) begin
      for (int r = 0; r < NumRails; r++) begin
        automatic int unsigned core = r * CoresPerRail + int'(count_i);
        automatic logic [PartIdxW-1:0] part = core_part_i[core];
        if (part_enable_i[part]) begin
          lane_sum_q[r][part] <= lane_sum_q[r][part] + demand_t'(demand_i[core]);
        end
      end
    end else if (combine_i) begin
      for (int p = 0; p < NumParts; p++) begin
        if (count_i == '0) begin
          lane_sum_q[0][p] <= lane_sum_q[0][p] + lane_sum_q[1][p];
          lane_sum_q[2][p] <= lane_sum_q[2][p] + lane_sum_q[3][p];
        end else begin
          demand_q[p] <= lane_sum_q[0][p] + lane_sum_q[2][p];
        end
      end
    end
  end

  // BOUNDS AND NORMALIZED DEMAND
  power_t  [NumParts-1:0]             lo_q;
  power_t  [NumParts-1:0]             hi_q;
  demand_t [NumParts-1:0]             norm_q;
  logic    [NumParts-1:0][ShiftW-1:0] zeros_q;  // leading zeros of the demand

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_q    <= '0;
      hi_q    <= '0;
      norm_q  <= '0;
      zeros_q <= '0;
    end else if (bounds_i) begin
      for (int p = 0; p < NumParts; p++) begin
        automatic demand_t minimum = demand_t'(part_min_i[p]);
        automatic demand_t cap = demand_t'(part_cap_i[p]);
        automatic demand_t demand = demand_q[p];
        automatic logic [ShiftW-1:0] zeros = ShiftW'(DemandW);

        // lo is also held at or below hi when the minimum sits above the cap
        hi_q[p] <= power_t'((cap < demand) ? cap : demand);
        if (minimum <= cap && minimum <= demand) begin
          lo_q[p] <= power_t'(minimum);
        end else if (cap <= demand) begin
          lo_q[p] <= power_t'(cap);
        end else begin
          lo_q[p] <= power_t'(demand);
        end

        for (int b = 0; b < DemandW; b++) begin
          if (demand[b]) begin
            zeros = ShiftW'(DemandW - 1 - b);
          end
        end
        zeros_q[p] <= zeros;
        norm_q[p]  <= demand << zeros;
      end
    end
  end

  // RECIPROCALS
  // Lane l returns partition l first and partition l + NumRails second.
  quotient_t [NumParts-1:0] recip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_q <= '0;
    end else if (recip_write_i) begin
      for (int l = 0; l < NumRails; l++) begin
        automatic int unsigned part = (count_i == count_t'(1)) ? l : l + NumRails;
        recip_q[part] <= (demand_q[part] == '0) ? '0 : quotient_i[l];
      end
    end
  end

  assign lo_o    = lo_q;
  assign hi_o    = hi_q;
  assign norm_o  = norm_q;
  assign zeros_o = zeros_q;
  assign recip_o = recip_q;

`ifndef SYNTHESIS
  // Two reciprocals per lane
  initial begin
    assert (NumParts == 2 * NumRails && NumRails <= SumLanes)
    else $fatal(1, "hrt_allocator_demand: NumParts must be twice NumRails, at most 4 rails");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> lane_sum_q == '0);

  for (genvar p = 0; p < NumParts; p++) begin : g_bounds
    assert property (@(posedge clk_i) disable iff (!rst_ni) bounds_i |=> lo_q[p] <= hi_q[p]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bounds_i |=> demand_t'(hi_q[p]) <= demand_q[p]);

    // A normalized demand has its top bit set unless the demand is zero
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bounds_i |=> norm_q[p][DemandW-1] || (demand_q[p] == '0 && zeros_q[p] == ShiftW'(DemandW)));
  end
`endif

endmodule
