// Regulator telemetry of one rail: a current and voltage sample every 64 cycles.
module hrt_vr_model
  import hrt_pkg::*;
#(
    parameter int unsigned Phase = 0
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  real            current_i,
    input  real            voltage_i,
    input  logic           dropout_i,  // no samples while high
    output hrt_vr_sample_t sample_o
);

  localparam int unsigned SamplePeriod = 64;

  int unsigned phase_count;
  hrt_vr_sample_t sample_q;

  assign sample_o = sample_q;

  function automatic int unsigned saturate(input real value, input int unsigned max_code);
    if (value <= 0.0) return 0;
    if (value >= real'(max_code)) return max_code;
    return int'($floor(value + 0.5));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_count <= Phase % SamplePeriod;
      sample_q <= '0;
    end else begin
      sample_q <= '0;
      phase_count <= (phase_count + 1) % SamplePeriod;
      if (phase_count == 0 && !dropout_i) begin
        sample_q.valid   <= 1'b1;
        sample_q.current <= CURRENT_W'(saturate(current_i * 64.0, (1 << CURRENT_W) - 1));
        sample_q.voltage <= VOLTAGE_W'(saturate(voltage_i * 2048.0, (1 << VOLTAGE_W) - 1));
      end
    end
  end

endmodule
