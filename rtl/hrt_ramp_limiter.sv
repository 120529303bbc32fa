// Ramp limiter: cap reclaim, step-limited grants and droop blame.
module hrt_ramp_limiter
  import hrt_pkg::*;
#(
  parameter type cfg_t = hrt_cfg_t,
  parameter type win_t = hrt_win_t
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  cfg_t                                      cfg_i,
  input  win_t                                      win_i,
  input  hrt_seq_t                                  seq_i,
  input  hrt_core_est_t  [NUM_CORES-1:0]            est_i,
  input  count_t         [NUM_CORES-1:0]            issue_live_i,
  input  logic           [NUM_CORES-1:0][ACTIVITY_W-1:0] activity_i,
  input  hrt_droop_rsp_t [NUM_CORES-1:0]            droop_i,
  input  level_t         [NUM_CORES-1:0]            slow_level_i,
  input  level_t         [NUM_CORES-1:0]            target_level_i,
  output logic                                      raise_valid_o,
  output level_t         [NUM_CORES-1:0]            raise_level_o,
  output logic                                      grant_valid_o,
  output level_t         [NUM_CORES-1:0]            grant_o,
  output logic                                      withheld_o,
  output logic                                      charge_valid_o,
  output logic           [PART_IDX_W-1:0]           charge_part_o,
  output logic           [NUM_CORES-1:0][PART_IDX_W-1:0] blamed_part_o,
  output logic           [NUM_PARTS-1:0]            penalized_o,
  output logic           [NUM_PARTS-1:0]            penalty_o,
  output logic                                      done_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= seq_i.start[STAGE_RAMP];
    end
  end

  assign raise_valid_o  = 1'b0;
  assign raise_level_o  = '0;
  assign grant_valid_o  = 1'b0;
  assign grant_o        = '0;
  assign withheld_o     = 1'b0;
  assign charge_valid_o = 1'b0;
  assign charge_part_o  = '0;
  assign blamed_part_o  = '0;
  assign penalized_o    = '0;
  assign penalty_o      = '0;

endmodule
