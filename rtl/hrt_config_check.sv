// Commit check of the shadow configuration, four registered stages.
module hrt_config_check
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_cfg_t
) (
    input  logic       clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic       start_i,
    // Only the checked fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t       shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       done_o,
    output logic [3:0] code_o
);

  localparam int unsigned PairW = POWER_W + 1;
  localparam int unsigned QuadW = POWER_W + 2;
  localparam int unsigned SumW = POWER_W + 3;
  localparam int unsigned NumPairs = NUM_PARTS / 2;
  localparam int unsigned NumQuads = NUM_PARTS / 4;
  localparam int unsigned FieldChecks = int'(REJECT_RANGE) - int'(REJECT_INTERVAL) + 1;
  localparam int unsigned WcLimit[NUM_STAGES] = '{
      WC_ESTIMATE,
      WC_CALIBRATE,
      WC_LIMITS,
      WC_ALLOCATE,
      WC_ACTUATE,
      WC_RAMP
  };

  // RAIL FEASIBILITY CONSTANTS
  // A core's share floor(min / n) is taken as (min x Recip[n]) >> RecipShift
  // with Recip[n] = ceil(2^RecipShift / n). The quotient is exact when the
  // largest minimum times Recip[n] x n - 2^RecipShift stays below
  // 2^RecipShift, which is checked below for every core count.
  localparam int unsigned CountW = $clog2(NUM_CORES + 1);
  localparam int unsigned RecipShift = POWER_W + $clog2(NUM_CORES);
  localparam int unsigned RecipW = RecipShift + 1;
  localparam int unsigned RecipLowW = RecipW / 2;
  localparam int unsigned RecipHighW = RecipW - RecipLowW;
  localparam int unsigned LowW = POWER_W + RecipLowW;
  localparam int unsigned HighW = POWER_W + RecipHighW;
  localparam int unsigned ProductW = POWER_W + RecipShift;
  localparam int unsigned RoomW = CURRENT_W + VOLTAGE_W - RAIL_POWER_SHIFT;
  localparam int unsigned RailSumW = POWER_W + $clog2(CORES_PER_RAIL);

  typedef logic [RecipW-1:0] recip_t;
  typedef recip_t [NUM_CORES:0] recip_table_t;

  function automatic recip_t reciprocal(int unsigned count);
    longint unsigned unit;
    unit = longint'(1) << RecipShift;
    return (count == 0) ? '0 : recip_t'((unit + longint'(count) - 1) / longint'(count));
  endfunction

  function automatic bit reciprocal_exact(int unsigned count);
    longint unsigned unit;
    longint unsigned error;
    unit  = longint'(1) << RecipShift;
    error = longint'(reciprocal(count)) * longint'(count) - unit;
    return ((longint'(1) << POWER_W) - 1) * error < unit;
  endfunction

  function automatic recip_table_t reciprocal_table();
    recip_table_t entries;
    for (int unsigned n = 0; n <= NUM_CORES; n++) begin
      entries[n] = reciprocal(n);
    end
    return entries;
  endfunction

  // Constant table indexed by the core count of a partition
  localparam recip_table_t RecipTable = reciprocal_table();

  for (genvar n = 1; n <= NUM_CORES; n++) begin : g_reciprocal_check
    if (!reciprocal_exact(n)) begin : g_inexact
      $error("hrt_config_check: reciprocal of %0d is not exact for every minimum", n);
    end
  end

  // STAGE 1: FIELD CHECKS AND PAIR SUMS
  power_t [  NUM_PARTS-1:0] enabled_min;
  logic   [  NUM_PARTS-1:0] min_over_cap;
  logic   [ NUM_STAGES-1:0] wd_short;
  logic   [     STEP_W-1:0] step_floor;
  logic   [FieldChecks-1:0] field_bad;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      enabled_min[p]  = shadow_i.part_enable[p] ? shadow_i.part_min[p] : '0;
      min_over_cap[p] = shadow_i.part_enable[p] && (shadow_i.part_min[p] > shadow_i.part_cap[p]);
    end
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      wd_short[s] = shadow_i.wd_limit[s] < WD_LIMIT_W'(WcLimit[s]);
    end

    // 32 x (headroom + 1)
    step_floor = {1'b0, shadow_i.ramp_headroom, 5'd0} + STEP_W'(32);

    // Bit i is reject code i + 3. ISSUE_EVENT is four bits wide, so it can
    // never exceed 15 and needs no compare.
    field_bad = {
      (shadow_i.code_valid_min > shadow_i.code_valid_max)
          || (shadow_i.temp_valid_min > shadow_i.temp_valid_max)
          || (shadow_i.cal_gain_min > shadow_i.cal_gain_max),
      |wd_short,
      shadow_i.ramp_step < step_floor,
      shadow_i.fault_time <= 16'(shadow_i.droop_hold),
      |min_over_cap,
      shadow_i.droop_hold < 8'd8,
      shadow_i.droop_th2 >= shadow_i.droop_th1,
      shadow_i.interval < interval_t'(INTERVAL_MIN)
    };
  end

  logic                                valid_1;
  logic   [   NumPairs-1:0][PairW-1:0] pair_sum;
  logic                                reserve_bad_1;
  power_t                              pl1_room_1;
  power_t                              pl2_room_1;
  logic   [FieldChecks-1:0]            field_bad_1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1       <= 1'b0;
      pair_sum      <= '0;
      reserve_bad_1 <= 1'b0;
      pl1_room_1    <= '0;
      pl2_room_1    <= '0;
      field_bad_1   <= '0;
    end else begin
      valid_1 <= start_i;
      if (start_i) begin
        for (int unsigned k = 0; k < NumPairs; k++) begin
          pair_sum[k] <= PairW'(enabled_min[2*k]) + PairW'(enabled_min[2*k+1]);
        end
        reserve_bad_1 <= (shadow_i.reserve >= shadow_i.pl1_limit)
                       || (shadow_i.reserve >= shadow_i.pl2_limit);
        pl1_room_1 <= shadow_i.pl1_limit - shadow_i.reserve;
        pl2_room_1 <= shadow_i.pl2_limit - shadow_i.reserve;
        field_bad_1 <= field_bad;
      end
    end
  end

  // STAGE 2: QUAD SUMS
  logic                                valid_2;
  logic   [   NumQuads-1:0][QuadW-1:0] quad_sum;
  logic                                reserve_bad_2;
  power_t                              pl1_room_2;
  power_t                              pl2_room_2;
  logic   [FieldChecks-1:0]            field_bad_2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2       <= 1'b0;
      quad_sum      <= '0;
      reserve_bad_2 <= 1'b0;
      pl1_room_2    <= '0;
      pl2_room_2    <= '0;
      field_bad_2   <= '0;
    end else begin
      valid_2 <= valid_1;
      if (valid_1) begin
        for (int unsigned k = 0; k < NumQuads; k++) begin
          quad_sum[k] <= QuadW'(pair_sum[2*k]) + QuadW'(pair_sum[2*k+1]);
        end
        reserve_bad_2 <= reserve_bad_1;
        pl1_room_2    <= pl1_room_1;
        pl2_room_2    <= pl2_room_1;
        field_bad_2   <= field_bad_1;
      end
    end
  end

  // STAGE 3: TOTAL OF MINIMUMS
  logic                     valid_3;
  logic   [       SumW-1:0] min_sum;
  logic                     reserve_bad_3;
  power_t                   pl1_room_3;
  power_t                   pl2_room_3;
  logic   [FieldChecks-1:0] field_bad_3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3       <= 1'b0;
      min_sum       <= '0;
      reserve_bad_3 <= 1'b0;
      pl1_room_3    <= '0;
      pl2_room_3    <= '0;
      field_bad_3   <= '0;
    end else begin
      valid_3 <= valid_2;
      if (valid_2) begin
        min_sum       <= SumW'(quad_sum[0]) + SumW'(quad_sum[1]);
        reserve_bad_3 <= reserve_bad_2;
        pl1_room_3    <= pl1_room_2;
        pl2_room_3    <= pl2_room_2;
        field_bad_3   <= field_bad_2;
      end
    end
  end

  // RAIL STAGE 1: CORE COUNTS AND RECIPROCALS
  // The shadow set is frozen from the COMMIT write until the result, so the
  // rail stages read it directly instead of carrying it along.
  logic   [NUM_PARTS-1:0][   CountW-1:0] part_count;
  logic   [NUM_RAILS-1:0][CURRENT_W-1:0] current_room;
  recip_t [NUM_PARTS-1:0]                recip_1;
  logic   [NUM_RAILS-1:0][CURRENT_W-1:0] current_room_1;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      part_count[p] = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        part_count[p] = part_count[p] + CountW'(shadow_i.core_part[c] == PART_IDX_W'(p));
      end
    end
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      current_room[r] = (shadow_i.rail_current_limit[r] > shadow_i.rail_margin) ?
          shadow_i.rail_current_limit[r] - shadow_i.rail_margin : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_1        <= '0;
      current_room_1 <= '0;
    end else if (start_i) begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        recip_1[p] <= RecipTable[part_count[p]];
      end
      current_room_1 <= current_room;
    end
  end

  // RAIL STAGE 2: HALF PRODUCTS AND RAIL ROOM
  logic [NUM_PARTS-1:0][ LowW-1:0] low_2;
  logic [NUM_PARTS-1:0][HighW-1:0] high_2;
  logic [NUM_RAILS-1:0][RoomW-1:0] rail_room_2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_2       <= '0;
      high_2      <= '0;
      rail_room_2 <= '0;
    end else if (valid_1) begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        low_2[p]  <= LowW'(enabled_min[p]) * LowW'(recip_1[p][RecipLowW-1:0]);
        high_2[p] <= HighW'(enabled_min[p]) * HighW'(recip_1[p][RecipW-1:RecipLowW]);
      end
      for (int unsigned r = 0; r < NUM_RAILS; r++) begin
        rail_room_2[r] <= RoomW'(((CURRENT_W + VOLTAGE_W)'(current_room_1[r])
            * (CURRENT_W + VOLTAGE_W)'(shadow_i.rail_nominal_voltage)) >> RAIL_POWER_SHIFT);
      end
    end
  end

  // RAIL STAGE 3: CORE SHARE OF EACH PARTITION
  logic   [NUM_PARTS-1:0][ProductW-1:0] product;
  power_t [NUM_PARTS-1:0]               core_share_3;
  logic   [NUM_RAILS-1:0][   RoomW-1:0] rail_room_3;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      product[p] = (ProductW'(high_2[p]) << RecipLowW) + ProductW'(low_2[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_share_3 <= '0;
      rail_room_3  <= '0;
    end else if (valid_2) begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        core_share_3[p] <= power_t'(product[p] >> RecipShift);
      end
      rail_room_3 <= rail_room_2;
    end
  end

  // RAIL STAGE 4: RAIL TOTALS AGAINST THE ROOM
  logic [NUM_RAILS-1:0][RailSumW-1:0] rail_sum;
  logic [NUM_RAILS-1:0]               rail_bad;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAILS; r++) begin
      rail_sum[r] = '0;
      for (int unsigned k = 0; k < CORES_PER_RAIL; k++) begin
        rail_sum[r] = rail_sum[r]
            + RailSumW'(core_share_3[shadow_i.core_part[r*CORES_PER_RAIL+k]]);
      end
      rail_bad[r] = rail_sum[r] > RailSumW'(rail_room_3[r]);
    end
  end

  // STAGE 4: COMPARE AND PRIORITY
  logic       min_sum_bad;
  logic [3:0] code;

  assign min_sum_bad = (min_sum > SumW'(pl1_room_3)) || (min_sum > SumW'(pl2_room_3));

  // RESERVE goes first because the rooms have wrapped when it fails
  always_comb begin
    code = (|rail_bad) ? REJECT_RAIL_MIN : REJECT_NONE;
    for (int i = FieldChecks - 1; i >= 0; i--) begin
      if (field_bad_3[i]) begin
        code = 4'(REJECT_INTERVAL + i);
      end
    end
    if (min_sum_bad) begin
      code = REJECT_MIN_SUM;
    end
    if (reserve_bad_3) begin
      code = REJECT_RESERVE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      code_o <= REJECT_NONE;
    end else begin
      done_o <= valid_3;
      if (valid_3) begin
        code_o <= code;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_check_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !(valid_1 || valid_2 || valid_3 || done_o));

  a_done_after_four :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ##4 done_o);

  a_shadow_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_1 || valid_2 || valid_3) |-> $stable(shadow_i));

  // Every core share against a plain division of the minimum by the count
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_share_check
    a_share_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_3 |-> core_share_3[p] == ((part_count[p] == 0) ? '0
          : enabled_min[p] / POWER_W'(part_count[p])));
  end
`endif

endmodule
