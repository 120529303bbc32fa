// Lambda search of the allocator proof, replaced by any shares that keep its own invariant.
module hrt_allocator_search
  import hrt_pkg::*;
#(
    parameter int unsigned NumParts   = NUM_PARTS,
    parameter int unsigned PowerW     = POWER_W,
    parameter int unsigned LambdaFrac = 8
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  start_i,
    input  logic                                                  abort_i,
    input  logic [               NumParts-1:0][PART_WEIGHT_W-1:0] weight_i,
    input  logic [               NumParts-1:0][       PowerW-1:0] lo_i,
    input  logic [               NumParts-1:0][       PowerW-1:0] hi_i,
    input  logic [                 PowerW-1:0]                    budget_i,
    output logic                                                  mode_valid_o,
    output logic                                                  scaled_o,
    output logic                                                  saturated_o,
    output logic [PowerW+$clog2(NumParts)-1:0]                    sum_lo_o,
    output logic [               NumParts-1:0][       PowerW-1:0] share_o,
    output logic                                                  done_o
);

  localparam int unsigned TotalW = PowerW + $clog2(NumParts);

  typedef logic [PowerW-1:0] power_t;
  typedef logic [TotalW-1:0] total_t;

  logic                  bounds_q;  // sums of lo and hi taken in this cycle
  logic                  running_q;  // waiting to hand over the shares
  logic                  mode_valid_q;
  logic                  scaled_q;
  logic                  saturated_q;
  logic                  shares_q;  // shares handed over for this start
  logic                  done_q;
  total_t                sum_lo_q;
  power_t [NumParts-1:0] share_q;

  // The proof script cuts these to free values
  power_t [NumParts-1:0] pick;
  logic                  finish;

  assign pick   = '0;
  assign finish = 1'b0;

  total_t sum_lo;
  total_t sum_hi;
  total_t sum_pick;
  logic   pick_fits;

  always_comb begin
    sum_lo    = '0;
    sum_hi    = '0;
    sum_pick  = '0;
    pick_fits = 1'b1;
    for (int p = 0; p < NumParts; p++) begin
      sum_lo   = sum_lo + total_t'(lo_i[p]);
      sum_hi   = sum_hi + total_t'(hi_i[p]);
      sum_pick = sum_pick + total_t'(pick[p]);
      if (pick[p] < lo_i[p] || pick[p] > hi_i[p]) begin
        pick_fits = 1'b0;
      end
    end
    if (sum_pick > total_t'(budget_i)) begin
      pick_fits = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bounds_q     <= 1'b0;
      running_q    <= 1'b0;
      mode_valid_q <= 1'b0;
      scaled_q     <= 1'b0;
      saturated_q  <= 1'b0;
      shares_q     <= 1'b0;
      done_q       <= 1'b0;
      sum_lo_q     <= '0;
      share_q      <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        bounds_q     <= 1'b0;
        running_q    <= 1'b0;
        mode_valid_q <= 1'b0;
        shares_q     <= 1'b0;
      end else if (start_i) begin
        bounds_q     <= 1'b1;
        running_q    <= 1'b0;
        mode_valid_q <= 1'b0;
        shares_q     <= 1'b0;
      end else if (bounds_q) begin
        bounds_q     <= 1'b0;
        mode_valid_q <= 1'b1;
        sum_lo_q     <= sum_lo;
        scaled_q     <= sum_lo > total_t'(budget_i);
        saturated_q  <= sum_lo <= total_t'(budget_i) && sum_hi <= total_t'(budget_i);
        if (sum_lo > total_t'(budget_i) || sum_hi <= total_t'(budget_i)) begin
          done_q <= 1'b1;
        end else begin
          running_q <= 1'b1;
        end
      end else if (running_q && finish) begin
        running_q <= 1'b0;
        shares_q  <= 1'b1;
        done_q    <= 1'b1;
        share_q   <= pick;
      end
    end
  end

  assign mode_valid_o = mode_valid_q;
  assign scaled_o     = scaled_q;
  assign saturated_o  = saturated_q;
  assign sum_lo_o     = sum_lo_q;
  assign share_o      = share_q;
  assign done_o       = done_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni && running_q && finish && !abort_i && !start_i) begin
      assume (pick_fits);
    end
  end
`endif

endmodule
