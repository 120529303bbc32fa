// Commit check of the shadow configuration, walking the partitions and then the cores.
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

  localparam int unsigned SumW = POWER_W + $clog2(NUM_PARTS);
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
  localparam int unsigned HalfSumW = ProductW + 1;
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
  // Partition p loads its operands in step 2p, forms the low and high half
  // products in steps 2p + 1 and 2p + 2 and its core share in step 2p + 3.
  // The core walk then picks one core's share per step, and each rail's
  // total is compared with its room one step after its last core is added.
  localparam int unsigned StepW = 6;
  localparam int unsigned PartSteps = 2 * NUM_PARTS;
  localparam int unsigned CoreFirst = PartSteps + 2;
  localparam int unsigned CoreW = $clog2(NUM_CORES) + 1;
  localparam int unsigned LastCore = NUM_CORES + 1;  // final compare of the last rail
  localparam int unsigned LastStep = CoreFirst + LastCore;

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

  logic                    load_step;
  logic                    low_step;
  logic                    high_step;
  logic                    share_step;
  logic                    core_walk;
  logic [       CoreW-1:0] core;  // step less CoreFirst
  logic [PART_IDX_W-1:0]   part;
  logic [RAIL_IDX_W-1:0]   rail;

  always_comb begin
    part       = step_q[PART_IDX_W:1];
    load_step  = busy_q && (step_q < StepW'(PartSteps)) && !step_q[0];
    low_step   = busy_q && (step_q < StepW'(PartSteps)) && step_q[0];
    high_step  = busy_q && (step_q >= StepW'(2)) && (step_q <= StepW'(PartSteps)) && !step_q[0];
    share_step = busy_q && (step_q >= StepW'(3)) && (step_q <= StepW'(PartSteps + 1)) && step_q[0];
    core_walk  = busy_q && (step_q >= StepW'(CoreFirst));
    core       = CoreW'(step_q - StepW'(CoreFirst));
    rail       = core[CoreW-2-:RAIL_IDX_W];
  end

  // FIELD CHECKS
  logic [ NUM_STAGES-1:0] wd_short;
  logic [     STEP_W-1:0] step_floor;
  logic [FieldChecks-1:0] field_bad;

  always_comb begin
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      wd_short[s] = shadow_i.wd_limit[s] < WD_LIMIT_W'(WcLimit[s]);
    end

    // 32 x (headroom + 1)
    step_floor = {1'b0, shadow_i.ramp_headroom, 5'd0} + STEP_W'(32);

    // Bit i is reject code i + 3. MIN_CAP is found by the partition walk.
    // ISSUE_EVENT is four bits wide, so it can never exceed 15 and needs no
    // compare.
    field_bad = {
      (shadow_i.code_valid_min > shadow_i.code_valid_max)
          || (shadow_i.temp_valid_min > shadow_i.temp_valid_max)
          || (shadow_i.cal_gain_min > shadow_i.cal_gain_max),
      |wd_short,
      shadow_i.ramp_step < step_floor,
      shadow_i.fault_time <= 16'(shadow_i.droop_hold),
      1'b0,
      shadow_i.droop_hold < 8'd8,
      shadow_i.droop_th2 >= shadow_i.droop_th1,
      shadow_i.interval < interval_t'(INTERVAL_MIN)
    };
  end

  // PARTITION WALK
  // The shadow set is frozen from the COMMIT write until the result, so the
  // walk reads it directly.
  power_t part_min;
  count_t part_cores;

  always_comb begin
    part_min   = shadow_i.part_enable[part] ? shadow_i.part_min[part] : '0;
    part_cores = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      part_cores = part_cores + count_t'(shadow_i.core_part[c] == part);
    end
  end

  logic [FieldChecks-1:0] field_bad_q;
  logic                   min_cap_q;
  logic                   rail_bad_q;
  logic [       SumW-1:0] min_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_bad_q <= '0;
      min_cap_q   <= 1'b0;
      min_sum_q   <= '0;
    end else begin
      if (start_i) begin
        field_bad_q <= field_bad;
        min_cap_q   <= 1'b0;
        min_sum_q   <= '0;
      end else if (load_step) begin
        if (shadow_i.part_enable[part] && (part_min > shadow_i.part_cap[part])) begin
          min_cap_q <= 1'b1;
        end
        min_sum_q <= min_sum_q + SumW'(part_min);
      end
    end
  end

  // SHARED MULTIPLIER
  // Partition steps multiply the minimum by one half of its reciprocal, and
  // the second core of each rail multiplies the rail's current room by the
  // nominal voltage.
  power_t                         factor_q;
  recip_t                         recip_q;
  logic   [        POWER_W-1:0]   mul_a;
  logic   [          HalfW-1:0]   mul_b;
  logic   [       ProductW-1:0]   product;
  logic   [      CURRENT_W-1:0]   current_room_q;

  always_comb begin
    if (core_walk) begin
      mul_a = POWER_W'(current_room_q);
      mul_b = HalfW'(shadow_i.rail_nominal_voltage);
    end else begin
      mul_a = factor_q;
      mul_b = low_step ? recip_q[HalfW-1:0] : HalfW'(recip_q[RecipW-1:HalfW]);
    end
    product = ProductW'(mul_a) * ProductW'(mul_b);
  end

  always_ff @(posedge clk_i) begin
    if (load_step) begin
      factor_q <= part_min;
      recip_q  <= RecipTable[part_cores];
    end
  end

  // CORE SHARES
  // floor(min x recip / 2^RecipShift) from the two halves, where the low half
  // product only reaches the sum through its bits above HalfW.
  logic   [         ProductW-1:0] low_q;
  logic   [         ProductW-1:0] high_q;
  logic   [         HalfSumW-1:0] half_sum;
  power_t [        NUM_PARTS-1:0] share_q;  // shifted in from the top, partition 0 ends at 0

  assign half_sum = HalfSumW'(high_q) + HalfSumW'(low_q >> HalfW);

  always_ff @(posedge clk_i) begin
    if (low_step) begin
      low_q <= product;
    end
    if (high_step) begin
      high_q <= product;
    end
    if (share_step) begin
      share_q <= {power_t'(half_sum >> (RecipShift - HalfW)), share_q[NUM_PARTS-1:1]};
    end
  end

  // CORE WALK
  // Core c's share is picked in walk step c and added in step c + 1. The
  // rail's current room is taken in its first walk step and its power room
  // in the second.
  logic                        rail_start;
  logic                        room_step;
  logic                        add_step;
  logic                        rail_end;
  logic [PART_IDX_W-1:0]       core_part;
  power_t                      pick_q;
  logic [RailSumW-1:0]         rail_sum_q;
  logic [   RoomW-1:0]         room_q;
  logic                        rail_over;

  always_comb begin
    rail_start = core_walk && (core < CoreW'(NUM_CORES))
               && (core[$clog2(CORES_PER_RAIL)-1:0] == '0);
    room_step  = core_walk && (core < CoreW'(NUM_CORES))
               && (core[$clog2(CORES_PER_RAIL)-1:0] == 1);
    add_step   = core_walk && (core >= CoreW'(1)) && (core <= CoreW'(NUM_CORES));
    rail_end   = core_walk && (core > CoreW'(CORES_PER_RAIL))
               && (core[$clog2(CORES_PER_RAIL)-1:0] == 1);
    core_part  = shadow_i.core_part[core[CoreW-2:0]];
    rail_over  = rail_end && (rail_sum_q > RailSumW'(room_q));
  end

  always_ff @(posedge clk_i) begin
    if (core_walk && (core < CoreW'(NUM_CORES))) begin
      pick_q <= share_q[core_part];
    end
    if (rail_start) begin
      current_room_q <= (shadow_i.rail_current_limit[rail] > shadow_i.rail_margin) ?
          shadow_i.rail_current_limit[rail] - shadow_i.rail_margin : '0;
    end
    if (room_step) begin
      room_q <= RoomW'(product >> RAIL_POWER_SHIFT);
    end
    if (add_step) begin
      rail_sum_q <= ((core[$clog2(CORES_PER_RAIL)-1:0] == 1) ? '0 : rail_sum_q)
                  + RailSumW'(pick_q);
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
  assign reserve_bad = (shadow_i.reserve >= shadow_i.pl1_limit)
                     || (shadow_i.reserve >= shadow_i.pl2_limit);
  assign min_sum_bad = (min_sum_q > SumW'(shadow_i.pl1_limit - shadow_i.reserve))
                     || (min_sum_q > SumW'(shadow_i.pl2_limit - shadow_i.reserve));

  // RESERVE goes first because the rooms have wrapped when it fails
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
      if (shadow_i.core_part[c] == p) count++;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> $stable(shadow_i));

  // Every core share against a plain division of the minimum by the count
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_share_check
    a_share_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (busy_q && step_q == StepW'(CoreFirst)) |-> share_q[p] == ((cores_of(p) == 0) ? '0
          : (shadow_i.part_enable[p] ? shadow_i.part_min[p] : '0) / POWER_W'(cores_of(p))));
  end
`endif

endmodule
