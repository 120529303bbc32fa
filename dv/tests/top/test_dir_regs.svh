// FAIL-SAFE OUTPUTS
function automatic bit dir_outputs_fail_safe(output string why);
  for (int core = 0; core < NUM_CORES; core++) begin
    if (u_dut.core_rsp_o[core].throttle !== 4'd15) begin
      why = $sformatf("core %0d throttle %0d", core, u_dut.core_rsp_o[core].throttle);
      return 1'b0;
    end
    if (u_dut.core_rsp_o[core].stretch !== 1'b1) begin
      why = $sformatf("core %0d stretch %b", core, u_dut.core_rsp_o[core].stretch);
      return 1'b0;
    end
    if (u_dut.core_rsp_o[core].pstate_valid !== 1'b0) begin
      why = $sformatf("core %0d pstate_valid %b", core, u_dut.core_rsp_o[core].pstate_valid);
      return 1'b0;
    end
  end
  if (u_dut.irq_o !== 1'b0) begin
    why = $sformatf("irq_o %b", u_dut.irq_o);
    return 1'b0;
  end
  if (u_dut.apb_rsp_o.pready !== 1'b0) begin
    why = "pready high";
    return 1'b0;
  end
  why = "";
  return 1'b1;
endfunction

// RESET VALUES
task automatic test_dir_reset_values();
  int unsigned ready_cycles;
  int unsigned edges;
  int unsigned bad_cycles = 0;
  string why;
  string detail;
  logic [31:0] data;
  bit done = 1'b0;

  dir_build_regmap();

  // Outputs and port in reset, and in the two cycles of the synchronizer
  fork
    dir_reset(40);
    begin
      int unsigned cycles_after = 0;
      wait (rst_n === 1'b0);
      fork
        u_apb.probe(ADDR_ID, 24, ready_cycles);
        while (cycles_after < 2) begin
          @(posedge clk);
          if (rst_n === 1'b1) cycles_after++;
          if (!dir_outputs_fail_safe(detail)) begin
            if (bad_cycles == 0)
              why = $sformatf("%s at edge %0d of %0d after release", detail, cycles_after, 2);
            bad_cycles++;
          end
        end
      join
      test_check(ready_cycles == 0, $sformatf("pready high in %0d cycles of reset", ready_cycles));
      test_check(bad_cycles == 0, $sformatf(
                 "outputs not fail-safe in reset in %0d cycles (first: %s)", bad_cycles, why));
    end
  join

  // Throttle stays at 15 until the first grants, and stretch for the hold
  fork
    begin
      edges = 0;
      while (edges < 480) begin
        @(posedge u_apb.clk_i);
        edges++;
        for (int core = 0; core < NUM_CORES; core++) begin
          if (u_dut.core_rsp_o[core].throttle !== 4'd15) begin
            test_fail($sformatf(
                      "core %0d throttle %0d in cycle %0d after reset, expected 15",
                      core,
                      u_dut.core_rsp_o[core].throttle,
                      edges
                      ));
            edges = 480;
            break;
          end
          if (edges <= 254 && u_dut.core_rsp_o[core].stretch !== 1'b1) begin
            test_fail($sformatf(
                      "core %0d stretch released in cycle %0d after reset, hold is 255", core, edges
                      ));
            edges = 480;
            break;
          end
        end
      end
      done = 1'b1;
    end
    begin
      // Control registers
      dir_expect(ADDR_ID, ID_VALUE, "ID");
      dir_expect(ADDR_VERSION, VERSION_VALUE, "VERSION");
      dir_expect(ADDR_COMMIT_STATUS, 32'h0, "COMMIT_STATUS");
      dir_expect(ADDR_LOCK, 32'h0, "LOCK");
      dir_expect(ADDR_COMMIT, 32'h0, "COMMIT (write-only)");

      // Live levels
      for (int core = 0; core < NUM_CORES; core++) begin
        dir_read(ADDR_CORE_LEVEL + 16'(4 * core), data);
        test_check(
            data[3:0] == 4'd15 && data[7:4] == 4'd15 && data[16] == 1'b0, $sformatf(
            "CORE_LEVEL[%0d] = 0x%08h after reset, expected level 15, slow 15, no fault", core, data
            ));
      end

      // Every shadow register
      foreach (dir_regs[index]) begin
        dir_expect(dir_regs[index].addr, dir_regs[index].reset, dir_regs[index].name);
      end
    end
  join
endtask

// SHADOW READ AND WRITE
task automatic test_dir_reg_rw();
  logic [31:0] data;
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] expected;
  logic [3:0] strb;
  logic err;

  dir_build_regmap();
  dir_reset(8);

  // Wait states on configuration registers
  u_apb.write(ADDR_INTERVAL, 32'd1024, 4'hF, err);
  test_check(!err && u_apb.last_wait == 0, $sformatf(
             "write took %0d wait states, expected 0", u_apb.last_wait));
  u_apb.read(ADDR_INTERVAL, data, err);
  test_check(!err && u_apb.last_wait == 1, $sformatf(
             "read took %0d wait states, expected 1", u_apb.last_wait));
  u_apb.read(ADDR_FLAGS, data, err);
  test_check(!err && u_apb.last_wait == 1, $sformatf(
             "status read took %0d wait states, expected 1", u_apb.last_wait));

  // The two low address bits are ignored
  u_apb.write(ADDR_INTERVAL | 16'h3, 32'd2048, 4'hF, err);
  test_check(!err, "write with paddr[1:0] = 3 refused");
  u_apb.read(ADDR_INTERVAL | 16'h2, data, err);
  test_check(!err && data == 32'd2048, $sformatf("INTERVAL through paddr[1:0] = 2 read 0x%08h", data
             ));

  u_apb.idle_max = 3;
  foreach (dir_regs[index]) begin
    dir_reg_t entry = dir_regs[index];

    // Ones, zeros and a random pattern through the field mask
    dir_write(entry.addr, 32'hFFFF_FFFF);
    dir_expect(entry.addr, entry.mask, {entry.name, " after all ones"});
    dir_write(entry.addr, 32'h0);
    dir_expect(entry.addr, 32'h0, {entry.name, " after zero"});
    first = $urandom();
    dir_write(entry.addr, first);
    dir_expect(entry.addr, first & entry.mask, {entry.name, " after a random value"});

    // Byte strobes
    second = $urandom();
    strb   = 4'($urandom_range(14, 1));
    u_apb.write(entry.addr, second, strb, err);
    test_check(!err, $sformatf("%s: strobed write refused", entry.name));
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      expected[8*byte_index+:8] = strb[byte_index] ? second[8*byte_index+:8] : first[8*byte_index+:8];
    end
    dir_expect(entry.addr, expected & entry.mask, $sformatf("%s after pstrb %b", entry.name, strb));
    u_apb.write(entry.addr, 32'hFFFF_FFFF, 4'h0, err);
    test_check(!err, $sformatf("%s: write with no strobe refused", entry.name));
    dir_expect(entry.addr, expected & entry.mask, {entry.name, " after pstrb 0000"});

    dir_write(entry.addr, entry.reset);
  end
  u_apb.idle_max = 0;

  // Registers are independent of each other
  foreach (dir_regs[index]) begin
    dir_write(dir_regs[index].addr, 32'(index * 32'h9E37_79B9) & dir_regs[index].mask);
  end
  foreach (dir_regs[index]) begin
    dir_expect(dir_regs[index].addr, 32'(index * 32'h9E37_79B9) & dir_regs[index].mask, {
               dir_regs[index].name, " after writing every register"});
  end

  // Reset brings every shadow back
  dir_reset(8);
  foreach (dir_regs[index]) begin
    dir_expect(dir_regs[index].addr, dir_regs[index].reset, {dir_regs[index].name, " after reset"});
  end
endtask

// PSLVERR CASES
task automatic test_dir_pslverr();
  logic [15:0] unmapped[] = '{
      16'h0014,
      16'h0040,
      16'h00FC,
      16'h0688,
      16'h0700,
      16'h07FC,
      16'h0AB4,
      16'h0ABC,
      16'h0B28,
      16'h0B3C,
      16'h0B58,
      16'h0BFC,
      16'h0C00,
      16'h0D00,
      16'h0FFC,
      16'h2000,
      16'h2100,
      16'h4100,
      16'h8100,
      16'h8800,
      16'hFFFC
  };
  logic [15:0] read_only[] = '{ADDR_ID, ADDR_VERSION, ADDR_COMMIT_STATUS};
  dir_status_t status_regs[$];
  logic [31:0] data;
  logic [31:0] status;
  logic err;

  dir_status_list(status_regs);
  dir_reset(8);

  // Unmapped addresses, read and write, with no effect on any register
  foreach (unmapped[index]) begin
    u_apb.read(unmapped[index], data, err);
    test_check(err === 1'b1, $sformatf("read of unmapped 0x%04h not refused", unmapped[index]));
    test_check(data === 32'h0, $sformatf(
               "refused read of 0x%04h returned 0x%08h", unmapped[index], data));
    dir_write_refused(unmapped[index], 32'h0000_0400, "unmapped address");
  end
  dir_expect(ADDR_INTERVAL, 32'd512, "INTERVAL after writes to unmapped aliases");
  dir_expect(16'h0000, ID_VALUE, "ID after writes to unmapped aliases");

  // Read-only registers
  foreach (read_only[index]) begin
    dir_write_refused(read_only[index], 32'h0, "read-only control register");
  end
  dir_expect(ADDR_ID, ID_VALUE, "ID after a refused write");
  dir_expect(ADDR_VERSION, VERSION_VALUE, "VERSION after a refused write");
  dir_expect(ADDR_COMMIT_STATUS, 32'h0, "COMMIT_STATUS after a refused write");
  foreach (status_regs[index]) begin
    for (int unsigned element = 0; element < status_regs[index].count; element++) begin
      logic [15:0] addr = status_regs[index].addr + 16'(4 * element);
      dir_write_refused(addr, 32'hFFFF_FFFF, status_regs[index].name);
      u_apb.read(addr, data, err);
      test_check(err === 1'b0, $sformatf("read of %s[%0d] refused", status_regs[index].name, element
                 ));
    end
  end

  // Write-only COMMIT reads as zero without an error
  u_apb.read(ADDR_COMMIT, data, err);
  test_check(err === 1'b0 && data === 32'h0, $sformatf("COMMIT read 0x%08h err %b", data, err));

  // A COMMIT write without bit 0 requests nothing
  dir_write(ADDR_COMMIT, 32'hFFFF_FFFE);
  dir_expect(ADDR_COMMIT_STATUS, 32'h0, "COMMIT_STATUS after writing COMMIT with bit 0 clear");

  // A COMMIT write without byte lane 0 requests nothing either
  u_apb.write(ADDR_COMMIT, 32'h1, 4'b1110, err);
  test_check(err === 1'b0, "COMMIT write without lane 0 refused");
  dir_expect(ADDR_COMMIT_STATUS, 32'h0, "COMMIT_STATUS after writing COMMIT without lane 0");

  // LOCK is set through byte lane 0 only
  u_apb.write(ADDR_LOCK, 32'h1F, 4'b1110, err);
  test_check(err === 1'b0, "LOCK write without lane 0 refused");
  dir_expect(ADDR_LOCK, 32'h0, "LOCK after a write without lane 0");

  // Shadows and COMMIT while a commit is pending
  dir_write(ADDR_DROOP_LEVEL, 32'd9);
  dir_write(ADDR_COMMIT, 32'h1);
  dir_write_refused(ADDR_DROOP_LEVEL, 32'd3, "shadow write while pending");
  dir_write_refused(ADDR_INTERVAL, 32'd2048, "shadow write while pending");
  dir_write_refused(ADDR_PART_MIN + 16'd28, 32'h100, "shadow write while pending");
  dir_write_refused(ADDR_COMMIT, 32'h1, "COMMIT write while pending");
  dir_commit_status(status);
  test_check(status[STATUS_PENDING] === 1'b1, $sformatf("COMMIT_STATUS 0x%08h: not pending", status
             ));
  dir_expect(ADDR_DROOP_LEVEL, 32'd9, "DROOP_LEVEL after refused writes");
  dir_expect(ADDR_INTERVAL, 32'd512, "INTERVAL after a refused write");
  dir_expect(ADDR_PART_MIN + 16'd28, 32'h0, "PART_MIN[7] after a refused write");
  dir_commit_settle(status);
  test_check(status[STATUS_APPLIED] === 1'b1 && status[STATUS_REJECTED] === 1'b0, $sformatf(
             "COMMIT_STATUS 0x%08h: the first commit did not go on", status));
  dir_write(ADDR_DROOP_LEVEL, 32'd8);
  dir_expect(ADDR_DROOP_LEVEL, 32'd8, "DROOP_LEVEL written after the commit");

  // Lock bits, one at a time
  begin
    logic [15:0] locked_addr[] = '{
        ADDR_PL1_LIMIT,
        ADDR_PL2_LIMIT,
        ADDR_RESERVE,
        ADDR_RAIL_CURRENT_LIMIT,
        ADDR_THERMAL_LIMIT
    };
    logic [31:0] value_before[5];
    for (int lock = 0; lock < 5; lock++) begin
      dir_read(locked_addr[lock], value_before[lock]);
    end
    for (int lock = 0; lock < 5; lock++) begin
      dir_write(ADDR_LOCK, 32'(1) << lock);
      dir_expect(ADDR_LOCK, (32'(2) << lock) - 1, $sformatf("LOCK after setting bit %0d", lock));
      dir_write_refused(locked_addr[lock], 32'h00123, $sformatf("locked register (bit %0d)", lock));
      dir_expect(locked_addr[lock], value_before[lock], $sformatf("locked register (bit %0d)", lock
                 ));
      for (int other = lock + 1; other < 5; other++) begin
        dir_write(locked_addr[other], value_before[other]);
      end
    end
    for (int rail = 1; rail < 4; rail++) begin
      dir_write_refused(ADDR_RAIL_CURRENT_LIMIT + 16'(4 * rail), 32'h1,
                        "locked RAIL_CURRENT_LIMIT");
    end
    dir_write_refused(ADDR_CRITICAL_LIMIT, 32'h700, "locked CRITICAL_LIMIT");
    dir_expect(ADDR_CRITICAL_LIMIT, 32'h6E0, "CRITICAL_LIMIT after a refused write");

    // Set-only, and bits beyond the field
    dir_write(ADDR_LOCK, 32'h0);
    dir_expect(ADDR_LOCK, 32'h1F, "LOCK after writing zero");
    dir_write(ADDR_LOCK, 32'hFFFF_FFE0);
    dir_expect(ADDR_LOCK, 32'h1F, "LOCK after writing bits above its field");
    dir_write(ADDR_THERMAL_MARGIN, 32'h060);
    dir_expect(ADDR_THERMAL_MARGIN, 32'h060, "unlocked THERMAL_MARGIN");

    // Reset clears the locks
    dir_reset(8);
    dir_expect(ADDR_LOCK, 32'h0, "LOCK after reset");
    dir_write(ADDR_PL1_LIMIT, 32'h80000);
    dir_expect(ADDR_PL1_LIMIT, 32'h80000, "PL1_LIMIT after reset cleared its lock");
  end
endtask
