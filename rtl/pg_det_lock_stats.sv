module pg_det_lock_stats
  import pg_pkg::*;
#(
    parameter  bit          COHERENT    = 1'b1,
    parameter  int unsigned PROJECTIONS = PULSES,
    parameter  int unsigned Y_W         = MF_W + 1,
    parameter  int unsigned SUM_W       = Y_W + 3,
    localparam int unsigned STAGES      = 11
) (
    input  logic                                              clk,
    input  logic        [            STAGES-1:0]              det_stats_stage_valid,
    input  mf_value_t   [       PROJECTIONS-1:0]              det_stats_ontime_s0,
    input  logic        [       PROJECTIONS-1:0][ANGLE_W-1:0] det_stats_angle_s0,
    input  logic        [COHERENCE_WEIGHT_W-1:0]              det_stats_weight_s0,
    input  logic        [       PROJECTIONS-1:0]              det_stats_mask_s3,
    input  logic signed [           MON_Q_W-1:0]              det_stats_ref_i_s4,
    input  logic signed [           MON_Q_W-1:0]              det_stats_ref_q_s4,
    input  logic signed [               Y_W-1:0]              det_stats_yi_s4,
    input  logic signed [               Y_W-1:0]              det_stats_yq_s4,
    input  logic signed [             SUM_W-1:0]              det_stats_quadrature_s6,
    output logic signed [             ERR_W-1:0]              stats_det_c_ref_s11,
    output logic signed [             ERR_W-1:0]              stats_det_vq_s11,
    output logic signed [             ERR_W-1:0]              stats_det_c_phase_s11
);

  localparam int unsigned SPLIT_W = Y_W / 2;
  localparam int unsigned PARTIAL_W = MON_Q_W + Y_W - SPLIT_W + 1;
  localparam int unsigned PARTIAL_SUM_W = PARTIAL_W + 2;
  localparam int unsigned PRODUCT_W = MON_Q_W + Y_W + 2;
  localparam int unsigned ROUND_SHIFT = 16;
  localparam int unsigned CORRELATION_W = PRODUCT_W - ROUND_SHIFT;
  localparam int unsigned WEIGHTED_W = CORRELATION_W + COHERENCE_WEIGHT_W;
  localparam int unsigned PHASE_WEIGHTED_W = SUM_W + COHERENCE_WEIGHT_W;
  localparam int unsigned DIFF_W = WEIGHTED_W + 1;
  localparam logic signed [PARTIAL_SUM_W-1:0] ROUND = PARTIAL_SUM_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [DIFF_W-1:0] ERR_MAX = DIFF_W'((64'sd1 <<< (ERR_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] ERR_MIN = -DIFF_W'(64'sd1 <<< (ERR_W - 1));

  function automatic logic signed [ERR_W-1:0] saturate_error(input logic signed [DIFF_W-1:0] value);
    if (value > ERR_MAX) begin
      return ERR_MAX[ERR_W-1:0];
    end else if (value < ERR_MIN) begin
      return ERR_MIN[ERR_W-1:0];
    end
    return value[ERR_W-1:0];
  endfunction

  // coherence weight along the pipeline
  logic [9:1][COHERENCE_WEIGHT_W-1:0] weight_s;

  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[0]) begin
      weight_s[1] <= det_stats_weight_s0;
    end
    for (int stage = 2; stage <= 9; stage++) begin
      if (det_stats_stage_valid[stage-1]) begin
        weight_s[stage] <= weight_s[stage-1];
      end
    end
  end

  // reference and monitor projections
  // These copy flops of the parent so that the products start from a flop
  // inside the block and its input ports see no logic.
  logic signed [MON_Q_W-1:0] ref_i_s5;
  logic signed [MON_Q_W-1:0] ref_q_s5;
  logic signed [Y_W-1:0] yi_s5;
  logic signed [Y_W-1:0] yq_s5;

  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[4]) begin
      ref_i_s5 <= det_stats_ref_i_s4;
      ref_q_s5 <= det_stats_ref_q_s4;
      yi_s5    <= det_stats_yi_s4;
      yq_s5    <= det_stats_yq_s4;
    end
  end

  // reference correlation partial products, each projection split into an
  // unsigned low part and a signed high part
  logic signed [SPLIT_W:0] yi_low_s5;
  logic signed [Y_W-SPLIT_W-1:0] yi_high_s5;
  logic signed [SPLIT_W:0] yq_low_s5;
  logic signed [Y_W-SPLIT_W-1:0] yq_high_s5;

  assign yi_low_s5  = $signed({1'b0, yi_s5[SPLIT_W-1:0]});
  assign yi_high_s5 = yi_s5[Y_W-1:SPLIT_W];
  assign yq_low_s5  = $signed({1'b0, yq_s5[SPLIT_W-1:0]});
  assign yq_high_s5 = yq_s5[Y_W-1:SPLIT_W];

  logic signed [PARTIAL_W-1:0] ii_low_s6;
  logic signed [PARTIAL_W-1:0] ii_high_s6;
  logic signed [PARTIAL_W-1:0] qq_low_s6;
  logic signed [PARTIAL_W-1:0] qq_high_s6;
  logic signed [PARTIAL_W-1:0] iq_low_s6;
  logic signed [PARTIAL_W-1:0] iq_high_s6;
  logic signed [PARTIAL_W-1:0] qi_low_s6;
  logic signed [PARTIAL_W-1:0] qi_high_s6;

  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[5]) begin
      ii_low_s6  <= ref_i_s5 * yi_low_s5;
      ii_high_s6 <= ref_i_s5 * yi_high_s5;
      qq_low_s6  <= ref_q_s5 * yq_low_s5;
      qq_high_s6 <= ref_q_s5 * yq_high_s5;
      iq_low_s6  <= ref_i_s5 * yq_low_s5;
      iq_high_s6 <= ref_i_s5 * yq_high_s5;
      qi_low_s6  <= ref_q_s5 * yi_low_s5;
      qi_high_s6 <= ref_q_s5 * yi_high_s5;
    end
  end

  // low and high sums, rounding constant in the low sums
  logic signed [PARTIAL_SUM_W-1:0] in_phase_low_s7;
  logic signed [PARTIAL_SUM_W-1:0] in_phase_high_s7;
  logic signed [PARTIAL_SUM_W-1:0] quadrature_low_s7;
  logic signed [PARTIAL_SUM_W-1:0] quadrature_high_s7;

  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[6]) begin
      in_phase_low_s7 <= PARTIAL_SUM_W'(ii_low_s6) + PARTIAL_SUM_W'(qq_low_s6) + ROUND;
      in_phase_high_s7 <= PARTIAL_SUM_W'(ii_high_s6) + PARTIAL_SUM_W'(qq_high_s6);
      quadrature_low_s7 <= PARTIAL_SUM_W'(iq_low_s6) - PARTIAL_SUM_W'(qi_low_s6) + ROUND;
      quadrature_high_s7 <= PARTIAL_SUM_W'(iq_high_s6) - PARTIAL_SUM_W'(qi_high_s6);
    end
  end

  // rounded correlations
  logic signed [PRODUCT_W-1:0] in_phase_product_s7;
  logic signed [PRODUCT_W-1:0] quadrature_product_s7;
  logic signed [CORRELATION_W-1:0] reference_in_phase_s8;
  logic signed [CORRELATION_W-1:0] reference_quadrature_s8;

  assign in_phase_product_s7 = (PRODUCT_W'(in_phase_high_s7) <<< SPLIT_W)
      + PRODUCT_W'(in_phase_low_s7);
  assign quadrature_product_s7 = (PRODUCT_W'(quadrature_high_s7) <<< SPLIT_W)
      + PRODUCT_W'(quadrature_low_s7);

  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[7]) begin
      reference_in_phase_s8   <= in_phase_product_s7[PRODUCT_W-1:ROUND_SHIFT];
      reference_quadrature_s8 <= quadrature_product_s7[PRODUCT_W-1:ROUND_SHIFT];
    end
  end

  // quadrature magnitude, and the quadrature error for the noncoherent
  // frequency loop
  logic signed [CORRELATION_W-1:0] reference_in_phase_s9;
  logic [CORRELATION_W-1:0] reference_magnitude_s9;
  logic signed [ERR_W-1:0] vq_s9;
  logic signed [ERR_W-1:0] vq_s10;

  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[8]) begin
      vq_s9 <= saturate_error(DIFF_W'(reference_quadrature_s8));
      reference_in_phase_s9 <= reference_in_phase_s8;
      reference_magnitude_s9 <= reference_quadrature_s8[CORRELATION_W-1]
          ? CORRELATION_W'(-reference_quadrature_s8) : CORRELATION_W'(reference_quadrature_s8);
    end
  end

  // weighted quadrature
  logic signed [CORRELATION_W-1:0] reference_in_phase_s10;
  logic [WEIGHTED_W-1:0] reference_weighted_s10;

  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[9]) begin
      vq_s10 <= vq_s9;
      reference_in_phase_s10 <= reference_in_phase_s9;
      reference_weighted_s10 <= WEIGHTED_W'(weight_s[9]) * WEIGHTED_W'(reference_magnitude_s9);
    end
  end

  // reference coherence
  always_ff @(posedge clk) begin
    if (det_stats_stage_valid[10]) begin
      stats_det_vq_s11 <= vq_s10;
      stats_det_c_ref_s11 <= saturate_error(
          DIFF_W'(reference_in_phase_s10)
          - DIFF_W'(reference_weighted_s10 >> COHERENCE_WEIGHT_FRAC_W)
      );
    end
  end

  // phase coherence
  if (COHERENT) begin : g_phase
    logic signed [PROJECTIONS-1:0][Y_W-1:0] in_phase_proj_s4;

    for (genvar p = 0; p < PROJECTIONS; p++) begin : g_pulse
      pg_det_project #(
          .VALUE_W (MF_W),
          .RESULT_W(Y_W)
      ) u_in_phase_project (
          .clk                   (clk),
          .load_operands_s0      (det_stats_stage_valid[0]),
          .load_products_s1      (det_stats_stage_valid[1]),
          .load_sum_s2           (det_stats_stage_valid[2]),
          .load_result_s3        (det_stats_stage_valid[3]),
          .det_project_value_i_s0(det_stats_ontime_s0[p].i),
          .det_project_value_q_s0(det_stats_ontime_s0[p].q),
          .det_project_angle_s0  (det_stats_angle_s0[p]),
          .project_det_result_s4 (in_phase_proj_s4[p])
      );
    end

    // masked in-phase sum
    logic [PROJECTIONS-1:0] mask_s4;
    logic signed [SUM_W-1:0] in_phase_s6;

    always_ff @(posedge clk) begin
      if (det_stats_stage_valid[3]) begin
        mask_s4 <= det_stats_mask_s3;
      end
    end

    pg_det_masked_sum #(
        .TERMS (PROJECTIONS),
        .TERM_W(Y_W),
        .SUM_W (SUM_W)
    ) u_in_phase_sum (
        .clk             (clk),
        .load_pairs_s4   (det_stats_stage_valid[4]),
        .load_total_s5   (det_stats_stage_valid[5]),
        .det_sum_mask_s4 (mask_s4),
        .det_sum_terms_s4(in_phase_proj_s4),
        .sum_det_total_s6(in_phase_s6)
    );

    // magnitudes
    logic [SUM_W-1:0] in_phase_magnitude_s7;
    logic [SUM_W-1:0] quadrature_magnitude_s7;

    always_ff @(posedge clk) begin
      if (det_stats_stage_valid[6]) begin
        in_phase_magnitude_s7 <= in_phase_s6[SUM_W-1] ? SUM_W'(-in_phase_s6) : SUM_W'(in_phase_s6);
        quadrature_magnitude_s7 <= det_stats_quadrature_s6[SUM_W-1]
            ? SUM_W'(-det_stats_quadrature_s6) : SUM_W'(det_stats_quadrature_s6);
      end
    end

    // weighted quadrature
    logic [SUM_W-1:0] in_phase_magnitude_s8;
    logic [PHASE_WEIGHTED_W-1:0] phase_weighted_s8;

    always_ff @(posedge clk) begin
      if (det_stats_stage_valid[7]) begin
        in_phase_magnitude_s8 <= in_phase_magnitude_s7;
        phase_weighted_s8 <= PHASE_WEIGHTED_W'(weight_s[7])
            * PHASE_WEIGHTED_W'(quadrature_magnitude_s7);
      end
    end

    // phase coherence and its wait for the reference coherence
    logic signed [ERR_W-1:0] c_phase_s9;
    logic signed [ERR_W-1:0] c_phase_s10;

    always_ff @(posedge clk) begin
      if (det_stats_stage_valid[8]) begin
        c_phase_s9 <= saturate_error(
            DIFF_W'(in_phase_magnitude_s8) - DIFF_W'(phase_weighted_s8 >> COHERENCE_WEIGHT_FRAC_W));
      end
      if (det_stats_stage_valid[9]) begin
        c_phase_s10 <= c_phase_s9;
      end
      if (det_stats_stage_valid[10]) begin
        stats_det_c_phase_s11 <= c_phase_s10;
      end
    end
  end else begin : g_no_phase
    assign stats_det_c_phase_s11 = '0;
  end

endmodule
