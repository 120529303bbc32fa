// Shared bilinear leakage interpolator with per-rail calibration.
module hrt_estimator_leakage
  import hrt_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     start_i,
    input  logic                                                     flush_i,
    input  logic    [NUM_CLUSTERS-1:0][  VOLTAGE_W-1:0]              voltage_i,
    input  temp_t   [NUM_CLUSTERS-1:0]                               temp_i,
    input  gain_t   [NUM_CLUSTERS-1:0]                               gain_i,
    input  spower_t [NUM_CLUSTERS-1:0]                               offset_i,
    input  logic    [ LEAK_POINTS-1:0][LEAK_POINTS-1:0][POWER_W-1:0] table_i,
    input  logic    [   VOLTAGE_W-1:0]                               v_base_i,
    input  logic    [LEAK_SHIFT_W-1:0]                               v_shift_i,
    input  temp_t                                                    t_base_i,
    input  logic    [LEAK_SHIFT_W-1:0]                               t_shift_i,
    output power_t  [NUM_CLUSTERS-1:0]                               leak_o,
    output power_t  [NUM_CLUSTERS-1:0]                               leak_cal_o,
    output logic                                                     valid_o
);

  localparam int unsigned PointIdxW = $clog2(LEAK_POINTS);
  localparam int unsigned FracW = 16;
  localparam int unsigned RowFrac = 4;
  localparam int unsigned RowW = POWER_W + RowFrac;
  localparam int unsigned Lerp1W = POWER_W + FracW + 2;
  localparam int unsigned Lerp2W = RowW + FracW + 2;
  localparam int unsigned CalW = POWER_W + GAIN_W + 2;
  localparam int unsigned LeakHalfW = POWER_W / 2;

  typedef logic [PointIdxW-1:0] point_t;
  typedef logic [FracW-1:0] frac_t;
  typedef logic [CLUSTER_IDX_W-1:0] cluster_t;

  // BREAKPOINT SEARCH
  // Both axes share the same arithmetic, so one function serves both. A
  // shift above 12 leaves every reading in the first segment.
  function automatic logic [PointIdxW+FracW-1:0] locate(
      input logic [11:0] value, input logic [11:0] base, input logic [LEAK_SHIFT_W-1:0] shift);
    logic   [11:0] delta;
    logic   [11:0] segment;
    logic   [11:0] remainder;
    point_t        index;
    frac_t         frac;
    delta     = value - base;
    segment   = delta >> shift;
    remainder = delta & ~(12'hfff << shift);
    index     = '0;
    frac      = '0;
    if (value < base) begin
      index = '0;
      frac  = '0;
    end else if (segment >= 12'(LEAK_POINTS - 1)) begin
      index = point_t'(LEAK_POINTS - 1);
      frac  = '0;
    end else begin
      index = point_t'(segment);
      frac  = frac_t'({4'b0, remainder} << (5'(FracW) - 5'(shift)));
    end
    return {index, frac};
  endfunction

  // PAIR SEQUENCING
  logic     running;
  cluster_t pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running <= 1'b0;
      pair    <= '0;
    end else if (flush_i) begin
      running <= 1'b0;
      pair    <= '0;
    end else if (start_i) begin
      running <= 1'b1;
      pair    <= '0;
    end else if (running) begin
      pair    <= pair + 1'b1;
      running <= (pair != cluster_t'(NUM_CLUSTERS - 1));
    end
  end

  // STAGE 0: INDEX AND FRACTION
  logic     valid0;
  cluster_t pair0;
  point_t   v_index0;
  point_t   t_index0;
  frac_t    v_frac0;
  frac_t    t_frac0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0   <= 1'b0;
      pair0    <= '0;
      v_index0 <= '0;
      t_index0 <= '0;
      v_frac0  <= '0;
      t_frac0  <= '0;
    end else begin
      valid0 <= running & ~flush_i;
      pair0  <= pair;
      if (running) begin
        {v_index0, v_frac0} <= locate(voltage_i[pair], v_base_i, v_shift_i);
        {t_index0, t_frac0} <= locate(temp_i[pair], t_base_i, t_shift_i);
      end
    end
  end

  // STAGE 1: TABLE SELECT
  logic     valid1;
  cluster_t pair1;
  frac_t    v_frac1;
  frac_t    t_frac1;
  power_t   low_low1;  // lower temperature, lower voltage
  power_t   low_high1;  // lower temperature, upper voltage
  power_t   high_low1;  // upper temperature, lower voltage
  power_t   high_high1;  // upper temperature, upper voltage
  point_t   v_next;
  point_t   t_next;

  assign v_next = (v_index0 == point_t'(LEAK_POINTS - 1)) ? v_index0 : v_index0 + 1'b1;
  assign t_next = (t_index0 == point_t'(LEAK_POINTS - 1)) ? t_index0 : t_index0 + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1     <= 1'b0;
      pair1      <= '0;
      v_frac1    <= '0;
      t_frac1    <= '0;
      low_low1   <= '0;
      low_high1  <= '0;
      high_low1  <= '0;
      high_high1 <= '0;
    end else begin
      valid1 <= valid0 & ~flush_i;
      pair1  <= pair0;
      if (valid0) begin
        v_frac1    <= v_frac0;
        t_frac1    <= t_frac0;
        low_low1   <= table_i[t_index0][v_index0];
        low_high1  <= table_i[t_index0][v_next];
        high_low1  <= table_i[t_next][v_index0];
        high_high1 <= table_i[t_next][v_next];
      end
    end
  end

  // STAGE 2: VOLTAGE DIFFERENCES
  logic                    valid2;
  cluster_t                pair2;
  frac_t                   v_frac2;
  frac_t                   t_frac2;
  power_t                  low_base2;
  power_t                  high_base2;
  logic signed [POWER_W:0] low_step2;
  logic signed [POWER_W:0] high_step2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2     <= 1'b0;
      pair2      <= '0;
      v_frac2    <= '0;
      t_frac2    <= '0;
      low_base2  <= '0;
      high_base2 <= '0;
      low_step2  <= '0;
      high_step2 <= '0;
    end else begin
      valid2 <= valid1 & ~flush_i;
      pair2  <= pair1;
      if (valid1) begin
        v_frac2    <= v_frac1;
        t_frac2    <= t_frac1;
        low_base2  <= low_low1;
        high_base2 <= high_low1;
        low_step2  <= $signed({1'b0, low_high1}) - $signed({1'b0, low_low1});
        high_step2 <= $signed({1'b0, high_high1}) - $signed({1'b0, high_low1});
      end
    end
  end

  // STAGE 3: VOLTAGE MULTIPLY
  logic                     valid3;
  cluster_t                 pair3;
  frac_t                    t_frac3;
  power_t                   low_base3;
  power_t                   high_base3;
  logic signed [Lerp1W-1:0] low_part3;
  logic signed [Lerp1W-1:0] high_part3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3     <= 1'b0;
      pair3      <= '0;
      t_frac3    <= '0;
      low_base3  <= '0;
      high_base3 <= '0;
      low_part3  <= '0;
      high_part3 <= '0;
    end else begin
      valid3 <= valid2 & ~flush_i;
      pair3  <= pair2;
      if (valid2) begin
        t_frac3    <= t_frac2;
        low_base3  <= low_base2;
        high_base3 <= high_base2;
        low_part3  <= low_step2 * $signed({1'b0, v_frac2});
        high_part3 <= high_step2 * $signed({1'b0, v_frac2});
      end
    end
  end

  // STAGE 4: VOLTAGE LERP
  // Rows keep four extra fraction bits for the temperature lerp.
  localparam int unsigned RowShift = FracW - RowFrac;

  logic                     valid4;
  cluster_t                 pair4;
  frac_t                    t_frac4;
  logic        [  RowW-1:0] low_row4;
  logic        [  RowW-1:0] high_row4;
  logic signed [Lerp1W-1:0] low_sum;
  logic signed [Lerp1W-1:0] high_sum;

  assign low_sum = $signed(
      {2'b0, low_base3, {FracW{1'b0}}}
  ) + low_part3 + $signed(
      Lerp1W'(1 << (RowShift - 1))
  );
  assign high_sum = $signed(
      {2'b0, high_base3, {FracW{1'b0}}}
  ) + high_part3 + $signed(
      Lerp1W'(1 << (RowShift - 1))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4    <= 1'b0;
      pair4     <= '0;
      t_frac4   <= '0;
      low_row4  <= '0;
      high_row4 <= '0;
    end else begin
      valid4 <= valid3 & ~flush_i;
      pair4  <= pair3;
      if (valid3) begin
        t_frac4   <= t_frac3;
        low_row4  <= RowW'(low_sum >>> RowShift);
        high_row4 <= RowW'(high_sum >>> RowShift);
      end
    end
  end

  // STAGE 5: TEMPERATURE DIFFERENCE
  logic                   valid5;
  cluster_t               pair5;
  frac_t                  t_frac5;
  logic        [RowW-1:0] row5;
  logic signed [  RowW:0] row_step5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5    <= 1'b0;
      pair5     <= '0;
      t_frac5   <= '0;
      row5      <= '0;
      row_step5 <= '0;
    end else begin
      valid5 <= valid4 & ~flush_i;
      pair5  <= pair4;
      if (valid4) begin
        t_frac5   <= t_frac4;
        row5      <= low_row4;
        row_step5 <= $signed({1'b0, high_row4}) - $signed({1'b0, low_row4});
      end
    end
  end

  // STAGE 6: TEMPERATURE MULTIPLY
  logic                     valid6;
  cluster_t                 pair6;
  logic        [  RowW-1:0] row6;
  logic signed [Lerp2W-1:0] row_part6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6    <= 1'b0;
      pair6     <= '0;
      row6      <= '0;
      row_part6 <= '0;
    end else begin
      valid6 <= valid5 & ~flush_i;
      pair6  <= pair5;
      if (valid5) begin
        row6      <= row5;
        row_part6 <= row_step5 * $signed({1'b0, t_frac5});
      end
    end
  end

  // STAGE 7: TEMPERATURE LERP
  // The cluster gain is selected here, a stage ahead of its multiply.
  localparam int unsigned LeakShift = FracW + RowFrac;

  logic                     valid7;
  cluster_t                 pair7;
  power_t                   leak7;
  gain_t                    gain7;
  logic signed [Lerp2W-1:0] leak_sum;

  assign leak_sum = $signed(
      {2'b0, row6, {FracW{1'b0}}}
  ) + row_part6 + $signed(
      Lerp2W'(1 << (LeakShift - 1))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid7 <= 1'b0;
      pair7  <= '0;
      leak7  <= '0;
      gain7  <= '0;
    end else begin
      valid7 <= valid6 & ~flush_i;
      pair7  <= pair6;
      if (valid6) begin
        leak7 <= POWER_W'(leak_sum >>> LeakShift);
        gain7 <= gain_i[pair6];
      end
    end
  end

  // STAGE 8: CALIBRATION MULTIPLY
  logic                            valid8;
  cluster_t                        pair8;
  logic     [GAIN_W+LeakHalfW-1:0] cal_high8;
  logic     [GAIN_W+LeakHalfW-1:0] cal_low8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid8    <= 1'b0;
      pair8     <= '0;
      cal_high8 <= '0;
      cal_low8  <= '0;
    end else begin
      valid8 <= valid7 & ~flush_i;
      pair8  <= pair7;
      if (valid7) begin
        cal_high8 <= gain7 * leak7[POWER_W-1:LeakHalfW];
        cal_low8  <= gain7 * leak7[LeakHalfW-1:0];
      end
    end
  end

  // STAGE 9: CALIBRATION SUM
  // A rail offset is shared by its eight cores, so each core takes an eighth,
  // added here at the gain weight (14 fraction bits) before the rounding shift.
  localparam int unsigned OffsetShift = CAL_GAIN_FRAC - 3;

  logic                   valid9;
  cluster_t               pair9;
  logic signed [CalW-1:0] cal_sum9;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid9   <= 1'b0;
      pair9    <= '0;
      cal_sum9 <= '0;
    end else begin
      valid9 <= valid8 & ~flush_i;
      pair9  <= pair8;
      if (valid8) begin
        cal_sum9 <= $signed(CalW'({cal_high8, {LeakHalfW{1'b0}}}) + CalW'(cal_low8)
                            + CalW'(1 << (CAL_GAIN_FRAC - 1))) +
            (CalW'(offset_i[pair8]) <<< OffsetShift);
      end
    end
  end

  // STAGE 10: SATURATION AND RESULT
  localparam int unsigned CalIntW = CalW - CAL_GAIN_FRAC;

  logic signed [CalIntW-1:0] cal_int;

  assign cal_int = CalIntW'(cal_sum9 >>> CAL_GAIN_FRAC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_o     <= '0;
      leak_cal_o <= '0;
      valid_o    <= 1'b0;
    end else begin
      if (start_i | flush_i) begin
        valid_o <= 1'b0;
      end else if (valid9 && pair9 == cluster_t'(NUM_CLUSTERS - 1)) begin
        valid_o <= 1'b1;
      end

      if (valid7) begin
        leak_o[pair7] <= leak7;
      end

      if (valid9) begin
        if (cal_int < 0) begin
          leak_cal_o[pair9] <= '0;
        end else if (cal_int > $signed(CalIntW'(POWER_MAX))) begin
          leak_cal_o[pair9] <= POWER_MAX;
        end else begin
          leak_cal_o[pair9] <= POWER_W'(cal_int);
        end
      end
    end
  end

endmodule
