module pg_vit_best #(
    parameter  int unsigned METRIC_W  = 16,
    parameter  int unsigned PAYLOAD_W = 8,
    parameter  int unsigned TAG_W     = 2,
    parameter  int unsigned CYCLE_W   = 2,
    localparam int unsigned GROUP     = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                group_valid_s1,
    input  logic [  CYCLE_W-1:0]                group_cycle_s1,
    input  logic [    TAG_W-1:0]                group_tag_s1,
    input  logic [    GROUP-1:0]                group_enable_s1,
    input  logic [    GROUP-1:0][ METRIC_W-1:0] group_metric_s1,
    input  logic [    GROUP-1:0][PAYLOAD_W-1:0] group_payload_s1,
    output logic                                best_valid_s4,
    output logic [    TAG_W-1:0]                best_tag_s4,
    output logic [PAYLOAD_W-1:0]                best_payload_s4
);

  localparam logic [CYCLE_W-1:0] LAST_CYCLE = '1;

  typedef struct packed {
    logic enable;
    logic [METRIC_W-1:0] metric;
    logic [PAYLOAD_W-1:0] payload;
  } contender_t;

  function automatic logic beats(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b);
    logic [METRIC_W-1:0] difference;
    difference = a - b;
    return !difference[METRIC_W-1] && (difference != '0);
  endfunction

  // the higher state takes over only when it strictly beats the lower one
  function automatic contender_t pick(input contender_t low, input contender_t high);
    if (high.enable && (!low.enable || beats(high.metric, low.metric))) begin
      return high;
    end
    return low;
  endfunction

  // pairs
  contender_t [GROUP-1:0] contender_s1;
  logic pair_valid_s2;
  logic [CYCLE_W-1:0] pair_cycle_s2;
  logic [TAG_W-1:0] pair_tag_s2;
  contender_t [1:0] pair_s2;

  always_comb begin
    for (int k = 0; k < GROUP; k++) begin
      contender_s1[k].enable  = group_enable_s1[k];
      contender_s1[k].metric  = group_metric_s1[k];
      contender_s1[k].payload = group_payload_s1[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s2 <= 1'b0;
    end else begin
      pair_valid_s2 <= group_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_s1) begin
      pair_cycle_s2 <= group_cycle_s1;
      pair_tag_s2 <= group_tag_s1;
      pair_s2[0] <= pick(contender_s1[0], contender_s1[1]);
      pair_s2[1] <= pick(contender_s1[2], contender_s1[3]);
    end
  end

  // group
  logic quad_valid_s3;
  logic [CYCLE_W-1:0] quad_cycle_s3;
  logic [TAG_W-1:0] quad_tag_s3;
  contender_t quad_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_valid_s3 <= 1'b0;
    end else begin
      quad_valid_s3 <= pair_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_s2) begin
      quad_cycle_s3 <= pair_cycle_s2;
      quad_tag_s3 <= pair_tag_s2;
      quad_s3 <= pick(pair_s2[0], pair_s2[1]);
    end
  end

  // running best over the cycles of a job
  contender_t best_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_s4 <= 1'b0;
    end else begin
      best_valid_s4 <= quad_valid_s3 && (quad_cycle_s3 == LAST_CYCLE);
    end
  end

  always_ff @(posedge clk) begin
    if (quad_valid_s3) begin
      best_tag_s4 <= quad_tag_s3;
      best_s4 <= (quad_cycle_s3 == '0) ? quad_s3 : pick(best_s4, quad_s3);
    end
  end

  assign best_payload_s4 = best_s4.payload;

endmodule
