// Per-core activity and power estimator with event counters.
module hrt_activity_estimator
  import hrt_pkg::*;
#(
  parameter type cfg_t = hrt_pkg::hrt_cfg_t,
  parameter type win_t = hrt_pkg::hrt_win_t,
  parameter type est_t = hrt_pkg::hrt_core_est_t
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  cfg_t                                        cfg_i,
  input  win_t                                        win_i,
  input  hrt_seq_t                                    seq_i,
  input  logic [NUM_CORES-1:0][NUM_EVENTS-1:0][EVENT_W-1:0] events_i,
  input  avail_t  [NUM_CORES-1:0]                     avail_i,
  input  level_t  [NUM_CORES-1:0]                     nonbudget_level_i,
  input  logic    [NUM_RAILS-1:0][VOLTAGE_W-1:0]      rail_voltage_i,
  input  temp_t   [NUM_HOTSPOTS-1:0]                  hotspot_temp_i,
  input  gain_t   [NUM_RAILS-1:0]                     cal_gain_i,
  input  spower_t [NUM_RAILS-1:0]                     cal_offset_i,
  output est_t    [NUM_CORES-1:0]                     est_o,
  output count_t  [NUM_CORES-1:0]                     issue_live_o,
  output logic    [NUM_CORES-1:0][ACTIVITY_W-1:0]     activity_o,
  output logic                                        done_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_o        <= '0;
      issue_live_o <= '0;
      activity_o   <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o <= seq_i.start[STAGE_ESTIMATE];
    end
  end

endmodule
