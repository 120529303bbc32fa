// Monitor counters: per-interval accumulators and the read-modify-write walk of the counter RAM.
module hrt_monitor_counters
  import hrt_pkg::*;
(
    input  logic                                              clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  interval_t                                         win_interval_i,
    input  logic          [NUM_CORES-1:0][    PART_IDX_W-1:0] win_core_part_i,
    // Only t0, the stage C start and the abort of the sequence and the raw estimates are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrt_seq_t                                          seq_i,
    input  hrt_core_est_t [NUM_CORES-1:0]                     est_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  level_t        [NUM_CORES-1:0]                     throttle_i,
    input  logic          [NUM_CORES-1:0]                     stretch_i,
    input  logic          [NUM_PARTS-1:0][CHARGE_COUNT_W-1:0] charge_count_i,
    input  logic          [NUM_CORES-1:0][    PART_IDX_W-1:0] blamed_part_i,
    input  logic                                              read_i,
    input  logic          [          6:0]                     read_index_i,
    output logic                                              read_taken_o,
    output logic                                              read_valid_o,
    output logic          [         63:0]                     read_data_o,
    output logic                                              clearing_o
);

  localparam int unsigned Slots = 128;
  localparam int unsigned Counters = 120;
  localparam int unsigned IndexW = $clog2(Slots);
  localparam int unsigned CycleAccW = 18;
  localparam int unsigned ChargeAccW = CycleAccW + CORE_IDX_W + 1;
  localparam int unsigned DroopAccW = CycleAccW + CHARGE_COUNT_W;
  localparam int unsigned ChargeCountMax = 96;  // per partition and cycle
  localparam int unsigned EnergyW = POWER_W + INTERVAL_W;
  localparam int unsigned PartEnergyW = EnergyW + CORE_IDX_W;

  // Counter groups after the core energies at 0, by first index
  localparam int unsigned CntEnergyPart = 32;
  localparam int unsigned CntThrottled = 40;
  localparam int unsigned CntStretched = 72;
  localparam int unsigned CntDroopPart = 104;
  localparam int unsigned CntStretchPart = 112;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [CycleAccW-1:0] cycle_acc_t;
  typedef logic [ChargeAccW-1:0] charge_acc_t;
  typedef logic [DroopAccW-1:0] droop_acc_t;

  typedef enum logic [1:0] {
    WALK_CLEAR,
    WALK_IDLE,
    WALK_READ,
    WALK_WRITE
  } walk_state_e;

  // CONTROL
  walk_state_e state;
  index_t      index;
  logic        with_energy;
  logic        request;
  logic        request_energy;
  logic        walked;  // a walk was requested in this window
  logic        trigger;
  logic        trigger_energy;
  logic        apb_read;
  logic        walk_read;

  // Stage C starts once the estimate is valid, so that is when energy is
  // taken. A window whose sequence aborts before C still has its cycle
  // counts moved, with no energy.
  assign trigger_energy = seq_i.start[STAGE_CALIBRATE];
  assign trigger        = trigger_energy || (seq_i.abort && !walked);

  // APB reads take the port between two read-modify-write pairs
  assign apb_read       = read_i && (state == WALK_IDLE || state == WALK_READ);
  assign walk_read      = (state == WALK_READ) && !read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state          <= WALK_CLEAR;
      index          <= '0;
      with_energy    <= 1'b0;
      request        <= 1'b0;
      request_energy <= 1'b0;
      walked         <= 1'b0;
    end else begin
      if (seq_i.t0) begin
        walked <= 1'b0;
      end else if (trigger) begin
        walked <= 1'b1;
      end

      if (trigger) begin
        request        <= 1'b1;
        request_energy <= trigger_energy;
      end

      unique case (state)
        WALK_CLEAR: begin
          index <= index + 1'b1;
          if (&index) state <= WALK_IDLE;
        end
        WALK_IDLE: begin
          if (request && !read_i) begin
            state       <= WALK_READ;
            index       <= '0;
            with_energy <= request_energy;
            request     <= trigger;
          end
        end
        WALK_READ: begin
          if (walk_read) state <= WALK_WRITE;
        end
        WALK_WRITE: begin
          if (index == index_t'(Counters - 1)) begin
            state <= WALK_IDLE;
          end else begin
            state <= WALK_READ;
            index <= index + 1'b1;
          end
        end
        default: state <= WALK_IDLE;
      endcase
    end
  end

  assign clearing_o = state == WALK_CLEAR;

  // ACCUMULATORS
  // Each one is read and restarted in the read slot of its counter, so an
  // event in that cycle counts toward the next update and nothing is lost.
  // The restart does not wait for the RAM port. An APB read that holds the
  // walk in its read slot restarts the counter again, and the slot adds the
  // new part to what it took before, so no APB strobe reaches the counters.
  //
  // The partition stretch counts are summed from the ports into flops, so the
  // 32-way sums and the accumulator add fall in separate cycles and the
  // accumulators run one cycle behind. They are restarted in the write slot
  // instead, where they hold exactly the cycles before the read slot, and the
  // write adds them from there.
  cycle_acc_t  [NUM_CORES-1:0]               throttled;
  cycle_acc_t  [NUM_CORES-1:0]               stretched;
  droop_acc_t  [NUM_PARTS-1:0]               droops;
  charge_acc_t [NUM_PARTS-1:0]               stretch_charged;
  cycle_acc_t  [NUM_CORES-1:0]               throttled_base;
  cycle_acc_t  [NUM_CORES-1:0]               stretched_base;
  droop_acc_t  [NUM_PARTS-1:0]               droops_base;
  charge_acc_t [NUM_PARTS-1:0]               stretch_charged_base;
  logic        [NUM_PARTS-1:0][CORE_IDX_W:0] stretch_count;
  logic        [NUM_PARTS-1:0][CORE_IDX_W:0] stretch_count_q;
  logic                                      read_slot;
  logic                                      write_slot;
  logic                                      read_slot_q;  // the last cycle was a read slot
  logic        [         63:0]               increment;
  droop_acc_t                                taken;

  assign read_slot  = (state == WALK_READ);
  assign write_slot = (state == WALK_WRITE);

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      stretch_count[part] = '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        stretch_count[part] += (CORE_IDX_W + 1)'(stretch_i[core]
                                                && blamed_part_i[core] == PART_IDX_W'(part));
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      throttled_base[core] = throttled[core];
      stretched_base[core] = stretched[core];
      if (read_slot && int'(index) == CntThrottled + core) throttled_base[core] = '0;
      if (read_slot && int'(index) == CntStretched + core) stretched_base[core] = '0;
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      droops_base[part]          = droops[part];
      stretch_charged_base[part] = stretch_charged[part];
      if (read_slot && int'(index) == CntDroopPart + part) droops_base[part] = '0;
      if (write_slot && int'(index) == CntStretchPart + part) stretch_charged_base[part] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      throttled       <= '0;
      stretched       <= '0;
      droops          <= '0;
      stretch_charged <= '0;
      stretch_count_q <= '0;
    end else begin
      stretch_count_q <= stretch_count;
      for (int core = 0; core < NUM_CORES; core++) begin
        throttled[core] <= throttled_base[core] + cycle_acc_t'(throttle_i[core] != '0);
        stretched[core] <= stretched_base[core] + cycle_acc_t'(stretch_i[core]);
      end
      for (int part = 0; part < NUM_PARTS; part++) begin
        droops[part] <= droops_base[part] + droop_acc_t'(charge_count_i[part]);
        stretch_charged[part] <= stretch_charged_base[part] + charge_acc_t'(stretch_count_q[part]);
      end
    end
  end

  // ENERGY
  // One multiplier forms estimate x interval for the core about to be read,
  // and partition sums collect them by the window set's map.
  logic [EnergyW-1:0] core_energy;
  logic [NUM_PARTS-1:0][PartEnergyW-1:0] part_energy;
  logic [PART_IDX_W-1:0] energy_part;  // partition of the core in the read slot
  logic [CORE_IDX_W-1:0] energy_core;  // core of the next read slot
  power_t energy_estimate;
  interval_t energy_interval;

  always_comb begin
    unique case (state)
      WALK_READ:  energy_core = index[CORE_IDX_W-1:0];
      WALK_WRITE: energy_core = index[CORE_IDX_W-1:0] + 1'b1;
      default:    energy_core = '0;
    endcase
  end

  // The estimate is selected one slot ahead and the interval registered, so
  // the multiply starts from flops rather than from the port. This is exact
  // because est_i and the window set hold still from stage C to the next boundary, and
  // a walk started by an abort adds no energy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_estimate <= '0;
      energy_interval <= '0;
    end else begin
      energy_estimate <= est_i[energy_core].estimate;
      energy_interval <= win_interval_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_energy <= '0;
      part_energy <= '0;
      energy_part <= '0;
    end else begin
      core_energy <= EnergyW'(energy_estimate) * EnergyW'(energy_interval);
      // The write slot follows the read slot of the same index, so the map is
      // looked up one cycle early to keep it out of the partition add.
      energy_part <= win_core_part_i[index[CORE_IDX_W-1:0]];
      if (state == WALK_IDLE) begin
        part_energy <= '0;
      end else if (state == WALK_WRITE && with_energy && int'(index) < CntEnergyPart) begin
        part_energy[energy_part] <= part_energy[energy_part] + PartEnergyW'(core_energy);
      end
    end
  end

  always_comb begin
    automatic int unsigned i = int'(index);
    increment = '0;
    if (i < CntEnergyPart) begin
      increment = with_energy ? 64'(core_energy) : '0;
    end else if (i < CntThrottled) begin
      increment = with_energy ? 64'(part_energy[i-CntEnergyPart]) : '0;
    end else if (i < CntStretched) begin
      increment = 64'(throttled[i-CntThrottled]);
    end else if (i < CntDroopPart) begin
      increment = 64'(stretched[i-CntStretched]);
    end else if (i < CntStretchPart) begin
      increment = 64'(droops[i-CntDroopPart]);
    end
  end

  // Cycle counts are taken in the read slot, energy in the write slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
      taken       <= '0;
    end else begin
      read_slot_q <= read_slot;
      if (read_slot) begin
        taken <= (read_slot_q ? taken : '0) + DroopAccW'(increment);
      end
    end
  end

  // COUNTER RAM
  logic          ram_req;
  logic          ram_we;
  index_t        ram_addr;
  logic   [63:0] ram_wdata;
  logic   [63:0] ram_rdata;
  logic   [63:0] addend;
  logic   [63:0] added;

  always_comb begin
    automatic int unsigned i = int'(index);
    addend = '0;
    if (i < CntThrottled) begin
      addend = increment;
    end else if (i < CntStretchPart) begin
      addend = 64'(taken);
    end else if (i < Counters) begin
      addend = 64'(stretch_charged[i-CntStretchPart]);
    end
  end

  assign added = ram_rdata + addend;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = index;
    ram_wdata = '0;
    unique case (state)
      WALK_CLEAR: begin
        ram_req = 1'b1;
        ram_we  = 1'b1;
      end
      WALK_WRITE: begin
        ram_req   = 1'b1;
        ram_we    = 1'b1;
        ram_wdata = added;
      end
      default: begin
        ram_req  = apb_read || walk_read;
        ram_addr = apb_read ? index_t'(read_index_i) : index;
      end
    endcase
  end

  hrt_ram_sp #(
      .Depth(Slots),
      .Width(64)
  ) u_counter_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o <= 1'b0;
    end else begin
      read_valid_o <= apb_read;
    end
  end

  assign read_taken_o = apb_read;
  assign read_data_o  = ram_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_walk_before_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_i.t0 |-> (state == WALK_IDLE || state == WALK_CLEAR) && !request);

  a_read_index_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> read_index_i < 7'(Counters));

  a_read_held_until_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (read_i && !apb_read) |=> read_i && $stable(
      read_index_i
  ));

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_acc_checks
    a_throttled_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !throttled[core][CycleAccW-1]);
  end

  // Room for 96 charges in every cycle over two intervals of 65,535 cycles,
  // more than can pass between two read slots of a counter
  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_droop_checks
    a_charge_count_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      charge_count_i[part] <= CHARGE_COUNT_W'(ChargeCountMax));

    a_droops_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !droops[part][DroopAccW-1]);
  end
`endif

endmodule
