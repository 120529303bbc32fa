// Ramp limiter arithmetic shared by stage R and the boundary clamp.
package hrt_ramp_pkg;
  import hrt_pkg::*;

  localparam int unsigned ProductW = COUNT_W + RATE_SCALE_W;
  localparam int unsigned WholeW = ProductW - RATE_SCALE_FRAC;
  localparam int unsigned ExcessFrac = 4;
  localparam int unsigned ChargeW = CAP_W + ExcessFrac;
  localparam int unsigned SlackW = ChargeW + CORE_IDX_W + 1;
  localparam int unsigned SlotFrac = $clog2(PSTATE_STEPS);
  localparam int unsigned SlotsW = $clog2(AVAIL_UNIT + 1);

  typedef logic [WholeW-1:0] whole_t;
  typedef logic [ExcessFrac-1:0] fraction_t;
  typedef logic [ExcessFrac:0] excess_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [ChargeW-1:0] charge_t;
  typedef logic [SlackW-1:0] slack_t;
  typedef logic [SlotsW-1:0] slots_t;

  // Registered parts of a count times the rate scale
  typedef struct packed {
    whole_t    whole;
    logic      sticky;    // any fraction bit set
    fraction_t fraction;  // top fraction bits
  } product_t;

  // Fields taken from the configuration and registered in each block
  typedef struct packed {
    logic [3:0]              headroom;
    step_t                   step;
    logic [RATE_SCALE_W-1:0] scale;
  } settings_t;

  function automatic product_t product_of(input count_t count,
                                          input logic [RATE_SCALE_W-1:0] scale);
    logic     [ProductW-1:0] full;
    product_t                result;
    full            = ProductW'(count) * ProductW'(scale);
    result.whole    = full[ProductW-1:RATE_SCALE_FRAC];
    result.sticky   = |full[RATE_SCALE_FRAC-1:0];
    result.fraction = full[RATE_SCALE_FRAC-1-:ExcessFrac];
    return result;
  endfunction

  // Usage in sixteenths: ceil(count * scale >> 20), at most one full core
  function automatic cap_t usage_of(input whole_t whole, input logic sticky);
    logic [WholeW:0] rounded;
    rounded = {1'b0, whole} + (WholeW + 1)'(sticky);
    return (rounded > (WholeW + 1)'(CAP_FULL)) ? cap_t'(CAP_FULL) : cap_t'(rounded);
  endfunction

  // Rounding excess of the usage, ceil(usage) - usage, rounded up to 1/16
  function automatic excess_t excess_of(input product_t product);
    if (!product.sticky || product.whole >= WholeW'(CAP_FULL)) return '0;
    return excess_t'(1 << ExcessFrac) - excess_t'(product.fraction);
  endfunction

  // Slots per cycle of a level at a P-state, eight to a sixteenth
  function automatic slots_t slots_of(input level_t level, input pstate_t pstate);
    return slots_t'(CAP_FULL - 32'(level)) * slots_t'(PSTATE_STEPS - 32'(pstate));
  endfunction

  // Charge of a core against the step, in 1/16 of a sixteenth. The slots
  // are in eighths of a sixteenth, so their gap to the usage counts twice.
  function automatic charge_t charge_of(input level_t level, input pstate_t pstate,
                                        input cap_t usage, input excess_t excess);
    slots_t  slots;
    slots_t  used;
    charge_t slack;
    slots = slots_of(level, pstate);
    used  = slots_t'(usage) << SlotFrac;
    slack = (slots > used) ? charge_t'(slots - used) << (ExcessFrac - SlotFrac) : '0;
    return slack + charge_t'(excess);
  endfunction

  // Step less the charges, with the charge sum rounded up to whole sixteenths
  function automatic step_t budget_of(input step_t step, input slack_t charges);
    slack_t whole;
    whole = (charges + slack_t'((1 << ExcessFrac) - 1)) >> ExcessFrac;
    return (slack_t'(step) > whole) ? step_t'(slack_t'(step) - whole) : '0;
  endfunction

  // Reclaim limit: usage plus headroom, at least one sixteenth, at most a full core
  function automatic cap_t reclaim_of(input cap_t usage, input logic [3:0] headroom);
    logic [CAP_W:0] sum;
    sum = {1'b0, usage} + (CAP_W + 1)'(headroom);
    if (sum > (CAP_W + 1)'(CAP_FULL)) return cap_t'(CAP_FULL);
    if (sum == '0) return cap_t'(1);
    return cap_t'(sum);
  endfunction

  // Clamp level: the lowest level whose slots at the P-state fit in the reclaim limit
  function automatic level_t reclaim_level(input cap_t usage, input logic [3:0] headroom,
                                           input pstate_t pstate);
    slots_t limit;
    level_t result;
    limit  = slots_t'(reclaim_of(usage, headroom)) << SlotFrac;
    result = level_t'(LEVEL_MAX);
    for (int candidate = LEVEL_MAX; candidate >= 0; candidate--) begin
      if (slots_of(level_t'(candidate), pstate) <= limit) begin
        result = level_t'(candidate);
      end
    end
    return result;
  endfunction

  // Band reclaim level as the spec gives it: the largest level whose filled
  // threshold, slots less slots >> (shift + 1), stays above usage plus
  // headroom. Stage R takes the same level through the band floor below, and
  // this form is kept as the reference of its checks.
  function automatic level_t band_level(input cap_t usage, input logic [3:0] headroom,
                                        input pstate_t pstate, input logic [2:0] tol_shift);
    logic   [CAP_W:0] sum;
    slots_t           demand;
    slots_t           slots;
    slots_t           share;
    level_t           result;
    sum    = {1'b0, usage} + (CAP_W + 1)'(headroom);
    demand = (sum > (CAP_W + 1)'(CAP_FULL)) ? slots_t'(AVAIL_UNIT) : slots_t'(sum) << SlotFrac;
    result = '0;
    for (int candidate = 0; candidate <= LEVEL_MAX; candidate++) begin
      slots = slots_of(level_t'(candidate), pstate);
      case (tol_shift)
        3'd0: share = slots >> 1;
        3'd1: share = slots >> 2;
        3'd2: share = slots >> 3;
        3'd3: share = slots >> 4;
        3'd4: share = slots >> 5;
        3'd5: share = slots >> 6;
        3'd6: share = slots >> 7;
        default: share = '0;  // slots never reach 2^8
      endcase
      if (demand < slots - share) begin
        result = level_t'(candidate);
      end
    end
    return result;
  endfunction

  // BAND FLOOR
  // The filled threshold never falls as the slots rise, so a level passes the
  // band test when its slots reach the fewest slots whose threshold lies above
  // the demand. That floor depends on the demand and the shift alone, and is
  // taken from a table. Level 0 never needs the test, so a floor above the
  // slots of level 1 at P-state 0 is held one above them, and no level passes.
  localparam int unsigned DemandSteps = CAP_FULL + 1;
  localparam int unsigned ShiftSteps = 8;
  localparam int unsigned FloorTop = (CAP_FULL - 1) * PSTATE_STEPS + 1;
  localparam int unsigned FloorW = $clog2(FloorTop + 1);

  typedef logic [FloorW-1:0] floor_t;
  typedef floor_t [DemandSteps-1:0] floor_row_t;
  typedef floor_row_t [ShiftSteps-1:0] floor_table_t;

  // The floor rises with the demand, so each row carries its search forward
  function automatic floor_table_t floor_table_of();
    floor_table_t result;
    int unsigned  slots;
    for (int shift = 0; shift < ShiftSteps; shift++) begin
      slots = 1;
      for (int demand = 0; demand < DemandSteps; demand++) begin
        while (slots <= AVAIL_UNIT && slots - (slots >> (shift + 1)) <= (demand << SlotFrac)) begin
          slots++;
        end
        result[shift][demand] = floor_t'((slots < FloorTop) ? slots : FloorTop);
      end
    end
    return result;
  endfunction

  localparam floor_table_t BandFloor = floor_table_of();

  // Band demand in sixteenths: usage plus headroom, at most a full core
  function automatic cap_t demand_of(input cap_t usage, input logic [3:0] headroom);
    logic [CAP_W:0] sum;
    sum = {1'b0, usage} + (CAP_W + 1)'(headroom);
    return (sum > (CAP_W + 1)'(CAP_FULL)) ? cap_t'(CAP_FULL) : cap_t'(sum);
  endfunction

  function automatic floor_t band_floor_of(input cap_t usage, input logic [3:0] headroom,
                                           input logic [2:0] tol_shift);
    return BandFloor[tol_shift][demand_of(usage, headroom)];
  endfunction

  // Largest level whose slots at the P-state reach the floor, 0 when none does
  function automatic level_t floor_level(input floor_t floor, input pstate_t pstate);
    level_t result;
    result = '0;
    for (int candidate = 1; candidate <= LEVEL_MAX; candidate++) begin
      if (slots_of(level_t'(candidate), pstate) >= slots_t'(floor)) begin
        result = level_t'(candidate);
      end
    end
    return result;
  endfunction

  function automatic level_t level_max(input level_t a, input level_t b);
    return (a > b) ? a : b;
  endfunction

endpackage
