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

  // STAGE 4: COMPARE AND PRIORITY
  logic       min_sum_bad;
  logic [3:0] code;

  assign min_sum_bad = (min_sum > SumW'(pl1_room_3)) || (min_sum > SumW'(pl2_room_3));

  // RESERVE goes first because the rooms have wrapped when it fails
  always_comb begin
    code = REJECT_NONE;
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
`endif

endmodule
