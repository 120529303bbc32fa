// Commit check of the shadow configuration, walking the partitions and then the cores.
module hrt_config_check
  import hrt_pkg::*;
#(
    parameter type sequencer_cfg_t = hrt_sequencer_cfg_t
) (
    input  logic                                           clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                           start_i,
    // The checked fields of the shadow set
    input  sequencer_cfg_t                                 sequencer_cfg_i,
    input  logic           [   CODE_W-1:0]                 droop_th1_i,
    input  logic           [   CODE_W-1:0]                 droop_th2_i,
    input  logic           [          7:0]                 droop_hold_i,
    input  logic           [   CODE_W-1:0]                 code_valid_min_i,
    input  logic           [   CODE_W-1:0]                 code_valid_max_i,
    input  logic           [         15:0]                 fault_time_i,
    input  gain_t                                          cal_gain_min_i,
    input  gain_t                                          cal_gain_max_i,
    input  power_t                                         pl1_limit_i,
    input  power_t                                         pl2_limit_i,
    input  power_t                                         reserve_i,
    input  logic           [NUM_RAILS-1:0][ CURRENT_W-1:0] rail_current_limit_i,
    input  logic           [VOLTAGE_W-1:0]                 rail_nominal_voltage_i,
    input  logic           [CURRENT_W-1:0]                 rail_margin_i,
    input  temp_t                                          temp_valid_min_i,
    input  temp_t                                          temp_valid_max_i,
    input  logic           [NUM_CORES-1:0][PART_IDX_W-1:0] core_part_i,
    input  logic           [NUM_PARTS-1:0]                 part_enable_i,
    input  power_t         [NUM_PARTS-1:0]                 part_min_i,
    input  power_t         [NUM_PARTS-1:0]                 part_cap_i,
    input  logic           [   STEP_W-1:0]                 ramp_step_i,
    input  logic           [          3:0]                 ramp_headroom_i,
    input  logic           [          2:0]                 cap_tol_shift_i,
    output logic                                           done_o,
    output logic           [          3:0]                 code_o
);

  localparam int unsigned SumW = POWER_W + $clog2(NUM_PARTS + 1);  // reserve and eight minimums
  localparam int unsigned FieldChecks = int'(REJECT_RANGE) - int'(REJECT_INTERVAL) + 1;
  localparam int unsigned MinCapBit = int'(REJECT_MIN_CAP) - int'(REJECT_INTERVAL);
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
  localparam int unsigned HalfW = (RecipW + 1) / 2;
  localparam int unsigned ProductW = POWER_W + HalfW;
  localparam int unsigned HalfSumW = ProductW + 1;  // high half product plus an addend
  localparam int unsigned RoomW = CURRENT_W + VOLTAGE_W - RAIL_POWER_SHIFT;
  localparam int unsigned RailSumW = POWER_W + $clog2(CORES_PER_RAIL);

  typedef logic [RecipW-1:0] recip_t;
  typedef recip_t [NUM_CORES:0] recip_table_t;
  typedef logic [CountW-1:0] count_t;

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

  // The room product shares the multiplier with the half reciprocals
  if (CURRENT_W > POWER_W || VOLTAGE_W > HalfW) begin : g_room_width
    $error("hrt_config_check: the rail room does not fit the multiplier");
  end

  // STEP PLAN
  // The reciprocal of partition p's core count is registered in step 2p.
  // The minimum times its low half is formed in step 2p + 1, and in step
  // 2p + 2 the high half product plus the low one's upper bits gives the core
  // share. Steps 17 and 18 are idle, which keeps the result cycle fixed at 54
  // cycles after the COMMIT write. Core c's share is added to its rail's
  // total in step 19 + c, and each rail's total is compared with its room in
  // the step after its last core.
  localparam int unsigned StepW = 6;
  localparam int unsigned PartSteps = 2 * NUM_PARTS;
  localparam int unsigned CoreFirst = PartSteps + 3;
  localparam int unsigned CoreW = $clog2(NUM_CORES) + 1;
  localparam int unsigned RailBits = $clog2(CORES_PER_RAIL);
  localparam int unsigned LastStep = CoreFirst + NUM_CORES;  // compare of the last rail

  logic             busy_q;
  logic [StepW-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        busy_q <= step_q != StepW'(LastStep);
        step_q <= step_q + StepW'(1);
      end
    end
  end

  logic                  count_step;
  logic                  low_step;
  logic                  high_step;
  logic                  core_walk;
  logic                  core_add;
  logic [     CoreW-1:0] core;  // step less CoreFirst
  logic [PART_IDX_W-1:0] count_part;
  logic [PART_IDX_W-1:0] part;
  logic [RAIL_IDX_W-1:0] rail;

  always_comb begin
    count_part = step_q[PART_IDX_W:1];
    part       = PART_IDX_W'((step_q - StepW'(1)) >> 1);
    count_step = busy_q && (step_q < StepW'(PartSteps)) && !step_q[0];
    low_step   = busy_q && (step_q < StepW'(PartSteps)) && step_q[0];
    high_step  = busy_q && (step_q >= StepW'(2)) && (step_q <= StepW'(PartSteps)) && !step_q[0];
    core_walk  = busy_q && (step_q >= StepW'(CoreFirst));
    core       = CoreW'(step_q - StepW'(CoreFirst));
    core_add   = core_walk && (core < CoreW'(NUM_CORES));
    rail       = core[CoreW-2-:RAIL_IDX_W];
  end

  // FIELD CHECKS
  // The step floor is kept in units of 32 sixteenths
  localparam int unsigned StepUnitShift = 5;
  localparam int unsigned StepUnitW = STEP_W - StepUnitShift;
  localparam int unsigned BandTop = 8;  // band units at a shift of 0

  // Headroom 15, one unit and the widest band share
  if ((1 << StepUnitW) <= 16 + BandTop) begin : g_step_floor_width
    $error("hrt_config_check: the step floor does not fit RAMP_STEP");
  end

  logic [ NUM_STAGES-1:0] wd_short;
  logic [  StepUnitW-1:0] band_units;
  logic [  StepUnitW-1:0] step_units;
  logic [     STEP_W-1:0] step_floor;
  logic [FieldChecks-1:0] field_bad;

  always_comb begin
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      wd_short[s] = sequencer_cfg_i.wd_limit[s] < WD_LIMIT_W'(WcLimit[s]);
    end

    // 32 x (headroom + 1 + B), B the band share of a full cap and one level
    unique case (cap_tol_shift_i)
      3'd0: band_units = StepUnitW'(8);
      3'd1: band_units = StepUnitW'(4);
      3'd2: band_units = StepUnitW'(3);
      3'd3, 3'd4: band_units = StepUnitW'(2);
      default: band_units = StepUnitW'(1);
    endcase
    step_units = StepUnitW'(ramp_headroom_i) + StepUnitW'(1) + band_units;
    step_floor = {step_units, StepUnitShift'(0)};

    // Bit i is reject code i + 3. MIN_CAP is found by the partition walk.
    // ISSUE_EVENT is four bits wide, so it can never exceed 15 and needs no
    // compare.
    field_bad = {
      (code_valid_min_i > code_valid_max_i)
          || (temp_valid_min_i > temp_valid_max_i)
          || (cal_gain_min_i > cal_gain_max_i),
      |wd_short,
      ramp_step_i < step_floor,
      fault_time_i <= 16'(droop_hold_i),
      1'b0,
      droop_hold_i < 8'd8,
      droop_th2_i >= droop_th1_i,
      sequencer_cfg_i.interval < interval_t'(INTERVAL_MIN)
    };
  end

  // PARTITION WALK
  // The walk reads a copy of its fields taken at the start, which keeps the
  // port out of the multiplier and the rail sums. The copy is exact because
  // the shadow set is frozen from the COMMIT write until the result.
  power_t [NUM_PARTS-1:0]                 walk_min;  // zero for a disabled partition
  logic   [NUM_CORES-1:0][PART_IDX_W-1:0] walk_part;
  logic   [VOLTAGE_W-1:0]                 walk_voltage;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        walk_min[p] <= part_enable_i[p] ? part_min_i[p] : '0;
      end
      walk_part    <= core_part_i;
      walk_voltage <= rail_nominal_voltage_i;
    end
  end

  power_t part_min;
  count_t part_cores;

  always_comb begin
    part_min   = walk_min[part];
    part_cores = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      part_cores = part_cores + count_t'(walk_part[c] == count_part);
    end
  end

  logic [FieldChecks-1:0] field_bad_q;
  logic                   min_cap_q;
  logic                   rail_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_bad_q <= '0;
      min_cap_q   <= 1'b0;
    end else begin
      if (start_i) begin
        field_bad_q <= field_bad;
        min_cap_q   <= 1'b0;
      end else if (low_step && part_enable_i[part]
                   && (part_min > part_cap_i[part])) begin
        min_cap_q <= 1'b1;
      end
    end
  end

  // The sum of minimums starts at the reserve, so it is compared with the
  // limits themselves. A reserve at or above either limit reports RESERVE
  // first, so the rooms never need to be formed.
  logic [SumW-1:0] demand_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      demand_q <= SumW'(reserve_i);
    end else if (low_step) begin
      demand_q <= demand_q + SumW'(part_min);
    end
  end

  // SHARED MULTIPLIER
  // Partition steps multiply the minimum by one half of its reciprocal, and
  // the second core of each rail multiplies the rail's current room by the
  // nominal voltage. The high half product takes the low one's upper bits
  // as an addend, which folds into the multiplier's adder tree.
  recip_t                 recip_q;
  logic   [CURRENT_W-1:0] current_room_q;
  logic   [ ProductW-1:0] low_q;
  logic   [  POWER_W-1:0] mul_a;
  logic   [    HalfW-1:0] mul_b;
  logic   [ HalfSumW-1:0] addend;
  logic   [ HalfSumW-1:0] product;

  always_comb begin
    if (core_walk) begin
      mul_a = POWER_W'(current_room_q);
      mul_b = HalfW'(walk_voltage);
    end else begin
      mul_a = part_min;
      mul_b = low_step ? recip_q[HalfW-1:0] : HalfW'(recip_q[RecipW-1:HalfW]);
    end
    addend  = high_step ? HalfSumW'(low_q >> HalfW) : '0;
    product = HalfSumW'(mul_a) * HalfSumW'(mul_b) + addend;
  end

  // CORE SHARES
  // floor(min x recip / 2^RecipShift), where the low half product only
  // reaches the result through its bits above HalfW
  power_t [NUM_PARTS-1:0] share_q;  // shifted in from the top, partition 0 ends at 0

  always_ff @(posedge clk_i) begin
    if (count_step) begin
      recip_q <= RecipTable[part_cores];
    end
    if (low_step) begin
      low_q <= ProductW'(product);
    end
    if (high_step) begin
      share_q <= {power_t'(product >> (RecipShift - HalfW)), share_q[NUM_PARTS-1:1]};
    end
  end

  // CORE WALK
  // The rail's current room is taken with its first core and its power room
  // with its second.
  logic                rail_first;
  logic                room_step;
  logic                rail_end;
  logic [RailSumW-1:0] rail_sum;
  logic [RailSumW-1:0] rail_sum_q;
  logic [   RoomW-1:0] room_q;
  logic                rail_over;

  always_comb begin
    rail_first = core_add && (core[RailBits-1:0] == '0);
    room_step  = core_add && (core[RailBits-1:0] == 1);
    rail_end   = core_walk && (core >= CoreW'(CORES_PER_RAIL)) && (core[RailBits-1:0] == '0);
    rail_sum   = (rail_first ? '0 : rail_sum_q) + RailSumW'(share_q[walk_part[core[CoreW-2:0]]]);
    rail_over  = rail_end && (rail_sum_q > RailSumW'(room_q));
  end

  always_ff @(posedge clk_i) begin
    if (rail_first) begin
      current_room_q <= (rail_current_limit_i[rail] > rail_margin_i) ?
          rail_current_limit_i[rail] - rail_margin_i : '0;
    end
    if (room_step) begin
      room_q <= RoomW'(product >> RAIL_POWER_SHIFT);
    end
    if (core_add) begin
      rail_sum_q <= rail_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_bad_q <= 1'b0;
    end else if (start_i) begin
      rail_bad_q <= 1'b0;
    end else if (rail_over) begin
      rail_bad_q <= 1'b1;
    end
  end

  // RESULT AND PRIORITY
  logic                   last_step;
  logic [FieldChecks-1:0] field_fail;
  logic                   reserve_bad;
  logic                   min_sum_bad;
  logic [            3:0] code;

  assign last_step = busy_q && (step_q == StepW'(LastStep));
  assign field_fail = field_bad_q | (FieldChecks'(min_cap_q) << MinCapBit);
  assign reserve_bad = (reserve_i >= pl1_limit_i)
                     || (reserve_i >= pl2_limit_i);
  assign min_sum_bad = (demand_q > SumW'(pl1_limit_i))
                     || (demand_q > SumW'(pl2_limit_i));

  // RESERVE goes first because the demand compare assumes it passed
  always_comb begin
    code = (rail_bad_q || rail_over) ? REJECT_RAIL_MIN : REJECT_NONE;
    for (int i = FieldChecks - 1; i >= 0; i--) begin
      if (field_fail[i]) begin
        code = 4'(REJECT_INTERVAL + i);
      end
    end
    if (min_sum_bad) begin
      code = REJECT_MIN_SUM;
    end
    if (reserve_bad) begin
      code = REJECT_RESERVE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      code_o <= REJECT_NONE;
    end else begin
      done_o <= last_step;
      if (last_step) begin
        code_o <= code;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned CheckCycles = LastStep + 2;

  function automatic int unsigned cores_of(logic [PART_IDX_W-1:0] p);
    int unsigned count = 0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (core_part_i[c] == p) count++;
    end
    return count;
  endfunction

  a_one_check_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !(busy_q || done_o));

  a_done_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ##CheckCycles done_o);

  a_step_in_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> step_q <= StepW'(LastStep));

  a_shadow_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> $stable({
      sequencer_cfg_i, droop_th1_i, droop_th2_i, droop_hold_i, code_valid_min_i,
      code_valid_max_i, fault_time_i, cal_gain_min_i, cal_gain_max_i, pl1_limit_i, pl2_limit_i,
      reserve_i, rail_current_limit_i, rail_nominal_voltage_i, rail_margin_i, temp_valid_min_i,
      temp_valid_max_i, core_part_i, part_enable_i, part_min_i, part_cap_i, ramp_step_i,
      ramp_headroom_i, cap_tol_shift_i
  }));

  // Every core share against a plain division of the minimum by the count
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_share_check
    a_share_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (busy_q && step_q == StepW'(CoreFirst)) |-> share_q[p] == ((cores_of(p) == 0) ? '0
          : (part_enable_i[p] ? part_min_i[p] : '0) / POWER_W'(cores_of(p))));
  end
`endif

endmodule
