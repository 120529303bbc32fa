// RC thermal network with one node per cluster and coupling to its neighbours.
module hrt_rc_thermal
  import hrt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input real power_i[NUM_CLUSTERS],
    input real extra_heat_i[NUM_CLUSTERS],  // degrees added on top of the network
    output real temp_o[NUM_CLUSTERS]
);

  // Time constant of 3,000 cycles and 1 K/W to ambient per node
  localparam real Ambient = 45.0;
  localparam real Resistance = 1.0;
  localparam real TimeConstant = 3000.0;
  localparam real Coupling = 0.2 / TimeConstant;

  real node[NUM_CLUSTERS];

  always_comb begin
    for (int k = 0; k < NUM_CLUSTERS; k++) temp_o[k] = node[k] + extra_heat_i[k];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_CLUSTERS; k++) node[k] <= Ambient;
    end else begin
      for (int k = 0; k < NUM_CLUSTERS; k++) begin
        real flow;
        flow = (power_i[k] * Resistance - (node[k] - Ambient)) / TimeConstant;
        if (k > 0) flow += Coupling * (node[k-1] - node[k]);
        if (k < NUM_CLUSTERS - 1) flow += Coupling * (node[k+1] - node[k]);
        node[k] <= node[k] + flow;
      end
    end
  end

endmodule
