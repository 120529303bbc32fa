// Second-order power delivery model of one rail and the sensor codes of its cores.
module hrt_pdn_model
  import hrt_pkg::*;
#(
    parameter int unsigned RailIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input real load_current_i,
    input real droop_i,  // extra sag in volts
    input int force_code_i[CORES_PER_RAIL],  // below 0 for none
    output real voltage_o,
    output real regulator_current_o,
    output logic [CORES_PER_RAIL-1:0][CODE_W-1:0] code_o
);

  // Series R-L from the regulator into the rail capacitance, in cycle units.
  // The ring period is about 2,000 cycles and the damping ratio 0.3.
  localparam real VoltageNominal = 0.85;
  localparam real Resistance = 0.0003;
  localparam real Inductance = 0.165;
  localparam real Capacitance = 600000.0;

  // Delay-monitor code: 176 at nominal voltage and 1,200 codes per volt
  localparam real CodeNominal = 176.0;
  localparam real CodePerVolt = 1200.0;

  // SETTINGS
  int                                    code_offset         [CORES_PER_RAIL];
  bit                                    noise_enable = 1'b1;

  // STATE
  real                                   inductor_current;
  real                                   rail_voltage;
  logic [CORES_PER_RAIL-1:0][CODE_W-1:0] code_q;

  assign voltage_o = rail_voltage - droop_i;
  assign regulator_current_o = inductor_current;
  assign code_o = code_q;

  initial begin
    for (int i = 0; i < CORES_PER_RAIL; i++) begin
      code_offset[i] = int'((RailIndex * 5 + i * 3) % 9) - 4;
    end
  end

  // NETWORK
  // Semi-implicit Euler with one step per cycle, which keeps the undamped
  // oscillator stable at this ratio of step to period.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inductor_current <= 0.0;
      rail_voltage <= VoltageNominal;
    end else begin
      real next_current;
      next_current = inductor_current
                   + (VoltageNominal - Resistance * inductor_current - rail_voltage) / Inductance;
      inductor_current <= next_current;
      rail_voltage <= rail_voltage + (next_current - load_current_i) / Capacitance;
    end
  end

  // SENSOR CODES
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
    end else begin
      for (int i = 0; i < CORES_PER_RAIL; i++) begin
        real code;
        int  value;
        code = CodeNominal + CodePerVolt * (voltage_o - VoltageNominal) + real'(code_offset[i]);
        if (noise_enable) code += real'($urandom_range(2)) - 1.0;
        value = int'(code);
        if (force_code_i[i] >= 0) value = force_code_i[i];
        if (value < 0) value = 0;
        if (value > 255) value = 255;
        code_q[i] <= CODE_W'(value);
      end
    end
  end

endmodule
