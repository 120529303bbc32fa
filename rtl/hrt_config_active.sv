// Active and window copies of the configuration.
module hrt_config_active
  import hrt_pkg::*;
#(
    parameter type cfg_t = hrt_cfg_t,
    parameter type win_t = hrt_win_t,
    parameter cfg_t Reset = cfg_t'('0)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic apply_i,   // copy shadow to active at t0
    input  logic t0_i,      // copy active to window
    input  cfg_t shadow_i,
    output cfg_t active_o,
    output win_t window_o
);

  // Only the window fields are taken
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic win_t window_of(cfg_t settings);
    win_t window;
    window.interval   = settings.sequencer.interval;
    window.est_offset = settings.model.est_offset;
    window.est_scale  = settings.model.est_scale;
    window.est_weight = settings.model.est_weight;
    window.est_bias   = settings.model.est_bias;
    window.rate_scale = settings.ramp.rate_scale;
    window.core_part  = settings.partition.core_part;
    return window;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ACTIVE AND WINDOW COPIES
  // The window set takes the active values of the t0 cycle, before a commit
  // applied in the same cycle reaches the active copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_o <= Reset;
      window_o <= window_of(Reset);
    end else begin
      if (apply_i && t0_i) begin
        active_o <= shadow_i;
      end
      if (t0_i) begin
        window_o <= window_of(active_o);
      end
    end
  end

endmodule
