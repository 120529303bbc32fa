// Cluster MAC pipeline: the dynamic figure of each of four cores.
module hrt_estimator_mac
  import hrt_pkg::*;
(
    input  logic                                                clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                flush_i,
    input  logic                                                walk_valid_i,
    input  logic        [                  1:0]                 walk_core_i,
    input  logic        [      EVENT_IDX_W-1:0]                 walk_event_i,
    input  count_t      [CORES_PER_CLUSTER-1:0][NUM_EVENTS-1:0] count_i,
    input  count_t                                              offset_i,
    input  logic        [      EST_SCALE_W-1:0]                 scale_i,
    input  logic signed [     EST_WEIGHT_W-1:0]                 weight_i,
    input  logic signed [       EST_BIAS_W-1:0]                 bias_i,
    output logic                                                result_valid_o,
    output logic        [                  1:0]                 result_core_o,
    output dpower_t                                             dynamic_o
);

  localparam int unsigned DiffW = COUNT_W + 1;
  localparam int unsigned ScaleHalfW = EST_SCALE_W / 2;
  localparam int unsigned PartW = DiffW + ScaleHalfW + 1;
  localparam int unsigned ProductW = FEATURE_W + EST_WEIGHT_W;
  localparam int unsigned AccW = ProductW + EVENT_IDX_W + 2;
  localparam int unsigned FeatureShift = EST_SCALE_FRAC - FEATURE_FRAC;

  // The split multiply keeps the feature bits from the high partial product up
  if (FeatureShift != ScaleHalfW) begin : g_split_check
    $error("hrt_estimator_mac needs the feature shift at half the scale width");
  end

  typedef struct packed {
    logic       valid;
    logic [1:0] core;
    logic       first;
    logic       last;
  } tag_t;

  // STAGE 0: COUNT SELECT
  // The offset is taken off in stage 1, ahead of the multiply, because the
  // 64-way count select after the walk index fills this stage on its own.
  tag_t                           tag0;
  count_t                         count0;
  count_t                         offset0;
  logic        [ EST_SCALE_W-1:0] scale0;
  logic signed [EST_WEIGHT_W-1:0] weight0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag0    <= '0;
      count0  <= '0;
      offset0 <= '0;
      scale0  <= '0;
      weight0 <= '0;
    end else begin
      tag0.valid <= walk_valid_i & ~flush_i;
      tag0.core  <= walk_core_i;
      tag0.first <= (walk_event_i == '0);
      tag0.last  <= (walk_event_i == EVENT_IDX_W'(NUM_EVENTS - 1));
      if (walk_valid_i) begin
        count0  <= count_i[walk_core_i][walk_event_i];
        offset0 <= offset_i;
        scale0  <= scale_i;
        weight0 <= weight_i;
      end
    end
  end

  // STAGE 1: OFFSET AND SPLIT FEATURE MULTIPLY
  tag_t                           tag1;
  logic signed [       DiffW-1:0] diff;
  logic signed [       PartW-1:0] part_high1;
  logic signed [       PartW-1:0] part_low1;
  logic signed [EST_WEIGHT_W-1:0] weight1;

  assign diff = $signed({1'b0, count0}) - $signed({1'b0, offset0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1       <= '0;
      part_high1 <= '0;
      part_low1  <= '0;
      weight1    <= '0;
    end else begin
      tag1       <= tag0;
      tag1.valid <= tag0.valid & ~flush_i;
      if (tag0.valid) begin
        part_high1 <= PartW'(diff * $signed({1'b0, scale0[EST_SCALE_W-1:ScaleHalfW]}));
        part_low1  <= PartW'(diff * $signed({1'b0, scale0[ScaleHalfW-1:0]}));
        weight1    <= weight0;
      end
    end
  end

  // STAGE 2: PARTIAL SUM WITH ROUNDING
  // The feature keeps the product's bits from 2^12 up, which is where the high
  // partial product starts, so the low partial product only adds its upper
  // part and its bit 11 as the rounding half.
  localparam int unsigned UpperW = PartW + 1;
  tag_t                           tag2;
  logic signed [      UpperW-1:0] upper2;
  logic signed [EST_WEIGHT_W-1:0] weight2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag2    <= '0;
      upper2  <= '0;
      weight2 <= '0;
    end else begin
      tag2       <= tag1;
      tag2.valid <= tag1.valid & ~flush_i;
      if (tag1.valid) begin
        upper2 <= UpperW'(part_high1) + UpperW'(part_low1 >>> ScaleHalfW)
                  + UpperW'({1'b0, part_low1[ScaleHalfW-1]});
        weight2 <= weight1;
      end
    end
  end

  // STAGE 3: FEATURE SATURATION
  localparam int signed FeatureMax = (1 << (FEATURE_W - 1)) - 1;
  localparam int signed FeatureMin = -(1 << (FEATURE_W - 1));
  localparam int unsigned WideFeatureW = UpperW;

  tag_t                           tag3;
  logic signed [   FEATURE_W-1:0] feature3;
  logic signed [EST_WEIGHT_W-1:0] weight3;
  logic signed [WideFeatureW-1:0] wide_feature;

  assign wide_feature = upper2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag3     <= '0;
      feature3 <= '0;
      weight3  <= '0;
    end else begin
      tag3       <= tag2;
      tag3.valid <= tag2.valid & ~flush_i;
      if (tag2.valid) begin
        if (wide_feature > WideFeatureW'(FeatureMax)) begin
          feature3 <= FEATURE_W'(FeatureMax);
        end else if (wide_feature < WideFeatureW'(FeatureMin)) begin
          feature3 <= FEATURE_W'(FeatureMin);
        end else begin
          feature3 <= FEATURE_W'(wide_feature);
        end
        weight3 <= weight2;
      end
    end
  end

  // STAGE 4: WEIGHT MULTIPLY
  tag_t                       tag4;
  logic signed [ProductW-1:0] product4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag4     <= '0;
      product4 <= '0;
    end else begin
      tag4       <= tag3;
      tag4.valid <= tag3.valid & ~flush_i;
      if (tag3.valid) begin
        product4 <= feature3 * weight3;
      end
    end
  end

  // STAGE 5: ACCUMULATE
  // The bias enters on the first event, shifted to the product weight, with
  // the rounding half of the later 12-bit shift set in its empty low bits.
  // The first flag is not needed past the accumulator
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                   tag5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AccW-1:0] acc5;
  logic signed [AccW-1:0] acc_start;

  assign acc_start = (AccW'(bias_i) <<< (FEATURE_FRAC + EST_WEIGHT_FRAC - DPOWER_FRAC))
                     | AccW'(1 << (FEATURE_FRAC + EST_WEIGHT_FRAC - DPOWER_FRAC - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag5 <= '0;
      acc5 <= '0;
    end else begin
      tag5       <= tag4;
      tag5.valid <= tag4.valid & ~flush_i;
      if (tag4.valid) begin
        acc5 <= (tag4.first ? acc_start : acc5) + AccW'(product4);
      end
    end
  end

  // POST 1: DYNAMIC SATURATION
  localparam int unsigned DynShift = FEATURE_FRAC + EST_WEIGHT_FRAC - DPOWER_FRAC;
  localparam int unsigned WideDynW = AccW - DynShift;

  logic                       post_valid1;
  logic        [         1:0] post_core1;
  dpower_t                    dynamic1;
  logic signed [WideDynW-1:0] wide_dynamic;

  assign wide_dynamic = WideDynW'(acc5 >>> DynShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid1 <= 1'b0;
      post_core1  <= '0;
      dynamic1    <= '0;
    end else begin
      post_valid1 <= tag5.valid & tag5.last & ~flush_i;
      post_core1  <= tag5.core;
      if (tag5.valid & tag5.last) begin
        if (wide_dynamic < 0) begin
          dynamic1 <= '0;
        end else if (wide_dynamic > WideDynW'({DPOWER_W{1'b1}})) begin
          dynamic1 <= '1;
        end else begin
          dynamic1 <= DPOWER_W'(wide_dynamic);
        end
      end
    end
  end

  assign result_valid_o = post_valid1;
  assign result_core_o  = post_core1;
  assign dynamic_o      = dynamic1;

`ifndef SYNTHESIS
  // WALK ORDER
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag4.valid && !tag4.first |-> tag5.valid && tag5.core == tag4.core);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag5.valid && tag5.last |=> post_valid1 || $past(
      flush_i
  ));
`endif

endmodule
