// Throttle actuator: level combination, grant application and P-state requests.
module hrt_actuator
  import hrt_pkg::*;
#(
  parameter type cfg_t = hrt_cfg_t
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  cfg_t                                    cfg_i,
  input  hrt_seq_t                                seq_i,
  input  logic                                    emergency_i,
  input  hrt_droop_rsp_t  [NUM_CORES-1:0]         droop_i,
  input  level_t          [NUM_CORES-1:0]         trip_level_i,
  input  level_t          [NUM_CORES-1:0]         thermal_level_i,
  input  logic                                    critical_i,
  input  hrt_core_est_t   [NUM_CORES-1:0]         est_i,
  input  hrt_core_alloc_t [NUM_CORES-1:0]         core_alloc_i,
  input  logic                                    raise_valid_i,
  input  level_t          [NUM_CORES-1:0]         raise_level_i,
  input  logic                                    grant_valid_i,
  input  level_t          [NUM_CORES-1:0]         grant_i,
  input  logic            [NUM_CORES-1:0]         pstate_ack_i,
  output level_t          [NUM_CORES-1:0]         throttle_o,
  output logic            [NUM_CORES-1:0]         pstate_valid_o,
  output pstate_t         [NUM_CORES-1:0]         pstate_target_o,
  output pstate_t         [NUM_CORES-1:0]         pstate_current_o,
  output level_t          [NUM_CORES-1:0]         slow_level_o,
  output level_t          [NUM_CORES-1:0]         target_level_o,
  output level_t          [NUM_CORES-1:0]         nonbudget_level_o,
  output level_t          [NUM_CORES-1:0]         guard_level_o,
  output avail_t          [NUM_CORES-1:0]         avail_o,
  output logic                                    emergency_o,
  output logic            [NUM_CORES-1:0]         pstate_timeout_o,
  output logic                                    done_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      throttle_o        <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      slow_level_o      <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      target_level_o    <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      nonbudget_level_o <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      guard_level_o     <= {NUM_CORES{level_t'(LEVEL_MAX)}};
    end else begin
      throttle_o        <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      slow_level_o      <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      target_level_o    <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      nonbudget_level_o <= {NUM_CORES{level_t'(LEVEL_MAX)}};
      guard_level_o     <= {NUM_CORES{level_t'(LEVEL_MAX)}};
    end
  end

  assign pstate_valid_o   = '0;
  assign pstate_target_o  = '0;
  assign pstate_current_o = '0;
  assign avail_o          = '0;
  assign emergency_o      = 1'b0;
  assign pstate_timeout_o = '0;
  assign done_o           = 1'b0;

endmodule
