// Fixed-point PI loop with output clamp and conditional integration.
module hrt_pi_loop
  import hrt_pkg::*;
#(
    parameter int unsigned                ErrorWidth  = POWER_W + 1,
    parameter int unsigned                OutWidth    = POWER_W,
    parameter logic        [OutWidth-1:0] ResetOut    = '1,
    parameter bit                         Feedforward = 1'b0  // integrator is a trim on base_i
) (
    input  logic                         clk_i,
    // The assertions disable on the reset, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         start_i,
    input  logic                         abort_i,
    input  logic signed [ErrorWidth-1:0] error_i,
    input  gain_t                        kp_i,
    input  gain_t                        ki_i,
    input  logic                         up_en_i,    // integrator may rise
    input  logic        [  OutWidth-1:0] out_max_i,
    // Feedforward only: target, trim bound and ceiling of the integrated output
    input  logic        [  OutWidth-1:0] base_i      = '0,
    input  logic        [  OutWidth-1:0] trim_max_i  = '0,
    input  logic        [  OutWidth-1:0] ceiling_i   = '1,
    input  logic signed [  OutWidth+2:0] shift_i     = '0,  // added to a trim, with Feedforward
    output logic        [  OutWidth-1:0] out_o,
    output logic                         busy_o
);

  // WIDTHS
  localparam int unsigned ProductWidth = ErrorWidth + GAIN_W + 1;
  localparam int unsigned StateWidth = OutWidth + PI_GAIN_FRAC + 1;
  localparam int unsigned SumWidth = ((ProductWidth > StateWidth) ? ProductWidth : StateWidth) + 2;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef enum logic [2:0] {
    PiIdle,
    PiMulIntegral,
    PiMulProportional,
    PiClampIntegral,
    PiSumOutput,
    PiClampOutput
  } pi_state_e;

  pi_state_e                    state_q;
  logic signed [ErrorWidth-1:0] error_q;
  gain_t                        kp_q;
  gain_t                        ki_q;
  logic                         up_en_q;
  logic        [  OutWidth-1:0] out_max_q;
  product_t                     product_q;
  sum_t                         integral_q;  // OutWidth.PI_GAIN_FRAC, a signed trim with Feedforward
  sum_t                         base_q;
  sum_t                         trim_max_q;
  sum_t                         rise_q;  // ceiling less base
  sum_t                         shift_q;
  sum_t                         integral_min_q;
  sum_t                         integral_max_q;
  sum_t                         offset_q;  // base plus proportional term
  sum_t                         integral_sum_q;
  sum_t                         integral_next_q;
  sum_t                         out_sum_q;

  // DATAPATH
  sum_t                         integral_max;
  sum_t                         product_ext;
  product_t                     product;
  gain_t                        gain_sel;
  logic                         hold_integral;
  sum_t                         out_rounded;
  sum_t                         out_max_ext;

  assign gain_sel      = (state_q == PiMulIntegral) ? ki_q : kp_q;
  assign product       = error_q * $signed({1'b0, gain_sel});
  assign product_ext   = sum_t'(product_q);
  assign integral_max  = sum_t'({out_max_q, {PI_GAIN_FRAC{1'b0}}});
  assign out_max_ext   = sum_t'(out_max_q);

  // A trim stays within plus or minus its bound, and integration never takes
  // base plus trim above the ceiling unless it was already there.
  function automatic sum_t upper_bound(sum_t integral, sum_t rise, sum_t trim_max);
    sum_t limit;
    limit = (rise > integral) ? rise : integral;
    return (limit < trim_max) ? limit : trim_max;
  endfunction

  function automatic logic [OutWidth-1:0] out_cap(logic [OutWidth-1:0] out_max,
                                                 logic [OutWidth-1:0] ceiling);
    return (Feedforward && ceiling < out_max) ? ceiling : out_max;
  endfunction

  // The integrator step has the sign of the error because the gain is unsigned.
  assign hold_integral = !up_en_q && !error_q[ErrorWidth-1];

  assign out_rounded   = out_sum_q >>> PI_GAIN_FRAC;

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PiIdle;
      error_q         <= '0;
      kp_q            <= '0;
      ki_q            <= '0;
      up_en_q         <= 1'b0;
      out_max_q       <= '0;
      product_q       <= '0;
      base_q          <= '0;
      trim_max_q      <= '0;
      rise_q          <= '0;
      shift_q         <= '0;
      integral_min_q  <= '0;
      integral_max_q  <= '0;
      offset_q        <= '0;
      integral_q      <= Feedforward ? '0 : sum_t'({ResetOut, {PI_GAIN_FRAC{1'b0}}});
      integral_sum_q  <= '0;
      integral_next_q <= '0;
      out_sum_q       <= '0;
      out_o           <= ResetOut;
    end else begin
      unique case (state_q)
        PiIdle: begin
          if (start_i && !abort_i) begin
            error_q   <= error_i;
            kp_q      <= kp_i;
            ki_q      <= ki_i;
            up_en_q   <= up_en_i;
            out_max_q  <= out_cap(out_max_i, ceiling_i);
            base_q     <= Feedforward ? sum_t'({base_i, {PI_GAIN_FRAC{1'b0}}}) : '0;
            trim_max_q <= Feedforward ? sum_t'({trim_max_i, {PI_GAIN_FRAC{1'b0}}}) : '0;
            shift_q    <= Feedforward ? sum_t'(shift_i) <<< PI_GAIN_FRAC : '0;
            rise_q     <= Feedforward ? sum_t'({ceiling_i, {PI_GAIN_FRAC{1'b0}}})
                                        - sum_t'({base_i, {PI_GAIN_FRAC{1'b0}}}) : '0;
            state_q    <= PiMulIntegral;
          end
        end

        PiMulIntegral: begin
          product_q <= product;
          if (Feedforward) begin
            integral_min_q <= -trim_max_q;
            integral_max_q <= upper_bound(integral_q, rise_q, trim_max_q);
          end else begin
            integral_min_q <= '0;
            integral_max_q <= integral_max;
          end
          state_q <= PiMulProportional;
        end

        PiMulProportional: begin
          product_q      <= product;
          integral_sum_q <= (hold_integral ? integral_q : integral_q + product_ext) + shift_q;
          state_q        <= PiClampIntegral;
        end

        // The upper bound wins when the bounds cross, and the lower one is
        // applied last, so a trim bound that shrank pulls the trim back in.
        PiClampIntegral: begin
          if (integral_sum_q < integral_min_q) begin
            integral_next_q <= integral_min_q;
          end else if (integral_sum_q > integral_max_q) begin
            integral_next_q <= (integral_max_q < integral_min_q) ? integral_min_q : integral_max_q;
          end else begin
            integral_next_q <= integral_sum_q;
          end
          offset_q <= base_q + product_ext;
          state_q  <= PiSumOutput;
        end

        // Adding half an LSB here rounds the output to nearest, ties upward.
        PiSumOutput: begin
          out_sum_q <= integral_next_q + offset_q + sum_t'(1 << (PI_GAIN_FRAC - 1));
          state_q   <= PiClampOutput;
        end

        PiClampOutput: begin
          if (!abort_i) begin
            if (out_rounded < 0) begin
              out_o <= '0;
            end else if (out_rounded > out_max_ext) begin
              out_o <= out_max_q;
            end else begin
              out_o <= out_rounded[OutWidth-1:0];
            end
            integral_q <= integral_next_q;
          end
          state_q <= PiIdle;
        end

        default: state_q <= PiIdle;
      endcase

      if (abort_i && state_q != PiIdle) begin
        state_q <= PiIdle;
      end
    end
  end

  assign busy_o = (state_q != PiIdle);

  // ASSERTIONS
`ifndef SYNTHESIS
  // A start while busy would be lost
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("hrt_pi_loop: start while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (start_i && !abort_i && !busy_o) ##1 !abort_i [*5] |=> !busy_o)
  else $error("hrt_pi_loop: update longer than five cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      busy_o
  ) && !$past(
      abort_i
  ) |-> out_o <= out_max_q)
  else $error("hrt_pi_loop: output above its clamp");

  assert property (@(posedge clk_i) disable iff (!rst_ni) Feedforward || integral_q >= 0)
  else $error("hrt_pi_loop: negative integrator");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == PiSumOutput |->
    integral_next_q >= integral_min_q
      && (integral_next_q <= integral_max_q || integral_next_q == integral_min_q))
  else $error("hrt_pi_loop: integrator outside its bounds");
`endif

endmodule
