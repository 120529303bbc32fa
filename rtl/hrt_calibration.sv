// Per-rail gain and offset calibration of the core estimates against rail energy.
module hrt_calibration
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_pkg::hrt_calibration_cfg_t,
    parameter type est_t = hrt_pkg::hrt_core_est_t
) (
    input  logic                                         clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                                         cfg_i,
    // Only the stage C start and the abort of the sequence and the raw estimates are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                                     seq_i,
    input  est_t     [NUM_CORES-1:0]                     est_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_RAILS-1:0][ RAIL_ENERGY_W-1:0] rail_energy_i,
    input  logic     [NUM_RAILS-1:0][SAMPLE_COUNT_W-1:0] rail_samples_i,
    input  logic     [NUM_RAILS-1:0]                     rail_dropped_i,
    output gain_t    [NUM_RAILS-1:0]                     gain_o,
    output spower_t  [NUM_RAILS-1:0]                     offset_o,
    output spower_t  [NUM_RAILS-1:0]                     step_o,
    output power_t   [NUM_RAILS-1:0]                     rail_estimate_o,
    output logic                                         done_o
);

  localparam int unsigned Stages = 12;

  // STAGE SEQUENCE
  logic [Stages-1:0] stage;
  logic              start;
  logic              commit;

  assign start  = seq_i.start[STAGE_CALIBRATE] & ~seq_i.abort;
  assign commit = stage[Stages-1] & ~seq_i.abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage <= '0;
    end else if (seq_i.abort) begin
      stage <= '0;
    end else begin
      stage <= {stage[Stages-2:0], start};
    end
  end

  // RAIL DATAPATHS
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    localparam int unsigned Base = rail * CORES_PER_RAIL;

    power_t [CORES_PER_RAIL-1:0] estimate;

    for (genvar core = 0; core < CORES_PER_RAIL; core++) begin : g_core
      assign estimate[core] = est_i[Base+core].estimate;
    end

    hrt_calibration_rail #(
        .Stages(Stages)
    ) u_rail (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (start),
        .stage_i          (stage[Stages-2:0]),
        .commit_i         (commit),
        .cal_gain_min_i   (cfg_i.cal_gain_min),
        .cal_gain_max_i   (cfg_i.cal_gain_max),
        .cal_gain_step_i  (cfg_i.cal_gain_step),
        .cal_offset_max_i (cfg_i.cal_offset_max),
        .cal_offset_step_i(cfg_i.cal_offset_step),
        .cal_settle_i     (cfg_i.cal_settle),
        .estimate_i       (estimate),
        .energy_i         (rail_energy_i[rail]),
        .samples_i        (rail_samples_i[rail]),
        .dropped_i        (rail_dropped_i[rail]),
        .gain_o           (gain_o[rail]),
        .offset_o         (offset_o[rail]),
        .step_o           (step_o[rail]),
        .estimate_o       (rail_estimate_o[rail])
    );
  end

  // DONE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= commit;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> ##[1:WC_CALIBRATE] (done_o || seq_i.abort));

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  // Stage L reads the steps from the cycle after the done
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(done_o) |-> $stable(step_o))
  else $error("hrt_calibration: step_o moved away from the cycle after done_o");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.start[STAGE_CALIBRATE] |-> stage == '0);
`endif

endmodule
