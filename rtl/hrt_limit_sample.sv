// Per-rail sample path: port register, rail power, window energy and dropout.
module hrt_limit_sample
  import hrt_pkg::*;
#(
    parameter type vr_sample_t = hrt_vr_sample_t
) (
    input  logic                      clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      t0_i,
    input  logic       [         7:0] dropout_timeout_i,
    input  vr_sample_t                vr_i,
    output vr_sample_t                sample_o,           // port register
    output logic                      power_valid_o,      // power registered this cycle
    output power_t                    rail_power_o,
    output logic       [ VOLTAGE_W-1:0] rail_voltage_o,
    output logic [ RAIL_ENERGY_W-1:0] rail_energy_o,
    output logic [SAMPLE_COUNT_W-1:0] rail_samples_o,
    output logic                      rail_dropped_o,
    output logic                      dropout_o
);

  localparam int unsigned ProductWidth = CURRENT_W + VOLTAGE_W;
  localparam int unsigned AgeWidth = 9;

  vr_sample_t                      sample_q;
  logic                            product_valid_q;
  logic       [  ProductWidth-1:0] power_product_q;
  logic                            power_valid_q;
  power_t                          rail_power_q;
  logic       [     VOLTAGE_W-1:0] rail_voltage_q;
  logic       [ RAIL_ENERGY_W-1:0] energy_acc_q;
  logic       [SAMPLE_COUNT_W-1:0] sample_count_q;
  logic       [ RAIL_ENERGY_W-1:0] rail_energy_q;
  logic       [SAMPLE_COUNT_W-1:0] rail_samples_q;
  logic                            dropped_seen_q;
  logic                            rail_dropped_q;
  logic       [      AgeWidth-1:0] age_q;
  logic                            dropout_q;
  logic                            good_seen_q;

  logic                            gap_expired;
  power_t                          sample_power;
  logic       [   RAIL_ENERGY_W:0] energy_sum;
  logic       [ RAIL_ENERGY_W-1:0] energy_next;
  logic       [SAMPLE_COUNT_W-1:0] count_next;

  assign gap_expired = (age_q >= AgeWidth'(dropout_timeout_i));

  // PORT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q <= vr_i;
    end
  end

  // MULTIPLY STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      power_product_q <= '0;
      rail_voltage_q  <= '0;
      power_valid_q   <= 1'b0;
      rail_power_q    <= '0;
    end else begin
      product_valid_q <= sample_q.valid;
      if (sample_q.valid) begin
        power_product_q <= sample_q.current * sample_q.voltage;
        rail_voltage_q  <= sample_q.voltage;
      end

      power_valid_q <= product_valid_q;
      if (product_valid_q) begin
        rail_power_q <= power_t'(power_product_q >> RAIL_POWER_SHIFT);
      end
    end
  end

  // WINDOW ENERGY
  assign sample_power = power_t'(power_product_q >> RAIL_POWER_SHIFT);
  assign energy_sum   = {1'b0, energy_acc_q} + (RAIL_ENERGY_W + 1)'(sample_power);
  assign energy_next  = energy_sum[RAIL_ENERGY_W] ? '1 : energy_sum[RAIL_ENERGY_W-1:0];
  assign count_next   = (&sample_count_q) ? sample_count_q : sample_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_acc_q   <= '0;
      sample_count_q <= '0;
      rail_energy_q  <= '0;
      rail_samples_q <= '0;
      dropped_seen_q <= 1'b0;
      rail_dropped_q <= 1'b0;
    end else if (t0_i) begin
      rail_energy_q  <= energy_acc_q;
      rail_samples_q <= sample_count_q;
      rail_dropped_q <= dropped_seen_q;
      energy_acc_q   <= product_valid_q ? RAIL_ENERGY_W'(sample_power) : '0;
      sample_count_q <= SAMPLE_COUNT_W'(product_valid_q);
      dropped_seen_q <= dropout_q;
    end else begin
      if (product_valid_q) begin
        energy_acc_q   <= energy_next;
        sample_count_q <= count_next;
      end
      dropped_seen_q <= dropped_seen_q | dropout_q;
    end
  end

  // DROPOUT AND RESTORE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q       <= '0;
      dropout_q   <= 1'b0;
      good_seen_q <= 1'b0;
    end else if (sample_q.valid) begin
      age_q <= '0;
      if (dropout_q) begin
        good_seen_q <= !good_seen_q;
        dropout_q   <= !good_seen_q;
      end
    end else begin
      if (!(&age_q)) begin
        age_q <= age_q + 1'b1;
      end
      if (gap_expired) begin
        dropout_q   <= 1'b1;
        good_seen_q <= 1'b0;
      end
    end
  end

  assign sample_o       = sample_q;
  assign power_valid_o  = power_valid_q;
  assign rail_power_o   = rail_power_q;
  assign rail_voltage_o = rail_voltage_q;
  assign rail_energy_o  = rail_energy_q;
  assign rail_samples_o = rail_samples_q;
  assign rail_dropped_o = rail_dropped_q;
  assign dropout_o      = dropout_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) power_valid_q |-> $past(
      product_valid_q
  ))
  else $error("hrt_limit_sample: power without a product");
`endif

endmodule
