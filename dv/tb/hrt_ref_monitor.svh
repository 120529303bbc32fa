  // MONITOR REGISTERS
  localparam logic [15:0] REG_IRQ_STATUS = 16'h1000;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h1004;
  localparam logic [15:0] REG_LOG_STATUS = 16'h1008;
  localparam logic [15:0] REG_LOG_POP = 16'h100C;
  localparam logic [15:0] REG_LOG_DATA_LO = 16'h1010;
  localparam logic [15:0] REG_LOG_DATA_HI = 16'h1014;
  localparam logic [15:0] REG_TIMESTAMP = 16'h1018;
  localparam logic [15:0] REG_COUNTER = 16'h1100;

  localparam logic [31:0] IRQ_ALL = (32'd1 << NUM_IRQ) - 1;

  // COUNTER MAP
  localparam int unsigned NUM_COUNTERS = 120;
  localparam int unsigned CNT_CORE_ENERGY = 0;
  localparam int unsigned CNT_PART_ENERGY = 32;
  localparam int unsigned CNT_LEVEL = 40;
  localparam int unsigned CNT_STRETCH = 72;
  localparam int unsigned CNT_PART_DROOP = 104;
  localparam int unsigned CNT_PART_STRETCH = 112;
  localparam int unsigned REF_BLAME_RESET_PART = 0;  // blamed partition before a core's first droop

  // LOG AND WALK FIGURES
  localparam int unsigned LOG_DEPTH = 128;
  localparam int unsigned LOG_WAIT_MAX = 171;
  localparam int unsigned CLEAR_WALK_CYCLES = 128;
  localparam int unsigned WALK_CYCLES = 242;

  // A write lands at the end of A1, cycle S + REF_MON_WRITE_LAND for a
  // setup in S, and an error is answered in the cycle after A1 as a write is
  localparam int REF_MON_WRITE_LAND = 1;
  localparam int unsigned REF_MON_ERROR_WAITS = 2;

  // The walk starts two cycles after stage C starts, and stage C starts one
  // cycle after stage E ends. Stage E starts in T + 1 and takes 87 cycles.
  localparam int unsigned STAGE_E_CYCLES = 87;
  localparam int unsigned WALK_START = 1 + STAGE_E_CYCLES + 1 + 2;

  function automatic logic [15:0] ref_counter_lo(input int unsigned index);
    return REG_COUNTER + 16'(8 * index);
  endfunction

  function automatic logic [15:0] ref_counter_hi(input int unsigned index);
    return REG_COUNTER + 16'(8 * index + 4);
  endfunction

  // Read slot of a counter in a walk with no APB counter read, in cycles
  // after the boundary, from the STAGE_CYCLES figure of stage E
  function automatic int unsigned ref_walk_slot(input int unsigned index,
                                                input int unsigned stage_e = STAGE_E_CYCLES);
    return 1 + stage_e + 1 + 2 + 2 * index;
  endfunction

  // APB WAIT STATES
  // Largest number of wait states an access may take. A monitor access
  // answered k cycles after its first access cycle takes k + 1 wait states.
  // first_access is the cycle number of that first access cycle.
  function automatic int unsigned ref_apb_wait_bound(input logic [15:0] addr, input bit write,
                                                     input longint first_access);
    logic [15:0] word;
    word = {addr[15:2], 2'b00};
    if (word < REG_IRQ_STATUS || word >= 16'h2000) return write ? 0 : 1;
    if (write) return 2;
    if (word >= REG_COUNTER && word < REG_COUNTER + 16'(8 * NUM_COUNTERS)) begin
      if (word[2]) return 2;
      if (first_access < longint'(CLEAR_WALK_CYCLES)) return 132;
      return 4;
    end
    case (word)
      REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LOG_STATUS, REG_LOG_POP, REG_LOG_DATA_HI, REG_TIMESTAMP:
      return 2;
      REG_LOG_DATA_LO: return 3;
      default: return REF_MON_ERROR_WAITS;
    endcase
  endfunction

  // INTERRUPTS
  // Status and enable as firmware sees them. LOG_NONEMPTY follows the log
  // and ignores W1C, and a set in the cycle of a W1C wins.
  typedef struct {
    logic [31:0] status;
    logic [31:0] enable;
  } ref_irq_t;

  function automatic logic [31:0] ref_strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function automatic void ref_irq_reset(ref ref_irq_t irq);
    irq.status = '0;
    irq.enable = '0;
  endfunction

  // One cycle of the status register: sets, a W1C write and the log level
  function automatic void ref_irq_cycle(ref ref_irq_t irq, input logic [31:0] sets,
                                        input bit w1c, input logic [31:0] data,
                                        input logic [3:0] strb, input bit log_nonempty);
    logic [31:0] cleared;
    cleared = w1c ? (data & ref_strobe_mask(strb) & IRQ_ALL) : '0;
    irq.status = ((irq.status & ~cleared) | sets) & IRQ_ALL;
    irq.status[IRQ_LOG_NONEMPTY] = log_nonempty;
  endfunction

  function automatic void ref_irq_write_enable(ref ref_irq_t irq, input logic [31:0] data,
                                               input logic [3:0] strb);
    logic [31:0] mask;
    mask = ref_strobe_mask(strb);
    irq.enable = ((irq.enable & ~mask) | (data & mask)) & IRQ_ALL;
  endfunction

  function automatic logic ref_irq_line(input ref_irq_t irq);
    return |(irq.status & irq.enable);
  endfunction

  // EVENT LOG
  typedef struct {
    longint unsigned stamp;
    log_code_e       code;
    int unsigned     source;
    int unsigned     data;
  } ref_log_entry_t;

  function automatic logic [63:0] ref_log_pack(input ref_log_entry_t entry);
    return {32'(entry.stamp), 8'(entry.code), 8'(entry.source), 16'(entry.data)};
  endfunction

  function automatic ref_log_entry_t ref_log_unpack(input logic [63:0] word);
    ref_log_entry_t entry;
    entry.stamp  = longint'(word[63:32]);
    entry.code   = log_code_e'(word[31:24]);
    entry.source = word[23:16];
    entry.data   = word[15:0];
    return entry;
  endfunction

  function automatic string ref_log_text(input ref_log_entry_t entry);
    return $sformatf("%s source %0d data %0d at %0d", entry.code.name(), entry.source, entry.data,
                     entry.stamp);
  endfunction

  // Expected log contents. Entries are pushed as the events are written and
  // popped from the head. Every event that fires is either written or
  // dropped, and a drop is counted whether the log was full at the write or
  // the source fired again while its pending bit was set. Drops of one cycle
  // are counted one by one.
  class ref_mon_log;
    ref_log_entry_t entries[$];
    int unsigned    fired = 0;
    int unsigned    dropped = 0;
    bit             overflow = 1'b0;

    function void write(input ref_log_entry_t entry);
      fired++;
      if (entries.size() >= LOG_DEPTH) begin
        count_drops(1);
        return;
      end
      entries.push_back(entry);
    endfunction

    // Events of sources whose pending bits were still set
    function void drop_pending(input int unsigned count);
      fired += count;
      count_drops(count);
    endfunction

    function void count_drops(input int unsigned count);
      longint unsigned total;
      if (count == 0) return;
      total = longint'(dropped) + longint'(count);
      dropped = (total > 16'hFFFF) ? 16'hFFFF : int'(total);
      overflow = 1'b1;
    endfunction

    function bit pop(output ref_log_entry_t entry);
      if (entries.size() == 0) return 1'b0;
      entry = entries.pop_front();
      return 1'b1;
    endfunction

    function logic [31:0] status();
      return {16'(dropped), 8'h00, 8'(entries.size())};
    endfunction
  endclass

  // Event that reaches the log, with the cycle in which its source fired,
  // known to within spread cycles after fired. The entry is written at
  // least one cycle later, and at most the longest arbitration wait plus
  // the pick and write cycles after it.
  typedef struct {
    log_code_e   code;
    int unsigned source;
    int unsigned data;
    longint      fired;
    int unsigned spread;
  } ref_log_event_t;

  function automatic bit ref_log_stamp_ok(input ref_log_event_t event_seen,
                                          input longint unsigned stamp);
    return longint'(stamp) >= event_seen.fired + 1 &&
           longint'(stamp) <= event_seen.fired + event_seen.spread + 2 + longint'(LOG_WAIT_MAX);
  endfunction

  function automatic bit ref_log_same(input ref_log_event_t event_seen,
                                      input ref_log_entry_t entry);
    return entry.code == event_seen.code && entry.source == event_seen.source &&
           entry.data == event_seen.data;
  endfunction

  // ENERGY COUNTERS
  // Each completed window charges estimate x interval of the window set to
  // its core, and the same amount to the core's partition by the window
  // set's CORE_PART. Counters are 64 bits and wrap.
  class ref_mon_energy;
    longint unsigned core[NUM_CORES];
    longint unsigned part[NUM_PARTS];
    int unsigned     windows = 0;

    function new();
      foreach (core[c]) core[c] = 0;
      foreach (part[p]) part[p] = 0;
    endfunction

    function void charge(input int unsigned estimate[NUM_CORES], input int unsigned interval,
                         input int unsigned core_part[NUM_CORES]);
      foreach (core[c]) begin
        longint unsigned amount;
        amount = longint'(estimate[c]) * longint'(interval);
        core[c] += amount;
        part[core_part[c]] += amount;
      end
      windows++;
    endfunction

    function longint unsigned counter(input int unsigned index);
      if (index < CNT_PART_ENERGY) return core[index];
      return part[index-CNT_PART_ENERGY];
    endfunction
  endclass

  // Raw estimate in power LSBs of a core whose features are all zero, from
  // the bias and the leakage, as stage E rounds it
  function automatic int unsigned ref_bias_estimate(input int est_bias, input int unsigned leak);
    longint dynamic;
    longint estimate;
    dynamic = longint'(est_bias);
    if (dynamic < 0) dynamic = 0;
    if (dynamic > (longint'(1) << DPOWER_W) - 1) dynamic = (longint'(1) << DPOWER_W) - 1;
    estimate = ((dynamic + 8) >>> 4) + longint'(leak);
    if (estimate > longint'(POWER_MAX)) estimate = longint'(POWER_MAX);
    return int'(estimate);
  endfunction
