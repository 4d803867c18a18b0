module pg_farrow
  import pg_pkg::*;
#(
    parameter int unsigned LANES        = 4,
    parameter int unsigned GROUP_W      = 2,
    parameter int unsigned WINDOW_W     = 4,
    parameter int unsigned COUNT_W      = 4,
    parameter int unsigned OUTPUTS      = FARROW_OUTPUTS,
    parameter int unsigned READ_SAMPLES = FIFO_READ_SAMPLES,
    parameter int unsigned JOB_SAMPLES  = JOB_MAX_SAMPLES,
    parameter int unsigned CHANNELS     = NUM_CHANNELS,
    parameter int unsigned JOB_SLOTS    = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  front_farrow_valid,
    input  job_t                                  front_farrow_job,
    input  logic    [OUTPUTS-1:0][  WINDOW_W-1:0] front_farrow_window,
    input  logic    [OUTPUTS-1:0][POS_FRAC_W-1:0] front_farrow_mu,
    input  logic    [COUNT_W-1:0]                 front_farrow_count,
    input  logic                                  nco_farrow_valid,
    input  logic    [GROUP_W-1:0]                 nco_farrow_group,
    input  sample_t [  LANES-1:0]                 nco_farrow_samples,
    output logic                                  front_mf_valid,
    output job_t                                  front_mf_job,
    output sample_t [OUTPUTS-1:0]                 front_mf_samples
);

  localparam int unsigned HISTORY = 4;
  localparam int unsigned NEW_SAMPLES = LANES * (READ_SAMPLES / LANES - 1);
  localparam int unsigned LINE_SAMPLES = HISTORY + JOB_SAMPLES;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(READ_SAMPLES / LANES - 1);
  localparam int unsigned OUTPUT_W = $clog2(OUTPUTS);
  localparam int unsigned CHANNEL_INDEX_W = $clog2(CHANNELS);
  localparam int unsigned JOB_SLOT_W = $clog2(JOB_SLOTS);
  localparam int unsigned D_W = 20;
  localparam int unsigned H_W = 22;
  localparam int unsigned MU_W = POS_FRAC_W + 1;
  localparam int unsigned D_PRODUCT_W = D_W + MU_W;
  localparam int unsigned H_PRODUCT_W = H_W + MU_W;
  localparam int unsigned MU_LOW_W = 8;
  localparam int unsigned H_PARTIAL_W = H_W + MU_W - MU_LOW_W;
  localparam int unsigned H_JOIN_W = H_PRODUCT_W + 1;
  localparam int unsigned SCALE_W = 15;
  localparam int unsigned SCALE_PRODUCT_W = H_W + SCALE_W + 1;
  localparam logic signed [SCALE_W:0] ONE_SIXTH = 16'sd10923;
  localparam logic signed [SCALE_PRODUCT_W-1:0] ROUND_HALF = SCALE_PRODUCT_W'(1) <<< 15;

  typedef logic signed [SAMPLE_W-1:0] value_t;
  typedef logic signed [D_W-1:0] d_value_t;
  typedef logic signed [H_W-1:0] h_value_t;

  localparam d_value_t D_TWO = 2;
  localparam d_value_t D_THREE = 3;
  localparam d_value_t D_SIX = 6;

  typedef struct packed {
    d_value_t d3;
    d_value_t d2;
    d_value_t d1;
    d_value_t d0;
  } d_terms_t;

  typedef struct packed {
    sample_t x_minus;
    sample_t x0;
    sample_t x1;
    sample_t x2;
  } window_t;

  // per-channel history, the last four derotated samples of the previous job
  sample_t [CHANNELS-1:0][HISTORY-1:0] channel_history;

  // sample line of the job being derotated
  job_t line_job;
  logic [OUTPUTS-1:0][WINDOW_W-1:0] line_window;
  logic [OUTPUTS-1:0][POS_FRAC_W-1:0] line_mu;
  logic [COUNT_W-1:0] line_count;
  sample_t [HISTORY-1:0] line_history;
  sample_t [NEW_SAMPLES-1:0] line_new;
  sample_t [LINE_SAMPLES-1:0] line_full;
  logic line_capture;

  // window sequencer
  window_t [OUTPUTS-1:0] window_q;
  window_t window_s1;
  logic [OUTPUTS-1:0][POS_FRAC_W-1:0] window_mu;
  logic sequence_active_s1;
  logic [OUTPUT_W-1:0] sequence_output_s1;

  // interpolation pipeline
  logic [9:2] stage_valid;
  logic [9:2][OUTPUT_W-1:0] stage_output;
  logic [6:2][MU_W-1:0] stage_mu;
  d_terms_t i_terms_s2;
  d_terms_t q_terms_s2;
  logic signed [D_PRODUCT_W-1:0] i_product_s3;
  logic signed [D_PRODUCT_W-1:0] q_product_s3;
  d_value_t [2:0] i_terms_s3;
  d_value_t [2:0] q_terms_s3;
  h_value_t i_horner_s4;
  h_value_t q_horner_s4;
  d_value_t [1:0] i_terms_s4;
  d_value_t [1:0] q_terms_s4;
  logic signed [H_PARTIAL_W-1:0] i_product_low_s5;
  logic signed [H_PARTIAL_W-1:0] i_product_high_s5;
  logic signed [H_PARTIAL_W-1:0] q_product_low_s5;
  logic signed [H_PARTIAL_W-1:0] q_product_high_s5;
  d_value_t [1:0] i_terms_s5;
  d_value_t [1:0] q_terms_s5;
  h_value_t i_horner_s6;
  h_value_t q_horner_s6;
  d_value_t i_term_s6;
  d_value_t q_term_s6;
  logic signed [H_PARTIAL_W-1:0] i_product_low_s7;
  logic signed [H_PARTIAL_W-1:0] i_product_high_s7;
  logic signed [H_PARTIAL_W-1:0] q_product_low_s7;
  logic signed [H_PARTIAL_W-1:0] q_product_high_s7;
  d_value_t i_term_s7;
  d_value_t q_term_s7;
  h_value_t i_horner_s8;
  h_value_t q_horner_s8;
  logic signed [SCALE_PRODUCT_W-1:0] i_scaled_s9;
  logic signed [SCALE_PRODUCT_W-1:0] q_scaled_s9;

  // job descriptors between capture and output
  job_t [JOB_SLOTS-1:0] job_slot;
  logic [JOB_SLOT_W-1:0] job_write_pointer;
  logic [JOB_SLOT_W-1:0] job_read_pointer;
  logic output_last;

  // line assembly, with the history row taken from the low channel bits so
  // that a build with fewer rows than channels still elaborates
  always_ff @(posedge clk) begin
    if (front_farrow_valid) begin
      line_job <= front_farrow_job;
      line_window <= front_farrow_window;
      line_mu <= front_farrow_mu;
      line_count <= front_farrow_count;
      line_history <= (front_farrow_job.age == '0) ? '0 : channel_history[front_farrow_job.channel[CHANNEL_INDEX_W-1:0]];
    end
    if (nco_farrow_valid && (32'(nco_farrow_group) < NEW_SAMPLES / LANES)) begin
      line_new[LANES*nco_farrow_group+:LANES] <= nco_farrow_samples;
    end
  end

  // the last group is used straight from the derotator so that capture happens a cycle earlier
  assign line_full = {nco_farrow_samples[0], line_new, line_history};
  assign line_capture = nco_farrow_valid && (nco_farrow_group == LAST_GROUP);

  always_ff @(posedge clk) begin
    if (line_capture) begin
      for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
        window_q[output_index].x_minus <= line_full[line_window[output_index]];
        window_q[output_index].x0      <= line_full[line_window[output_index]+1];
        window_q[output_index].x1      <= line_full[line_window[output_index]+2];
        window_q[output_index].x2      <= line_full[line_window[output_index]+3];
      end
      window_mu <= line_mu;
      for (int tap = 0; tap < HISTORY; tap++) begin
        channel_history[line_job.channel[CHANNEL_INDEX_W-1:0]][tap] <= line_full[32'(line_count)+tap];
      end
    end
  end

  // the window of the next output is selected a cycle ahead, so that the
  // difference terms start from a register and not from a four-way mux
  always_ff @(posedge clk) begin
    if (line_capture) begin
      window_s1.x_minus <= line_full[line_window[0]];
      window_s1.x0      <= line_full[line_window[0]+1];
      window_s1.x1      <= line_full[line_window[0]+2];
      window_s1.x2      <= line_full[line_window[0]+3];
    end else if (sequence_active_s1 && (sequence_output_s1 != OUTPUT_W'(OUTPUTS - 1))) begin
      window_s1 <= window_q[sequence_output_s1+1'b1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_active_s1 <= 1'b0;
      sequence_output_s1 <= '0;
    end else if (line_capture) begin
      sequence_active_s1 <= 1'b1;
      sequence_output_s1 <= '0;
    end else if (sequence_active_s1) begin
      sequence_active_s1 <= (sequence_output_s1 != OUTPUT_W'(OUTPUTS - 1));
      sequence_output_s1 <= sequence_output_s1 + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[8:2], sequence_active_s1};
    end
  end

  always_ff @(posedge clk) begin
    stage_output <= {stage_output[8:2], sequence_output_s1};
    stage_mu     <= {stage_mu[5:2], {1'b0, window_mu[sequence_output_s1]}};
  end

  // difference terms
  function automatic d_terms_t difference_terms(input value_t x_minus, input value_t x0,
                                                input value_t x1, input value_t x2);
    d_value_t xm_wide;
    d_value_t x0_wide;
    d_value_t x1_wide;
    d_value_t x2_wide;
    d_terms_t terms;
    xm_wide  = D_W'(x_minus);
    x0_wide  = D_W'(x0);
    x1_wide  = D_W'(x1);
    x2_wide  = D_W'(x2);
    terms.d3 = x2_wide - xm_wide + D_THREE * (x0_wide - x1_wide);
    terms.d2 = D_THREE * (xm_wide + x1_wide) - D_SIX * x0_wide;
    terms.d1 = D_SIX * x1_wide - D_TWO * xm_wide - D_THREE * x0_wide - x2_wide;
    terms.d0 = D_SIX * x0_wide;
    return terms;
  endfunction

  always_ff @(posedge clk) begin
    if (sequence_active_s1) begin
      i_terms_s2 <= difference_terms(
          window_s1.x_minus.i, window_s1.x0.i, window_s1.x1.i, window_s1.x2.i
      );
      q_terms_s2 <= difference_terms(
          window_s1.x_minus.q, window_s1.x0.q, window_s1.x1.q, window_s1.x2.q
      );
    end
  end

  // horner step 3
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      i_product_s3 <= i_terms_s2.d3 * $signed(stage_mu[2]);
      q_product_s3 <= q_terms_s2.d3 * $signed(stage_mu[2]);
      i_terms_s3   <= {i_terms_s2.d2, i_terms_s2.d1, i_terms_s2.d0};
      q_terms_s3   <= {q_terms_s2.d2, q_terms_s2.d1, q_terms_s2.d0};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      i_horner_s4 <= H_W'(i_product_s3 >>> POS_FRAC_W) + H_W'($signed(i_terms_s3[2]));
      q_horner_s4 <= H_W'(q_product_s3 >>> POS_FRAC_W) + H_W'($signed(q_terms_s3[2]));
      i_terms_s4  <= i_terms_s3[1:0];
      q_terms_s4  <= q_terms_s3[1:0];
    end
  end

  // horner steps 2 and 1 multiply on the two halves of mu, because a full
  // 22 x 17 multiply misses the slow corner. The next stage joins the halves
  // and the term in one add before the shift, which gives the same sum since
  // the term lies above the fraction bits.

  // horner step 2
  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      i_product_low_s5 <= H_PARTIAL_W'(i_horner_s4) * $signed({1'b0, stage_mu[4][MU_LOW_W-1:0]});
      i_product_high_s5 <= H_PARTIAL_W'(i_horner_s4) * $signed(stage_mu[4][MU_W-1:MU_LOW_W]);
      q_product_low_s5 <= H_PARTIAL_W'(q_horner_s4) * $signed({1'b0, stage_mu[4][MU_LOW_W-1:0]});
      q_product_high_s5 <= H_PARTIAL_W'(q_horner_s4) * $signed(stage_mu[4][MU_W-1:MU_LOW_W]);
      i_terms_s5 <= i_terms_s4;
      q_terms_s5 <= q_terms_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      i_horner_s6 <= H_W'(((H_JOIN_W'(i_product_high_s5) <<< MU_LOW_W) + H_JOIN_W'(i_product_low_s5)
          + (H_JOIN_W'($signed(
          i_terms_s5[1]
      )) <<< POS_FRAC_W)) >>> POS_FRAC_W);
      q_horner_s6 <= H_W'(((H_JOIN_W'(q_product_high_s5) <<< MU_LOW_W) + H_JOIN_W'(q_product_low_s5)
          + (H_JOIN_W'($signed(
          q_terms_s5[1]
      )) <<< POS_FRAC_W)) >>> POS_FRAC_W);
      i_term_s6 <= i_terms_s5[0];
      q_term_s6 <= q_terms_s5[0];
    end
  end

  // horner step 1
  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      i_product_low_s7 <= H_PARTIAL_W'(i_horner_s6) * $signed({1'b0, stage_mu[6][MU_LOW_W-1:0]});
      i_product_high_s7 <= H_PARTIAL_W'(i_horner_s6) * $signed(stage_mu[6][MU_W-1:MU_LOW_W]);
      q_product_low_s7 <= H_PARTIAL_W'(q_horner_s6) * $signed({1'b0, stage_mu[6][MU_LOW_W-1:0]});
      q_product_high_s7 <= H_PARTIAL_W'(q_horner_s6) * $signed(stage_mu[6][MU_W-1:MU_LOW_W]);
      i_term_s7    <= i_term_s6;
      q_term_s7    <= q_term_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      i_horner_s8 <= H_W'(((H_JOIN_W'(i_product_high_s7) <<< MU_LOW_W) + H_JOIN_W'(i_product_low_s7)
          + (H_JOIN_W'(i_term_s7) <<< POS_FRAC_W)) >>> POS_FRAC_W);
      q_horner_s8 <= H_W'(((H_JOIN_W'(q_product_high_s7) <<< MU_LOW_W) + H_JOIN_W'(q_product_low_s7)
          + (H_JOIN_W'(q_term_s7) <<< POS_FRAC_W)) >>> POS_FRAC_W);
    end
  end

  // scale by one sixth
  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      i_scaled_s9 <= i_horner_s8 * ONE_SIXTH;
      q_scaled_s9 <= q_horner_s8 * ONE_SIXTH;
    end
  end

  function automatic value_t round_saturate(input logic signed [SCALE_PRODUCT_W-1:0] scaled);
    logic signed [SCALE_PRODUCT_W-1:0] rounded;
    rounded = (scaled + ROUND_HALF) >>> 16;
    if (rounded > SCALE_PRODUCT_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return value_t'(2 ** (SAMPLE_W - 1) - 1);
    end else if (rounded < -SCALE_PRODUCT_W'(2 ** (SAMPLE_W - 1))) begin
      return value_t'(-(2 ** (SAMPLE_W - 1)));
    end
    return value_t'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      front_mf_samples[stage_output[9]].i <= round_saturate(i_scaled_s9);
      front_mf_samples[stage_output[9]].q <= round_saturate(q_scaled_s9);
    end
  end

  // strobe and descriptor
  assign output_last = stage_valid[9] && (stage_output[9] == OUTPUT_W'(OUTPUTS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_mf_valid    <= 1'b0;
      job_write_pointer <= '0;
      job_read_pointer  <= '0;
    end else begin
      front_mf_valid <= output_last;
      if (line_capture) begin
        job_write_pointer <= job_write_pointer + 1'b1;
      end
      if (output_last) begin
        job_read_pointer <= job_read_pointer + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_capture) begin
      job_slot[job_write_pointer] <= line_job;
    end
    if (output_last) begin
      front_mf_job <= job_slot[job_read_pointer];
    end
  end

endmodule
