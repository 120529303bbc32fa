// Thermal sensor bus: cycles through the 40 sensors with noise and fault injection.
module hrt_thermal_model
  import hrt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input real temp_i[NUM_HOTSPOTS],
    input logic [NUM_SENSORS-1:0] invalid_i,  // reading sent as an out-of-range code
    input logic [NUM_SENSORS-1:0] stale_i,  // sensor skipped on the bus
    output hrt_therm_sample_t sample_o
);

  localparam int unsigned SensorsPerHotspot = NUM_SENSORS / NUM_HOTSPOTS;
  localparam int unsigned ReadingPeriod = 2;

  // SETTINGS
  int unsigned       invalid_code = 'hFFF;
  real               noise = 0.25;  // degrees, uniform either side
  real               sensor_offset                                 [NUM_SENSORS];

  int unsigned       sensor;
  int unsigned       pause;
  hrt_therm_sample_t sample_q;

  assign sample_o = sample_q;

  initial begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      sensor_offset[s] = real'(int'(s % SensorsPerHotspot) - 2) * 0.5;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sensor <= 0;
      pause <= 0;
      sample_q <= '0;
    end else begin
      real degrees;
      int  code;
      sample_q <= '0;
      pause <= (pause + 1) % ReadingPeriod;
      if (pause == 0) begin
        sensor <= (sensor + 1) % NUM_SENSORS;
        if (!stale_i[sensor]) begin
          degrees = temp_i[sensor/SensorsPerHotspot] + sensor_offset[sensor]
                  + noise * (2.0 * real'($urandom_range(65535)) / 65535.0 - 1.0);
          code = int'(degrees * 16.0);
          if (code < 0) code = 0;
          if (code > 4095) code = 4095;
          if (invalid_i[sensor]) code = int'(invalid_code);
          sample_q.valid <= 1'b1;
          sample_q.id <= SENSOR_ID_W'(sensor);
          sample_q.reading <= TEMP_W'(code);
        end
      end
    end
  end

endmodule
