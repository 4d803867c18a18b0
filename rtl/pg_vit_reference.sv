module pg_vit_reference
  import pg_pkg::*;
#(
    parameter  int unsigned TRELLIS_STATES  = STATES,
    parameter  int unsigned ENDS            = 4,
    localparam int unsigned TRELLIS_STATE_W = $clog2(TRELLIS_STATES),
    localparam int unsigned REF_W           = 2 * Q_W
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         select_valid_s1,
    input  logic [TRELLIS_STATES-1:0][   REF_W-1:0]                      old_reference_s1,
    input  logic [          ENDS-1:0][BRANCHES-1:0][TRELLIS_STATE_W-1:0] start_state_s1,
    input  logic [          ENDS-1:0][BRANCHES-1:0][          REF_W-1:0] correlation_s1,
    input  logic [    BM_SHIFT_W-1:0]                                    bm_shift_s1,
    output logic [          ENDS-1:0][BRANCHES-1:0][           BM_W-1:0] branch_metric_s6,
    output logic [          ENDS-1:0][BRANCHES-1:0][          REF_W-1:0] candidate_reference_s6
);

  localparam int unsigned SPLIT_W = Q_W / 2;
  localparam int unsigned PARTIAL_W = Q_W + SPLIT_W + 1;
  localparam int unsigned PARTIAL_SUM_W = PARTIAL_W + 1;
  localparam int unsigned LAMBDA_W = 2 * Q_W + 2;
  localparam int unsigned LAMBDA_SHIFT = Q_W - 1;
  localparam int unsigned STEP_W = Q_W + 2;
  localparam int unsigned STEP_SHIFT = 3;
  localparam int unsigned CANDIDATE_W = Q_W + 1;
  localparam logic signed [LAMBDA_W-1:0] LAMBDA_LIMIT = LAMBDA_W'(BM_LIMIT);
  localparam logic signed [STEP_W-1:0] STEP_ROUND = STEP_W'(1) <<< (STEP_SHIFT - 1);
  localparam logic signed [CANDIDATE_W-1:0] REF_MAX = CANDIDATE_W'(2 ** (Q_W - 1) - 1);
  localparam logic signed [CANDIDATE_W-1:0] REF_MIN = -CANDIDATE_W'(2 ** (Q_W - 1));

  typedef struct packed {
    logic signed [Q_W-1:0] q;
    logic signed [Q_W-1:0] i;
  } reference_t;

  typedef reference_t [ENDS-1:0][BRANCHES-1:0] branch_references_t;

  function automatic logic signed [Q_W-1:0] saturate_reference(
      input logic signed [CANDIDATE_W-1:0] value);
    if (value > REF_MAX) begin
      return REF_MAX[Q_W-1:0];
    end else if (value < REF_MIN) begin
      return REF_MIN[Q_W-1:0];
    end
    return value[Q_W-1:0];
  endfunction

  // stage valids
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= select_valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // start-state references
  branch_references_t reference_s2;
  branch_references_t correlation_s2;
  logic [BM_SHIFT_W-1:0] bm_shift_s2;

  always_ff @(posedge clk) begin
    if (select_valid_s1) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          reference_s2[k][j] <= old_reference_s1[start_state_s1[k][j]];
        end
      end
      correlation_s2 <= correlation_s1;
      bm_shift_s2 <= bm_shift_s1;
    end
  end

  // partial products, each correlation split into an unsigned low part and a
  // signed high part, and reference steps
  logic signed [ENDS-1:0][BRANCHES-1:0][PARTIAL_W-1:0] partial_low_i_s3;
  logic signed [ENDS-1:0][BRANCHES-1:0][PARTIAL_W-1:0] partial_high_i_s3;
  logic signed [ENDS-1:0][BRANCHES-1:0][PARTIAL_W-1:0] partial_low_q_s3;
  logic signed [ENDS-1:0][BRANCHES-1:0][PARTIAL_W-1:0] partial_high_q_s3;
  logic signed [ENDS-1:0][BRANCHES-1:0][STEP_W-1:0] step_i_s3;
  logic signed [ENDS-1:0][BRANCHES-1:0][STEP_W-1:0] step_q_s3;
  branch_references_t reference_s3;
  logic [BM_SHIFT_W-1:0] bm_shift_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          partial_low_i_s3[k][j] <= reference_s2[k][j].i * $signed(
              {1'b0, correlation_s2[k][j].i[SPLIT_W-1:0]}
          );
          partial_high_i_s3[k][j] <= reference_s2[k][j].i * $signed(
              correlation_s2[k][j].i[Q_W-1:SPLIT_W]
          );
          partial_low_q_s3[k][j] <= reference_s2[k][j].q * $signed(
              {1'b0, correlation_s2[k][j].q[SPLIT_W-1:0]}
          );
          partial_high_q_s3[k][j] <= reference_s2[k][j].q * $signed(
              correlation_s2[k][j].q[Q_W-1:SPLIT_W]
          );
          step_i_s3[k][j] <= STEP_W'(correlation_s2[k][j].i) - STEP_W'(reference_s2[k][j].i)
              + STEP_ROUND;
          step_q_s3[k][j] <= STEP_W'(correlation_s2[k][j].q) - STEP_W'(reference_s2[k][j].q)
              + STEP_ROUND;
        end
      end
      reference_s3 <= reference_s2;
      bm_shift_s3  <= bm_shift_s2;
    end
  end

  // low and high sums, rounding constant in the high sum, and reference
  // candidates
  logic signed [ENDS-1:0][BRANCHES-1:0][PARTIAL_SUM_W-1:0] low_s4;
  logic signed [ENDS-1:0][BRANCHES-1:0][PARTIAL_SUM_W-1:0] high_s4;
  branch_references_t candidate_s4;
  logic [BM_SHIFT_W-1:0] bm_shift_s4;
  logic [PARTIAL_SUM_W-1:0] high_round_s3;

  assign high_round_s3 = PARTIAL_SUM_W'(1) << (LAMBDA_SHIFT - 1 - SPLIT_W + 32'(bm_shift_s3));

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          low_s4[k][j] <= PARTIAL_SUM_W'($signed(
              partial_low_i_s3[k][j]
          )) + PARTIAL_SUM_W'($signed(
              partial_low_q_s3[k][j]
          ));
          high_s4[k][j] <= PARTIAL_SUM_W'($signed(
              partial_high_i_s3[k][j]
          )) + PARTIAL_SUM_W'($signed(
              partial_high_q_s3[k][j]
          )) + high_round_s3;
          candidate_s4[k][j].i <= saturate_reference(
              CANDIDATE_W'(reference_s3[k][j].i) + CANDIDATE_W'($signed(
                  step_i_s3[k][j]) >>> STEP_SHIFT)
          );
          candidate_s4[k][j].q <= saturate_reference(
              CANDIDATE_W'(reference_s3[k][j].q) + CANDIDATE_W'($signed(
                  step_q_s3[k][j]) >>> STEP_SHIFT)
          );
        end
      end
      bm_shift_s4 <= bm_shift_s3;
    end
  end

  // correlation sums
  logic signed [ENDS-1:0][BRANCHES-1:0][LAMBDA_W-1:0] lambda_s5;
  branch_references_t candidate_s5;
  logic [BM_SHIFT_W-1:0] bm_shift_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          lambda_s5[k][j] <= (LAMBDA_W'($signed(high_s4[k][j])) <<< SPLIT_W) +
              LAMBDA_W'($signed(low_s4[k][j]));
        end
      end
      candidate_s5 <= candidate_s4;
      bm_shift_s5  <= bm_shift_s4;
    end
  end

  // shift and clamp
  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          logic signed [LAMBDA_W-1:0] shifted;
          shifted = $signed(lambda_s5[k][j]) >>> (LAMBDA_SHIFT + 32'(bm_shift_s5));
          if (shifted > LAMBDA_LIMIT) begin
            branch_metric_s6[k][j] <= BM_W'(LAMBDA_LIMIT);
          end else if (shifted < -LAMBDA_LIMIT) begin
            branch_metric_s6[k][j] <= BM_W'(-LAMBDA_LIMIT);
          end else begin
            branch_metric_s6[k][j] <= BM_W'(shifted);
          end
        end
      end
      candidate_reference_s6 <= candidate_s5;
    end
  end

endmodule
