module pg_mf_lane
  import pg_pkg::*;
#(
    parameter int unsigned TAG_W = 4,
    parameter int unsigned TAP_COUNT = TAPS
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 bank_lane_valid,
    input  logic      [    TAG_W-1:0]            bank_lane_tag,
    input  sample_t   [TAP_COUNT-1:0]            bank_lane_samples,
    input  logic      [TAP_COUNT-1:0][TAP_W-1:0] bank_lane_taps,
    output logic                                 lane_bank_valid,
    output logic      [    TAG_W-1:0]            lane_bank_tag,
    output mf_value_t                            lane_bank_result
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned COMPONENTS = 2;
  localparam int unsigned PRODUCT_W = 2 * TAP_W;
  localparam int unsigned TAP_HALF_W = TAP_W / 2;
  localparam int unsigned PARTIAL_LOW_W = SAMPLE_W + TAP_HALF_W + 1;
  localparam int unsigned PARTIAL_HIGH_W = SAMPLE_W + TAP_HALF_W;
  localparam int unsigned PAIRS = TAP_COUNT / 2;
  localparam int unsigned LEVELS = STAGES - 3;
  localparam int unsigned ROUND_SHIFT = 16;

  // A product never exceeds 2**(PRODUCT_W-2) in magnitude, so the sum of every
  // product and the rounding half fits in SUM_W bits and no level can wrap.
  localparam int unsigned SUM_W = PRODUCT_W - 1 + $clog2(TAP_COUNT + 1);
  localparam int unsigned ROUNDED_W = SUM_W - ROUND_SHIFT;

  typedef logic signed [MF_W-1:0] mf_component_t;

  // terms left after each tree level
  function automatic int unsigned level_terms(input int unsigned level);
    int unsigned terms = PAIRS;
    for (int unsigned step = 1; step < level; step++) begin
      terms = (terms + 1) / 2;
    end
    return terms;
  endfunction

  // The rounding half joins the odd term carried by the first level that has
  // one, which for 20 taps is the third. A tree without an odd carry adds it
  // to the lone sum on the level after the last pair.
  function automatic int unsigned round_level();
    for (int unsigned level = 2; level <= LEVELS; level++) begin
      if (level_terms(level - 1) % 2 == 1) begin
        return level;
      end
    end
    return 0;
  endfunction

  localparam int unsigned ROUND_LEVEL = round_level();

  if (TAP_COUNT % 2 != 0 || TAP_COUNT < 4 || ROUND_LEVEL == 0) begin : g_tap_count_check
    $error("pg_mf_lane: TAP_COUNT %0d is odd or does not fit the adder tree", TAP_COUNT);
  end

  // the rounding half is added in the tree, so only the clamp is left
  function automatic mf_component_t saturate(input logic signed [ROUNDED_W-1:0] rounded);
    if (rounded > ROUNDED_W'(2 ** (MF_W - 1) - 1)) begin
      return mf_component_t'(2 ** (MF_W - 1) - 1);
    end else if (rounded < -ROUNDED_W'(2 ** (MF_W - 1))) begin
      return mf_component_t'(-(2 ** (MF_W - 1)));
    end
    return rounded[MF_W-1:0];
  endfunction

  logic [STAGES:1] stage_valid;
  logic [TAG_W-1:0] stage_tag[STAGES];

  logic signed [SAMPLE_W-1:0] operand_sample_s1[COMPONENTS][TAP_COUNT];
  logic signed [TAP_W-1:0] operand_tap_s1[TAP_COUNT];
  logic signed [PARTIAL_LOW_W-1:0] product_low_s2[COMPONENTS][TAP_COUNT];
  logic signed [PARTIAL_HIGH_W-1:0] product_high_s2[COMPONENTS][TAP_COUNT];
  logic signed [SUM_W-1:0] sum_s7[COMPONENTS];
  mf_value_t result_s8;

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], bank_lane_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (bank_lane_valid) begin
      stage_tag[0] <= bank_lane_tag;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_valid[stage]) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  // operands
  always_ff @(posedge clk) begin
    if (bank_lane_valid) begin
      for (int t = 0; t < TAP_COUNT; t++) begin
        operand_sample_s1[0][t] <= bank_lane_samples[t].i;
        operand_sample_s1[1][t] <= bank_lane_samples[t].q;
        operand_tap_s1[t] <= bank_lane_taps[t];
      end
    end
  end

  // products as two partial products on the tap halves, because a full
  // 16 x 16 multiply misses the slow corner by a few tens of picoseconds
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        for (int t = 0; t < TAP_COUNT; t++) begin
          product_low_s2[c][t] <= PARTIAL_LOW_W'(operand_sample_s1[c][t]) * $signed(
              {1'b0, operand_tap_s1[t][TAP_HALF_W-1:0]}
          );
          product_high_s2[c][t] <= PARTIAL_HIGH_W'(operand_sample_s1[c][t])
              * PARTIAL_HIGH_W'($signed(
              operand_tap_s1[t][TAP_W-1:TAP_HALF_W]
          ));
        end
      end
    end
  end

  // Adder tree, one level per stage, the first level also joining the partial
  // products. A tree that is done before stage 7 registers its sum through the
  // spare levels, so the lane keeps eight stages at every tap count.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned TERMS = level_terms(level);
    localparam int unsigned LEVEL_W = PRODUCT_W + level < SUM_W ? PRODUCT_W + level : SUM_W;

    logic signed [LEVEL_W-1:0] partial_sum[COMPONENTS][TERMS];

    if (level == 1) begin : g_pairs
      always_ff @(posedge clk) begin
        if (stage_valid[2]) begin
          for (int c = 0; c < COMPONENTS; c++) begin
            for (int k = 0; k < TERMS; k++) begin
              partial_sum[c][k] <= (LEVEL_W'(product_high_s2[c][2*k]) <<< TAP_HALF_W)
                  + LEVEL_W'(product_low_s2[c][2*k])
                  + (LEVEL_W'(product_high_s2[c][2*k+1]) <<< TAP_HALF_W)
                  + LEVEL_W'(product_low_s2[c][2*k+1]);
            end
          end
        end
      end
    end else begin : g_sums
      localparam int unsigned INPUT_TERMS = level_terms(level - 1);
      localparam logic signed [LEVEL_W-1:0] CARRY_ADDEND =
          level == ROUND_LEVEL ? LEVEL_W'(1) <<< (ROUND_SHIFT - 1) : '0;

      for (genvar k = 0; k < INPUT_TERMS / 2; k++) begin : g_pair
        always_ff @(posedge clk) begin
          if (stage_valid[level+1]) begin
            for (int c = 0; c < COMPONENTS; c++) begin
              partial_sum[c][k] <= LEVEL_W'(g_level[level-1].partial_sum[c][2*k])
                  + LEVEL_W'(g_level[level-1].partial_sum[c][2*k+1]);
            end
          end
        end
      end

      if (INPUT_TERMS % 2 == 1) begin : g_carry
        always_ff @(posedge clk) begin
          if (stage_valid[level+1]) begin
            for (int c = 0; c < COMPONENTS; c++) begin
              partial_sum[c][TERMS-1] <= LEVEL_W'(g_level[level-1].partial_sum[c][INPUT_TERMS-1])
                  + CARRY_ADDEND;
            end
          end
        end
      end
    end
  end

  for (genvar c = 0; c < COMPONENTS; c++) begin : g_sum
    assign sum_s7[c] = g_level[LEVELS].partial_sum[c][0];
  end

  // round and saturate
  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      result_s8.i <= saturate(sum_s7[0][SUM_W-1:ROUND_SHIFT]);
      result_s8.q <= saturate(sum_s7[1][SUM_W-1:ROUND_SHIFT]);
    end
  end

  assign lane_bank_valid  = stage_valid[STAGES];
  assign lane_bank_tag    = stage_tag[STAGES-1];
  assign lane_bank_result = result_s8;

endmodule
