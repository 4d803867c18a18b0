module pg_bmu_project
  import pg_pkg::*;
#(
    localparam int unsigned HALF_TURN = 2 ** (ANGLE_W - 1)
) (
    input  logic                                  clk,
    input  logic                                  fresh_valid,
    input  mf_value_t                             fresh_ontime,
    input  logic                                  capture_valid_s1,
    input  logic                                  product_valid_s2,
    output logic      [HALF_TURN-1:0][PROJ_W-1:0] proj_s3
);

  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned PRODUCT_W = MF_W + COEF_FRAC;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int signed COS_1 = 15137;
  localparam int signed COS_2 = 11585;
  localparam int signed COS_3 = 6270;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] cos_1;
    logic signed [PRODUCT_W-1:0] cos_2;
    logic signed [PRODUCT_W-1:0] cos_3;
  } products_t;

  function automatic logic [PROJ_W-1:0] round_sum(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] rounded;
    rounded = sum + SUM_W'(2 ** (COEF_FRAC - 1));
    return PROJ_W'(rounded >>> COEF_FRAC);
  endfunction

  // capture
  mf_value_t capture_ontime_s1;

  always_ff @(posedge clk) begin
    if (fresh_valid) begin
      capture_ontime_s1 <= fresh_ontime;
    end
  end

  // constant products
  logic signed [MF_W-1:0] real_s2;
  logic signed [MF_W-1:0] imag_s2;
  products_t real_product_s2;
  products_t imag_product_s2;

  always_ff @(posedge clk) begin
    if (capture_valid_s1) begin
      real_s2 <= capture_ontime_s1.i;
      imag_s2 <= capture_ontime_s1.q;
      real_product_s2.cos_1 <= capture_ontime_s1.i * COS_1;
      real_product_s2.cos_2 <= capture_ontime_s1.i * COS_2;
      real_product_s2.cos_3 <= capture_ontime_s1.i * COS_3;
      imag_product_s2.cos_1 <= capture_ontime_s1.q * COS_1;
      imag_product_s2.cos_2 <= capture_ontime_s1.q * COS_2;
      imag_product_s2.cos_3 <= capture_ontime_s1.q * COS_3;
    end
  end

  // projections on angles 0 to 7
  logic [HALF_TURN-1:0][PROJ_W-1:0] proj_next;

  always_comb begin
    proj_next[0] = PROJ_W'(real_s2);
    proj_next[1] = round_sum(SUM_W'(real_product_s2.cos_1) + SUM_W'(imag_product_s2.cos_3));
    proj_next[2] = round_sum(SUM_W'(real_product_s2.cos_2) + SUM_W'(imag_product_s2.cos_2));
    proj_next[3] = round_sum(SUM_W'(real_product_s2.cos_3) + SUM_W'(imag_product_s2.cos_1));
    proj_next[4] = PROJ_W'(imag_s2);
    proj_next[5] = round_sum(SUM_W'(imag_product_s2.cos_1) - SUM_W'(real_product_s2.cos_3));
    proj_next[6] = round_sum(SUM_W'(imag_product_s2.cos_2) - SUM_W'(real_product_s2.cos_2));
    proj_next[7] = round_sum(SUM_W'(imag_product_s2.cos_3) - SUM_W'(real_product_s2.cos_1));
  end

  always_ff @(posedge clk) begin
    if (product_valid_s2) begin
      proj_s3 <= proj_next;
    end
  end

endmodule
