module pg_det_masked_sum
  import pg_pkg::*;
#(
    parameter int unsigned TERMS  = PULSES,
    parameter int unsigned TERM_W = MF_W + 2,
    parameter int unsigned SUM_W  = TERM_W + 2
) (
    input  logic                                clk,
    input  logic                                load_pairs_s4,
    input  logic                                load_total_s5,
    input  logic        [TERMS-1:0]             det_sum_mask_s4,
    input  logic        [TERMS-1:0][TERM_W-1:0] det_sum_terms_s4,
    output logic signed [SUM_W-1:0]             sum_det_total_s6
);

  logic signed [SUM_W-1:0] masked_s4[PULSES];
  logic signed [SUM_W-1:0] pair_low_s5;
  logic signed [SUM_W-1:0] pair_high_s5;

  // fewer terms leave the upper pair at zero
  for (genvar p = 0; p < PULSES; p++) begin : g_term
    if (p < TERMS) begin : g_used
      assign masked_s4[p] = det_sum_mask_s4[p] ? SUM_W'($signed(det_sum_terms_s4[p])) : '0;
    end else begin : g_unused
      assign masked_s4[p] = '0;
    end
  end

  // pair sums
  always_ff @(posedge clk) begin
    if (load_pairs_s4) begin
      pair_low_s5  <= masked_s4[0] + masked_s4[1];
      pair_high_s5 <= masked_s4[2] + masked_s4[3];
    end
  end

  // total
  always_ff @(posedge clk) begin
    if (load_total_s5) begin
      sum_det_total_s6 <= pair_low_s5 + pair_high_s5;
    end
  end

endmodule
