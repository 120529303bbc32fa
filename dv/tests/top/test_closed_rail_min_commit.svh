// Minimums of 25 W on cores 0 to 3 and 15 W on cores 4 to 7 fit the package
// limits but not rail 0, whose 2259-code limit with no margin at the nominal
// 0x6CD holds 30 W. The commit must be rejected with RAIL_MIN (11) and leave the active
// set alone. With the 15 W tenant moved to cores 8 to 11 the same limits must
// be accepted and applied.
task automatic test_closed_rail_min_commit();
  logic [31:0] status;
  bit accepted;

  set_watchdog(60_000);
  set_workloads(0, 31, WorkLight);

  // REJECTED
  write_plant_model(512);
  write_partition(0, 8, 31, 16, 0.0, 0.0);
  write_partition(1, 0, 3, 16, 25.0, 0.0);
  write_partition(2, 4, 7, 16, 15.0, 0.0);
  reg_write(REG_PART_ENABLE, 32'h07);
  write_limits(200.0, 250.0);
  reg_write(REG_RAIL_CURRENT_LIMIT, 2259);
  reg_write(REG_RAIL_MARGIN, 0);
  reg_write(REG_RAIL_NOMINAL_VOLTAGE, 32'h6CD);
  wait_boundary();
  commit_config(1'b0, accepted);
  reg_read(REG_COMMIT_STATUS, status);
  measure("reject_code", real'(status[7:4]), "code");
  test_check(!accepted, "commit with 40 W of minimums on a 30 W rail accepted");
  test_check(status[7:4] == 4'(REJECT_RAIL_MIN) && status[COMMIT_REJECTED_BIT], $sformatf(
             "COMMIT_STATUS 0x%08h, expected a rejection with code 11", status));
  wait_boundary();
  wait_boundary();
  reg_read(REG_CORE_PART + 16'(4 * 4), status);
  test_check(status[2:0] == 3'd2, "shadow CORE_PART lost after the rejection");

  // ACCEPTED
  for (int c = 4; c < 8; c++) reg_write(REG_CORE_PART + 16'(4 * c), 0);
  for (int c = 8; c < 12; c++) reg_write(REG_CORE_PART + 16'(4 * c), 2);
  commit_config(1'b1, accepted);
  test_check(accepted, "commit with the 15 W tenant moved to rail 1 rejected");
  reg_read(REG_COMMIT_STATUS, status);
  test_check(status[COMMIT_APPLIED_BIT] && !status[COMMIT_PENDING_BIT], $sformatf(
             "COMMIT_STATUS 0x%08h after the moved minimums", status));
  wait_boundary();
  report_invariants();
endtask
