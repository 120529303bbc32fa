// Layout slice, not product RTL: hrt_allocator whole at 8 cores, 4 partitions and 2 rails with the full power width.
module hrt_allocator_reduced_slice
  import hrt_pkg::*;
#(
    // The unit needs 2 or 4 rails, twice as many partitions and as many cores per rail as partitions
    localparam int unsigned NumRails = 2,
    localparam int unsigned NumParts = 2 * NumRails,
    localparam int unsigned NumCores = NumRails * NumParts,
    localparam int unsigned PartIdxW = $clog2(NumParts),
    localparam int unsigned PowerW   = POWER_W
) (
    input  logic                                   clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   start_i,
    input  logic                                   abort_i,
    input  logic [NumCores-1:0][     PartIdxW-1:0] core_part_i,
    input  logic [NumParts-1:0]                    part_enable_i,
    input  logic [NumParts-1:0][PART_WEIGHT_W-1:0] part_weight_i,
    input  logic [NumParts-1:0][       PowerW-1:0] part_min_i,
    input  logic [NumParts-1:0][       PowerW-1:0] part_cap_i,
    input  logic [NumCores-1:0][       PowerW-1:0] demand_i,
    input  logic [  PowerW-1:0]                    package_budget_i,
    input  logic [NumRails-1:0][       PowerW-1:0] rail_budget_i,
    output logic [NumCores-1:0][       PowerW-1:0] budget_o,
    output logic [NumCores-1:0][       PowerW-1:0] guaranteed_o,
    output logic [NumCores-1:0]                    above_o,
    output logic [NumParts-1:0][       PowerW-1:0] share_o,
    output logic [NumRails-1:0]                    rail_limited_o,
    output logic                                   min_scaled_o,
    output logic                                   min_scaled_flag_o,
    output logic                                   done_o
);

  // TYPES AT THIS SIZE
  typedef logic [PowerW-1:0] power_t;

  typedef struct packed {
    logic [NumCores-1:0][PartIdxW-1:0]      core_part;
    logic [NumParts-1:0]                    part_enable;
    logic [NumParts-1:0][PART_WEIGHT_W-1:0] part_weight;
    logic [NumParts-1:0][PowerW-1:0]        part_min;
    logic [NumParts-1:0][PowerW-1:0]        part_cap;
  } cfg_t;

  // The unit reads only the demand of an estimate
  typedef struct packed {power_t demand;} est_t;

  typedef struct packed {
    power_t budget;
    power_t guaranteed;
    logic   above;
  } alloc_t;

  // PORT MAPPING
  hrt_seq_t                seq;
  cfg_t                    cfg;
  est_t     [NumCores-1:0] est;
  alloc_t   [NumCores-1:0] core_alloc;

  always_comb begin
    seq                       = '0;
    seq.start[STAGE_ALLOCATE] = start_i;
    seq.abort                 = abort_i;

    cfg.core_part             = core_part_i;
    cfg.part_enable           = part_enable_i;
    cfg.part_weight           = part_weight_i;
    cfg.part_min              = part_min_i;
    cfg.part_cap              = part_cap_i;

    for (int c = 0; c < NumCores; c++) begin
      est[c].demand   = demand_i[c];
      budget_o[c]     = core_alloc[c].budget;
      guaranteed_o[c] = core_alloc[c].guaranteed;
      above_o[c]      = core_alloc[c].above;
    end
  end

  hrt_allocator #(
      .cfg_t   (cfg_t),
      .est_t   (est_t),
      .alloc_t (alloc_t),
      .NumCores(NumCores),
      .NumParts(NumParts),
      .NumRails(NumRails),
      .PowerW  (PowerW)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .seq_i            (seq),
      .est_i            (est),
      .package_budget_i (package_budget_i),
      .rail_budget_i    (rail_budget_i),
      .core_alloc_o     (core_alloc),
      .share_o          (share_o),
      .rail_limited_o   (rail_limited_o),
      .min_scaled_o     (min_scaled_o),
      .min_scaled_flag_o(min_scaled_flag_o),
      .done_o           (done_o)
  );

endmodule
