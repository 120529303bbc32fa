`timescale 1ns / 1ps

module tb_hrt_config;
  import hrt_pkg::*;

  // CLOCK, RESET AND CYCLE COUNT
  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT AND NEIGHBOURS
  hrt_apb_req_t                                     apb_req;
  hrt_apb_rsp_t                                     apb_rsp;
  hrt_seq_t                                         seq;
  hrt_status_t                                      status;
  hrt_regbus_req_t                                  mon_req;
  hrt_regbus_rsp_t                                  mon_rsp;
  hrt_cfg_t                                         cfg;
  hrt_win_t                                         win;
  logic                                             commit_applied;
  logic                                             commit_reject;
  logic            [           3:0]                 reject_code;
  logic            [NUM_STAGES-1:0]                 done;
  logic                                             thermal_done;
  logic                                             watchdog;
  logic            [           2:0]                 watchdog_stage;
  logic            [NUM_STAGES-1:0][WD_LIMIT_W-1:0] stage_cycles;
  logic            [          31:0]                 interval_count;

  hrt_apb_master u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  hrt_config u_config (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .seq_i           (seq),
      .status_i        (status),
      .mon_req_o       (mon_req),
      .mon_rsp_i       (mon_rsp),
      .cfg_o           (cfg),
      .win_o           (win),
      .commit_applied_o(commit_applied),
      .commit_reject_o (commit_reject),
      .reject_code_o   (reject_code)
  );

  hrt_sequencer u_sequencer (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg.sequencer),
      .done_i          (done),
      .thermal_done_i  (thermal_done),
      .seq_o           (seq),
      .watchdog_o      (watchdog),
      .watchdog_stage_o(watchdog_stage),
      .stage_cycles_o  (stage_cycles),
      .interval_count_o(interval_count)
  );

  // RESULTS
  int unsigned failed_cases = 0;
  int unsigned passed_cases = 0;
  int unsigned errors = 0;  // running count inside a case

  task automatic fail(input string message);
    errors++;
    if (errors <= 8) $display("  ERROR @%0d: %s", cycle, message);
  endtask

  task automatic result(input string name, input string detail);
    if (errors == 0) begin
      passed_cases++;
      $display("RESULT %s PASS %s", name, detail);
    end else begin
      failed_cases++;
      $display("RESULT %s FAIL %0d errors %s", name, errors, detail);
    end
    errors = 0;
  endtask

  // REGISTER TABLE FROM THE HEADER
  typedef struct {
    string access;
    string         name;
    int unsigned   index;
    logic [15:0]   offset;
    logic [31:0]   reset;
    logic [31:0]   mask;
  } reg_row_t;

  reg_row_t           rows        [$];
  int unsigned        field_mask  [string];
  int unsigned        field_shift [string];
  int unsigned        constants   [string];
  int                 row_at      [int unsigned];  // row number by offset
  int unsigned        first_offset[string];  // offset of element 0 by name
  logic        [31:0] model       [int unsigned];  // expected shadow and control values by offset

  task automatic load_table();
    string path;
    int    fd;
    string line;
    string kind;
    string access;
    string name;
    int    index;
    int    offset;
    int    reset;
    int    mask;
    int    count;
    if (!$value$plusargs("table=%s", path)) $fatal(1, "no +table=FILE given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open register table %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      count = $sscanf(line, "%s", kind);
      if (count != 1) continue;
      if (kind == "REG") begin
        reg_row_t row;
        count = $sscanf(line, "REG %s %s %d %h %h %h", access, name, index, offset, reset, mask);
        if (count != 6) $fatal(1, "bad table line: %s", line);
        row.access = access;
        row.name   = name;
        row.index  = index;
        row.offset = 16'(offset);
        row.reset  = reset;
        row.mask   = mask;
        if (row_at.exists(offset)) $fatal(1, "offset %04h listed twice", offset);
        row_at[offset] = rows.size();
        if (index == 0) first_offset[name] = offset;
        rows.push_back(row);
      end else if (kind == "FIELD") begin
        count = $sscanf(line, "FIELD %s %h %d", name, mask, index);
        if (count != 3) $fatal(1, "bad table line: %s", line);
        field_mask[name]  = mask;
        field_shift[name] = index;
      end else if (kind == "CONST") begin
        count = $sscanf(line, "CONST %s %d", name, index);
        if (count != 2) $fatal(1, "bad table line: %s", line);
        constants[name] = index;
      end else begin
        $fatal(1, "bad table line: %s", line);
      end
    end
    $fclose(fd);
    if (rows.size() == 0) $fatal(1, "register table %s is empty", path);
  endtask

  function automatic logic [15:0] offset_of(string name, int unsigned index = 0);
    if (!first_offset.exists(name)) $fatal(1, "register %s not in the table", name);
    return 16'(first_offset[name] + 4 * index);
  endfunction

  function automatic logic [31:0] mask_of(string name, int unsigned index = 0);
    return rows[row_at[offset_of(name, index)]].mask;
  endfunction

  function automatic logic [31:0] value(string name, int unsigned index = 0);
    return model[offset_of(name, index)];
  endfunction

  task automatic model_reset();
    model.delete();
    foreach (rows[i]) begin
      if (rows[i].access == "RW" || rows[i].access == "W1S") model[rows[i].offset] = rows[i].reset;
    end
  endtask

  // APB ACCESS
  // All transfers go through one process, so the bus model is elaborated once
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_op_t;

  apb_op_t            apb_ops           [$];
  int unsigned        apb_issued = 0;
  int unsigned        apb_completed = 0;
  logic        [31:0] apb_rdata;
  logic               apb_err;

  initial begin
    apb_op_t op;
    forever begin
      wait (apb_ops.size() > 0);
      op = apb_ops.pop_front();
      if (op.write) u_apb.write(op.addr, op.data, op.strb, apb_err);
      else u_apb.read(op.addr, apb_rdata, apb_err);
      apb_completed++;
    end
  end

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int unsigned ticket = apb_issued;
    apb_op_t     op;
    op.write = write;
    op.addr  = addr;
    op.data  = data;
    op.strb  = strb;
    apb_issued++;
    apb_ops.push_back(op);
    wait (apb_completed > ticket);
    rdata = apb_rdata;
    err   = apb_err;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic err);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    apb_transfer(1'b0, addr, '0, '0, data, err);
  endtask

  // Writes a shadow register, keeps the model and expects no error
  task automatic set_reg(input string name, input int unsigned index, input logic [31:0] data);
    logic        err;
    logic [15:0] addr;
    addr = offset_of(name, index);
    apb_write(addr, data, 4'hF, err);
    if (err) fail($sformatf("write of %s[%0d] refused", name, index));
    else model[addr] = data & mask_of(name, index);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic        err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("%s: read of %04h gave pslverr", what, addr));
    else if (data !== expected) begin
      fail($sformatf("%s: %04h read %08h, expected %08h", what, addr, data, expected));
    end
  endtask

  // Puts every shadow register back to its reset value
  task automatic restore_shadows();
    foreach (rows[i]) begin
      if (rows[i].access == "RW" && model[rows[i].offset] !== rows[i].reset) begin
        set_reg(rows[i].name, rows[i].index, rows[i].reset);
      end
    end
  endtask

  // CONFIGURATION STRUCT BY REGISTER NAME
  function automatic logic [31:0] cfg_word(hrt_cfg_t c, string name, int unsigned i);
    case (name)
      "INTERVAL": return 32'(c.sequencer.interval);
      "WD_LIMIT": return 32'(c.sequencer.wd_limit[i]);
      "DROOP_TH1": return 32'(c.droop.droop_th1);
      "DROOP_TH2": return 32'(c.droop.droop_th2);
      "DROOP_HYST1": return 32'(c.droop.droop_hyst1);
      "DROOP_HYST2": return 32'(c.droop.droop_hyst2);
      "DROOP_HOLD": return 32'(c.droop.droop_hold);
      "DROOP_LEVEL": return 32'(c.actuator.droop_level);
      "CODE_VALID_MIN": return 32'(c.droop.code_valid_min);
      "CODE_VALID_MAX": return 32'(c.droop.code_valid_max);
      "FAULT_TIME": return 32'(c.droop.fault_time);
      "STUCK_TIME": return 32'(c.droop.stuck_time);
      "FAULT_CLEAR_TIME": return 32'(c.droop.fault_clear_time);
      "FAULT_LEVEL": return 32'(c.actuator.fault_level);
      "EST_OFFSET": return 32'(c.model.est_offset[i]);
      "EST_SCALE": return 32'(c.model.est_scale[i]);
      "EST_WEIGHT": return 32'(c.model.est_weight[i]);
      "EST_BIAS": return 32'(c.model.est_bias);
      "RATE_SCALE": return 32'(c.ramp.rate_scale);
      "ISSUE_EVENT": return 32'(c.estimator.issue_event);
      "CAP_TOL_SHIFT": return 32'(c.estimator.cap_tol_shift);
      "FILL_RUNS": return 32'(c.estimator.fill_runs);
      "BLAME_WEIGHT": return 32'(c.estimator.blame_weight[i]);
      "LEAK_TABLE": return 32'(c.estimator.leak_table[i/8][i%8]);
      "LEAK_V_BASE": return 32'(c.estimator.leak_v_base);
      "LEAK_V_SHIFT": return 32'(c.estimator.leak_v_shift);
      "LEAK_T_BASE": return 32'(c.estimator.leak_t_base);
      "LEAK_T_SHIFT": return 32'(c.estimator.leak_t_shift);
      "CAL_GAIN_MIN": return 32'(c.calibration.cal_gain_min);
      "CAL_GAIN_MAX": return 32'(c.calibration.cal_gain_max);
      "CAL_GAIN_STEP": return 32'(c.calibration.cal_gain_step);
      "CAL_OFFSET_MAX": return 32'(c.calibration.cal_offset_max);
      "CAL_OFFSET_STEP": return 32'(c.calibration.cal_offset_step);
      "CAL_SETTLE": return 32'(c.calibration.cal_settle);
      "PL1_LIMIT": return 32'(c.limit.pl1_limit);
      "PL2_LIMIT": return 32'(c.limit.pl2_limit);
      "RESERVE": return 32'(c.limit.reserve);
      "PL1_SHIFT": return 32'(c.limit.pl1_shift);
      "PL2_SHIFT": return 32'(c.limit.pl2_shift);
      "PL1_KP": return 32'(c.limit.pl1_kp);
      "PL1_KI": return 32'(c.limit.pl1_ki);
      "PL2_KP": return 32'(c.limit.pl2_kp);
      "PL2_KI": return 32'(c.limit.pl2_ki);
      "RAIL_CURRENT_LIMIT": return 32'(c.limit.rail_current_limit[i]);
      "RAIL_KP": return 32'(c.rail.rail_kp);
      "RAIL_KI": return 32'(c.rail.rail_ki);
      "RAIL_BUDGET_MAX": return 32'(c.rail.rail_budget_max);
      "TRIP_LEVEL": return 32'(c.rail.trip_level);
      "TRIP_STEP": return 32'(c.rail.trip_step);
      "DROPOUT_TIMEOUT": return 32'(c.limit.dropout_timeout);
      "RAIL_MARGIN": return 32'(c.rail.rail_margin);
      "RAIL_NOMINAL_VOLTAGE": return 32'(c.limit.rail_nominal_voltage);
      "RAIL_MODEL_A": return 32'(c.rail.rail_model_a);
      "RAIL_MODEL_B": return 32'(c.rail.rail_model_b);
      "RAIL_AHEAD_A": return 32'(c.rail.rail_ahead_a);
      "RAIL_AHEAD_B": return 32'(c.rail.rail_ahead_b);
      "RAIL_AHEAD_SHIFT": return 32'(c.rail.rail_ahead_shift);
      "RAIL_LOAD_GAIN": return 32'(c.rail.rail_load_gain);
      "RAIL_LOAD_OFFSET": return 32'(c.rail.rail_load_offset);
      "RAIL_CORRECT_SHIFT": return 32'(c.rail.rail_correct_shift);
      "RAIL_BIAS_SHIFT": return 32'(c.rail.rail_bias_shift);
      "RAIL_RISE": return 32'(c.rail.rail_rise);
      "SENSOR_HOTSPOT": return 32'(c.thermal.sensor_hotspot[i]);
      "SENSOR_ENABLE":
      return (i == 0) ? c.thermal.sensor_enable[31:0] : 32'(c.thermal.sensor_enable[39:32]);
      "TEMP_VALID_MIN": return 32'(c.thermal.temp_valid_min);
      "TEMP_VALID_MAX": return 32'(c.thermal.temp_valid_max);
      "TEMP_STALE_TIME": return 32'(c.thermal.temp_stale_time);
      "THERMAL_LIMIT": return 32'(c.thermal.thermal_limit);
      "THERMAL_MARGIN": return 32'(c.thermal.thermal_margin);
      "CRITICAL_LIMIT": return 32'(c.thermal.critical_limit);
      "THERMAL_KP": return 32'(c.thermal.thermal_kp);
      "THERMAL_KI": return 32'(c.thermal.thermal_ki);
      "HOTSPOT_SAFE_LEVEL": return 32'(c.thermal.hotspot_safe_level);
      "EMERGENCY_LEVEL": return 32'(c.actuator.emergency_level);
      "CORE_PART": return 32'(c.partition.core_part[i]);
      "PART_ENABLE": return 32'(c.partition.part_enable);
      "PART_WEIGHT": return 32'(c.partition.part_weight[i]);
      "PART_MIN": return 32'(c.partition.part_min[i]);
      "PART_CAP": return 32'(c.partition.part_cap[i]);
      "PART_ALLOWANCE": return 32'(c.ramp.part_allowance[i]);
      "RAMP_STEP": return 32'(c.ramp.ramp_step);
      "RAMP_HEADROOM": return 32'(c.ramp.ramp_headroom);
      "CORE_RATE_LIMIT": return 32'(c.ramp.core_rate_limit);
      "STAGGER": return 32'(c.actuator.stagger);
      "BLAME_COUNT": return 32'(c.ramp.blame_count);
      "BLAME_INTERVALS": return 32'(c.ramp.blame_intervals);
      "PENALTY_SHIFT": return 32'(c.ramp.penalty_shift);
      "PENALTY_INTERVALS": return 32'(c.ramp.penalty_intervals);
      "PSTATE_TARGET": return 32'(c.actuator.pstate_target[i]);
      "PSTATE_LEVEL": return 32'(c.actuator.pstate_level);
      "PSTATE_DOWN_INTERVALS": return 32'(c.actuator.pstate_down_intervals);
      "PSTATE_UP_INTERVALS": return 32'(c.actuator.pstate_up_intervals);
      "PSTATE_TIMEOUT": return 32'(c.actuator.pstate_timeout);
      default: begin
        $fatal(1, "cfg_word: no field for %s", name);
        return '0;
      end
    endcase
  endfunction

  function automatic bit in_window(string name);
    return name inside {"INTERVAL", "EST_OFFSET", "EST_SCALE", "EST_WEIGHT", "EST_BIAS",
                        "RATE_SCALE", "CORE_PART"};
  endfunction

  function automatic logic [31:0] win_word(hrt_win_t w, string name, int unsigned i);
    case (name)
      "INTERVAL":   return 32'(w.interval);
      "EST_OFFSET": return 32'(w.est_offset[i]);
      "EST_SCALE":  return 32'(w.est_scale[i]);
      "EST_WEIGHT": return 32'(w.est_weight[i]);
      "EST_BIAS":   return 32'(w.est_bias);
      "RATE_SCALE": return 32'(w.rate_scale);
      "CORE_PART":  return 32'(w.core_part[i]);
      default: begin
        $fatal(1, "win_word: no field for %s", name);
        return '0;
      end
    endcase
  endfunction

  // Compares every shadow register of a model snapshot with a configuration
  function automatic int unsigned compare_cfg(hrt_cfg_t c, logic [31:0] snapshot[int unsigned],
                                              string what);
    int unsigned mismatches = 0;
    foreach (rows[i]) begin
      if (rows[i].access == "RW") begin
        if (cfg_word(c, rows[i].name, rows[i].index) !== snapshot[rows[i].offset]) begin
          mismatches++;
          if (mismatches <= 4) begin
            $display("  %s: %s[%0d] is %08h, expected %08h", what, rows[i].name, rows[i].index,
                     cfg_word(c, rows[i].name, rows[i].index), snapshot[rows[i].offset]);
          end
        end
      end
    end
    return mismatches;
  endfunction

  function automatic int unsigned compare_win(hrt_win_t w, logic [31:0] snapshot[int unsigned],
                                              string what);
    int unsigned mismatches = 0;
    foreach (rows[i]) begin
      if (rows[i].access == "RW" && in_window(rows[i].name)) begin
        if (win_word(w, rows[i].name, rows[i].index) !== snapshot[rows[i].offset]) begin
          mismatches++;
          if (mismatches <= 4) begin
            $display("  %s: %s[%0d] is %08h, expected %08h", what, rows[i].name, rows[i].index,
                     win_word(w, rows[i].name, rows[i].index), snapshot[rows[i].offset]);
          end
        end
      end
    end
    return mismatches;
  endfunction

  // COMMIT CHECK MODEL
  // The result of a commit written in cycle w comes in w + CheckCycles
  localparam longint CheckCycles = 54;

  // Written from the rejection table, first failing rule in table order.
  function automatic int unsigned expected_code();
    longint unsigned min_sum = 0;
    logic [31:0] pl1 = value("PL1_LIMIT");
    logic [31:0] pl2 = value("PL2_LIMIT");
    logic [31:0] reserve = value("RESERVE");
    logic [31:0] enable = value("PART_ENABLE");
    bit min_cap = 0;
    bit watchdog_short = 0;
    int unsigned worst[NUM_STAGES] = '{90, 16, 12, 200, 36, 72};
    int unsigned tolerance_shift = value("CAP_TOL_SHIFT");
    int unsigned band_shares[8] = '{8, 4, 3, 2, 2, 1, 1, 1};
    int unsigned band_share = band_shares[tolerance_shift];
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (enable[p]) begin
        min_sum += value("PART_MIN", p);
        if (value("PART_MIN", p) > value("PART_CAP", p)) min_cap = 1;
      end
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (value("WD_LIMIT", s) < worst[s]) watchdog_short = 1;
    end
    if (reserve >= pl1 || reserve >= pl2) return 2;
    if (min_sum > longint'(pl1 - reserve) || min_sum > longint'(pl2 - reserve)) return 1;
    if (value("INTERVAL") < 512) return 3;
    if (value("DROOP_TH2") >= value("DROOP_TH1")) return 4;
    if (value("DROOP_HOLD") < 8) return 5;
    if (min_cap) return 6;
    if (value("FAULT_TIME") <= value("DROOP_HOLD")) return 7;
    if (value("RAMP_STEP") < 32 * (value("RAMP_HEADROOM") + 1 + band_share)) return 8;
    if (watchdog_short) return 9;
    if (value(
            "CODE_VALID_MIN"
        ) > value(
            "CODE_VALID_MAX"
        ) || value(
            "TEMP_VALID_MIN"
        ) > value(
            "TEMP_VALID_MAX"
        ) || value(
            "CAL_GAIN_MIN"
        ) > value(
            "CAL_GAIN_MAX"
        ) || value(
            "ISSUE_EVENT"
        ) > 15) begin
      return 10;
    end
    if (rail_infeasible()) return 11;
    return 0;
  endfunction

  // Rail feasibility: each enabled minimum split equally over its cores and
  // truncated per core, each rail carrying the shares of its own cores,
  // against the rail limit less the margin at the nominal voltage
  function automatic bit rail_infeasible();
    logic [31:0] enable = value("PART_ENABLE");
    longint unsigned margin = value("RAIL_MARGIN");
    longint unsigned core_share[NUM_PARTS];
    for (int p = 0; p < NUM_PARTS; p++) begin
      longint unsigned cores = 0;
      for (int c = 0; c < NUM_CORES; c++) if (value("CORE_PART", c) == p) cores++;
      core_share[p] = (enable[p] && cores != 0) ? value("PART_MIN", p) / cores : 0;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      longint unsigned limit = value("RAIL_CURRENT_LIMIT", r);
      longint unsigned sum = 0;
      longint unsigned room;
      room = (limit > margin) ? ((limit - margin) * value("RAIL_NOMINAL_VOLTAGE")) >> 9 : 0;
      for (int c = r * CORES_PER_RAIL; c < (r + 1) * CORES_PER_RAIL; c++) begin
        sum += core_share[value("CORE_PART", c)];
      end
      if (sum > room) return 1;
    end
    return 0;
  endfunction

  // BUS AND SEQUENCE RECORDERS
  longint unsigned t0_cycles[$];
  longint unsigned pre_t0_cycles[$];
  longint unsigned applied_cycles[$];
  longint unsigned reject_cycles[$];
  longint unsigned release_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (seq.t0) t0_cycles.push_back(cycle);
      if (seq.pre_t0) pre_t0_cycles.push_back(cycle);
      if (commit_applied) applied_cycles.push_back(cycle);
      if (commit_reject) reject_cycles.push_back(cycle);
    end
  end

  // MONITOR MODEL
  int unsigned        monitor_delay = 2;
  int unsigned        monitor_wait = 0;

  logic        [15:0] monitor_last_addr;
  logic        [31:0] monitor_last_wdata;
  logic        [ 3:0] monitor_last_strb;
  logic               monitor_last_write;

  always_comb begin
    mon_rsp       = '0;
    mon_rsp.ready = mon_req.valid && (monitor_wait == monitor_delay);
    mon_rsp.rdata = {16'hC0DE, mon_req.addr};
    mon_rsp.error = mon_req.addr[11];
  end

  always @(posedge clk) begin
    if (!rst_n || !mon_req.valid || mon_rsp.ready) monitor_wait <= 0;
    else monitor_wait <= monitor_wait + 1;
    if (rst_n && mon_rsp.ready) begin
      monitor_last_addr  <= mon_req.addr;
      monitor_last_wdata <= mon_req.wdata;
      monitor_last_strb  <= mon_req.strb;
      monitor_last_write <= mon_req.write;
    end
  end

  // STAGE MODELS
  int unsigned stage_delay[NUM_STAGES] = '{40, 10, 8, 120, 30, 50};
  int unsigned thermal_delay = 20;
  int unsigned next_stage_delay[NUM_STAGES] = '{40, 10, 8, 120, 30, 50};
  int unsigned next_thermal_delay = 20;
  int unsigned stage_remain[NUM_STAGES];
  int unsigned thermal_remain;

  // Delays change only at a boundary, so a sequence runs with one set
  always @(posedge clk) begin
    if (seq.t0) begin
      stage_delay   <= next_stage_delay;
      thermal_delay <= next_thermal_delay;
    end
  end

  always @(posedge clk) begin
    done         <= '0;
    thermal_done <= 1'b0;
    if (!rst_n) begin
      foreach (stage_remain[s]) stage_remain[s] = 0;
      thermal_remain = 0;
    end else begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        if (seq.start[s]) stage_remain[s] = stage_delay[s];
        else if (seq.abort) stage_remain[s] = 0;
        if (stage_remain[s] > 0) begin
          stage_remain[s]--;
          if (stage_remain[s] == 0) done[s] <= 1'b1;
        end
      end
      if (seq.start[STAGE_ESTIMATE]) thermal_remain = thermal_delay;
      else if (seq.abort) thermal_remain = 0;
      if (thermal_remain > 0) begin
        thermal_remain--;
        if (thermal_remain == 0) thermal_done <= 1'b1;
      end
    end
  end

  // SEQUENCER MODEL
  // The active interval and limits as committed, kept by the bench
  int unsigned model_interval = 512;
  int unsigned model_wd[NUM_STAGES] = '{96, 20, 16, 200, 40, 80};

  typedef struct {
    longint unsigned start[NUM_STAGES];
    int              started;                 // stages started
    bit              aborted;
    longint unsigned abort_cycle;
    int unsigned     abort_stage;
    int unsigned     cycles[NUM_STAGES];
    bit              cycles_set[NUM_STAGES];
  } seq_plan_t;

  function automatic seq_plan_t plan_sequence(longint unsigned t0, int unsigned interval,
                                              int unsigned delay[NUM_STAGES], int unsigned thermal,
                                              int unsigned limit[NUM_STAGES]);
    seq_plan_t       plan;
    longint unsigned c = t0 + 1;
    longint unsigned last = t0 + interval - 1;  // last cycle before the next boundary
    plan.started = 0;
    plan.aborted = 0;
    foreach (plan.cycles_set[s]) plan.cycles_set[s] = 0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      int unsigned duration = delay[s];
      if (s == 0 && thermal > duration) duration = thermal;
      plan.start[s] = c;
      plan.started++;
      if (duration > limit[s] && c + limit[s] <= last) begin
        plan.aborted       = 1;
        plan.abort_cycle   = c + limit[s] + 1;
        plan.abort_stage   = s;
        plan.cycles[s]     = (limit[s] + 1 > 511) ? 511 : limit[s] + 1;
        plan.cycles_set[s] = 1;
        return plan;
      end
      if (c + duration > last) begin
        plan.aborted       = 1;
        plan.abort_cycle   = last + 1;
        plan.abort_stage   = s;
        plan.cycles[s]     = (last + 1 - c > 511) ? 511 : int'(last + 1 - c);
        plan.cycles_set[s] = 1;
        return plan;
      end
      plan.cycles[s]     = duration;
      plan.cycles_set[s] = 1;
      if (c + duration == last && s < NUM_STAGES - 1) begin
        plan.aborted     = 1;
        plan.abort_cycle = last + 1;
        plan.abort_stage = s + 1;
        return plan;
      end
      c = c + duration + 1;
    end
    return plan;
  endfunction

  // Observed sequence of the window in progress
  longint unsigned seen_start              [NUM_STAGES];
  bit              seen_started            [NUM_STAGES];
  int unsigned     seen_start_count;
  int unsigned     seen_aborts;
  longint unsigned seen_abort_cycle;
  int unsigned     seen_abort_stage;
  bit              seq_check_on = 0;
  int unsigned     seq_errors = 0;
  int unsigned     seq_windows = 0;
  int unsigned     seq_aborts_checked = 0;
  int unsigned     seq_boundary_aborts = 0;
  int unsigned     expected_cycles         [NUM_STAGES];
  bit              expected_cycles_set     [NUM_STAGES];
  seq_plan_t       plan;
  bit              plan_valid = 0;
  bit              plan_due = 0;
  longint unsigned plan_t0;
  int unsigned     plan_interval;

  // Committed interval and limits, set by the commit tasks and taken when applied
  int unsigned     staged_interval = 512;
  int unsigned     staged_wd               [NUM_STAGES] = '{96, 20, 16, 200, 40, 80};

  task automatic seq_fail(input string message);
    seq_errors++;
    if (seq_errors <= 8) $display("  SEQ ERROR @%0d: %s", cycle, message);
  endtask

  task automatic compare_window(longint unsigned boundary);
    if (boundary != plan_t0 + plan_interval) begin
      seq_fail($sformatf("boundary at %0d, expected %0d", boundary, plan_t0 + plan_interval));
    end
    if (seen_start_count != plan.started) begin
      seq_fail($sformatf("%0d starts, expected %0d", seen_start_count, plan.started));
    end
    for (int s = 0; s < plan.started; s++) begin
      if (!seen_started[s] || seen_start[s] != plan.start[s]) begin
        seq_fail($sformatf("stage %0d started at %0d, expected %0d", s, seen_start[s], plan.start[s]
                 ));
      end
    end
    if (plan.aborted) begin
      seq_aborts_checked++;
      if (plan.abort_cycle == boundary) seq_boundary_aborts++;
      if (seen_aborts != 1 || seen_abort_cycle != plan.abort_cycle
          || seen_abort_stage != plan.abort_stage) begin
        seq_fail($sformatf(
                 "abort %0d times at %0d stage %0d, expected at %0d stage %0d",
                 seen_aborts,
                 seen_abort_cycle,
                 seen_abort_stage,
                 plan.abort_cycle,
                 plan.abort_stage
                 ));
      end
    end else if (seen_aborts != 0) begin
      seq_fail($sformatf("unexpected abort at %0d", seen_abort_cycle));
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (plan.cycles_set[s]) begin
        expected_cycles[s]     = plan.cycles[s];
        expected_cycles_set[s] = 1;
      end
      if (expected_cycles_set[s] && stage_cycles[s] != WD_LIMIT_W'(expected_cycles[s])) begin
        seq_fail($sformatf(
                 "stage %0d cycles %0d, expected %0d", s, stage_cycles[s], expected_cycles[s]));
      end
    end
    seq_windows++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_valid = 0;
      plan_due   = 0;
      foreach (expected_cycles_set[s]) expected_cycles_set[s] = 0;
    end else begin
      // Aborts in the boundary cycle belong to the window that ends there
      if (seq.abort) begin
        seen_aborts++;
        seen_abort_cycle = cycle;
        seen_abort_stage = watchdog_stage;
        if (!plan_valid) seq_fail("abort with no sequence");
      end
      if (watchdog !== seq.abort) seq_fail("watchdog pulse differs from abort");

      // The plan is made one cycle after the boundary, once a commit applied
      // there is known
      if (plan_due) begin
        if (commit_applied) begin
          model_interval = staged_interval;
          model_wd       = staged_wd;
        end
        plan = plan_sequence(plan_t0, model_interval, stage_delay, thermal_delay, model_wd);
        plan_interval = model_interval;
        plan_valid = 1;
        plan_due = 0;
      end

      if (seq.t0) begin
        if (plan_valid && seq_check_on) compare_window(cycle);
        plan_t0          = cycle;
        plan_due         = 1;
        plan_valid       = 0;
        seen_start_count = 0;
        seen_aborts      = 0;
        foreach (seen_started[s]) seen_started[s] = 0;
      end

      for (int s = 0; s < NUM_STAGES; s++) begin
        if (seq.start[s]) begin
          seen_start[s]   = cycle;
          seen_started[s] = 1;
          seen_start_count++;
        end
      end
    end
  end

  // STATUS PATTERN
  task automatic randomize_status();
    logic [$bits(hrt_status_t)-1:0] bits;
    for (int b = 0; b < $bits(hrt_status_t); b += 32) begin
      bits[b+:32] = $urandom();
    end
    status = bits;
  endtask

  function automatic logic [31:0] place(string field, logic [31:0] data);
    return (data << field_shift[field]) & field_mask[field];
  endfunction

  function automatic logic [31:0] status_word(string name, int unsigned i);
    case (name)
      "CORE_LEVEL":
      return place(
          "CORE_LEVEL_LEVEL", 32'(status.level[i])
      ) | place(
          "CORE_LEVEL_SLOW", 32'(status.slow_level[i])
      ) | place(
          "CORE_LEVEL_TARGET", 32'(status.target_level[i])
      ) | place(
          "CORE_LEVEL_PSTATE", 32'(status.pstate[i])
      ) | place(
          "CORE_LEVEL_FAULT", 32'(status.sensor_fault[i])
      );
      "CORE_ESTIMATE": return 32'(status.estimate[i]);
      "CORE_DEMAND": return 32'(status.demand[i]);
      "CORE_BUDGET": return 32'(status.budget[i]);
      "CORE_ISSUED": return 32'(status.issued[i]);
      "PART_SHARE": return 32'(status.share[i]);
      "PACKAGE_BUDGET": return 32'(status.package_budget);
      "PL1_BUDGET": return 32'(status.pl1_budget);
      "PL2_BUDGET": return 32'(status.pl2_budget);
      "PL1_POWER": return 32'(status.pl1_power);
      "PL2_POWER": return 32'(status.pl2_power);
      "RAIL_POWER": return 32'(status.rail_power[i]);
      "RAIL_BUDGET": return 32'(status.rail_budget[i]);
      "CAL_GAIN": return 32'(status.cal_gain[i]);
      "CAL_OFFSET": return {{11{status.cal_offset[i][POWER_W]}}, status.cal_offset[i]};
      "HOTSPOT_TEMP": return 32'(status.hotspot_temp[i]);
      "FLAGS":
      return place(
          "FLAGS_DROPOUT", 32'(status.dropout)
      ) | place(
          "FLAGS_HOTSPOT_INVALID", 32'(status.hotspot_invalid)
      ) | place(
          "FLAGS_PENALIZED", 32'(status.penalized)
      ) | place(
          "FLAGS_WITHHELD", 32'(status.withheld)
      ) | place(
          "FLAGS_MIN_SCALED", 32'(status.min_scaled)
      );
      "INTERVAL_COUNT": return status.interval_count;
      "STAGE_CYCLES": return 32'(status.stage_cycles[i]);
      default: begin
        $fatal(1, "status_word: no field for %s", name);
        return '0;
      end
    endcase
  endfunction

  // RESET
  // Reset is released just after an edge, so the cycle that follows is cycle
  // 0 and a transfer started on return has its setup in that cycle.
  task automatic release_reset();
    @(posedge clk);
    release_cycle = cycle;
    #0.2 rst_n = 1'b1;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    release_reset();
    model_reset();
    model_interval = 512;
    model_wd       = '{96, 20, 16, 200, 40, 80};
  endtask

  // CASES: HEADER AGAINST THE MAP
  task automatic case_header_reset(input string name);
    int unsigned checked = 0;
    foreach (rows[i]) begin
      if (rows[i].access != "ST") begin
        expect_read(rows[i].offset, (rows[i].access == "WO") ? '0 : rows[i].reset, $sformatf(
                    "%s[%0d] reset", rows[i].name, rows[i].index));
        checked++;
      end
    end
    result(name, $sformatf("%0d registers read after reset", checked));
  endtask

  task automatic case_header_constants();
    int unsigned checked = 0;
    reject_e     reject = reject.first();
    irq_e        irq = irq.first();
    log_code_e   log_code = log_code.first();
    stage_e      stage = stage.first();
    forever begin
      if (!constants.exists(reject.name())) fail($sformatf("%s missing", reject.name()));
      else if (constants[reject.name()] != int'(reject))
        fail($sformatf("%s differs", reject.name()));
      checked++;
      if (reject == reject.last()) break;
      reject = reject.next();
    end
    forever begin
      if (!constants.exists(irq.name())) fail($sformatf("%s missing", irq.name()));
      else if (constants[irq.name()] != (1 << int'(irq))) fail($sformatf("%s differs", irq.name()));
      checked++;
      if (irq == irq.last()) break;
      irq = irq.next();
    end
    forever begin
      if (!constants.exists(log_code.name())) fail($sformatf("%s missing", log_code.name()));
      else if (constants[log_code.name()] != int'(log_code)) begin
        fail($sformatf("%s differs", log_code.name()));
      end
      checked++;
      if (log_code == log_code.last()) break;
      log_code = log_code.next();
    end
    forever begin
      if (!constants.exists(stage.name())) fail($sformatf("%s missing", stage.name()));
      else if (constants[stage.name()] != int'(stage)) fail($sformatf("%s differs", stage.name()));
      checked++;
      if (stage == stage.last()) break;
      stage = stage.next();
    end
    if (constants["IRQ_COUNT"] != NUM_IRQ) fail("IRQ_COUNT differs");
    if (rows.size() == 0 || field_mask.size() == 0) fail("table has no rows or fields");
    result("header_constants", $sformatf("%0d codes against hrt_pkg", checked));
  endtask

  task automatic case_header_mask();
    logic        [31:0] data;
    logic               err;
    int unsigned        checked = 0;
    foreach (rows[i]) begin
      if (rows[i].access == "RW") begin
        apb_write(rows[i].offset, '1, 4'hF, err);
        if (err) fail($sformatf("%s[%0d] write refused", rows[i].name, rows[i].index));
        expect_read(rows[i].offset, rows[i].mask, $sformatf(
                    "%s[%0d] ones", rows[i].name, rows[i].index));
        apb_write(rows[i].offset, '0, 4'hF, err);
        expect_read(rows[i].offset, '0, $sformatf("%s[%0d] zeros", rows[i].name, rows[i].index));
        apb_write(rows[i].offset, rows[i].reset, 4'hF, err);
        expect_read(rows[i].offset, rows[i].reset, $sformatf(
                    "%s[%0d] restore", rows[i].name, rows[i].index));
        checked++;
      end else if (rows[i].access == "RO") begin
        apb_write(rows[i].offset, '1, 4'hF, err);
        if (!err) fail($sformatf("%s write to a read-only register accepted", rows[i].name));
        expect_read(rows[i].offset, rows[i].reset, $sformatf("%s after write", rows[i].name));
        checked++;
      end
    end
    result("header_mask", $sformatf("%0d registers, ones, zeros and restore", checked));
  endtask

  function automatic logic [31:0] pattern_for(logic [15:0] offset);
    logic [31:0] x = {offset, ~offset} ^ 32'h9E37_79B9;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  task automatic case_unique_pattern();
    foreach (rows[i]) begin
      if (rows[i].access == "RW") begin
        set_reg(rows[i].name, rows[i].index, pattern_for(rows[i].offset));
      end
    end
    foreach (rows[i]) begin
      if (rows[i].access == "RW") begin
        expect_read(rows[i].offset, pattern_for(rows[i].offset) & rows[i].mask, $sformatf(
                    "%s[%0d] pattern", rows[i].name, rows[i].index));
      end
    end
    restore_shadows();
    result("unique_pattern", "distinct value in every shadow register, read back after all writes");
  endtask

  task automatic case_byte_strobes();
    logic        err;
    int unsigned writes = 0;
    for (int n = 0; n < 400; n++) begin
      int          i = $urandom_range(rows.size() - 1);
      logic [31:0] data = $urandom();
      logic [ 3:0] strb = 4'($urandom());
      logic [31:0] merged;
      if (rows[i].access != "RW") continue;
      merged = model[rows[i].offset];
      for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      apb_write(rows[i].offset, data, strb, err);
      if (err) fail($sformatf("%s strobe write refused", rows[i].name));
      model[rows[i].offset] = merged & rows[i].mask;
      writes++;
    end
    foreach (rows[i]) begin
      if (rows[i].access == "RW") begin
        expect_read(rows[i].offset, model[rows[i].offset], $sformatf(
                    "%s[%0d] strobes", rows[i].name, rows[i].index));
      end
    end
    restore_shadows();
    result("byte_strobes", $sformatf("%0d writes with random pstrb", writes));
  endtask

  task automatic case_status_map();
    logic        err;
    int unsigned checked = 0;
    for (int round = 0; round < 3; round++) begin
      randomize_status();
      @(posedge clk);
      foreach (rows[i]) begin
        if (rows[i].access == "ST") begin
          expect_read(rows[i].offset, status_word(rows[i].name, rows[i].index), $sformatf(
                      "%s[%0d] status", rows[i].name, rows[i].index));
          checked++;
          if (round == 0) begin
            apb_write(rows[i].offset, '1, 4'hF, err);
            if (!err) fail($sformatf("%s status write accepted", rows[i].name));
          end
        end
      end
    end
    result("status_map", $sformatf("%0d status reads over 3 random status patterns", checked));
  endtask

  // CASES: APB PORT
  task automatic case_apb_timing();
    logic [31:0] data;
    logic        err;
    set_reg("DROOP_LEVEL", 0, 9);
    if (u_apb.last_wait != 0) fail($sformatf("write took %0d wait states", u_apb.last_wait));
    apb_read(offset_of("DROOP_LEVEL"), data, err);
    if (u_apb.last_wait != 1) fail($sformatf("read took %0d wait states", u_apb.last_wait));
    if (data !== 9 || err) fail("read data");
    apb_read(offset_of("CORE_ISSUED", 5), data, err);
    if (u_apb.last_wait != 1) fail($sformatf("status read took %0d wait states", u_apb.last_wait));
    set_reg("DROOP_LEVEL", 0, 8);

    for (int k = 0; k < 4; k++) begin
      int unsigned delay = (k == 0) ? 0 : (k == 1) ? 1 : (k == 2) ? 3 : 7;
      monitor_delay = delay;
      apb_read(16'h1018, data, err);
      if (err || data !== 32'hC0DE_1018) fail($sformatf("monitor read %08h err %0b", data, err));
      if (u_apb.last_wait != delay + 1) begin
        fail($sformatf("monitor read with delay %0d took %0d wait states", delay, u_apb.last_wait));
      end
      apb_write(16'h1004, 32'h1234_5678 + delay, 4'b0101, err);
      if (err) fail("monitor write error");
      if (u_apb.last_wait != delay + 1) fail("monitor write wait states");
      if (!monitor_last_write || monitor_last_addr !== 16'h1004
          || monitor_last_wdata !== 32'h1234_5678 + delay || monitor_last_strb !== 4'b0101) begin
        fail("monitor write fields");
      end
      apb_read(16'h1800 + 16'(4 * delay), data, err);
      if (!err || data !== 0) fail("monitor error not passed as pslverr");
      apb_write(16'h1FFC, 0, 4'hF, err);
      if (!err) fail("monitor write error not passed as pslverr");
    end
    monitor_delay = 2;
    result("apb_timing", "write 0, read 1, monitor answer + 1 wait states");
  endtask

  task automatic case_pslverr();
    logic [31:0] data;
    logic err;
    logic [15:0] holes[] = '{
        16'h0014,
        16'h00FC,
        16'h0700,
        16'h07FC,
        16'h0688,
        16'h0AB4,
        16'h0ABC,
        16'h0B28,
        16'h0B3C,
        16'h0B58,
        16'h0BFC,
        16'h0C00,
        16'h0FFC,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    foreach (holes[i]) begin
      apb_read(holes[i], data, err);
      if (!err || data !== 0)
        fail($sformatf("unmapped read %04h err %0b data %08h", holes[i], err, data));
      apb_write(holes[i], '1, 4'hF, err);
      if (!err) fail($sformatf("unmapped write %04h accepted", holes[i]));
    end

    // Read-only control registers
    for (int i = 0; i < 3; i++) begin
      string name = (i == 0) ? "ID" : (i == 1) ? "VERSION" : "COMMIT_STATUS";
      apb_write(offset_of(name), 32'h0, 4'hF, err);
      if (!err) fail($sformatf("write to %s accepted", name));
      expect_read(offset_of(name), rows[row_at[offset_of(name)]].reset, name);
    end

    // Write-only COMMIT reads zero without error
    apb_read(offset_of("COMMIT"), data, err);
    if (err || data !== 0) fail("COMMIT read");

    // A COMMIT write of zero does nothing
    apb_write(offset_of("COMMIT"), 0, 4'hF, err);
    if (err) fail("COMMIT write of 0 refused");
    apb_write(offset_of("COMMIT"), 1, 4'hE, err);
    if (err) fail("COMMIT write without byte 0 refused");
    repeat (8) @(posedge clk);
    expect_read(offset_of("COMMIT_STATUS"), 0, "no commit without bit 0 and its strobe");

    // Low address bits are ignored
    apb_write(offset_of("STAGGER") + 16'd3, 32'h22, 4'hF, err);
    if (err) fail("unaligned write refused");
    model[offset_of("STAGGER")] = 32'h22;
    expect_read(offset_of("STAGGER") + 16'd1, 32'h22, "unaligned read");
    set_reg("STAGGER", 0, 1);
    result("pslverr", $sformatf(
           "%0d unmapped addresses, read-only writes, COMMIT reads", holes.size()));
  endtask

  // COMMIT HELPERS
  logic            [31:0] snapshot_old           [int unsigned];
  logic            [31:0] snapshot_new           [int unsigned];  // active set as committed
  int unsigned            window_checks = 0;
  longint unsigned        last_applied_cycle = 0;
  longint unsigned        last_written_cycle = 0;
  int unsigned            late_boundaries = 0;

  // Commits the model's shadow set and follows it to its outcome. Returns the
  // code seen, with 0 for an applied commit.
  // One process follows every commit, so its checks are elaborated once
  string                  commit_what;
  int unsigned            commit_code;
  int unsigned            commit_requests = 0;
  int unsigned            commit_finished = 0;

  initial begin
    forever begin
      wait (commit_requests > commit_finished);
      follow_commit(commit_code, commit_what);
      commit_finished++;
    end
  end

  task automatic commit_and_follow(output int unsigned code, input string what);
    int unsigned ticket = commit_requests;
    commit_what = what;
    commit_requests++;
    wait (commit_finished > ticket);
    code = commit_code;
  endtask

  task automatic follow_commit(output int unsigned code, input string what);
    logic            err;
    longint unsigned written;
    longint unsigned limit_cycle;
    int unsigned     expected = expected_code();
    int unsigned     t0_seen;
    longint unsigned boundary = 0;
    bit              boundary_found = 0;

    snapshot_old = snapshot_new;
    if (expected == 0) begin
      staged_interval = value("INTERVAL");
      for (int s = 0; s < NUM_STAGES; s++) staged_wd[s] = value("WD_LIMIT", s);
    end
    t0_seen = t0_cycles.size();
    apb_write(offset_of("COMMIT"), 1, 4'hF, err);
    if (err) begin
      fail($sformatf("%s: COMMIT refused", what));
      code = 99;
      return;
    end
    // The transfer returns at the edge that ends its access cycle
    written = cycle;
    last_written_cycle = written;
    code = 99;

    // Follow until an outcome, at most two intervals plus the check
    limit_cycle = cycle + 2 * 65536;
    while (cycle < limit_cycle) begin
      @(posedge clk);
      if (seq.t0 && boundary_found == 0 && cycle >= written + CheckCycles) begin
        boundary = cycle;
        boundary_found = 1;
        if (compare_cfg(cfg, snapshot_old, "active before apply") != 0) begin
          fail($sformatf("%s: active set changed before the boundary", what));
        end
      end
      if (commit_reject) begin
        code = reject_code;
        if (cycle != written + CheckCycles) begin
          fail($sformatf("%s: reject at %0d, commit written at %0d", what, cycle, written));
        end
        break;
      end
      if (commit_applied) begin
        code = 0;
        last_applied_cycle = cycle;
        if (!boundary_found || cycle != boundary + 1) begin
          fail($sformatf(
               "%s: applied at %0d, first boundary after the check at %0d", what, cycle, boundary));
        end
        if (compare_cfg(cfg, model, "active after apply") != 0) begin
          fail($sformatf("%s: active set differs from the committed shadows", what));
        end
        window_checks++;
        if (compare_win(win, snapshot_old, "window after apply") != 0) begin
          fail($sformatf("%s: window set does not hold the old values", what));
        end
        break;
      end
    end
    if (code == 99) fail($sformatf("%s: no outcome", what));
    else if (code != expected) fail($sformatf("%s: code %0d, model %0d", what, code, expected));
    if (code == 0) snapshot_new = model;
    for (int i = int'(t0_seen); i < t0_cycles.size(); i++) begin
      if (t0_cycles[i] > written && t0_cycles[i] < written + CheckCycles) late_boundaries++;
    end
  endtask

  function automatic logic [31:0] commit_status_expected(
      bit pending, bit accepted, int unsigned code, bit rejected, bit applied);
    return place("COMMIT_STATUS_PENDING", 32'(pending)) |
        place("COMMIT_STATUS_ACCEPTED", 32'(accepted)) | place("COMMIT_STATUS_CODE", code) | place(
        "COMMIT_STATUS_REJECTED", 32'(rejected)) | place("COMMIT_STATUS_APPLIED", 32'(applied));
  endfunction

  int unsigned last_reject_code = 0;

  // CASES: COMMIT
  task automatic case_commit_apply();
    int unsigned            code;
    logic            [31:0] data;
    logic                   err;
    longint unsigned        applied_at;
    longint unsigned        next_boundary;
    logic            [31:0] status_before;

    @(posedge clk iff seq.t0);
    set_reg("INTERVAL", 0, 1024);
    set_reg("RATE_SCALE", 0, 5461);
    set_reg("EST_BIAS", 0, $urandom());
    for (int e = 0; e < NUM_EVENTS; e++) begin
      set_reg("EST_OFFSET", e, $urandom());
      set_reg("EST_SCALE", e, $urandom());
      set_reg("EST_WEIGHT", e, $urandom());
    end
    for (int c = 0; c < NUM_CORES; c++) set_reg("CORE_PART", c, $urandom_range(7));
    for (int i = 0; i < 64; i++) set_reg("LEAK_TABLE", i, $urandom());
    set_reg("PART_ENABLE", 0, 8'hFF);
    set_reg("THERMAL_KP", 0, 16'h1234);

    // Status while the check runs, and while waiting for the boundary
    apb_read(offset_of("COMMIT_STATUS"), status_before, err);
    fork
      begin
        repeat (CheckCycles / 2) @(posedge clk);
        apb_read(offset_of("COMMIT_STATUS"), data, err);
        if (data !== ((status_before & ~(field_mask["COMMIT_STATUS_PENDING"]
            | field_mask["COMMIT_STATUS_ACCEPTED"])) | field_mask["COMMIT_STATUS_PENDING"])) begin
          fail($sformatf("COMMIT_STATUS during the check %08h, before %08h", data, status_before));
        end
      end
      begin
        repeat (CheckCycles + 1) @(posedge clk);
        apb_read(offset_of("COMMIT_STATUS"), data, err);
        if (data !== commit_status_expected(1, 1, last_reject_code, 0, 0)) begin
          fail($sformatf("COMMIT_STATUS while waiting %08h", data));
        end
      end
    join_none
    commit_and_follow(code, "commit_apply");
    wait fork;
    applied_at = last_applied_cycle;
    expect_read(offset_of("COMMIT_STATUS"), commit_status_expected(0, 0, last_reject_code, 0, 1),
                "COMMIT_STATUS after apply");

    // The new interval runs from the commit's boundary
    @(posedge clk iff seq.t0);
    next_boundary = cycle;
    if (next_boundary != applied_at - 1 + 1024) begin
      fail($sformatf("next boundary %0d, applied at %0d", next_boundary, applied_at));
    end
    @(posedge clk);
    if (compare_win(win, snapshot_new, "window one interval later") != 0) begin
      fail("window set did not take the new values at the next boundary");
    end
    result("commit_apply", "applied at t0 + 1, new interval from the commit's boundary");

    // Back to 512 for the rest
    set_reg("INTERVAL", 0, 512);
    set_reg("RATE_SCALE", 0, 10923);
    commit_and_follow(code, "commit_apply restore");
    result("window_set", $sformatf(
           "%0d window checks, old values held for one window", window_checks));
  endtask

  // Commits placed around a boundary, so some checks are still running when it comes
  task automatic case_commit_late();
    int unsigned code;
    int unsigned late_start = late_boundaries;
    for (int offset = 0; offset < 9; offset++) begin
      @(posedge clk iff seq.pre_t0);
      repeat (offset) @(posedge clk);
      set_reg("STAGGER", 0, 2 + offset);
      commit_and_follow(code, $sformatf("commit_late %0d", offset));
    end
    if (late_boundaries - late_start < 3) begin
      fail($sformatf(
           "only %0d commits met a boundary during the check", late_boundaries - late_start));
    end
    result("commit_late", $sformatf(
           "%0d commits met a boundary inside the check", late_boundaries - late_start));
  endtask

  // Commits aimed so that a boundary falls in w, w + 1, the last cycles of the
  // check or the result cycle, one of them rejected in the result cycle
  task automatic case_commit_boundary();
    int              offsets[7] = '{0, 1, CheckCycles - 2, CheckCycles - 1, CheckCycles,
                                    CheckCycles, CheckCycles + 1};
    longint          lead;
    longint unsigned called;
    int unsigned     hits = 0;
    int unsigned     code;

    // Cycles from the call to the write's A1, measured on one commit
    set_reg("STAGGER", 0, 2);
    @(posedge clk);
    called = cycle;
    commit_and_follow(code, "commit_boundary lead");
    lead = longint'(last_written_cycle - called);

    foreach (offsets[i]) begin
      bit              reject = (i == 5);
      longint unsigned boundary;
      @(posedge clk iff seq.t0);
      boundary = cycle + longint'(model_interval);
      if (reject) set_reg("DROOP_HOLD", 0, 7);
      else set_reg("STAGGER", 0, 3 + i);
      while (cycle + 1 < boundary - longint'(offsets[i]) - lead) @(posedge clk);
      @(posedge clk);
      called = cycle;
      commit_and_follow(code, $sformatf("commit_boundary w = T - %0d%s", offsets[i],
                                        reject ? ", rejected" : ""));
      if (boundary - last_written_cycle == longint'(offsets[i])) begin
        hits++;
      end else begin
        fail($sformatf("commit_boundary aimed at T - %0d, written at T - %0d", offsets[i],
                       boundary - last_written_cycle));
      end
      lead = longint'(last_written_cycle - called);
      if (reject) begin
        last_reject_code = code;
        restore_shadows();
      end
    end
    result("commit_boundary", $sformatf(
           "%0d of 7 commits met a boundary at their aimed cycle of the check", hits));
  endtask

  task automatic reject_case(input string what, input int unsigned expected);
    int unsigned        code;
    logic        [31:0] data;
    logic               err;
    int unsigned        model_code = expected_code();
    if (model_code != expected) begin
      fail($sformatf("%s: model gives %0d, case meant %0d", what, model_code, expected));
    end
    commit_and_follow(code, what);
    if (code != 0 && code != 99) begin
      last_reject_code = code;
      apb_read(offset_of("COMMIT_STATUS"), data, err);
      if (data !== commit_status_expected(0, 0, code, 1, 0)) begin
        fail($sformatf("%s: COMMIT_STATUS %08h", what, data));
      end
    end
    restore_shadows();
  endtask

  localparam int DirectedRejects = 37;

  // Directed shadow changes from the reset set, with the code the rules give
  task automatic setup_reject(input int k, output string what, output int unsigned expected);
    int unsigned worst[NUM_STAGES] = '{90, 16, 12, 200, 36, 72};
    // The rail cases set every rail field, so they hold for any reset values
    if (k >= 26 && k <= 34) begin
      for (int r = 0; r < NUM_RAILS; r++) set_reg("RAIL_CURRENT_LIMIT", r, 32'hFFFF);
      set_reg("RAIL_MARGIN", 0, 0);
      set_reg("RAIL_NOMINAL_VOLTAGE", 0, 32'h6CD);
    end
    case (k)
      0: begin
        what = "min_sum_pl1";
        expected = 1;
        set_reg("PART_ENABLE", 0, 32'h03);
        set_reg("PART_MIN", 0, 32'h80000);
        set_reg("PART_MIN", 1, 32'h80000);
      end
      1, 2: begin
        what = (k == 1) ? "min_sum_pl2" : "min_sum_equal";
        expected = (k == 1) ? 1 : 0;
        set_reg("PL2_LIMIT", 0, 32'h01000);
        set_reg("RESERVE", 0, 32'h00100);
        set_reg("PART_ENABLE", 0, 32'h05);
        set_reg("PART_MIN", 0, 32'h00800);
        set_reg("PART_MIN", 2, (k == 1) ? 32'h00701 : 32'h00700);
        set_reg("PART_MIN", 1, 32'h80000);
      end
      3: begin
        what = "reserve_equal";
        expected = 2;
        set_reg("RESERVE", 0, 32'hFFFFF);
      end
      4: begin
        what = "reserve_first";
        expected = 2;
        set_reg("PL2_LIMIT", 0, 32'h00100);
        set_reg("RESERVE", 0, 32'h00200);
        set_reg("INTERVAL", 0, 3);
      end
      5: begin
        what = "interval";
        expected = 3;
        set_reg("INTERVAL", 0, 511);
      end
      6: begin
        what = "interval_before_range";
        expected = 3;
        set_reg("INTERVAL", 0, 511);
        set_reg("CODE_VALID_MIN", 0, 255);
      end
      7: begin
        what = "threshold";
        expected = 4;
        set_reg("DROOP_TH2", 0, 96);
      end
      8: begin
        what = "hold";
        expected = 5;
        set_reg("DROOP_HOLD", 0, 7);
      end
      9, 10: begin
        what = (k == 9) ? "min_cap" : "min_cap_disabled";
        expected = (k == 9) ? 6 : 0;
        set_reg("PART_ENABLE", 0, (k == 9) ? 32'h81 : 32'h01);
        set_reg("PART_MIN", 7, 32'h00201);
        set_reg("PART_CAP", 7, 32'h00200);
      end
      11: begin
        what = "fault_time";
        expected = 7;
        set_reg("FAULT_TIME", 0, 255);
      end
      // Headroom 1 at the reset tolerance puts the floor at 128
      12, 13: begin
        what = (k == 12) ? "step" : "step_equal";
        expected = (k == 12) ? 8 : 0;
        set_reg("RAMP_HEADROOM", 0, 1);
        set_reg("RAMP_STEP", 0, (k == 12) ? 127 : 128);
      end
      14, 15, 16, 17, 18, 19: begin
        what = $sformatf("watchdog_%0d", k - 14);
        expected = 9;
        set_reg("WD_LIMIT", k - 14, worst[k-14] - 1);
      end
      20: begin
        what = "watchdog_equal";
        expected = 0;
        for (int s = 0; s < NUM_STAGES; s++) set_reg("WD_LIMIT", s, worst[s]);
      end
      21: begin
        what = "range_code";
        expected = 10;
        set_reg("CODE_VALID_MIN", 0, 251);
      end
      22: begin
        what = "range_temp";
        expected = 10;
        set_reg("TEMP_VALID_MIN", 0, 32'hFF1);
      end
      23: begin
        what = "range_gain";
        expected = 10;
        set_reg("CAL_GAIN_MIN", 0, 32'h8001);
      end
      24: begin
        what = "code_range_equal";
        expected = 0;
        set_reg("CODE_VALID_MIN", 0, 250);
        set_reg("TEMP_VALID_MIN", 0, 32'hFF0);
        set_reg("CAL_GAIN_MIN", 0, 32'h8000);
      end
      25: begin
        what = "fault_time_above";
        expected = 0;
        set_reg("FAULT_TIME", 0, 256);
      end
      // Rail 0 at 2259 current codes, no margin and 0x6CD nominal holds 7681 LSB (30 W)
      26, 27: begin
        what = (k == 26) ? "rail_min" : "rail_min_moved";
        expected = (k == 26) ? 11 : 0;
        set_reg("RAIL_CURRENT_LIMIT", 0, 2259);
        set_reg("RAIL_MARGIN", 0, 0);
        set_reg("PART_ENABLE", 0, 32'h07);
        for (int c = 0; c < 4; c++) set_reg("CORE_PART", c, 1);
        for (int c = 0; c < 4; c++) set_reg("CORE_PART", (k == 26) ? 4 + c : 8 + c, 2);
        set_reg("PART_MIN", 1, 32'd6400);
        set_reg("PART_MIN", 2, 32'd3840);
      end
      28, 29: begin
        what = (k == 28) ? "rail_min_equal" : "rail_min_above";
        expected = (k == 28) ? 0 : 11;
        set_reg("RAIL_CURRENT_LIMIT", 0, 2259);
        set_reg("RAIL_MARGIN", 0, 0);
        set_reg("PART_ENABLE", 0, 32'h03);
        set_reg("CORE_PART", 0, 1);
        set_reg("PART_MIN", 1, (k == 28) ? 32'd7681 : 32'd7682);
      end
      30, 31: begin
        // Seven of eight cores on rail 0 carry 7 x floor(min / 8): 7679 for
        // 8783, where 7 x 8783 / 8 would not fit, and 7686 for 8784
        what = (k == 30) ? "rail_min_per_core" : "rail_min_per_core_above";
        expected = (k == 30) ? 0 : 11;
        set_reg("RAIL_CURRENT_LIMIT", 0, 2259);
        set_reg("RAIL_MARGIN", 0, 0);
        set_reg("PART_ENABLE", 0, 32'h03);
        for (int c = 0; c < 7; c++) set_reg("CORE_PART", c, 1);
        set_reg("CORE_PART", 8, 1);
        set_reg("PART_MIN", 1, (k == 30) ? 32'd8783 : 32'd8784);
      end
      32: begin
        what = "rail_min_margin";
        expected = 11;
        set_reg("RAIL_CURRENT_LIMIT", 2, 2259);
        set_reg("RAIL_MARGIN", 0, 300);
        set_reg("PART_ENABLE", 0, 32'h03);
        for (int c = 16; c < 24; c++) set_reg("CORE_PART", c, 1);
        set_reg("PART_MIN", 1, 32'd6700);
      end
      33: begin
        // 32 over 32 cores is one LSB per core, 8 per rail against no room
        what = "rail_min_margin_over_limit";
        expected = 11;
        set_reg("RAIL_MARGIN", 0, 32'hFFFF);
        set_reg("PART_MIN", 0, 32'd32);
      end
      34: begin
        what = "rail_min_disabled";
        expected = 0;
        set_reg("RAIL_CURRENT_LIMIT", 3, 100);
        set_reg("PART_ENABLE", 0, 32'h01);
        for (int c = 24; c < 32; c++) set_reg("CORE_PART", c, 5);
        set_reg("PART_MIN", 5, 32'h10000);
      end
      35: begin
        what = "min_sum_before_rail_min";
        expected = 1;
        set_reg("PL1_LIMIT", 0, 32'd5000);
        set_reg("RAIL_CURRENT_LIMIT", 1, 100);
        set_reg("PART_MIN", 0, 32'd6000);
      end
      36: begin
        what = "range_before_rail_min";
        expected = 10;
        set_reg("RAIL_CURRENT_LIMIT", 1, 100);
        set_reg("PART_MIN", 0, 32'd6000);
        set_reg("CODE_VALID_MIN", 0, 251);
      end
      default: begin
        what = "all_reasons";
        expected = 2;
        set_reg("RESERVE", 0, 32'hFFFFF);
        set_reg("PART_ENABLE", 0, 32'hFF);
        set_reg("PART_MIN", 3, 32'hFFFFF);
        set_reg("PART_CAP", 3, 32'h0);
        set_reg("INTERVAL", 0, 0);
        set_reg("DROOP_TH2", 0, 255);
        set_reg("DROOP_HOLD", 0, 0);
        set_reg("FAULT_TIME", 0, 0);
        set_reg("RAMP_STEP", 0, 0);
        set_reg("WD_LIMIT", 3, 0);
        set_reg("CAL_GAIN_MIN", 0, 32'hFFFF);
      end
    endcase
  endtask

  task automatic case_reject_codes();
    int unsigned seen[12];
    int unsigned random_runs = 0;

    for (int k = 0; k < DirectedRejects; k++) begin
      string       what;
      int unsigned expected;
      setup_reject(k, what, expected);
      reject_case(what, expected);
    end

    // Random mutations near the limits of the checked fields
    foreach (seen[i]) seen[i] = 0;
    for (int run = 0; run < 60; run++) begin
      int unsigned changes = $urandom_range(3, 1);
      for (int k = 0; k < changes; k++) begin
        case ($urandom_range(
            17
        ))
          0: set_reg("INTERVAL", 0, $urandom_range(520, 500));
          1: set_reg("DROOP_TH2", 0, $urandom_range(100, 90));
          2: set_reg("DROOP_HOLD", 0, $urandom_range(10, 5));
          3: set_reg("FAULT_TIME", 0, $urandom_range(260, 250));
          4: set_reg("RAMP_STEP", 0, $urandom_range(100, 40));
          5: set_reg("WD_LIMIT", $urandom_range(5), $urandom_range(100, 10));
          6: set_reg("CODE_VALID_MAX", 0, $urandom_range(20, 10));
          7: set_reg("PART_ENABLE", 0, $urandom_range(255));
          8: set_reg("PART_MIN", $urandom_range(7), $urandom_range(20'h40000));
          9: set_reg("PART_CAP", $urandom_range(7), $urandom_range(20'h10000));
          10: set_reg("RESERVE", 0, $urandom_range(20'hFFFFF, 20'hF0000));
          11: set_reg("PL1_LIMIT", 0, $urandom_range(20'h80000));
          12: set_reg("CORE_PART", $urandom_range(31), $urandom_range(7));
          13: set_reg("RAIL_CURRENT_LIMIT", $urandom_range(3), $urandom_range(4000, 200));
          14: set_reg("RAIL_MARGIN", 0, $urandom_range(400));
          15: set_reg("TEMP_VALID_MAX", 0, $urandom_range(20, 10));
          16: set_reg("CAP_TOL_SHIFT", 0, $urandom_range(7));
          default: set_reg("RAMP_HEADROOM", 0, $urandom_range(3));
        endcase
      end
      begin
        int unsigned model_code = expected_code();
        seen[model_code]++;
        reject_case($sformatf("random_%0d", run), model_code);
      end
      random_runs++;
    end
    result("reject_codes", $sformatf(
           "directed codes 1 to 11 and priority, %0d random commits", random_runs));
  endtask

  // Code 8 at its floor and one below it, for every band share and both ends
  // of the headroom. The floors are worked out by hand from the rejection
  // table, so they also check the bench's own rule.
  task automatic case_step_floor();
    int unsigned tolerance_shifts[6] = '{7, 4, 3, 2, 1, 0};
    int unsigned floor_headroom_0[6] = '{64, 96, 96, 128, 160, 288};
    int unsigned floor_headroom_15[6] = '{544, 576, 576, 608, 640, 768};
    int unsigned commits = 0;
    int unsigned code;

    for (int t = 0; t < 6; t++) begin
      for (int h = 0; h < 2; h++) begin
        int unsigned headroom = (h == 0) ? 0 : 15;
        int unsigned bound = (h == 0) ? floor_headroom_0[t] : floor_headroom_15[t];
        for (int below = 0; below < 2; below++) begin
          set_reg("CAP_TOL_SHIFT", 0, tolerance_shifts[t]);
          set_reg("RAMP_HEADROOM", 0, headroom);
          set_reg("RAMP_STEP", 0, bound - below);
          reject_case($sformatf("step_floor shift %0d headroom %0d step %0d",
                                tolerance_shifts[t], headroom, bound - below), below ? 8 : 0);
          commits++;
        end
      end
    end

    // A commit that moves only the tolerance is checked again. Step 128 with
    // headroom 1 passes at shift 3 and is below 32 x (1 + 1 + 4) at shift 1.
    set_reg("RAMP_STEP", 0, 128);
    commit_and_follow(code, "step_floor step 128 at shift 3");
    if (code != 0) fail($sformatf("step 128 at shift 3 gave code %0d", code));
    set_reg("CAP_TOL_SHIFT", 0, 1);
    commit_and_follow(code, "step_floor shift 3 to 1 alone");
    if (code != 8) fail($sformatf("shift 1 with step 128 gave code %0d", code));
    else last_reject_code = code;
    @(posedge clk iff seq.t0);
    @(posedge clk);
    if (cfg.estimator.cap_tol_shift !== 3'd3 || cfg.ramp.ramp_step !== STEP_W'(128)) begin
      fail($sformatf("active shift %0d step %0d after the rejected commit",
                     cfg.estimator.cap_tol_shift, cfg.ramp.ramp_step));
    end
    restore_shadows();
    commit_and_follow(code, "step_floor restore");
    result("step_floor", $sformatf(
           "%0d commits at and below the code 8 floor, tolerance-only commit rejected",
           commits + 2));
  endtask

  // FILL_RUNS takes 0 to 15 with no rejection, copies at the commit and is
  // frozen while a commit is pending
  task automatic case_fill_runs();
    logic        [31:0] data;
    logic               err;
    int unsigned        code;
    int unsigned        runs[2] = '{0, 15};

    foreach (runs[i]) begin
      set_reg("FILL_RUNS", 0, runs[i]);
      commit_and_follow(code, $sformatf("fill_runs %0d", runs[i]));
      if (code != 0) fail($sformatf("FILL_RUNS %0d gave code %0d", runs[i], code));
      if (cfg.estimator.fill_runs !== FILL_RUNS_W'(runs[i])) begin
        fail($sformatf("active FILL_RUNS %0d, committed %0d", cfg.estimator.fill_runs, runs[i]));
      end
    end

    // Refused while an accepted commit waits for its boundary
    @(posedge clk iff seq.t0);
    set_reg("FILL_RUNS", 0, 6);
    apb_write(offset_of("COMMIT"), 1, 4'hF, err);
    if (err) fail("COMMIT refused");
    apb_write(offset_of("FILL_RUNS"), 2, 4'hF, err);
    if (!err) fail("FILL_RUNS written while pending");
    apb_read(offset_of("FILL_RUNS"), data, err);
    if (err || data !== 6) fail($sformatf("FILL_RUNS read %0d while pending", data));
    @(posedge clk iff commit_applied);
    snapshot_new = model;
    if (cfg.estimator.fill_runs !== FILL_RUNS_W'(6)) begin
      fail($sformatf("active FILL_RUNS %0d after the pending commit", cfg.estimator.fill_runs));
    end

    // A rejected commit leaves the active value alone
    set_reg("FILL_RUNS", 0, 9);
    set_reg("DROOP_HOLD", 0, 7);
    commit_and_follow(code, "fill_runs with a rejected set");
    if (code != 5) fail($sformatf("rejected set gave code %0d", code));
    else last_reject_code = code;
    @(posedge clk iff seq.t0);
    @(posedge clk);
    if (cfg.estimator.fill_runs !== FILL_RUNS_W'(6)) begin
      fail($sformatf("active FILL_RUNS %0d after a rejected commit", cfg.estimator.fill_runs));
    end
    restore_shadows();
    commit_and_follow(code, "fill_runs restore");
    if (cfg.estimator.fill_runs !== FILL_RUNS_W'(4)) begin
      fail($sformatf("active FILL_RUNS %0d after restoring the reset set",
                     cfg.estimator.fill_runs));
    end
    result("fill_runs", "0 and 15 applied, refused while pending, kept over a reject");
  endtask

  task automatic case_shadow_frozen();
    logic        [31:0] data;
    logic               err;
    int unsigned        refused = 0;
    int unsigned        code;

    // During the check itself
    set_reg("DROOP_HOLD", 0, 3);
    apb_write(offset_of("COMMIT"), 1, 4'hF, err);
    apb_write(offset_of("DROOP_HOLD"), 200, 4'hF, err);
    if (!err) fail("shadow write during the check accepted");
    else refused++;
    @(posedge clk iff commit_reject);
    last_reject_code = 5;
    expect_read(offset_of("DROOP_HOLD"), 3, "shadow after refused write");
    restore_shadows();

    // While an accepted commit waits for the boundary
    @(posedge clk iff seq.t0);
    set_reg("STAGGER", 0, 7);
    apb_write(offset_of("COMMIT"), 1, 4'hF, err);
    for (int n = 0; n < 60; n++) begin
      int i = $urandom_range(rows.size() - 1);
      if (rows[i].access != "RW") continue;
      apb_write(rows[i].offset, $urandom(), 4'hF, err);
      if (!err) fail($sformatf("%s written while pending", rows[i].name));
      else refused++;
      apb_read(rows[i].offset, data, err);
      if (err || data !== model[rows[i].offset])
        fail($sformatf("%s changed while pending", rows[i].name));
    end
    apb_write(offset_of("COMMIT"), 1, 4'hF, err);
    if (!err) fail("COMMIT accepted while pending");
    @(posedge clk iff commit_applied);
    snapshot_new = model;
    set_reg("STAGGER", 0, 1);
    commit_and_follow(code, "shadow_frozen restore");
    result("shadow_frozen", $sformatf("%0d writes refused while pending", refused));
  endtask

  task automatic case_locks();
    logic [31:0] data;
    logic err;
    logic [31:0] lock_value = 0;
    string protected_names[5] = '{
        "PL1_LIMIT",
        "PL2_LIMIT",
        "RESERVE",
        "RAIL_CURRENT_LIMIT",
        "THERMAL_LIMIT"
    };
    string lock_fields[5] = '{
        "LOCK_PL1_LIMIT",
        "LOCK_PL2_LIMIT",
        "LOCK_RESERVE",
        "LOCK_RAIL_CURRENT_LIMIT",
        "LOCK_THERMAL"
    };
    logic [31:0] protected_values[5] = '{32'h80000, 32'h80001, 32'h00102, 32'h0F00, 32'h5A0};
    int unsigned code;

    // Strobe of byte 0 is needed
    apb_write(offset_of("LOCK"), '1, 4'hE, err);
    expect_read(offset_of("LOCK"), 0, "LOCK without strobe");

    for (int b = 0; b < 5; b++) begin
      set_reg(protected_names[b], 0, protected_values[b]);
      apb_write(offset_of("LOCK"), field_mask[lock_fields[b]], 4'hF, err);
      if (err) fail("LOCK write refused");
      lock_value |= field_mask[lock_fields[b]];
      expect_read(offset_of("LOCK"), lock_value, "LOCK bits");
      apb_write(offset_of(protected_names[b]), 32'h55, 4'hF, err);
      if (!err) fail($sformatf("%s written while locked", protected_names[b]));
      expect_read(offset_of(protected_names[b]), protected_values[b], "locked register");
      if (b == 3) begin
        for (int r = 1; r < NUM_RAILS; r++) begin
          apb_write(offset_of("RAIL_CURRENT_LIMIT", r), 32'h55, 4'hF, err);
          if (!err) fail($sformatf("RAIL_CURRENT_LIMIT[%0d] written while locked", r));
        end
      end
      if (b == 4) begin
        apb_write(offset_of("CRITICAL_LIMIT"), 32'h55, 4'hF, err);
        if (!err) fail("CRITICAL_LIMIT written while locked");
      end
    end

    // Zeros never clear a lock, and unlocked neighbours stay writable
    apb_write(offset_of("LOCK"), 0, 4'hF, err);
    expect_read(offset_of("LOCK"), lock_value, "LOCK after writing zeros");
    set_reg("PL1_SHIFT", 0, 9);
    set_reg("THERMAL_MARGIN", 0, 12'h060);

    // A commit still applies with locked values in the set
    set_reg("PL1_SHIFT", 0, 7);
    commit_and_follow(code, "commit with locks");
    result("locks", "five lock bits, protected registers refused, zeros ignored");
  endtask

  // CASES: SEQUENCER
  // Returns one cycle after a boundary, so new delays wait for the next one
  task automatic wait_windows(input int unsigned count);
    repeat (count) @(posedge clk iff seq.t0);
    @(posedge clk);
  endtask

  task automatic case_seq_chain();
    int unsigned errors_before = seq_errors;
    int unsigned windows_before = seq_windows;
    int unsigned worst[NUM_STAGES] = '{90, 16, 12, 200, 36, 72};

    // Spacing of every boundary seen so far
    for (int i = 1; i < t0_cycles.size(); i++) begin
      if (t0_cycles[i] - t0_cycles[i-1] < 512) fail("boundaries closer than 512 cycles");
    end
    foreach (pre_t0_cycles[i]) begin
      bit found = 0;
      foreach (t0_cycles[j]) if (t0_cycles[j] == pre_t0_cycles[i] + PRE_T0_LEAD) found = 1;
      if (!found) fail($sformatf("pre_t0 at %0d has no boundary 8 cycles later", pre_t0_cycles[i]));
    end

    // Random delays within the worst cases, thermal either side of E
    for (int w = 0; w < 12; w++) begin
      for (int s = 0; s < NUM_STAGES; s++) next_stage_delay[s] = $urandom_range(worst[s], 1);
      next_thermal_delay = $urandom_range(worst[0] + 5, 1);
      if (next_thermal_delay > 96) next_thermal_delay = 96;
      wait_windows(1);
    end
    next_stage_delay   = '{40, 10, 8, 120, 30, 50};
    next_thermal_delay = 20;
    wait_windows(2);
    errors += seq_errors - errors_before;
    if (seq_windows - windows_before < 12) fail("too few windows compared");
    result("seq_chain", $sformatf(
           "%0d windows compared with the sequence model", seq_windows - windows_before));
  endtask

  task automatic case_seq_watchdog();
    int unsigned errors_before = seq_errors;
    int unsigned aborts_before = seq_aborts_checked;
    for (int s = 0; s < NUM_STAGES; s++) begin
      next_stage_delay = '{40, 10, 8, 120, 30, 50};
      next_stage_delay[s] = model_wd[s] + 1 + $urandom_range(20);
      wait_windows(1);
    end
    next_stage_delay   = '{40, 10, 8, 120, 30, 50};
    next_thermal_delay = model_wd[0] + 1;
    wait_windows(1);
    next_thermal_delay = 20;
    // The limit itself is still in time
    next_stage_delay[STAGE_ALLOCATE] = model_wd[STAGE_ALLOCATE];
    wait_windows(1);
    next_stage_delay = '{40, 10, 8, 120, 30, 50};
    wait_windows(2);
    errors += seq_errors - errors_before;
    if (seq_aborts_checked - aborts_before < 7) begin
      fail($sformatf("%0d watchdog aborts compared, 7 expected", seq_aborts_checked - aborts_before
           ));
    end
    result("seq_watchdog", $sformatf(
           "%0d aborts compared, one per stage and thermal late", seq_aborts_checked - aborts_before
           ));
  endtask

  task automatic case_seq_boundary();
    int unsigned errors_before = seq_errors;
    int unsigned boundary_before = seq_boundary_aborts;
    int unsigned code;
    for (int s = 0; s < NUM_STAGES; s++) set_reg("WD_LIMIT", s, 511);
    commit_and_follow(code, "limits to 511");

    // R ends in the last cycle, then one cycle late, then X ends in the last cycle
    next_stage_delay = '{90, 16, 12, 300, 36, 51};
    wait_windows(1);
    next_stage_delay = '{90, 16, 12, 300, 36, 52};
    wait_windows(1);
    next_stage_delay = '{90, 16, 12, 300, 88, 10};
    wait_windows(1);
    next_stage_delay = '{90, 16, 12, 380, 36, 72};
    wait_windows(1);
    next_stage_delay   = '{400, 16, 12, 200, 36, 72};
    next_thermal_delay = 500;
    wait_windows(1);
    next_stage_delay   = '{40, 10, 8, 120, 30, 50};
    next_thermal_delay = 20;
    wait_windows(2);
    restore_shadows();
    commit_and_follow(code, "limits restored");
    errors += seq_errors - errors_before;
    if (seq_boundary_aborts - boundary_before < 4) begin
      fail($sformatf(
           "%0d boundary aborts compared, 4 expected", seq_boundary_aborts - boundary_before));
    end
    result("seq_boundary", $sformatf(
           "%0d boundary aborts compared", seq_boundary_aborts - boundary_before));
  endtask

  // CASES: RESET AND RANDOM TRAFFIC
  task automatic case_random_traffic();
    logic        [31:0] data;
    logic               err;
    logic        [31:0] lock_now;
    logic        [31:0] commit_status;
    int unsigned        transfers = 0;

    apb_read(offset_of("COMMIT_STATUS"), commit_status, err);
    apb_read(offset_of("LOCK"), lock_now, err);
    randomize_status();
    u_apb.idle_max = 3;
    for (int n = 0; n < 3000; n++) begin
      int unsigned        pick = $urandom_range(99);
      bit                 write = $urandom_range(1);
      logic        [31:0] wdata = $urandom();
      logic        [ 3:0] strb = 4'($urandom());
      logic        [15:0] addr;
      logic        [31:0] expected_data = 0;
      bit                 expected_err = 0;
      int                 i = $urandom_range(rows.size() - 1);
      if (pick < 80) begin
        addr = rows[i].offset;
        if (rows[i].access == "WO" || rows[i].access == "W1S") continue;
        if (rows[i].access == "RW") begin
          bit locked = 0;
          if (lock_now[0] && rows[i].name == "PL1_LIMIT") locked = 1;
          if (lock_now[1] && rows[i].name == "PL2_LIMIT") locked = 1;
          if (lock_now[2] && rows[i].name == "RESERVE") locked = 1;
          if (lock_now[3] && rows[i].name == "RAIL_CURRENT_LIMIT") locked = 1;
          if (lock_now[4] && (rows[i].name == "THERMAL_LIMIT" || rows[i].name == "CRITICAL_LIMIT"))
            locked = 1;
          if (write) begin
            expected_err = locked;
            if (!locked) begin
              logic [31:0] merged = model[addr];
              for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = wdata[8*b+:8];
              model[addr] = merged & rows[i].mask;
            end
          end else begin
            expected_data = model[addr];
          end
        end else if (rows[i].access == "RO") begin
          expected_err  = write;
          expected_data = (rows[i].name == "COMMIT_STATUS") ? commit_status : rows[i].reset;
        end else begin
          expected_err  = write;
          expected_data = status_word(rows[i].name, rows[i].index);
        end
      end else if (pick < 90) begin
        addr = 16'h1000 + 16'($urandom_range(16'h0FFF));
        monitor_delay = $urandom_range(4);
        expected_err = addr[11];
        expected_data = expected_err ? 0 : {16'hC0DE, addr};
      end else begin
        addr = 16'($urandom());
        if (addr < 16'h1000 && row_at.exists({addr[15:2], 2'b00})) continue;
        if (addr >= 16'h1000 && addr < 16'h2000) continue;
        expected_err = 1;
      end
      if (write) begin
        apb_write(addr, wdata, strb, err);
        if (err !== expected_err) fail($sformatf("write %04h err %0b", addr, err));
      end else begin
        apb_read(addr, data, err);
        if (err !== expected_err || data !== (expected_err ? 0 : expected_data)) begin
          fail($sformatf(
               "read %04h gave %08h err %0b, expected %08h err %0b",
               addr,
               data,
               err,
               expected_data,
               expected_err
               ));
        end
      end
      transfers++;
    end
    u_apb.idle_max = 0;
    monitor_delay  = 2;
    foreach (rows[i]) begin
      if (rows[i].access == "RW") begin
        expect_read(rows[i].offset, model[rows[i].offset], "after random traffic");
      end
    end
    result("random_traffic", $sformatf("%0d random transfers against the register model", transfers
           ));
  endtask

  task automatic case_reset_mid_traffic();
    logic        [31:0] data;
    logic               err;
    int unsigned        ready_cycles;
    int unsigned        t0_before;

    // An accepted commit and a write in flight when reset comes
    set_reg("STAGGER", 0, 9);
    apb_write(offset_of("COMMIT"), 1, 4'hF, err);
    fork
      apb_write(offset_of("DROOP_LEVEL"), 3, 4'hF, err);
    join_none
    @(posedge clk);
    rst_n <= 1'b0;
    wait fork;
    u_apb.probe(offset_of("ID"), 6, ready_cycles);
    if (ready_cycles != 0) fail($sformatf("pready high %0d cycles in reset", ready_cycles));
    if (apb_rsp.pready !== 1'b0) fail("pready in reset");
    @(posedge clk);

    // Release and access in the first cycle out of reset
    t0_before = t0_cycles.size();
    release_reset();
    model_reset();
    snapshot_new = model;
    model_interval = 512;
    model_wd = '{96, 20, 16, 200, 40, 80};
    staged_interval = 512;
    staged_wd = model_wd;
    last_reject_code = 0;
    apb_read(offset_of("ID"), data, err);
    if (err || data !== rows[row_at[offset_of("ID")]].reset) fail("first read after reset");
    if (u_apb.last_wait != 1) fail("first read after reset wait states");
    expect_read(offset_of("COMMIT_STATUS"), 0, "COMMIT_STATUS after reset");
    expect_read(offset_of("LOCK"), 0, "LOCK after reset");
    if (compare_cfg(cfg, model, "active after reset") != 0) fail("active set not at reset");
    if (compare_win(win, model, "window after reset") != 0) fail("window set not at reset");

    // First boundary one interval after release, and no commit lands
    @(posedge clk iff seq.t0);
    if (cycle != release_cycle + 1 + 512) begin
      fail($sformatf("first boundary at %0d, reset released before %0d", cycle, release_cycle + 1));
    end
    repeat (2) @(posedge clk);
    if (applied_cycles.size() > 0 && applied_cycles[$] > release_cycle)
      fail("commit survived reset");
    if (interval_count != 1)
      fail($sformatf("interval count %0d after one boundary", interval_count));
    result("reset_mid_traffic", "pready low in reset, first access after release, all state reset");
  endtask

  // MAIN
  initial begin
    if ($test$plusargs("trace_apb")) begin
      forever begin
        @(posedge clk);
        if (cycle < 20)
          $display(
              "%0d rst %b psel %b pen %b wr %b addr %h | rdy %b err %b data %h",
              cycle,
              rst_n,
              apb_req.psel,
              apb_req.penable,
              apb_req.pwrite,
              apb_req.paddr,
              apb_rsp.pready,
              apb_rsp.pslverr,
              apb_rsp.prdata
          );
      end
    end
  end

  initial begin
    // A real falling edge, so flops from a random state clear at once
    rst_n  = 1'b1;
    status = '0;
    #0.1 rst_n = 1'b0;
    load_table();
    @(posedge clk);
    apply_reset(4);
    snapshot_new = model;
    seq_check_on = 1;

    case_header_reset("header_reset");
    case_header_constants();
    case_apb_timing();
    case_pslverr();
    case_header_mask();
    case_unique_pattern();
    case_byte_strobes();
    case_status_map();
    case_commit_apply();
    case_commit_late();
    case_commit_boundary();
    case_reject_codes();
    case_step_floor();
    case_fill_runs();
    case_shadow_frozen();
    case_seq_chain();
    case_seq_watchdog();
    case_seq_boundary();
    case_locks();
    case_random_traffic();
    case_reset_mid_traffic();
    case_header_reset("header_reset_again");

    $display("RESULT summary %s %0d passed %0d failed", failed_cases == 0 ? "PASS" : "FAIL",
             passed_cases, failed_cases);
    if (failed_cases != 0) $fatal(1, "%0d cases failed", failed_cases);
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "timeout");
  end

endmodule
