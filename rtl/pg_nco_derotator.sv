module pg_nco_derotator
  import pg_pkg::*;
#(
    parameter int unsigned LANES   = 4,
    parameter int unsigned GROUP_W = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         fifo_nco_data_valid,
    input  sample_t [FIFO_READ_SAMPLES-1:0]              fifo_nco_data,
    input  logic    [            LANES-1:0][PHASE_W-1:0] front_nco_angle,
    input  logic    [          PHASE_W-1:0]              front_nco_angle_step,
    output logic                                         nco_farrow_valid,
    output logic    [          GROUP_W-1:0]              nco_farrow_group,
    output sample_t [            LANES-1:0]              nco_farrow_samples
);

  localparam int unsigned GROUPS = FIFO_READ_SAMPLES / LANES;
  localparam int unsigned INDEX_W = SINE_ADDR_W - 1;
  localparam int unsigned MAGNITUDE_W = SINE_W - 1;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned TRIG_HALF_W = SINE_W / 2;
  localparam int unsigned PARTIAL_LOW_W = SAMPLE_W + TRIG_HALF_W + 1;
  localparam int unsigned PARTIAL_HIGH_W = SAMPLE_W + TRIG_HALF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned ROUND_SHIFT = 15;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (ROUND_SHIFT - 1);
  localparam int unsigned QUADRANT_HIGH = SINE_ADDR_W - 1;
  localparam int unsigned QUADRANT_LOW = SINE_ADDR_W - 2;
  localparam logic [INDEX_W-1:0] QUARTER = INDEX_W'(1) << (SINE_ADDR_W - 2);

  typedef struct packed {
    logic signed [PARTIAL_HIGH_W-1:0] high;
    logic signed [PARTIAL_LOW_W-1:0]  low;
  } partial_t;

  typedef struct packed {
    partial_t i_cos;
    partial_t q_sin;
    partial_t q_cos;
    partial_t i_sin;
  } products_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] i;
    logic signed [SUM_W-1:0] q;
  } sums_t;

  // group sequencing
  logic group_active_s1;
  logic [GROUP_W-1:0] group_s1;
  sample_t [FIFO_READ_SAMPLES-1:0] hold_samples;
  logic [LANES-1:0][PHASE_W-1:0] angle_s1;
  logic [PHASE_W-1:0] angle_step_s1;

  logic [7:2] stage_valid;
  logic [7:2][GROUP_W-1:0] stage_group;

  logic [LANES-1:0][SINE_ADDR_W-1:0] address_s1;
  logic [LANES-1:0][INDEX_W-1:0] offset_s1;
  logic [LANES-1:0][INDEX_W-1:0] mirror_s1;
  sample_t [LANES-1:0] sample_s2;
  sample_t [LANES-1:0] sample_s3;
  sample_t [LANES-1:0] sample_s4;
  logic [LANES-1:0][INDEX_W-1:0] cos_index_s2;
  logic [LANES-1:0][INDEX_W-1:0] sin_index_s2;
  logic [LANES-1:0] cos_negative_s2;
  logic [LANES-1:0] sin_negative_s2;
  logic [LANES-1:0] cos_negative_s3;
  logic [LANES-1:0] sin_negative_s3;
  logic [LANES-1:0][MAGNITUDE_W-1:0] cos_magnitude_s2;
  logic [LANES-1:0][MAGNITUDE_W-1:0] sin_magnitude_s2;
  logic [LANES-1:0][MAGNITUDE_W-1:0] cos_magnitude_s3;
  logic [LANES-1:0][MAGNITUDE_W-1:0] sin_magnitude_s3;
  logic [LANES-1:0][SINE_W-1:0] cos_positive_s3;
  logic [LANES-1:0][SINE_W-1:0] sin_positive_s3;
  logic [LANES-1:0][SINE_W-1:0] cos_value_s4;
  logic [LANES-1:0][SINE_W-1:0] sin_value_s4;
  products_t [LANES-1:0] products_s5;
  sums_t [LANES-1:0] sums_s6;
  sample_t [LANES-1:0] result_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_active_s1 <= 1'b0;
      group_s1 <= '0;
    end else if (fifo_nco_data_valid) begin
      group_active_s1 <= 1'b1;
      group_s1 <= '0;
    end else if (group_active_s1) begin
      group_active_s1 <= (group_s1 != GROUP_W'(GROUPS - 1));
      group_s1 <= group_s1 + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_nco_data_valid) begin
      hold_samples  <= fifo_nco_data;
      angle_s1      <= front_nco_angle;
      angle_step_s1 <= front_nco_angle_step;
    end else if (group_active_s1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        angle_s1[lane] <= angle_s1[lane] + angle_step_s1;
      end
    end
  end

  // valid and group pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[6:2], group_active_s1};
    end
  end

  always_ff @(posedge clk) begin
    stage_group <= {stage_group[6:2], group_s1};
  end

  // table address, rounded to the nearest entry, and quarter-wave fold
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      address_s1[lane] = angle_s1[lane][PHASE_W-1-:SINE_ADDR_W]
          + SINE_ADDR_W'(angle_s1[lane][PHASE_W-1-SINE_ADDR_W]);
      offset_s1[lane] = {1'b0, address_s1[lane][SINE_ADDR_W-3:0]};
      mirror_s1[lane] = QUARTER - offset_s1[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (group_active_s1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cos_index_s2[lane] <= address_s1[lane][QUADRANT_LOW] ? mirror_s1[lane] : offset_s1[lane];
        sin_index_s2[lane] <= address_s1[lane][QUADRANT_LOW] ? offset_s1[lane] : mirror_s1[lane];
        cos_negative_s2[lane] <= address_s1[lane][QUADRANT_HIGH] ^ address_s1[lane][QUADRANT_LOW];
        sin_negative_s2[lane] <= address_s1[lane][QUADRANT_HIGH];
        sample_s2[lane] <= hold_samples[LANES*group_s1+lane];
      end
    end
  end

  // table read
  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    pg_sine_table u_cos_table (
        .table_index    (cos_index_s2[lane]),
        .table_magnitude(cos_magnitude_s2[lane])
    );

    pg_sine_table u_sin_table (
        .table_index    (sin_index_s2[lane]),
        .table_magnitude(sin_magnitude_s2[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      cos_magnitude_s3 <= cos_magnitude_s2;
      sin_magnitude_s3 <= sin_magnitude_s2;
      cos_negative_s3  <= cos_negative_s2;
      sin_negative_s3  <= sin_negative_s2;
      sample_s3        <= sample_s2;
    end
  end

  // sign
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cos_positive_s3[lane] = {1'b0, cos_magnitude_s3[lane]};
      sin_positive_s3[lane] = {1'b0, sin_magnitude_s3[lane]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cos_value_s4[lane] <= cos_negative_s3[lane] ? -cos_positive_s3[lane] :
            cos_positive_s3[lane];
        sin_value_s4[lane] <= sin_negative_s3[lane] ? -sin_positive_s3[lane] :
            sin_positive_s3[lane];
      end
      sample_s4 <= sample_s3;
    end
  end

  // products as two partial products on the table-value halves, because a
  // full 16 x 16 multiply leaves almost no margin at the slow corner
  function automatic partial_t multiply(input logic signed [SAMPLE_W-1:0] sample,
                                        input logic [SINE_W-1:0] trig);
    partial_t product;
    product.high = PARTIAL_HIGH_W'(sample) * PARTIAL_HIGH_W'($signed(trig[SINE_W-1:TRIG_HALF_W]));
    product.low  = PARTIAL_LOW_W'(sample) * $signed({1'b0, trig[TRIG_HALF_W-1:0]});
    return product;
  endfunction

  function automatic logic signed [SUM_W-1:0] joined(input partial_t product);
    return (SUM_W'(product.high) <<< TRIG_HALF_W) + SUM_W'(product.low);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        products_s5[lane].i_cos <= multiply(sample_s4[lane].i, cos_value_s4[lane]);
        products_s5[lane].q_sin <= multiply(sample_s4[lane].q, sin_value_s4[lane]);
        products_s5[lane].q_cos <= multiply(sample_s4[lane].q, cos_value_s4[lane]);
        products_s5[lane].i_sin <= multiply(sample_s4[lane].i, sin_value_s4[lane]);
      end
    end
  end

  // sums of the partial products with the rounding constant
  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sums_s6[lane].i <= joined(
            products_s5[lane].i_cos
        ) + joined(
            products_s5[lane].q_sin
        ) + ROUND_HALF;
        sums_s6[lane].q <= joined(
            products_s5[lane].q_cos
        ) - joined(
            products_s5[lane].i_sin
        ) + ROUND_HALF;
      end
    end
  end

  // shift and saturate
  function automatic logic signed [SAMPLE_W-1:0] saturate(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] shifted;
    shifted = sum >>> ROUND_SHIFT;
    if (shifted > SUM_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    end else if (shifted < -SUM_W'(2 ** (SAMPLE_W - 1))) begin
      return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    end
    return SAMPLE_W'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        result_s7[lane].i <= saturate(sums_s6[lane].i);
        result_s7[lane].q <= saturate(sums_s6[lane].q);
      end
    end
  end

  assign nco_farrow_valid   = stage_valid[7];
  assign nco_farrow_group   = stage_group[7];
  assign nco_farrow_samples = result_s7;

endmodule
