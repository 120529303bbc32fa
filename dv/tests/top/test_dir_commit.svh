// COMMIT CASES
typedef struct {
  string       name;
  logic [15:0] addr[$];
  logic [31:0] data[$];
  int unsigned code;     // 0 when the commit must be accepted
} dir_commit_case_t;

function automatic dir_commit_case_t dir_case(string name, int unsigned code, logic [15:0] addr[$],
                                              logic [31:0] data[$]);
  dir_commit_case_t entry;
  entry.name = name;
  entry.code = code;
  entry.addr = addr;
  entry.data = data;
  return entry;
endfunction

function automatic void dir_commit_cases(ref dir_commit_case_t cases[$]);
  logic [15:0] all_min[$];
  logic [31:0] all_min_data[$];
  int unsigned wd_worst[6] = '{90, 16, 12, 200, 36, 72};

  cases.delete();

  // Limits and reserve
  cases.push_back(dir_case(
                  "reserve at PL1", 2, '{ADDR_PL1_LIMIT, ADDR_RESERVE}, '{32'h1000, 32'h1000}));
  cases.push_back(dir_case(
                  "reserve above PL2", 2, '{ADDR_PL2_LIMIT, ADDR_RESERVE}, '{32'h800, 32'h900}));
  cases.push_back(dir_case(
                  "reserve before minimum sum",
                  2,
                  '{ADDR_PL1_LIMIT, ADDR_RESERVE, ADDR_PART_MIN},
                  '{32'h1000, 32'h1000, 32'h10}
                  ));
  cases.push_back(dir_case(
                  "minimums over PL1 less reserve",
                  1,
                  '{
                      ADDR_PL1_LIMIT,
                      ADDR_RESERVE,
                      ADDR_PART_ENABLE,
                      ADDR_PART_MIN,
                      ADDR_PART_MIN + 4
                  },
                  '{32'h10000, 32'h100, 32'h03, 32'h8000, 32'h7F01}
                  ));
  cases.push_back(dir_case(
                  "minimum over PL2", 1, '{ADDR_PL2_LIMIT, ADDR_PART_MIN}, '{32'h9000, 32'h9001}));
  for (int part = 0; part < 8; part++) begin
    all_min.push_back(ADDR_PART_MIN + 16'(4 * part));
    all_min_data.push_back(32'h40000);
  end
  all_min.push_back(ADDR_PART_ENABLE);
  all_min_data.push_back(32'hFF);
  cases.push_back(dir_case("minimum sum past 20 bits", 1, all_min, all_min_data));

  // Field ranges, one code each
  cases.push_back(dir_case("interval 511", 3, '{ADDR_INTERVAL}, '{32'd511}));
  cases.push_back(dir_case("interval 0", 3, '{ADDR_INTERVAL}, '{32'd0}));
  cases.push_back(dir_case("threshold 2 equal to threshold 1", 4, '{ADDR_DROOP_TH2}, '{32'd96}));
  cases.push_back(dir_case("threshold 2 above threshold 1", 4, '{ADDR_DROOP_TH2}, '{32'd200}));
  cases.push_back(dir_case("hold 7", 5, '{ADDR_DROOP_HOLD}, '{32'd7}));
  cases.push_back(dir_case("hold 0", 5, '{ADDR_DROOP_HOLD}, '{32'd0}));
  cases.push_back(dir_case(
                  "minimum above cap", 6, '{ADDR_PART_MIN, ADDR_PART_CAP}, '{32'h200, 32'h1FF}));
  cases.push_back(dir_case("fault time equal to hold", 7, '{ADDR_FAULT_TIME}, '{32'd255}));
  cases.push_back(
      dir_case("fault time below hold", 7, '{ADDR_DROOP_HOLD, ADDR_FAULT_TIME}, '{32'd100, 32'd60}
      ));
  cases.push_back(
      dir_case(
      "step below 32 x (headroom + 1 + B)", 8, '{ADDR_RAMP_HEADROOM, ADDR_RAMP_STEP}, '{32'd3, 32'd127}
      ));
  cases.push_back(
      dir_case("step with headroom 15", 8, '{ADDR_RAMP_HEADROOM, ADDR_RAMP_STEP}, '{32'd15, 32'd511}
      ));
  for (int stage = 0; stage < 6; stage++) begin
    cases.push_back(dir_case(
                    $sformatf(
                        "watchdog limit of stage %0d below worst case", stage
                    ),
                    9,
                    '{ADDR_WD_LIMIT + 16'(4 * stage)},
                    '{32'(wd_worst[stage] - 1)}
                    ));
  end
  cases.push_back(dir_case("code range inverted", 10, '{ADDR_CODE_VALID_MIN}, '{32'd251}));
  cases.push_back(dir_case("temperature range inverted", 10, '{ADDR_TEMP_VALID_MIN}, '{32'hFF1}));
  cases.push_back(dir_case("gain range inverted", 10, '{ADDR_CAL_GAIN_MIN}, '{32'h8001}));

  // Two faults at once report the first in the specified order
  cases.push_back(
      dir_case("interval and threshold", 3, '{ADDR_INTERVAL, ADDR_DROOP_TH2}, '{32'd100, 32'd96}));
  cases.push_back(dir_case("hold and step", 5, '{ADDR_DROOP_HOLD, ADDR_RAMP_STEP}, '{32'd7, 32'd10}
                  ));
  cases.push_back(
      dir_case("watchdog and range", 9, '{ADDR_WD_LIMIT, ADDR_CODE_VALID_MIN}, '{32'd10, 32'd251}));
  cases.push_back(
      dir_case("threshold and range", 4, '{ADDR_DROOP_TH2, ADDR_CAL_GAIN_MIN}, '{32'd97, 32'h9000}
      ));

  // Values exactly at each limit pass
  cases.push_back(dir_case(
                  "every field at its limit",
                  0,
                  '{
                      ADDR_DROOP_HOLD,
                      ADDR_FAULT_TIME,
                      ADDR_RAMP_STEP,
                      ADDR_DROOP_TH2,
                      ADDR_PL1_LIMIT,
                      ADDR_RESERVE,
                      ADDR_PART_ENABLE,
                      ADDR_PART_MIN,
                      ADDR_PART_MIN + 4,
                      ADDR_PART_MIN + 20,
                      ADDR_PART_CAP + 20,
                      ADDR_CAL_GAIN_MIN,
                      ADDR_CAL_GAIN_MAX,
                      ADDR_WD_LIMIT,
                      ADDR_WD_LIMIT + 4,
                      ADDR_WD_LIMIT + 8,
                      ADDR_WD_LIMIT + 12,
                      ADDR_WD_LIMIT + 16,
                      ADDR_WD_LIMIT + 20
                  },
                  '{
                      32'd8,
                      32'd9,
                      32'd128,
                      32'd95,
                      32'h10000,
                      32'h100,
                      32'h03,
                      32'h8000,
                      32'h7F00,
                      32'h300,
                      32'h100,
                      32'h4000,
                      32'h4000,
                      32'd90,
                      32'd16,
                      32'd12,
                      32'd200,
                      32'd36,
                      32'd72
                  }
                  ));
endfunction

// Counts the boundaries that pass over a number of cycles
task automatic dir_count_boundaries(input int unsigned cycles, output int unsigned boundaries);
  logic [31:0] first;
  logic [31:0] last;
  dir_interval_count(first);
  wait_cycles(cycles);
  dir_interval_count(last);
  boundaries = last - first;
endtask

// Puts back the shadow value of every register a case touched
task automatic dir_restore(input dir_commit_case_t entry);
  foreach (entry.addr[index]) begin
    foreach (dir_regs[reg_index]) begin
      if (dir_regs[reg_index].addr == entry.addr[index]) begin
        logic [31:0] value = dir_regs[reg_index].reset;
        if (entry.addr[index] == ADDR_INTERVAL) value = 32'd1024;
        dir_write(entry.addr[index], value);
      end
    end
  end
endtask

// Reads a register with its setup phase in a given cycle after reset. The
// cycles count from the testbench's cycle 0, two edges after rst_ni rises.
task automatic dir_read_at(input longint setup_cycle, input logic [15:0] addr,
                           output logic [31:0] data);
  read_at(cycle0 + setup_cycle, addr, data);
endtask

// Writes COMMIT with its first access cycle in a given cycle after reset
task automatic dir_commit_at(input longint access_cycle);
  write_at(cycle0 + access_cycle - 1, ADDR_COMMIT, 32'h1);
endtask

// Boundaries at multiples of 512 from cycle 0, INTERVAL_COUNT from T + 1,
// and the cycles of the commit check. A read holds the port for three
// cycles, so the reads on either side of a boundary use different
// boundaries and the last pending cycle and the result different commits.
task automatic dir_commit_timing();
  longint      count_setup[5] = '{511, 1024, 1537, 2048, 2561};
  logic [31:0] count_expected[5] = '{0, 1, 3, 3, 5};
  logic [31:0] data;
  longint      boundary;

  foreach (count_setup[index]) begin
    dir_read_at(count_setup[index], ADDR_INTERVAL_COUNT, data);
    test_check(data == count_expected[index], $sformatf(
               "INTERVAL_COUNT %0d read in cycle %0d, expected %0d",
               data,
               count_setup[index],
               count_expected[index]
               ));
  end

  // Rejected: pending from w + 1, the result in w + REF_COMMIT_RESULT
  dir_write(ADDR_DROOP_HOLD, 32'd7);
  dir_commit_at(2700);
  dir_read(ADDR_COMMIT_STATUS, data);
  test_check(data[STATUS_PENDING] == 1'b1, $sformatf("COMMIT_STATUS 0x%08h in w + 1", data));
  dir_read_at(2700 + REF_COMMIT_RESULT - 1, ADDR_COMMIT_STATUS, data);
  test_check(data[STATUS_PENDING] == 1'b1, $sformatf(
             "COMMIT_STATUS 0x%08h in w + %0d", data, REF_COMMIT_RESULT - 1));
  dir_commit_at(2800);
  dir_read_at(2800 + REF_COMMIT_RESULT, ADDR_COMMIT_STATUS, data);
  test_check(data[STATUS_PENDING] == 1'b0 && data[STATUS_REJECTED] && data[7:4] == 4'd5, $sformatf(
             "COMMIT_STATUS 0x%08h in w + %0d after a hold of 7", data, REF_COMMIT_RESULT));
  dir_write(ADDR_DROOP_HOLD, 32'd255);

  // Accepted with the check ending in the boundary cycle: applied there
  boundary = 6 * INTERVAL_MIN;
  dir_commit_at(boundary - REF_COMMIT_RESULT);
  dir_read_at(boundary, ADDR_COMMIT_STATUS, data);
  test_check(data[STATUS_PENDING] && data[STATUS_ACCEPTED] && !data[STATUS_APPLIED], $sformatf(
             "COMMIT_STATUS 0x%08h in the boundary cycle, commit written at T - %0d", data,
             REF_COMMIT_RESULT));
  boundary = 7 * INTERVAL_MIN;
  dir_commit_at(boundary - REF_COMMIT_RESULT);
  dir_read_at(boundary + 1, ADDR_COMMIT_STATUS, data);
  test_check(!data[STATUS_PENDING] && !data[STATUS_ACCEPTED] && data[STATUS_APPLIED], $sformatf(
             "COMMIT_STATUS 0x%08h in T + 1, commit written at T - %0d", data, REF_COMMIT_RESULT));

  // A boundary inside the check leaves the commit for the next one
  for (int late = 1; late < REF_COMMIT_RESULT; late++) begin
    boundary = (7 + 2 * late) * INTERVAL_MIN;
    dir_commit_at(boundary - late);
    dir_read_at(boundary + 1, ADDR_COMMIT_STATUS, data);
    test_check(data[STATUS_PENDING] && !data[STATUS_REJECTED], $sformatf(
               "COMMIT_STATUS 0x%08h after boundary w + %0d, expected still pending", data, late));
    dir_read_at(boundary + INTERVAL_MIN + 1, ADDR_COMMIT_STATUS, data);
    test_check(!data[STATUS_PENDING] && data[STATUS_APPLIED], $sformatf(
               "COMMIT_STATUS 0x%08h one interval after boundary w + %0d", data, late));
  end
endtask

task automatic test_dir_commit();
  dir_commit_case_t cases[$];
  logic [31:0] status;
  logic [31:0] count_at_commit;
  logic [31:0] count;
  int unsigned boundaries;
  int unsigned last_code = 0;

  dir_build_regmap();
  dir_commit_cases(cases);
  dir_reset(8);
  measure("dir_cycle0_after_cycle0", real'(dir_cycle0 - cycle0), "cycles");
  u_apb.idle_max = 0;
  dir_commit_timing();
  last_code = 5;  // the hold of 7 rejected in the timing cases

  // Boundaries every 512 cycles from reset
  dir_count_boundaries(2048, boundaries);
  test_check(boundaries == 4, $sformatf(
             "%0d boundaries in 2048 cycles at the reset interval, expected 4", boundaries));

  // A new interval, applied exactly at a boundary
  dir_write(ADDR_INTERVAL, 32'd1024);
  dir_write(ADDR_RATE_SCALE, 32'd5461);
  wait_boundary();
  wait_cycles(4);
  dir_interval_count(count_at_commit);
  dir_write(ADDR_COMMIT, 32'h1);
  count = count_at_commit;
  for (int poll = 0; poll < 400; poll++) begin
    logic [31:0] count_before = count;
    dir_commit_status(status);
    dir_interval_count(count);
    // The result bits of the last commit stay while this one is pending,
    // and the monitor checks them on every read
    if (status[STATUS_PENDING]) begin
      test_check(count_before == count_at_commit, $sformatf(
                 "commit still pending (0x%08h) after a boundary passed", status));
    end else begin
      test_check(status[STATUS_APPLIED] === 1'b1 && status[STATUS_REJECTED] === 1'b0, $sformatf(
                 "COMMIT_STATUS 0x%08h after the reset set was committed", status));
      test_check(count != count_at_commit, "commit applied before the next boundary");
      break;
    end
  end
  test_check(status[STATUS_PENDING] === 1'b0, "commit never left pending");
  test_check(status[7:4] == last_code && status[STATUS_ACCEPTED] == 1'b0, $sformatf(
             "COMMIT_STATUS 0x%08h after an applied commit", status));
  dir_count_boundaries(4096, boundaries);
  test_check(boundaries == 4, $sformatf(
             "%0d boundaries in 4096 cycles at interval 1024, expected 4", boundaries));

  // A COMMIT write while accepted is refused and the commit goes on
  wait_boundary();
  wait_cycles(4);
  dir_write(ADDR_COMMIT, 32'h1);
  wait_cycles(REF_COMMIT_RESULT + 4);
  dir_commit_status(status);
  test_check(status[STATUS_PENDING] && status[STATUS_ACCEPTED], $sformatf(
             "COMMIT_STATUS 0x%08h %0d cycles after a legal commit", status, REF_COMMIT_RESULT + 4));
  dir_write_refused(ADDR_COMMIT, 32'h1, "COMMIT write while accepted");
  dir_commit_settle(status);
  test_check(status[STATUS_APPLIED] === 1'b1, $sformatf(
             "COMMIT_STATUS 0x%08h: pending commit lost", status));

  // Every rejection and the values at the limits
  foreach (cases[index]) begin
    foreach (cases[index].addr[write_index]) begin
      dir_write(cases[index].addr[write_index], cases[index].data[write_index]);
    end
    dir_commit_and_check(status);
    if (cases[index].code == 0) begin
      test_check(!status[STATUS_PENDING] || status[STATUS_ACCEPTED], $sformatf(
                 "%s: COMMIT_STATUS 0x%08h, expected accepted", cases[index].name, status));
      dir_commit_settle(status);
      test_check(status[STATUS_APPLIED] && !status[STATUS_REJECTED] && status[7:4] == last_code,
                 $sformatf(
                 "%s: COMMIT_STATUS 0x%08h after the boundary, expected applied with code %0d",
                 cases[index].name,
                 status,
                 last_code
                 ));
    end else begin
      test_check(
          !status[STATUS_PENDING] && status[STATUS_REJECTED] && !status[STATUS_APPLIED] &&
                 status[7:4] == 4'(cases[index].code),
          $sformatf(
          "%s: COMMIT_STATUS 0x%08h, expected rejected with code %0d",
          cases[index].name,
          status,
          cases[index].code
          ));
      last_code = cases[index].code;
    end
    dir_restore(cases[index]);
  end

  // The rejected interval never reached the active set
  dir_count_boundaries(4096, boundaries);
  test_check(boundaries == 4, $sformatf(
             "%0d boundaries in 4096 cycles after the rejections, expected 4", boundaries));
endtask
