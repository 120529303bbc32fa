module tb_hrt_pi_loop;
  import hrt_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int UpdateCycles = 5;
  localparam int RoundHalf = 1 << (PI_GAIN_FRAC - 1);

  // Instances as the design uses them: a rail loop, a hotspot loop and a
  // package loop with its feedforward
  localparam int RailErrorW = POWER_W + 1;
  localparam int HotspotErrorW = TEMP_W + 1;
  localparam int HotspotOutW = 8;
  localparam int HotspotFull = 240;
  localparam int TrimShift = 2;

  typedef enum int {
    LOOP_RAIL,
    LOOP_HOTSPOT,
    LOOP_PACKAGE
  } loop_e;

  logic                                 clk;
  // Reset is asynchronous in the design and also gates the testbench checks
  /* verilator lint_off SYNCASYNCNET */
  logic                                 rst_n;
  /* verilator lint_on SYNCASYNCNET */

  typedef struct {
    logic                         start;
    logic                         abort;
    logic signed [RailErrorW-1:0] error;  // cut to the hotspot width on that instance
    gain_t                        kp;
    gain_t                        ki;
    logic                         up_en;
    power_t                       out_max;
    power_t                       base;  // package loop target
    power_t                       ceiling;
  } drive_t;

  drive_t                   drive      [3];
  power_t                   out        [3];
  logic                     busy       [3];
  logic   [HotspotOutW-1:0] hotspot_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrt_pi_loop #(
      .ErrorWidth(RailErrorW),
      .OutWidth  (POWER_W),
      .ResetOut  (POWER_MAX)
  ) u_rail_loop (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .start_i  (drive[LOOP_RAIL].start),
      .abort_i  (drive[LOOP_RAIL].abort),
      .error_i  (drive[LOOP_RAIL].error),
      .kp_i     (drive[LOOP_RAIL].kp),
      .ki_i     (drive[LOOP_RAIL].ki),
      .up_en_i  (drive[LOOP_RAIL].up_en),
      .out_max_i(drive[LOOP_RAIL].out_max),
      .out_o    (out[LOOP_RAIL]),
      .busy_o   (busy[LOOP_RAIL])
  );

  hrt_pi_loop #(
      .ErrorWidth(HotspotErrorW),
      .OutWidth  (HotspotOutW),
      .ResetOut  (HotspotOutW'(HotspotFull))
  ) u_hotspot_loop (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .start_i  (drive[LOOP_HOTSPOT].start),
      .abort_i  (drive[LOOP_HOTSPOT].abort),
      .error_i  (HotspotErrorW'(drive[LOOP_HOTSPOT].error)),
      .kp_i     (drive[LOOP_HOTSPOT].kp),
      .ki_i     (drive[LOOP_HOTSPOT].ki),
      .up_en_i  (drive[LOOP_HOTSPOT].up_en),
      .out_max_i(HotspotOutW'(drive[LOOP_HOTSPOT].out_max)),
      .out_o    (hotspot_out),
      .busy_o   (busy[LOOP_HOTSPOT])
  );

  assign out[LOOP_HOTSPOT] = power_t'(hotspot_out);

  hrt_pi_loop #(
      .ErrorWidth (RailErrorW),
      .OutWidth   (POWER_W),
      .ResetOut   (POWER_MAX),
      .Feedforward(1'b1)
  ) u_package_loop (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (drive[LOOP_PACKAGE].start),
      .abort_i   (drive[LOOP_PACKAGE].abort),
      .error_i   (drive[LOOP_PACKAGE].error),
      .kp_i      (drive[LOOP_PACKAGE].kp),
      .ki_i      (drive[LOOP_PACKAGE].ki),
      .up_en_i   (drive[LOOP_PACKAGE].up_en),
      .out_max_i (POWER_MAX),
      .base_i    (drive[LOOP_PACKAGE].base),
      .trim_max_i(drive[LOOP_PACKAGE].base >> TrimShift),
      .ceiling_i (drive[LOOP_PACKAGE].ceiling),
      .out_o     (out[LOOP_PACKAGE]),
      .busy_o    (busy[LOOP_PACKAGE])
  );

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", WatchdogCycles);
  end

  `include "hrt_unit_bench.svh"

  // REFERENCE MODEL
  // Integrators are held with PI_GAIN_FRAC fraction bits. The package loop
  // integrator is the trim, bounded by a quarter of the target and by the
  // ceiling less the target.
  longint model_integral[3];
  longint model_out     [3];

  function automatic longint min_of(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max_of(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return max_of(low, min_of(value, high));
  endfunction

  function automatic void model_reset();
    model_integral[LOOP_RAIL]    = longint'(POWER_MAX) << PI_GAIN_FRAC;
    model_out[LOOP_RAIL]         = longint'(POWER_MAX);
    model_integral[LOOP_HOTSPOT] = longint'(HotspotFull) << PI_GAIN_FRAC;
    model_out[LOOP_HOTSPOT]      = HotspotFull;
    model_integral[LOOP_PACKAGE] = 0;
    model_out[LOOP_PACKAGE]      = longint'(POWER_MAX);
  endfunction

  function automatic void model_update(loop_e loop, drive_t in);
    longint error = longint'(in.error);
    longint sum;
    longint next;
    longint integral = model_integral[loop];

    if (!in.up_en && error >= 0) sum = integral;
    else sum = integral + longint'(in.ki) * error;

    if (loop == LOOP_PACKAGE) begin
      longint base = longint'(in.base) << PI_GAIN_FRAC;
      longint trim_max = longint'(in.base >> TrimShift) << PI_GAIN_FRAC;
      longint ceiling = longint'(in.ceiling);
      longint upper = min_of(trim_max, max_of(integral, (ceiling << PI_GAIN_FRAC) - base));
      next = max_of(min_of(sum, upper), -trim_max);
      model_out[loop] = clamp((base + next + longint'(in.kp) * error + RoundHalf) >>> PI_GAIN_FRAC,
                              0, ceiling);
    end else begin
      longint out_max = longint'(in.out_max);
      next = clamp(sum, 0, out_max << PI_GAIN_FRAC);
      model_out[loop] = clamp((next + longint'(in.kp) * error + RoundHalf) >>> PI_GAIN_FRAC, 0,
                              out_max);
    end
    model_integral[loop] = next;
  endfunction

  // DRIVER
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    for (int loop = 0; loop < 3; loop++) drive[loop] = '{default: '0};
    tick(3);
    rst_n = 1'b1;
    model_reset();
    tick();
    for (int loop = 0; loop < 3; loop++) begin
      check($sformatf("reset output of loop %0d", loop), out[loop], model_out[loop]);
      check($sformatf("reset busy of loop %0d", loop), busy[loop], 0);
    end
  endtask

  // One update with its inputs held. An abort_at of 0 to UpdateCycles aborts
  // in that cycle, counted from the start cycle, and -1 lets the update finish.
  task automatic update(loop_e loop, drive_t in, int abort_at = -1);
    int busy_cycles = 0;
    longint out_before = longint'(out[loop]);
    string label = $sformatf("loop %0d update", loop);

    drive[loop]       = in;
    drive[loop].start = 1'b1;
    drive[loop].abort = (abort_at == 0);
    tick();
    drive[loop].start = 1'b0;
    drive[loop].abort = 1'b0;
    for (int cycle = 1; cycle <= UpdateCycles + 1; cycle++) begin
      drive[loop].abort = (cycle == abort_at);
      if (busy[loop]) begin
        busy_cycles++;
        check({label, " output while busy"}, out[loop], out_before);
      end
      tick();
      drive[loop].abort = 1'b0;
      if (abort_at >= 0 && !busy[loop]) break;
    end

    if (abort_at < 0) begin
      model_update(loop, in);
      check({label, " busy cycles"}, busy_cycles, UpdateCycles);
    end
    check({label, " busy at the end"}, busy[loop], 0);
    check({label, " output"}, out[loop], model_out[loop]);
  endtask

  function automatic longint random_error(int width);
    longint low = -(longint'(1) << (width - 1));
    longint high = (longint'(1) << (width - 1)) - 1;
    case (rand_range(0, 5))
      0: return 0;
      1: return rand_range(-300, 300);
      2: return rand_range(low, low + 64);
      3: return rand_range(high - 64, high);
      default: return rand_range(low, high);
    endcase
  endfunction

  function automatic gain_t random_gain();
    case (rand_range(0, 4))
      0: return '0;
      1: return gain_t'(16'h0400);
      2: return gain_t'(rand_range(1, 64));
      default: return gain_t'(rand_range(0, 65535));
    endcase
  endfunction

  function automatic drive_t random_drive(loop_e loop);
    drive_t in = '{default: '0};
    int width = (loop == LOOP_HOTSPOT) ? HotspotErrorW : RailErrorW;
    in.error = RailErrorW'(random_error(width));
    in.kp    = random_gain();
    in.ki    = random_gain();
    in.up_en = (loop == LOOP_HOTSPOT) ? 1'b1 : 1'(rand_range(0, 1));
    case (loop)
      LOOP_HOTSPOT: in.out_max = power_t'(HotspotFull);
      LOOP_RAIL: begin
        in.out_max = (rand_range(0, 3) == 0) ? POWER_MAX : power_t'(rand_range(0, POWER_MAX));
      end
      default:      in.out_max = POWER_MAX;
    endcase
    in.base = power_t'(rand_range(0, 3) == 0 ? rand_range(0, 4096) : rand_range(0, POWER_MAX));
    case (rand_range(0, 4))
      0: in.ceiling = POWER_MAX;
      1: in.ceiling = power_t'(rand_range(0, in.base));
      2: in.ceiling = in.base;
      default: in.ceiling = power_t'(rand_range(in.base, POWER_MAX));
    endcase
    return in;
  endfunction

  function automatic string loop_name(loop_e loop);
    case (loop)
      LOOP_RAIL:    return "rail";
      LOOP_HOTSPOT: return "hotspot";
      default:      return "package";
    endcase
  endfunction

  // CASES
  task automatic case_random(loop_e loop, int updates);
    start_case({"random_", loop_name(loop)});
    reset_dut();
    for (int n = 0; n < updates; n++) begin
      int abort_at = (rand_range(0, 9) == 0) ? int'(rand_range(0, UpdateCycles)) : -1;
      update(loop, random_drive(loop), abort_at);
      if (n % 500 == 499) reset_dut();
    end
    end_case(updates);
  endtask

  // Held integration, then an error that saturates the integrator both ways
  task automatic case_plain_clamps(loop_e loop);
    drive_t in = '{default: '0};
    int width = (loop == LOOP_HOTSPOT) ? HotspotErrorW : RailErrorW;
    start_case({"clamps_", loop_name(loop)});
    reset_dut();
    in.out_max = (loop == LOOP_HOTSPOT) ? power_t'(HotspotFull) : POWER_MAX;
    in.ki      = gain_t'(16'h0400);
    in.kp      = gain_t'(16'h0400);
    in.up_en   = (loop == LOOP_HOTSPOT);
    for (int n = 0; n < 4; n++) begin
      in.error = RailErrorW'(longint'(1) << (width - 3));
      update(loop, in);
    end
    in.ki = gain_t'(16'hFFFF);
    in.kp = gain_t'(16'hFFFF);
    for (int n = 0; n < 4; n++) begin
      in.error = RailErrorW'(-(longint'(1) << (width - 1)));
      update(loop, in);
    end
    in.up_en = 1'b1;
    for (int n = 0; n < 4; n++) begin
      in.error = RailErrorW'((longint'(1) << (width - 1)) - 1);
      update(loop, in);
    end
    end_case(40);
  endtask

  // The trim runs to its lower bound under a large target, then the target
  // drops under a low ceiling, so that the bounds cross and the trim must
  // come back to the new lower bound
  task automatic case_trim_bounds();
    drive_t in = '{default: '0};
    start_case("trim_bounds");
    reset_dut();
    for (int round = 0; round < 20; round++) begin
      in.base    = power_t'(rand_range(20'h80000, POWER_MAX));
      in.ceiling = POWER_MAX;
      in.kp      = '0;
      in.ki      = gain_t'(16'hFFFF);
      in.up_en   = 1'b0;
      in.error   = RailErrorW'(-(longint'(1) << (RailErrorW - 1)));
      update(LOOP_PACKAGE, in);
      update(LOOP_PACKAGE, in);

      // A large step up with the old trim still below the new lower bound
      in.base    = power_t'(rand_range(256, in.base >> 3));
      in.ceiling = power_t'(rand_range(0, in.base >> 2));
      in.kp      = random_gain();
      in.ki      = gain_t'(rand_range(16'h4000, 16'hFFFF));
      in.up_en   = 1'b1;
      in.error   = RailErrorW'(rand_range(1 << 18, (1 << 20) - 1));
      update(LOOP_PACKAGE, in);

      // The ceiling holds the output above, so read the trim out under a
      // target four times higher with no gain and no ceiling
      in.base    = in.base << 2;
      in.ceiling = POWER_MAX;
      in.kp      = '0;
      in.ki      = '0;
      in.error   = '0;
      update(LOOP_PACKAGE, in);
    end
    end_case(80);
  endtask

  initial begin
    seed_random();

    case_plain_clamps(LOOP_RAIL);
    case_plain_clamps(LOOP_HOTSPOT);
    case_trim_bounds();
    case_random(LOOP_RAIL, 3000);
    case_random(LOOP_HOTSPOT, 3000);
    case_random(LOOP_PACKAGE, 3000);

    if (total_failed != 0) $fatal(1, "%0d PI loop cases failed", total_failed);
    $display("PI loop: all cases passed");
    $finish;
  end

endmodule
