// Thermal sensor capture, hotspot loops and the critical flag.
module hrt_thermal_limiter
  import hrt_pkg::*;
#(
    parameter type cfg_t   = hrt_cfg_t,
    parameter type therm_t = hrt_therm_sample_t
) (
    input  logic                               clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the thermal fields of the configuration are used here, and pre_t0 is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                               cfg_i,
    input  hrt_seq_t                           seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  therm_t                             therm_i,
    input  hrt_core_alloc_t [   NUM_CORES-1:0] core_alloc_i,
    input  level_t          [   NUM_CORES-1:0] guard_level_i,
    output level_t          [   NUM_CORES-1:0] thermal_level_o,
    output logic                               critical_o,
    output temp_t           [NUM_HOTSPOTS-1:0] hotspot_temp_o,
    output logic            [NUM_HOTSPOTS-1:0] hotspot_invalid_o,
    output logic            [NUM_HOTSPOTS-1:0] hotspot_over_o,
    output logic            [NUM_HOTSPOTS-1:0] hotspot_guard_o,
    output logic                               done_o
);

  // FORMATS
  // The hotspot loop output is level headroom in sixteenths of a level, so
  // 240 means no throttling and 0 means level 15.
  localparam int unsigned HeadroomFrac = 4;
  localparam int unsigned HeadroomWidth = LEVEL_W + HeadroomFrac;
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned ScanWidth = SENSOR_ID_W;
  localparam int unsigned StageCountWidth = 7;

  typedef logic [HeadroomWidth-1:0] headroom_t;
  typedef logic signed [TEMP_W:0] temp_error_t;

  localparam headroom_t HeadroomFull = headroom_t'(LEVEL_MAX << HeadroomFrac);

  typedef enum logic [1:0] {
    ThermIdle,
    ThermLoops,
    ThermApply
  } therm_state_e;

  // SENSOR CAPTURE
  therm_t                                 sample_q;
  temp_t  [NUM_SENSORS-1:0]               reading_q;
  logic   [NUM_SENSORS-1:0]               seen_q;
  logic   [NUM_SENSORS-1:0][AgeWidth-1:0] age_q;
  logic   [NUM_SENSORS-1:0]               valid_q;  // registered validity
  logic   [NUM_SENSORS-1:0]               hot_q;  // valid and above the critical limit
  logic                                   sample_write;

  assign sample_write = sample_q.valid && (sample_q.id < SENSOR_ID_W'(NUM_SENSORS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q <= therm_i;
    end
  end

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_sensor
    logic                 write;
    temp_t                reading_next;
    logic  [AgeWidth-1:0] age_next;
    logic                 valid_next;

    assign write = sample_write && (sample_q.id == SENSOR_ID_W'(s));
    assign reading_next = write ? sample_q.reading : reading_q[s];
    assign age_next = write ? '0 : ((&age_q[s]) ? age_q[s] : age_q[s] + 1'b1);
    assign valid_next   = cfg_i.sensor_enable[s] && (write || seen_q[s])
                        && (reading_next >= cfg_i.temp_valid_min)
                        && (reading_next <= cfg_i.temp_valid_max)
                        && (age_next < cfg_i.temp_stale_time);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reading_q[s] <= '0;
        seen_q[s]    <= 1'b0;
        age_q[s]     <= '0;
        valid_q[s]   <= 1'b0;
        hot_q[s]     <= 1'b0;
      end else begin
        reading_q[s] <= reading_next;
        seen_q[s]    <= seen_q[s] || write;
        age_q[s]     <= age_next;
        valid_q[s]   <= valid_next;
        hot_q[s]     <= valid_next && (reading_next > cfg_i.critical_limit);
      end
    end
  end

  assign critical_o = |hot_q;

  // HOTSPOT SCAN
  // One sensor a cycle is folded into its hotspot maximum, so a full pass takes
  // NUM_SENSORS cycles and avoids a 40-input maximum tree per hotspot.
  logic  [    ScanWidth-1:0] scan_index_q;
  logic                      pick_valid_q;
  logic                      pick_last_q;
  temp_t                     pick_reading_q;
  logic  [HOTSPOT_IDX_W-1:0] pick_hotspot_q;
  temp_t [ NUM_HOTSPOTS-1:0] pass_temp_q;
  logic  [ NUM_HOTSPOTS-1:0] pass_found_q;
  temp_t [ NUM_HOTSPOTS-1:0] scan_temp_q;
  logic  [ NUM_HOTSPOTS-1:0] scan_found_q;
  temp_t [ NUM_HOTSPOTS-1:0] pass_temp_next;
  logic  [ NUM_HOTSPOTS-1:0] pass_found_next;
  logic                      scan_last;

  assign scan_last = (scan_index_q == ScanWidth'(NUM_SENSORS - 1));

  always_comb begin
    pass_temp_next  = pass_temp_q;
    pass_found_next = pass_found_q;
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      if (pick_valid_q && pick_hotspot_q == HOTSPOT_IDX_W'(h)) begin
        pass_found_next[h] = 1'b1;
        if (!pass_found_q[h] || pick_reading_q > pass_temp_q[h]) begin
          pass_temp_next[h] = pick_reading_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_index_q   <= '0;
      pick_valid_q   <= 1'b0;
      pick_last_q    <= 1'b0;
      pick_reading_q <= '0;
      pick_hotspot_q <= '0;
      pass_temp_q    <= '0;
      pass_found_q   <= '0;
      scan_temp_q    <= '0;
      scan_found_q   <= '0;
    end else begin
      scan_index_q   <= scan_last ? '0 : scan_index_q + 1'b1;
      pick_valid_q   <= valid_q[scan_index_q];
      pick_last_q    <= scan_last;
      pick_reading_q <= reading_q[scan_index_q];
      pick_hotspot_q <= cfg_i.sensor_hotspot[scan_index_q];
      if (pick_last_q) begin
        scan_temp_q  <= pass_temp_next;
        scan_found_q <= pass_found_next;
        pass_temp_q  <= '0;
        pass_found_q <= '0;
      end else begin
        pass_temp_q  <= pass_temp_next;
        pass_found_q <= pass_found_next;
      end
    end
  end

  // BOUNDARY LATCH
  // A hotspot with no valid sensor keeps its last temperature for leakage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hotspot_temp_o    <= '0;
      hotspot_invalid_o <= '0;
    end else if (seq_i.t0) begin
      for (int h = 0; h < NUM_HOTSPOTS; h++) begin
        if (scan_found_q[h]) begin
          hotspot_temp_o[h] <= scan_temp_q[h];
        end
      end
      hotspot_invalid_o <= ~scan_found_q;
    end
  end

  // HOTSPOT LOOPS
  therm_state_e                    state_q;
  logic                            stage_start;
  logic         [NUM_HOTSPOTS-1:0] loop_busy;
  headroom_t    [NUM_HOTSPOTS-1:0] headroom;
  level_t       [NUM_HOTSPOTS-1:0] hotspot_level;
  logic         [NUM_HOTSPOTS-1:0] over_q;
  logic         [        TEMP_W:0] over_limit;

  assign stage_start = seq_i.start[STAGE_ESTIMATE] && !seq_i.abort && (state_q == ThermIdle);
  assign over_limit  = {1'b0, cfg_i.thermal_limit} + {1'b0, cfg_i.thermal_margin};

  for (genvar h = 0; h < NUM_HOTSPOTS; h++) begin : g_hotspot
    temp_error_t                   loop_error;
    logic        [HeadroomWidth:0] shortfall;

    assign loop_error = $signed({1'b0, cfg_i.thermal_limit}) - $signed({1'b0, hotspot_temp_o[h]});

    hrt_pi_loop #(
        .ErrorWidth(TEMP_W + 1),
        .OutWidth  (HeadroomWidth),
        .ResetOut  (HeadroomFull)
    ) u_hotspot_loop (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (stage_start && !hotspot_invalid_o[h]),
        .abort_i  (seq_i.abort),
        .error_i  (loop_error),
        .kp_i     (cfg_i.thermal_kp),
        .ki_i     (cfg_i.thermal_ki),
        .up_en_i  (1'b1),
        .out_max_i(HeadroomFull),
        .out_o    (headroom[h]),
        .busy_o   (loop_busy[h])
    );

    // Level is 15 less the headroom, rounded to the nearest level
    assign shortfall        = {1'b0, HeadroomFull} - {1'b0, headroom[h]} + (HeadroomWidth + 1)'(1 << (HeadroomFrac - 1));
    assign hotspot_level[h] = level_t'(shortfall >> HeadroomFrac);
  end

  // CORE LEVELS
  level_t [   NUM_CORES-1:0] level_next;
  logic   [NUM_HOTSPOTS-1:0] guard_passed;

  // A hotspot over its limit plus margin sets every core of the cluster,
  // which passes the guard level of any core guarded below it.
  always_comb begin
    guard_passed = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      automatic int unsigned h = core / CORES_PER_CLUSTER;
      if (over_q[h] && !hotspot_invalid_o[h] && (hotspot_level[h] > guard_level_i[core])) begin
        guard_passed[h] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      automatic int unsigned h = core / CORES_PER_CLUSTER;
      if (hotspot_invalid_o[h]) begin
        level_next[core] = cfg_i.hotspot_safe_level;
      end else if (over_q[h]) begin
        level_next[core] = hotspot_level[h];
      end else if (!core_alloc_i[core].above) begin
        level_next[core] = '0;
      end else if (guard_level_i[core] < hotspot_level[h]) begin
        level_next[core] = guard_level_i[core];
      end else begin
        level_next[core] = hotspot_level[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ThermIdle;
      over_q          <= '0;
      hotspot_over_o  <= '0;
      hotspot_guard_o <= '0;
      thermal_level_o <= '0;
      done_o          <= 1'b0;
    end else begin
      done_o          <= 1'b0;
      hotspot_guard_o <= '0;
      unique case (state_q)
        ThermIdle: begin
          if (stage_start) begin
            for (int h = 0; h < NUM_HOTSPOTS; h++) begin
              over_q[h] <= !hotspot_invalid_o[h] && ({1'b0, hotspot_temp_o[h]} > over_limit);
            end
            state_q <= ThermLoops;
          end
        end

        ThermLoops: begin
          if (!(|loop_busy)) begin
            state_q <= ThermApply;
          end
        end

        ThermApply: begin
          thermal_level_o <= level_next;
          hotspot_over_o  <= over_q;
          hotspot_guard_o <= guard_passed;
          done_o          <= 1'b1;
          state_q         <= ThermIdle;
        end

        default: state_q <= ThermIdle;
      endcase

      if (seq_i.abort) begin
        state_q <= ThermIdle;
        done_o  <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [StageCountWidth-1:0] stage_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_cycles_q <= '0;
    end else if (state_q == ThermIdle) begin
      stage_cycles_q <= '0;
    end else if (!(&stage_cycles_q)) begin
      stage_cycles_q <= stage_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_cycles_q < StageCountWidth'(WC_ESTIMATE))
  else $error("hrt_thermal_limiter: thermal stage over WC_ESTIMATE");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.start[STAGE_ESTIMATE] |-> state_q == ThermIdle)
  else $error("hrt_thermal_limiter: start while the thermal stage is busy");

  // Critical follows a hot reading in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_write && cfg_i.sensor_enable[sample_q.id]
    && sample_q.reading > cfg_i.critical_limit
    && sample_q.reading >= cfg_i.temp_valid_min
    && sample_q.reading <= cfg_i.temp_valid_max
    && cfg_i.temp_stale_time != '0
    |=> critical_o)
  else $error("hrt_thermal_limiter: critical reading missed");

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_level_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && !hotspot_invalid_o[core/CORES_PER_CLUSTER]
      && !hotspot_over_o[core/CORES_PER_CLUSTER]
      |-> thermal_level_o[core] <= $past(
        guard_level_i[core]
    ))
    else $error("hrt_thermal_limiter: first-stage level above the guard level");
  end
`endif

endmodule
