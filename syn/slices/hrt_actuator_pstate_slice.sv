// Layout slice, not product RTL: the 32 per-core P-state blocks of hrt_actuator.
module hrt_actuator_pstate_slice
  import hrt_pkg::*;
(
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         clk_i,
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         t0_i,
    input  level_t  [NUM_CORES-1:0]      level_i,
    input  level_t                       pstate_level_i,
    input  logic    [          3:0]      down_intervals_i,
    input  logic    [          3:0]      up_intervals_i,
    input  logic    [         15:0]      timeout_i,
    input  pstate_t [NUM_CORES-1:0]      firmware_target_i,
    input  logic    [NUM_CORES-1:0]      ack_i,
    input  logic    [NUM_CORES-1:0]      level_full_i,
    output logic    [NUM_CORES-1:0]      valid_o,
    output pstate_t [NUM_CORES-1:0]      target_o,
    output pstate_t [NUM_CORES-1:0]      current_o,
    output pstate_t [NUM_CORES-1:0]      slot_o,
    output logic    [NUM_CORES-1:0][3:0] high_run_o,
    output logic    [NUM_CORES-1:0][3:0] relief_run_o,
    output logic    [NUM_CORES-1:0]      timeout_o
);

  // The step-up output stays open as in the unit, where hrt_actuator_levels makes the decision itself
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_pstate
    hrt_actuator_pstate u_pstate (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .t0_i             (t0_i),
        .level_i          (level_i[c]),
        .pstate_level_i   (pstate_level_i),
        .down_intervals_i (down_intervals_i),
        .up_intervals_i   (up_intervals_i),
        .timeout_i        (timeout_i),
        .firmware_target_i(firmware_target_i[c]),
        .ack_i            (ack_i[c]),
        .level_full_i     (level_full_i[c]),
        .valid_o          (valid_o[c]),
        .target_o         (target_o[c]),
        .current_o        (current_o[c]),
        .slot_o           (slot_o[c]),
        .step_up_o        (),
        .high_run_o       (high_run_o[c]),
        .relief_run_o     (relief_run_o[c]),
        .timeout_o        (timeout_o[c])
    );
  end

endmodule
