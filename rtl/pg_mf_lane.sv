module pg_mf_lane
  import pg_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             bank_lane_valid,
    input  logic      [TAG_W-1:0]            bank_lane_tag,
    input  sample_t   [ TAPS-1:0]            bank_lane_samples,
    input  logic      [ TAPS-1:0][TAP_W-1:0] bank_lane_taps,
    output logic                             lane_bank_valid,
    output logic      [TAG_W-1:0]            lane_bank_tag,
    output mf_value_t                        lane_bank_result
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned COMPONENTS = 2;
  localparam int unsigned PRODUCT_W = 2 * TAP_W;
  localparam int unsigned TAP_HALF_W = TAP_W / 2;
  localparam int unsigned PARTIAL_LOW_W = SAMPLE_W + TAP_HALF_W + 1;
  localparam int unsigned PARTIAL_HIGH_W = SAMPLE_W + TAP_HALF_W;
  localparam int unsigned LEVEL1_TERMS = TAPS / 2;
  localparam int unsigned LEVEL2_TERMS = LEVEL1_TERMS / 2;
  localparam int unsigned LEVEL3_TERMS = 3;
  localparam int unsigned LEVEL4_TERMS = 2;
  localparam int unsigned LEVEL1_W = PRODUCT_W + 1;
  localparam int unsigned LEVEL2_W = PRODUCT_W + 2;
  localparam int unsigned LEVEL3_W = PRODUCT_W + 3;
  localparam int unsigned SUM_W = PRODUCT_W + 4;
  localparam int unsigned ROUND_SHIFT = 16;
  localparam int unsigned ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam logic signed [LEVEL3_W-1:0] ROUND_HALF = LEVEL3_W'(1) <<< (ROUND_SHIFT - 1);

  typedef logic signed [MF_W-1:0] mf_component_t;

  // the rounding half is added at the third tree level, so only the clamp is left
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

  logic signed [SAMPLE_W-1:0] operand_sample_s1[COMPONENTS][TAPS];
  logic signed [TAP_W-1:0] operand_tap_s1[TAPS];
  logic signed [PARTIAL_LOW_W-1:0] product_low_s2[COMPONENTS][TAPS];
  logic signed [PARTIAL_HIGH_W-1:0] product_high_s2[COMPONENTS][TAPS];
  logic signed [LEVEL1_W-1:0] level1_s3[COMPONENTS][LEVEL1_TERMS];
  logic signed [LEVEL2_W-1:0] level2_s4[COMPONENTS][LEVEL2_TERMS];
  logic signed [LEVEL3_W-1:0] level3_s5[COMPONENTS][LEVEL3_TERMS];
  logic signed [SUM_W-1:0] level4_s6[COMPONENTS][LEVEL4_TERMS];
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
      for (int t = 0; t < TAPS; t++) begin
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
        for (int t = 0; t < TAPS; t++) begin
          product_low_s2[c][t] <= PARTIAL_LOW_W'(operand_sample_s1[c][t]) * $signed(
              {1'b0, operand_tap_s1[t][TAP_HALF_W-1:0]}
          );
          product_high_s2[c][t] <= PARTIAL_HIGH_W'(operand_sample_s1[c][t])
              * PARTIAL_HIGH_W'($signed(operand_tap_s1[t][TAP_W-1:TAP_HALF_W]));
        end
      end
    end
  end

  // adder tree, one level per stage, the first level also joining the partial products
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        for (int k = 0; k < LEVEL1_TERMS; k++) begin
          level1_s3[c][k] <= (LEVEL1_W'(product_high_s2[c][2*k]) <<< TAP_HALF_W)
              + LEVEL1_W'(product_low_s2[c][2*k])
              + (LEVEL1_W'(product_high_s2[c][2*k+1]) <<< TAP_HALF_W)
              + LEVEL1_W'(product_low_s2[c][2*k+1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        for (int k = 0; k < LEVEL2_TERMS; k++) begin
          level2_s4[c][k] <= LEVEL2_W'(level1_s3[c][2*k]) + LEVEL2_W'(level1_s3[c][2*k+1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        level3_s5[c][0] <= LEVEL3_W'(level2_s4[c][0]) + LEVEL3_W'(level2_s4[c][1]);
        level3_s5[c][1] <= LEVEL3_W'(level2_s4[c][2]) + LEVEL3_W'(level2_s4[c][3]);
        level3_s5[c][2] <= LEVEL3_W'(level2_s4[c][4]) + ROUND_HALF;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        level4_s6[c][0] <= SUM_W'(level3_s5[c][0]) + SUM_W'(level3_s5[c][1]);
        level4_s6[c][1] <= SUM_W'(level3_s5[c][2]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        sum_s7[c] <= level4_s6[c][0] + level4_s6[c][1];
      end
    end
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
