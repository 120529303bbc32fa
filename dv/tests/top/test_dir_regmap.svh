// REGISTER MAP
typedef struct {
  string       name;
  logic [15:0] addr;
  logic [31:0] mask;
  logic [31:0] reset;
  int          lock_bit;  // -1 when the register has no lock
} dir_reg_t;

localparam logic [15:0] ADDR_ID = 16'h0000;
localparam logic [15:0] ADDR_VERSION = 16'h0004;
localparam logic [15:0] ADDR_COMMIT = 16'h0008;
localparam logic [15:0] ADDR_COMMIT_STATUS = 16'h000C;
localparam logic [15:0] ADDR_LOCK = 16'h0010;

localparam logic [15:0] ADDR_INTERVAL = 16'h0100;
localparam logic [15:0] ADDR_WD_LIMIT = 16'h0104;
localparam logic [15:0] ADDR_DROOP_TH1 = 16'h011C;
localparam logic [15:0] ADDR_DROOP_TH2 = 16'h0120;
localparam logic [15:0] ADDR_DROOP_HYST1 = 16'h0124;
localparam logic [15:0] ADDR_DROOP_HYST2 = 16'h0128;
localparam logic [15:0] ADDR_DROOP_HOLD = 16'h012C;
localparam logic [15:0] ADDR_DROOP_LEVEL = 16'h0130;
localparam logic [15:0] ADDR_CODE_VALID_MIN = 16'h0134;
localparam logic [15:0] ADDR_CODE_VALID_MAX = 16'h0138;
localparam logic [15:0] ADDR_FAULT_TIME = 16'h013C;
localparam logic [15:0] ADDR_EST_OFFSET = 16'h014C;
localparam logic [15:0] ADDR_RATE_SCALE = 16'h0210;
localparam logic [15:0] ADDR_ISSUE_EVENT = 16'h0214;
localparam logic [15:0] ADDR_CAL_GAIN_MIN = 16'h036C;
localparam logic [15:0] ADDR_CAL_GAIN_MAX = 16'h0370;
localparam logic [15:0] ADDR_PL1_LIMIT = 16'h0380;
localparam logic [15:0] ADDR_PL2_LIMIT = 16'h0384;
localparam logic [15:0] ADDR_RESERVE = 16'h0388;
localparam logic [15:0] ADDR_RAIL_CURRENT_LIMIT = 16'h03A4;
localparam logic [15:0] ADDR_TEMP_VALID_MIN = 16'h0474;
localparam logic [15:0] ADDR_TEMP_VALID_MAX = 16'h0478;
localparam logic [15:0] ADDR_THERMAL_LIMIT = 16'h0480;
localparam logic [15:0] ADDR_THERMAL_MARGIN = 16'h0484;
localparam logic [15:0] ADDR_CRITICAL_LIMIT = 16'h0488;
localparam logic [15:0] ADDR_EMERGENCY_LEVEL = 16'h0498;
localparam logic [15:0] ADDR_CORE_PART = 16'h049C;
localparam logic [15:0] ADDR_PART_ENABLE = 16'h051C;
localparam logic [15:0] ADDR_PART_MIN = 16'h0540;
localparam logic [15:0] ADDR_PART_CAP = 16'h0560;
localparam logic [15:0] ADDR_RAMP_STEP = 16'h05A0;
localparam logic [15:0] ADDR_RAMP_HEADROOM = 16'h05A4;
localparam logic [15:0] ADDR_STAGGER = 16'h05AC;

localparam logic [15:0] ADDR_CORE_LEVEL = 16'h0800;
localparam logic [15:0] ADDR_CORE_ISSUED = 16'h0A00;
localparam logic [15:0] ADDR_FLAGS = 16'h0B20;
localparam logic [15:0] ADDR_INTERVAL_COUNT = 16'h0B24;
localparam logic [15:0] ADDR_STAGE_CYCLES = 16'h0B40;

