module pg_det_ted
  import pg_pkg::*;
#(
    parameter int unsigned PROJECTIONS = PULSES,
    parameter int unsigned VALUE_W  = MF_W + 1,
    parameter int unsigned RESULT_W = VALUE_W + 1,
    parameter  int unsigned SUM_W    = RESULT_W + 2,
    localparam int unsigned STAGES   = 10
) (
    input  logic                                       clk,
    input  logic        [     STAGES-1:0]              det_ted_stage_valid,
    input  logic        [PROJECTIONS-1:0][VALUE_W-1:0] det_ted_early_late_i_s0,
    input  logic        [PROJECTIONS-1:0][VALUE_W-1:0] det_ted_early_late_q_s0,
    input  logic        [PROJECTIONS-1:0][ANGLE_W-1:0] det_ted_angle_s0,
    input  logic signed [        Q_W-1:0]              det_ted_start_ref_i_s0,
    input  logic signed [        Q_W-1:0]              det_ted_start_ref_q_s0,
    input  logic        [PROJECTIONS-1:0]              det_ted_mask_s4,
    input  logic signed [      SUM_W-1:0]              det_ted_in_phase_s6,
    output logic signed [      ERR_W-1:0]              ted_det_error_s10
);

  localparam int unsigned SPLIT_W = SUM_W / 2;
  localparam int unsigned PARTIAL_W = Q_W + SPLIT_W + 1;
  localparam int unsigned PARTIAL_SUM_W = PARTIAL_W + 2;
  localparam int unsigned TOTAL_W = Q_W + SUM_W + 2;
  localparam int unsigned ERROR_SHIFT = Q_W - 1;
  localparam logic signed [PARTIAL_SUM_W-1:0] ERROR_ROUND = PARTIAL_SUM_W'(1) <<< (ERROR_SHIFT - 1);
  localparam logic signed [TOTAL_W-1:0] ERR_MAX = TOTAL_W'((64'sd1 <<< (ERR_W - 1)) - 1);
  localparam logic signed [TOTAL_W-1:0] ERR_MIN = -TOTAL_W'(64'sd1 <<< (ERR_W - 1));

  function automatic logic signed [ERR_W-1:0] saturate_error(
      input logic signed [TOTAL_W-1:0] value);
    if (value > ERR_MAX) begin
      return ERR_MAX[ERR_W-1:0];
    end else if (value < ERR_MIN) begin
      return ERR_MIN[ERR_W-1:0];
    end
    return value[ERR_W-1:0];
  endfunction

  // quadrature projections of the early-late differences
  logic signed [PROJECTIONS-1:0][RESULT_W-1:0] quadrature_proj_s4;

  for (genvar p = 0; p < PROJECTIONS; p++) begin : g_quadrature
    pg_det_project #(
        .VALUE_W (VALUE_W),
        .RESULT_W(RESULT_W)
    ) u_quadrature_project (
        .clk                   (clk),
        .load_operands_s0      (det_ted_stage_valid[0]),
        .load_products_s1      (det_ted_stage_valid[1]),
        .load_sum_s2           (det_ted_stage_valid[2]),
        .load_result_s3        (det_ted_stage_valid[3]),
        .det_project_value_i_s0(det_ted_early_late_i_s0[p]),
        .det_project_value_q_s0(det_ted_early_late_q_s0[p]),
        .det_project_angle_s0  (det_ted_angle_s0[p] + ANGLE_W'(4)),
        .project_det_result_s4 (quadrature_proj_s4[p])
    );
  end

  // start-state reference along the pipeline
  logic signed [6:1][Q_W-1:0] start_ref_i_s;
  logic signed [6:1][Q_W-1:0] start_ref_q_s;

  always_ff @(posedge clk) begin
    if (det_ted_stage_valid[0]) begin
      start_ref_i_s[1] <= det_ted_start_ref_i_s0;
      start_ref_q_s[1] <= det_ted_start_ref_q_s0;
    end
    for (int stage = 2; stage <= 6; stage++) begin
      if (det_ted_stage_valid[stage-1]) begin
        start_ref_i_s[stage] <= start_ref_i_s[stage-1];
        start_ref_q_s[stage] <= start_ref_q_s[stage-1];
      end
    end
  end

  // masked quadrature sum
  logic signed [SUM_W-1:0] quadrature_s6;

  pg_det_masked_sum #(
      .TERMS (PROJECTIONS),
      .TERM_W(RESULT_W),
      .SUM_W (SUM_W)
  ) u_quadrature_sum (
      .clk             (clk),
      .load_pairs_s4   (det_ted_stage_valid[4]),
      .load_total_s5   (det_ted_stage_valid[5]),
      .det_sum_mask_s4 (det_ted_mask_s4),
      .det_sum_terms_s4(quadrature_proj_s4),
      .sum_det_total_s6(quadrature_s6)
  );

  // partial products, each sum split into an unsigned low part and a signed
  // high part
  logic signed [SUM_W-1:0] in_phase_s6;
  logic signed [PARTIAL_W-1:0] partial_low_i_s7;
  logic signed [PARTIAL_W-1:0] partial_high_i_s7;
  logic signed [PARTIAL_W-1:0] partial_low_q_s7;
  logic signed [PARTIAL_W-1:0] partial_high_q_s7;

  assign in_phase_s6 = det_ted_in_phase_s6;

  always_ff @(posedge clk) begin
    if (det_ted_stage_valid[6]) begin
      partial_low_i_s7  <= $signed(start_ref_i_s[6]) * $signed({1'b0, in_phase_s6[SPLIT_W-1:0]});
      partial_high_i_s7 <= $signed(start_ref_i_s[6]) * $signed(in_phase_s6[SUM_W-1:SPLIT_W]);
      partial_low_q_s7  <= $signed(start_ref_q_s[6]) * $signed({1'b0, quadrature_s6[SPLIT_W-1:0]});
      partial_high_q_s7 <= $signed(start_ref_q_s[6]) * $signed(quadrature_s6[SUM_W-1:SPLIT_W]);
    end
  end

  // low and high sums, rounding constant in the low sum
  logic signed [PARTIAL_SUM_W-1:0] low_s8;
  logic signed [PARTIAL_SUM_W-1:0] high_s8;

  always_ff @(posedge clk) begin
    if (det_ted_stage_valid[7]) begin
      low_s8  <= PARTIAL_SUM_W'(partial_low_i_s7) + PARTIAL_SUM_W'(partial_low_q_s7) + ERROR_ROUND;
      high_s8 <= PARTIAL_SUM_W'(partial_high_i_s7) + PARTIAL_SUM_W'(partial_high_q_s7);
    end
  end

  // sum and error
  logic signed [TOTAL_W-1:0] total_s9;

  always_ff @(posedge clk) begin
    if (det_ted_stage_valid[8]) begin
      total_s9 <= (TOTAL_W'(high_s8) <<< SPLIT_W) + TOTAL_W'(low_s8);
    end
    if (det_ted_stage_valid[9]) begin
      ted_det_error_s10 <= saturate_error(total_s9 >>> ERROR_SHIFT);
    end
  end

endmodule
