module pg_det_project
  import pg_pkg::*;
#(
    parameter int unsigned VALUE_W  = MF_W + 1,
    parameter int unsigned RESULT_W = VALUE_W + 1
) (
    input  logic                       clk,
    input  logic                       load_operands,
    input  logic                       load_products,
    input  logic                       load_sum,
    input  logic                       load_result,
    input  logic signed [ VALUE_W-1:0] value_i,
    input  logic signed [ VALUE_W-1:0] value_q,
    input  logic        [ ANGLE_W-1:0] angle,
    output logic signed [RESULT_W-1:0] result
);

  localparam int unsigned COEF_W = 16;
  localparam int unsigned PRODUCT_W = VALUE_W + COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned PROJ_SHIFT = 14;
  localparam logic signed [SUM_W-1:0] PROJ_ROUND = SUM_W'(1) <<< (PROJ_SHIFT - 1);

  logic signed [COEF_W-1:0] cosine;
  logic signed [COEF_W-1:0] sine;

  logic signed [VALUE_W-1:0] value_i_r1;
  logic signed [VALUE_W-1:0] value_q_r1;
  logic signed [COEF_W-1:0] cosine_r1;
  logic signed [COEF_W-1:0] sine_r1;
  logic negate_r1;

  logic signed [PRODUCT_W-1:0] product_i_r2;
  logic signed [PRODUCT_W-1:0] product_q_r2;
  logic negate_r2;

  logic signed [SUM_W-1:0] sum_r3;
  logic negate_r3;

  logic signed [SUM_W-PROJ_SHIFT-1:0] rounded;

  // grid coefficients for angles 0 to 7
  always_comb begin
    unique case (angle[ANGLE_W-2:0])
      3'd0: begin
        cosine = 16'sd16384;
        sine   = 16'sd0;
      end
      3'd1: begin
        cosine = 16'sd15137;
        sine   = 16'sd6270;
      end
      3'd2: begin
        cosine = 16'sd11585;
        sine   = 16'sd11585;
      end
      3'd3: begin
        cosine = 16'sd6270;
        sine   = 16'sd15137;
      end
      3'd4: begin
        cosine = 16'sd0;
        sine   = 16'sd16384;
      end
      3'd5: begin
        cosine = -16'sd6270;
        sine   = 16'sd15137;
      end
      3'd6: begin
        cosine = -16'sd11585;
        sine   = 16'sd11585;
      end
      3'd7: begin
        cosine = -16'sd15137;
        sine   = 16'sd6270;
      end
    endcase
  end

  // operands
  always_ff @(posedge clk) begin
    if (load_operands) begin
      value_i_r1 <= value_i;
      value_q_r1 <= value_q;
      cosine_r1  <= cosine;
      sine_r1    <= sine;
      negate_r1  <= angle[ANGLE_W-1];
    end
  end

  // products
  always_ff @(posedge clk) begin
    if (load_products) begin
      product_i_r2 <= value_i_r1 * cosine_r1;
      product_q_r2 <= value_q_r1 * sine_r1;
      negate_r2    <= negate_r1;
    end
  end

  // sum with rounding constant
  always_ff @(posedge clk) begin
    if (load_sum) begin
      sum_r3    <= SUM_W'(product_i_r2) + SUM_W'(product_q_r2) + PROJ_ROUND;
      negate_r3 <= negate_r2;
    end
  end

  // angles 8 to 15 negate the rounded value, which is not the same as
  // rounding the negated sum
  assign rounded = sum_r3[SUM_W-1:PROJ_SHIFT];

  always_ff @(posedge clk) begin
    if (load_result) begin
      result <= negate_r3 ? -RESULT_W'(rounded) : RESULT_W'(rounded);
    end
  end

endmodule