localparam logic [31:0] ID_VALUE = 32'h4852_5450;
localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

localparam int unsigned STATUS_PENDING = 0;
localparam int unsigned STATUS_ACCEPTED = 1;
localparam int unsigned STATUS_REJECTED = 8;
localparam int unsigned STATUS_APPLIED = 9;

dir_reg_t dir_regs[$];

function automatic void dir_add(string name, logic [15:0] addr, int unsigned count,
                                int unsigned bits, logic [31:0] reset, int lock_bit = -1);
  for (int unsigned i = 0; i < count; i++) begin
    dir_reg_t entry;
    entry.name = (count > 1) ? $sformatf("%s[%0d]", name, i) : name;
    entry.addr = addr + 16'(4 * i);
    entry.mask = (bits >= 32) ? '1 : ((32'd1 << bits) - 1);
    entry.reset = reset;
    entry.lock_bit = lock_bit;
    dir_regs.push_back(entry);
  end
endfunction

// Shadow registers with their reset values, in address order
function automatic void dir_build_regmap();
  int unsigned wd_reset[6] = '{96, 20, 16, 200, 40, 80};
  // Event powers of the nominal die in tenths of a watt
  int unsigned blame_reset[16] = '{11, 3, 6, 5, 9, 9, 9, 9, 2, 7, 13, 8, 6, 10, 3, 1};

  dir_regs.delete();
  dir_add("INTERVAL", 16'h0100, 1, 16, 512);
  for (int unsigned stage = 0; stage < 6; stage++) begin
    dir_add($sformatf("WD_LIMIT[%0d]", stage), 16'h0104 + 16'(4 * stage), 1, 9, wd_reset[stage]);
  end
  dir_add("DROOP_TH1", 16'h011C, 1, 8, 96);
  dir_add("DROOP_TH2", 16'h0120, 1, 8, 64);
  dir_add("DROOP_HYST1", 16'h0124, 1, 8, 8);
  dir_add("DROOP_HYST2", 16'h0128, 1, 8, 8);
  dir_add("DROOP_HOLD", 16'h012C, 1, 8, 255);
  dir_add("DROOP_LEVEL", 16'h0130, 1, 4, 8);
  dir_add("CODE_VALID_MIN", 16'h0134, 1, 8, 16);
  dir_add("CODE_VALID_MAX", 16'h0138, 1, 8, 250);
  dir_add("FAULT_TIME", 16'h013C, 1, 16, 1024);
  dir_add("STUCK_TIME", 16'h0140, 1, 16, 4096);
  dir_add("FAULT_CLEAR_TIME", 16'h0144, 1, 16, 1024);
  dir_add("FAULT_LEVEL", 16'h0148, 1, 4, 12);
  dir_add("EST_OFFSET", 16'h014C, 16, 18, 0);
  dir_add("EST_SCALE", 16'h018C, 16, 24, 0);
  dir_add("EST_WEIGHT", 16'h01CC, 16, 16, 0);
  dir_add("EST_BIAS", 16'h020C, 1, 24, 0);
  dir_add("RATE_SCALE", 16'h0210, 1, 16, 10923);
  dir_add("ISSUE_EVENT", 16'h0214, 1, 4, 0);
  dir_add("CAP_TOL_SHIFT", 16'h0218, 1, 3, 3);
  for (int unsigned event_index = 0; event_index < 16; event_index++) begin
    dir_add($sformatf("BLAME_WEIGHT[%0d]", event_index), 16'h021C + 16'(4 * event_index), 1, 4,
            blame_reset[event_index]);
  end
  dir_add("LEAK_TABLE", 16'h025C, 64, 20, 0);
  dir_add("LEAK_V_BASE", 16'h035C, 1, 12, 0);
  dir_add("LEAK_V_SHIFT", 16'h0360, 1, 4, 8);
  dir_add("LEAK_T_BASE", 16'h0364, 1, 12, 0);
  dir_add("LEAK_T_SHIFT", 16'h0368, 1, 4, 8);
  dir_add("CAL_GAIN_MIN", 16'h036C, 1, 16, 32'h2000);
  dir_add("CAL_GAIN_MAX", 16'h0370, 1, 16, 32'h8000);
  dir_add("CAL_GAIN_STEP", 16'h0374, 1, 16, 32'h0040);
  dir_add("CAL_OFFSET_MAX", 16'h0378, 1, 20, 32'h01000);
  dir_add("CAL_OFFSET_STEP", 16'h037C, 1, 20, 32'h00010);
  dir_add("PL1_LIMIT", 16'h0380, 1, 20, 32'hFFFFF, 0);
  dir_add("PL2_LIMIT", 16'h0384, 1, 20, 32'hFFFFF, 1);
  dir_add("RESERVE", 16'h0388, 1, 20, 0, 2);
  dir_add("PL1_SHIFT", 16'h038C, 1, 4, 8);
  dir_add("PL2_SHIFT", 16'h0390, 1, 4, 5);
  dir_add("PL1_KP", 16'h0394, 1, 16, 32'h0000);
  dir_add("PL1_KI", 16'h0398, 1, 16, 32'h0400);
  dir_add("PL2_KP", 16'h039C, 1, 16, 32'h0000);
  dir_add("PL2_KI", 16'h03A0, 1, 16, 32'h0400);
  dir_add("RAIL_CURRENT_LIMIT", 16'h03A4, 4, 16, 8000, 3);
  dir_add("RAIL_KP", 16'h03B4, 1, 16, 32'h0100);
  dir_add("RAIL_KI", 16'h03B8, 1, 16, 32'h0080);
  dir_add("RAIL_BUDGET_MAX", 16'h03BC, 1, 20, 27203);
  dir_add("TRIP_LEVEL", 16'h03C0, 1, 4, 10);
  dir_add("TRIP_STEP", 16'h03C4, 1, 4, 2);
  dir_add("DROPOUT_TIMEOUT", 16'h03C8, 1, 8, 192);
  for (int unsigned sensor = 0; sensor < 40; sensor++) begin
    dir_add($sformatf("SENSOR_HOTSPOT[%0d]", sensor), 16'h03CC + 16'(4 * sensor), 1, 3, sensor / 5);
  end
  dir_add("SENSOR_ENABLE[0]", 16'h046C, 1, 32, 32'hFFFF_FFFF);
  dir_add("SENSOR_ENABLE[1]", 16'h0470, 1, 8, 32'hFF);
  dir_add("TEMP_VALID_MIN", 16'h0474, 1, 12, 32'h010);
  dir_add("TEMP_VALID_MAX", 16'h0478, 1, 12, 32'hFF0);
  dir_add("TEMP_STALE_TIME", 16'h047C, 1, 16, 4096);
  dir_add("THERMAL_LIMIT", 16'h0480, 1, 12, 32'h5F0, 4);
  dir_add("THERMAL_MARGIN", 16'h0484, 1, 12, 32'h050);
  dir_add("CRITICAL_LIMIT", 16'h0488, 1, 12, 32'h6E0, 4);
  dir_add("THERMAL_KP", 16'h048C, 1, 16, 32'h0400);
  dir_add("THERMAL_KI", 16'h0490, 1, 16, 32'h0100);
  dir_add("HOTSPOT_SAFE_LEVEL", 16'h0494, 1, 4, 8);
  dir_add("EMERGENCY_LEVEL", 16'h0498, 1, 4, 15);
  dir_add("CORE_PART", 16'h049C, 32, 3, 0);
  dir_add("PART_ENABLE", 16'h051C, 1, 8, 32'h01);
  dir_add("PART_WEIGHT", 16'h0520, 8, 8, 16);
  dir_add("PART_MIN", 16'h0540, 8, 20, 0);
  dir_add("PART_CAP", 16'h0560, 8, 20, 32'hFFFFF);
  dir_add("PART_ALLOWANCE", 16'h0580, 8, 8, 128);
  dir_add("RAMP_STEP", 16'h05A0, 1, 10, 128);
  dir_add("RAMP_HEADROOM", 16'h05A4, 1, 4, 1);
  dir_add("CORE_RATE_LIMIT", 16'h05A8, 1, 4, 4);
  dir_add("STAGGER", 16'h05AC, 1, 8, 1);
  dir_add("BLAME_COUNT", 16'h05B0, 1, 4, 4);
  dir_add("BLAME_INTERVALS", 16'h05B4, 1, 4, 8);
  dir_add("PENALTY_SHIFT", 16'h05B8, 1, 2, 1);
  dir_add("PENALTY_INTERVALS", 16'h05BC, 1, 8, 16);
  dir_add("PSTATE_TARGET", 16'h05C0, 32, 3, 0);
  dir_add("PSTATE_LEVEL", 16'h0640, 1, 4, 12);
  dir_add("PSTATE_DOWN_INTERVALS", 16'h0644, 1, 4, 4);
  dir_add("PSTATE_UP_INTERVALS", 16'h0648, 1, 4, 4);
  dir_add("PSTATE_TIMEOUT", 16'h064C, 1, 16, 1024);
  dir_add("RAIL_MARGIN", 16'h0650, 1, 16, 800);
  dir_add("RAIL_NOMINAL_VOLTAGE", 16'h0654, 1, 12, 32'h6CD);
  dir_add("RAIL_MODEL_A", REG_RAIL_MODEL_A, 1, 16, 662);
  dir_add("RAIL_MODEL_B", REG_RAIL_MODEL_B, 1, 16, 3953);
  dir_add("RAIL_AHEAD_A", REG_RAIL_AHEAD_A, 1, 16, 32'h2965);
  dir_add("RAIL_AHEAD_B", REG_RAIL_AHEAD_B, 1, 16, 32'h3DC4);
  dir_add("RAIL_AHEAD_SHIFT", REG_RAIL_AHEAD_SHIFT, 1, 2, 2);
  dir_add("RAIL_LOAD_GAIN", REG_RAIL_LOAD_GAIN, 1, 16, 1928);
  dir_add("RAIL_LOAD_OFFSET", REG_RAIL_LOAD_OFFSET, 1, 16, 361);
  dir_add("RAIL_CORRECT_SHIFT", REG_RAIL_CORRECT_SHIFT, 1, 3, 0);
  dir_add("RAIL_BIAS_SHIFT", REG_RAIL_BIAS_SHIFT, 1, 3, 2);
  dir_add("RAIL_RISE", REG_RAIL_RISE, 1, 20, 6800);
  dir_add("CAL_SETTLE", REG_CAL_SETTLE, 1, 4, 5);
  dir_add("FILL_RUNS", REG_FILL_RUNS, 1, 4, 4);
endfunction

// Status registers, which refuse writes
typedef struct {
  string       name;
  logic [15:0] addr;
  int unsigned count;
} dir_status_t;

function automatic void dir_status_list(ref dir_status_t list[$]);
  list.delete();
  list.push_back('{"CORE_LEVEL", 16'h0800, 32});
  list.push_back('{"CORE_ESTIMATE", 16'h0880, 32});
  list.push_back('{"CORE_DEMAND", 16'h0900, 32});
  list.push_back('{"CORE_BUDGET", 16'h0980, 32});
  list.push_back('{"CORE_ISSUED", 16'h0A00, 32});
  list.push_back('{"PART_SHARE", 16'h0A80, 8});
  list.push_back('{"PACKAGE_BUDGET", 16'h0AA0, 1});
  list.push_back('{"PL1_BUDGET", 16'h0AA4, 1});
  list.push_back('{"PL2_BUDGET", 16'h0AA8, 1});
  list.push_back('{"PL1_POWER", 16'h0AAC, 1});
  list.push_back('{"PL2_POWER", 16'h0AB0, 1});
  list.push_back('{"RAIL_POWER", 16'h0AC0, 4});
  list.push_back('{"RAIL_BUDGET", 16'h0AD0, 4});
  list.push_back('{"CAL_GAIN", 16'h0AE0, 4});
  list.push_back('{"CAL_OFFSET", 16'h0AF0, 4});
  list.push_back('{"HOTSPOT_TEMP", 16'h0B00, 8});
  list.push_back('{"FLAGS", 16'h0B20, 1});
  list.push_back('{"INTERVAL_COUNT", 16'h0B24, 1});
  list.push_back('{"STAGE_CYCLES", 16'h0B40, 6});
endfunction

// APB HELPERS
task automatic dir_write(input logic [15:0] addr, input logic [31:0] data);
  logic err;
  u_apb.write(addr, data, 4'hF, err);
  test_check(err === 1'b0, $sformatf("write 0x%04h = 0x%08h: unexpected pslverr", addr, data));
  if (addr >= 16'h0100 && addr < 16'h0800) ref_cfg_write(shadow_cfg, addr, data);
endtask

task automatic dir_read(input logic [15:0] addr, output logic [31:0] data);
  logic err;
  u_apb.read(addr, data, err);
  test_check(err === 1'b0, $sformatf("read 0x%04h: unexpected pslverr", addr));
endtask

task automatic dir_expect(input logic [15:0] addr, input logic [31:0] expected, input string what);
  logic [31:0] data;
  dir_read(addr, data);
  test_check(data === expected, $sformatf(
             "%s (0x%04h): read 0x%08h, expected 0x%08h", what, addr, data, expected));
endtask

task automatic dir_write_refused(input logic [15:0] addr, input logic [31:0] data,
                                 input string what);
  logic err;
  u_apb.write(addr, data, 4'hF, err);
  test_check(err === 1'b1, $sformatf("%s: write 0x%04h not refused with pslverr", what, addr));
endtask

// COMMIT HELPERS
task automatic dir_commit_status(output logic [31:0] status);
  dir_read(ADDR_COMMIT_STATUS, status);
endtask

// Requests a commit and waits until the check has decided it. Returns the
// status read once pending has cleared or the commit waits for a boundary.
task automatic dir_commit_and_check(output logic [31:0] status, input int unsigned limit = 2000);
  int unsigned polls = 0;
  dir_write(ADDR_COMMIT, 32'h1);
  forever begin
    dir_commit_status(status);
    if (!status[STATUS_PENDING] || status[STATUS_ACCEPTED]) break;
    polls++;
    if (polls > limit) begin
      test_fail("commit check never finished");
      break;
    end
  end
endtask

// Waits until the pending commit has left the pending state
task automatic dir_commit_settle(output logic [31:0] status, input int unsigned limit = 4000);
  int unsigned polls = 0;
  forever begin
    dir_commit_status(status);
    if (!status[STATUS_PENDING]) break;
    polls++;
    if (polls > limit) begin
      test_fail("commit still pending after the poll limit");
      break;
    end
  end
endtask

task automatic dir_interval_count(output logic [31:0] count);
  dir_read(ADDR_INTERVAL_COUNT, count);
endtask

// Polls INTERVAL_COUNT back to back until it moves. The boundary lies
// between the start of the previous poll and the end of the last one, and
// the cycle counter at both ends is returned.
task automatic dir_find_boundary(output longint earliest, output longint latest);
  logic [31:0] first;
  logic [31:0] now;
  longint poll_start;
  longint previous_start;
  longint started = cycle;

  dir_interval_count(first);
  previous_start = cycle;
  forever begin
    poll_start = cycle;
    dir_interval_count(now);
    if (now != first) break;
    previous_start = poll_start;
    if (cycle - started > 140000) begin
      test_fail("INTERVAL_COUNT did not move");
      break;
    end
  end
  earliest = previous_start;
  latest   = cycle;
endtask
