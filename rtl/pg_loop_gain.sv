module pg_loop_gain
  import pg_pkg::*;
#(
    parameter int unsigned RESULT_W = 32
) (
    input  logic                       clk,
    input  logic                       load_inputs,
    input  logic                       load_products,
    input  logic                       load_sum,
    input  logic                       load_result,
    input  logic signed [   ERR_W-1:0] error,
    input  gain_t                      gain,
    output logic signed [RESULT_W-1:0] result
);

  localparam int unsigned HALF_MANT_W = GAIN_MANT_W / 2;
  localparam int unsigned PARTIAL_W = ERR_W + HALF_MANT_W + 1;
  localparam int unsigned SUM_W = ERR_W + GAIN_MANT_W + 2;
  localparam logic signed [SUM_W-1:0] RESULT_MAX = SUM_W'((64'sd1 <<< (RESULT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] RESULT_MIN = -SUM_W'(64'sd1 <<< (RESULT_W - 1));

  // error and gain held for the products
  logic signed [ERR_W-1:0] held_error;
  gain_t held_gain;

  always_ff @(posedge clk) begin
    if (load_inputs) begin
      held_error <= error;
      held_gain  <= gain;
    end
  end

  // partial products of the two mantissa bytes
  logic signed [PARTIAL_W-1:0] partial_low_s1;
  logic signed [PARTIAL_W-1:0] partial_high_s1;
  logic [GAIN_SHIFT_W-1:0] shift_s1;
  logic signed [SUM_W-1:0] round_s1;

  always_ff @(posedge clk) begin
    if (load_products) begin
      partial_low_s1 <= held_error * $signed({1'b0, held_gain.mantissa[HALF_MANT_W-1:0]});
      partial_high_s1 <= held_error * $signed(
          {1'b0, held_gain.mantissa[GAIN_MANT_W-1:HALF_MANT_W]}
      );
      shift_s1 <= held_gain.shift;
      if (held_gain.shift == '0) begin
        round_s1 <= '0;
      end else begin
        round_s1 <= SUM_W'(1) <<< (held_gain.shift - 1'b1);
      end
    end
  end

  // product with rounding constant
  logic signed [SUM_W-1:0] sum_s2;
  logic [GAIN_SHIFT_W-1:0] shift_s2;

  always_ff @(posedge clk) begin
    if (load_sum) begin
      sum_s2   <= (SUM_W'(partial_high_s1) <<< HALF_MANT_W) + SUM_W'(partial_low_s1) + round_s1;
      shift_s2 <= shift_s1;
    end
  end

  // shift and saturate
  logic signed [SUM_W-1:0] shifted;

  assign shifted = sum_s2 >>> shift_s2;

  always_ff @(posedge clk) begin
    if (load_result) begin
      if (shifted > RESULT_MAX) begin
        result <= RESULT_MAX[RESULT_W-1:0];
      end else if (shifted < RESULT_MIN) begin
        result <= RESULT_MIN[RESULT_W-1:0];
      end else begin
        result <= shifted[RESULT_W-1:0];
      end
    end
  end

endmodule
