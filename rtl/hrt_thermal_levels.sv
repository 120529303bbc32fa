// Thermal sensor capture, hotspot scan and core levels around the hotspot loops.
module hrt_thermal_levels
  import hrt_pkg::*;
#(
    parameter type therm_t = hrt_therm_sample_t,
    localparam int unsigned HeadroomFrac = 4,  // loop output in sixteenths of a level
    localparam int unsigned HeadroomWidth = LEVEL_W + HeadroomFrac
) (
    input  logic                                                  clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                  t0_i,
    // Stage E start, already qualified by idle_o and the abort
    input  logic                                                  stage_start_i,
    input  logic                                                  abort_i,
    input  logic            [ NUM_SENSORS-1:0]                    sensor_enable_i,
    input  logic            [ NUM_SENSORS-1:0][HOTSPOT_IDX_W-1:0] sensor_hotspot_i,
    input  temp_t                                                 temp_valid_min_i,
    input  temp_t                                                 temp_valid_max_i,
    input  logic            [            15:0]                    temp_stale_time_i,
    input  temp_t                                                 critical_limit_i,
    input  temp_t                                                 thermal_limit_i,
    input  temp_t                                                 thermal_margin_i,
    input  level_t                                                hotspot_safe_level_i,
    input  therm_t                                                therm_i,
    input  hrt_core_alloc_t [   NUM_CORES-1:0]                    core_alloc_i,
    input  level_t          [   NUM_CORES-1:0]                    guard_level_i,
    input  logic            [   NUM_CORES-1:0]                    live_above_i,
    input  logic            [NUM_HOTSPOTS-1:0][HeadroomWidth-1:0] headroom_i,
    input  logic            [NUM_HOTSPOTS-1:0]                    loop_busy_i,
    output logic                                                  idle_o,
    output level_t          [   NUM_CORES-1:0]                    thermal_level_o,
    output logic                                                  critical_o,
    output temp_t           [NUM_HOTSPOTS-1:0]                    hotspot_temp_o,
    output logic            [NUM_HOTSPOTS-1:0]                    hotspot_invalid_o,
    output logic            [NUM_HOTSPOTS-1:0]                    hotspot_over_o,
    output logic            [NUM_HOTSPOTS-1:0]                    hotspot_guard_o,
    output logic                                                  done_o
);

  // FORMATS
  // The hotspot loop output is level headroom in sixteenths of a level, so
  // 240 means no throttling and 0 means level 15.
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned ScanWidth = SENSOR_ID_W;
  localparam int unsigned StageCountWidth = 7;

  typedef logic [HeadroomWidth-1:0] headroom_t;

  localparam headroom_t HeadroomFull = headroom_t'(LEVEL_MAX << HeadroomFrac);
  localparam level_t LevelMax = level_t'(LEVEL_MAX);

  // Hotspot steps, one level on one core each, 0 to 60
  localparam int unsigned StepWidth = $clog2(LEVEL_MAX * CORES_PER_CLUSTER + 1);
  localparam int unsigned StepShift = HeadroomFrac - $clog2(CORES_PER_CLUSTER);
  localparam int unsigned StepRound = 1 << (StepShift - 1);

  typedef logic [StepWidth-1:0] step_t;

  typedef enum logic [1:0] {
    ThermIdle,
    ThermLoops,
    ThermFill,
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
    assign valid_next   = sensor_enable_i[s] && (write || seen_q[s])
                        && (reading_next >= temp_valid_min_i)
                        && (reading_next <= temp_valid_max_i)
                        && (age_next < temp_stale_time_i);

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
        hot_q[s]     <= valid_next && (reading_next > critical_limit_i);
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
      pick_hotspot_q <= sensor_hotspot_i[scan_index_q];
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
    end else if (t0_i) begin
      for (int h = 0; h < NUM_HOTSPOTS; h++) begin
        if (scan_found_q[h]) begin
          hotspot_temp_o[h] <= scan_temp_q[h];
        end
      end
      hotspot_invalid_o <= ~scan_found_q;
    end
  end

  // HOTSPOT STEPS
  therm_state_e                    state_q;
  step_t        [NUM_HOTSPOTS-1:0] hotspot_steps;
  logic         [NUM_HOTSPOTS-1:0] over_q;
  logic         [NUM_HOTSPOTS-1:0] above_limit_q;  // escalation allowed
  logic         [        TEMP_W:0] over_limit;

  assign over_limit = {1'b0, thermal_limit_i} + {1'b0, thermal_margin_i};
  assign idle_o     = state_q == ThermIdle;

  for (genvar h = 0; h < NUM_HOTSPOTS; h++) begin : g_hotspot
    logic [HeadroomWidth:0] shortfall;

    // One step is one level on one core, so a full shortfall of 240
    // sixteenths is 15 levels on each of the four cores
    assign shortfall        = {1'b0, HeadroomFull} - {1'b0, headroom_i[h]} + (HeadroomWidth + 1)'(StepRound);
    assign hotspot_steps[h] = step_t'(shortfall >> StepShift);
  end

  // CORE ORDER
  // Flagged cores come first, by excess from the largest, then the others.
  // Ties go to the lower core index. Escalation puts the live-above cores
  // ahead of that order. The snapshot is taken at the start, so the order is
  // settled long before the loops finish.
  power_t [NUM_CORES-1:0] excess_q;
  logic   [NUM_CORES-1:0] flagged_q;
  logic   [NUM_CORES-1:0] live_above_q;
  level_t [NUM_CORES-1:0] keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excess_q     <= '0;
      flagged_q    <= '0;
      live_above_q <= '0;
      keep_q       <= '0;
    end else if (stage_start_i) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        excess_q[core]  <= (core_alloc_i[core].budget > core_alloc_i[core].guaranteed) ?
                           core_alloc_i[core].budget - core_alloc_i[core].guaranteed : '0;
        flagged_q[core] <= core_alloc_i[core].above;
        keep_q[core]    <= keep_level(guard_level_i[core], core_alloc_i[core].guaranteed);
      end
      live_above_q <= live_above_i;
    end
  end

  function automatic logic ahead_of(int unsigned a, int unsigned b);
    if (flagged_q[a] != flagged_q[b]) begin
      return flagged_q[a];
    end
    if (flagged_q[a] && excess_q[a] != excess_q[b]) begin
      return excess_q[a] > excess_q[b];
    end
    return a < b;
  endfunction

  function automatic logic escalates_before(int unsigned a, int unsigned b);
    if (live_above_q[a] != live_above_q[b]) begin
      return live_above_q[a];
    end
    return ahead_of(a, b);
  endfunction

  // ahead_q[c][k]: cluster sibling k of core c comes before it
  logic   [   NUM_CORES-1:0][CORES_PER_CLUSTER-1:0] ahead;
  logic   [   NUM_CORES-1:0][CORES_PER_CLUSTER-1:0] ahead_q;
  logic   [   NUM_CORES-1:0][CORES_PER_CLUSTER-1:0] escalate_ahead;
  logic   [   NUM_CORES-1:0][CORES_PER_CLUSTER-1:0] escalate_ahead_q;
  step_t  [   NUM_CORES-1:0]                        room_ahead;  // keep levels of flagged cores ahead
  step_t  [   NUM_CORES-1:0]                        room_ahead_q;
  step_t  [NUM_HOTSPOTS-1:0]                        room_total;
  step_t  [NUM_HOTSPOTS-1:0]                        room_total_q;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      automatic int unsigned base = core - core % CORES_PER_CLUSTER;
      room_ahead[core] = '0;
      for (int k = 0; k < CORES_PER_CLUSTER; k++) begin
        ahead[core][k] = (base + k != core) && ahead_of(base + k, core);
        escalate_ahead[core][k] = (base + k != core) && escalates_before(base + k, core);
        if (ahead_q[core][k] && flagged_q[base+k]) begin
          room_ahead[core] = room_ahead[core] + step_t'(keep_q[base+k]);
        end
      end
    end
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      room_total[h] = '0;
      for (int k = 0; k < CORES_PER_CLUSTER; k++) begin
        if (flagged_q[h*CORES_PER_CLUSTER+k]) begin
          room_total[h] = room_total[h] + step_t'(keep_q[h*CORES_PER_CLUSTER+k]);
        end
      end
    end
  end

  // Two registered steps after the snapshot, well inside the loop update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q          <= '0;
      escalate_ahead_q <= '0;
      room_ahead_q     <= '0;
      room_total_q     <= '0;
    end else begin
      ahead_q          <= ahead;
      escalate_ahead_q <= escalate_ahead;
      room_ahead_q     <= room_ahead;
      room_total_q     <= room_total;
    end
  end

  // CORE LEVELS
  // The first pass fills flagged cores up to their keep levels in order.
  // Steps left over escalate only while the hotspot is above its limit, and
  // then fill every core of the hotspot up to 15, live-above cores first.
  function automatic level_t fill(step_t steps, step_t ahead_room, level_t room);
    step_t left;
    left = (steps > ahead_room) ? steps - ahead_room : '0;
    return (left > step_t'(room)) ? room : level_t'(left);
  endfunction

  level_t [   NUM_CORES-1:0] first_level;
  level_t [   NUM_CORES-1:0] first_level_q;
  step_t  [NUM_HOTSPOTS-1:0] left_q;
  level_t [   NUM_CORES-1:0] level_next;
  logic   [NUM_HOTSPOTS-1:0] escalate;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      automatic int unsigned h = core / CORES_PER_CLUSTER;
      first_level[core] = flagged_q[core] ?
                          fill(hotspot_steps[h], room_ahead_q[core], keep_q[core]) : '0;
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOTSPOTS; h++) begin
      escalate[h] = above_limit_q[h] && (left_q[h] != '0);
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      automatic int unsigned h = core / CORES_PER_CLUSTER;
      automatic int unsigned base = h * CORES_PER_CLUSTER;
      automatic step_t taken = '0;
      for (int k = 0; k < CORES_PER_CLUSTER; k++) begin
        if (escalate_ahead_q[core][k]) begin
          taken = taken + step_t'(level_t'(LevelMax - first_level_q[base+k]));
        end
      end
      level_next[core] = first_level_q[core];
      if (hotspot_invalid_o[h]) begin
        level_next[core] = hotspot_safe_level_i;
      end else if (escalate[h]) begin
        level_next[core] = first_level_q[core] +
                           fill(left_q[h], taken, LevelMax - first_level_q[core]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ThermIdle;
      over_q          <= '0;
      above_limit_q           <= '0;
      first_level_q   <= '0;
      left_q          <= '0;
      hotspot_over_o  <= '0;
      hotspot_guard_o <= '0;
      thermal_level_o <= '0;
      done_o          <= 1'b0;
    end else begin
      done_o          <= 1'b0;
      hotspot_guard_o <= '0;
      unique case (state_q)
        ThermIdle: begin
          if (stage_start_i) begin
            for (int h = 0; h < NUM_HOTSPOTS; h++) begin
              over_q[h] <= !hotspot_invalid_o[h] && ({1'b0, hotspot_temp_o[h]} > over_limit);
              above_limit_q[h]  <= !hotspot_invalid_o[h] && (hotspot_temp_o[h] > thermal_limit_i);
            end
            state_q <= ThermLoops;
          end
        end

        ThermLoops: begin
          if (!(|loop_busy_i)) begin
            state_q <= ThermFill;
          end
        end

        ThermFill: begin
          first_level_q <= first_level;
          for (int h = 0; h < NUM_HOTSPOTS; h++) begin
            left_q[h] <= (hotspot_steps[h] > room_total_q[h]) ?
                         hotspot_steps[h] - room_total_q[h] : '0;
          end
          state_q <= ThermApply;
        end

        ThermApply: begin
          thermal_level_o <= level_next;
          hotspot_over_o  <= over_q;
          hotspot_guard_o <= escalate & ~hotspot_invalid_o;
          done_o          <= 1'b1;
          state_q         <= ThermIdle;
        end

        default: state_q <= ThermIdle;
      endcase

      if (abort_i) begin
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
  else $error("hrt_thermal_levels: thermal stage over WC_ESTIMATE");

  // Critical follows a hot reading in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_write && sensor_enable_i[sample_q.id]
    && sample_q.reading > critical_limit_i
    && sample_q.reading >= temp_valid_min_i
    && sample_q.reading <= temp_valid_max_i
    && temp_stale_time_i != '0
    |=> critical_o)
  else $error("hrt_thermal_levels: critical reading missed");

  // Without escalation no core passes its keep level and unflagged cores stay at 0
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_level_check
    localparam int unsigned H = core / CORES_PER_CLUSTER;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && !hotspot_invalid_o[H] && !hotspot_guard_o[H]
      |-> thermal_level_o[core] <= (flagged_q[core] ? keep_q[core] : '0))
    else $error("hrt_thermal_levels: level above the keep level without escalation");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ThermApply && escalate[H] && flagged_q[core]
      |-> first_level_q[core] == keep_q[core])
    else $error("hrt_thermal_levels: escalation with a flagged core below its keep level");
  end
`endif

endmodule
