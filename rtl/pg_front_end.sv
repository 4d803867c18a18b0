module pg_front_end
  import pg_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  chan_cfg_t      [     NUM_CHANNELS-1:0] regs_active_cfg,
    input  logic                                   sched_front_job_valid,
    input  job_t                                   sched_front_job,
    output logic                                   front_fifo_read_valid,
    output fifo_read_req_t                         front_fifo_read_request,
    input  logic                                   fifo_front_data_valid,
    input  sample_t        [FIFO_READ_SAMPLES-1:0] fifo_front_data,
    input  loop_apply_t                            loop_front_apply,
    output logic                                   front_mf_valid,
    output job_t                                   front_mf_job,
    output sample_t        [   FARROW_OUTPUTS-1:0] front_mf_samples,
    output logic           [     NUM_CHANNELS-1:0] front_regs_slip
);

  localparam int unsigned LANES = 4;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned POSITION_W = 24;
  localparam int unsigned STEP_W = SPS_W + 2;
  localparam int unsigned TAU_W = 22;
  localparam logic signed [POSITION_W-1:0] THREE_SAMPLES = POSITION_W'(3) <<< POS_FRAC_W;

  typedef logic signed [POSITION_W-1:0] position_t;
  typedef logic signed [TAU_W-1:0] tau_t;
  typedef logic [PHASE_W-1:0] phase_t;

  typedef struct packed {
    logic [LANES-1:0][PHASE_W-1:0] angle;
    phase_t angle_step;
  } nco_entry_t;

  typedef struct packed {
    job_t job;
    logic [FARROW_OUTPUTS-1:0][WINDOW_W-1:0] window;
    logic [FARROW_OUTPUTS-1:0][POS_FRAC_W-1:0] mu;
    logic [COUNT_W-1:0] count;
  } farrow_entry_t;

  // per-channel context
  logic [NUM_CHANNELS-1:0][POS_FRAC_W-1:0] channel_position;
  tau_t [NUM_CHANNELS-1:0] channel_tau;
  phase_t [NUM_CHANNELS-1:0] channel_phase;

  // stage 1: context read
  logic context_start_s0;
  logic job_valid_s1;
  job_t job_s1;
  logic context_start_s1;
  logic loop_default_s1;
  logic [POS_FRAC_W-1:0] position_s1;
  tau_t tau_s1;
  phase_t phase_s1;
  logic [STEP_W-1:0] step_s1;
  phase_t freq_init_s1;
  position_t step_wide_s1;

  // stage 2: loop outputs applied
  logic job_valid_s2;
  job_t job_s2;
  logic context_start_s2;
  logic [POS_FRAC_W-1:0] position_s2;
  tau_t tau_s2;
  phase_t phase_s2;
  logic [STEP_W-1:0] step_s2;
  position_t start_last_s2;
  position_t fraction_s2;
  position_t step_wide_s2;
  position_t delta_s2;
  phase_t freq_s2;
  phase_t theta_s2;

  // stage 3: first and last positions
  logic job_valid_s3;
  job_t job_s3;
  logic [STEP_W-1:0] step_s3;
  position_t first_position_s3;
  position_t last_position_s3;
  tau_t tau_sum_s3;
  phase_t phase_s3;
  phase_t angle_s3;
  phase_t freq_s3;
  phase_t freq_triple_s3;
  position_t step_wide_s3;
  tau_t symbol_step_s3;
  position_t [FARROW_OUTPUTS-1:0] output_position_s3;

  // stage 4: request, queue entries and write-back
  logic job_valid_s4;
  job_t job_s4;
  logic [FARROW_OUTPUTS-1:0][WINDOW_W-1:0] window_s4;
  logic [FARROW_OUTPUTS-1:0][POS_FRAC_W-1:0] mu_s4;
  logic [COUNT_W-1:0] count_s4;
  logic [POS_FRAC_W-1:0] position_next_s4;
  tau_t tau_sum_s4;
  tau_t tau_down_s4;
  tau_t tau_up_s4;
  logic tau_high_s4;
  logic tau_low_s4;
  phase_t phase_s4;
  logic [LANES-1:0][PHASE_W-1:0] angle_s4;
  phase_t freq_s4;

  // stages 5 and 6: phase advance by count * freq
  logic job_valid_s5;
  channel_t channel_s5;
  phase_t phase_s5;
  phase_t advance_low_s5;
  phase_t advance_high_s5;
  logic job_valid_s6;
  channel_t channel_s6;
  phase_t phase_s6;
  phase_t advance_s6;

  // queues and submodules
  nco_entry_t nco_push_entry;
  nco_entry_t nco_head_entry;
  farrow_entry_t farrow_push_entry;
  farrow_entry_t farrow_head_entry;
  logic farrow_queue_pop;
  logic nco_farrow_valid;
  logic [GROUP_W-1:0] nco_farrow_group;
  sample_t [LANES-1:0] nco_farrow_samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_s1 <= 1'b0;
      job_valid_s2 <= 1'b0;
      job_valid_s3 <= 1'b0;
      job_valid_s4 <= 1'b0;
      job_valid_s5 <= 1'b0;
      job_valid_s6 <= 1'b0;
    end else begin
      job_valid_s1 <= sched_front_job_valid;
      job_valid_s2 <= job_valid_s1;
      job_valid_s3 <= job_valid_s2;
      job_valid_s4 <= job_valid_s3;
      job_valid_s5 <= job_valid_s4;
      job_valid_s6 <= job_valid_s5;
    end
  end

  // stage 1: context read, initial values at a context start
  assign context_start_s0 = (sched_front_job.age == '0);

  always_ff @(posedge clk) begin
    if (sched_front_job_valid) begin
      job_s1 <= sched_front_job;
      context_start_s1 <= context_start_s0;
      loop_default_s1 <= (sched_front_job.age < JOB_AGE_W'(LOOP_DELAY_JOBS));
      position_s1 <= channel_position[sched_front_job.channel];
      tau_s1 <= context_start_s0 ? '0 : channel_tau[sched_front_job.channel];
      phase_s1 <= context_start_s0 ? '0 : channel_phase[sched_front_job.channel];
      step_s1 <= {regs_active_cfg[sched_front_job.channel].sps, 2'b00};
      freq_init_s1 <= regs_active_cfg[sched_front_job.channel].freq_init;
    end
  end

  // stage 2: loop outputs of job n - 3
  assign step_wide_s1 = POSITION_W'(step_s1);

  always_ff @(posedge clk) begin
    if (job_valid_s1) begin
      job_s2 <= job_s1;
      context_start_s2 <= context_start_s1;
      position_s2 <= position_s1;
      tau_s2 <= tau_s1;
      phase_s2 <= phase_s1;
      step_s2 <= step_s1;
      start_last_s2 <= THREE_SAMPLES + step_wide_s1 + (step_wide_s1 <<< 1);
      delta_s2 <= loop_default_s1 ? '0 : POSITION_W'(loop_front_apply.timing_delta);
      freq_s2 <= loop_default_s1 ? freq_init_s1 : loop_front_apply.freq;
      theta_s2 <= loop_default_s1 ? '0 : loop_front_apply.phase;
    end
  end

  // stage 3: first and last output positions
  assign fraction_s2  = POSITION_W'({1'b0, position_s2});
  assign step_wide_s2 = POSITION_W'(step_s2);

  always_ff @(posedge clk) begin
    if (job_valid_s2) begin
      job_s3 <= job_s2;
      step_s3 <= step_s2;
      first_position_s3 <= context_start_s2 ? THREE_SAMPLES : fraction_s2 + step_wide_s2 + delta_s2;
      last_position_s3 <= context_start_s2 ? start_last_s2 :
          fraction_s2 + (step_wide_s2 <<< 2) + delta_s2;
      tau_sum_s3 <= tau_s2 + TAU_W'(delta_s2);
      phase_s3 <= phase_s2;
      angle_s3 <= phase_s2 + theta_s2;
      freq_s3 <= freq_s2;
      freq_triple_s3 <= freq_s2 + (freq_s2 << 1);
    end
  end

  // stage 4: windows, sample count, timing wrap candidates, lane angles
  assign step_wide_s3 = POSITION_W'(step_s3);
  assign symbol_step_s3 = TAU_W'(step_s3) <<< 2;
  assign output_position_s3[0] = first_position_s3;
  assign output_position_s3[1] = first_position_s3 + step_wide_s3;
  assign output_position_s3[2] = first_position_s3 + (step_wide_s3 <<< 1);
  assign output_position_s3[3] = last_position_s3;

  always_ff @(posedge clk) begin
    if (job_valid_s3) begin
      job_s4 <= job_s3;
      for (int output_index = 0; output_index < FARROW_OUTPUTS; output_index++) begin
        window_s4[output_index] <= output_position_s3[output_index][POS_FRAC_W+:WINDOW_W];
        mu_s4[output_index] <= output_position_s3[output_index][POS_FRAC_W-1:0];
      end
      count_s4 <= last_position_s3[POS_FRAC_W+:COUNT_W];
      position_next_s4 <= last_position_s3[POS_FRAC_W-1:0];
      tau_sum_s4 <= tau_sum_s3;
      tau_down_s4 <= tau_sum_s3 - symbol_step_s3;
      tau_up_s4 <= tau_sum_s3 + symbol_step_s3;
      tau_high_s4 <= (tau_sum_s3 >= symbol_step_s3);
      tau_low_s4 <= (tau_sum_s3 < -symbol_step_s3);
      phase_s4 <= phase_s3;
      angle_s4[0] <= angle_s3;
      angle_s4[1] <= angle_s3 + freq_s3;
      angle_s4[2] <= angle_s3 + (freq_s3 << 1);
      angle_s4[3] <= angle_s3 + freq_triple_s3;
      freq_s4 <= freq_s3;
    end
  end

  // sample request, one per job
  assign front_fifo_read_valid = job_valid_s4;
  assign front_fifo_read_request.channel = job_s4.channel;
  assign front_fifo_read_request.count = FIFO_COUNT_W'(count_s4);

  // position and timing write-back, slip pulse
  always_ff @(posedge clk) begin
    if (job_valid_s4) begin
      channel_position[job_s4.channel] <= position_next_s4;
      if (tau_high_s4) begin
        channel_tau[job_s4.channel] <= tau_down_s4;
      end else if (tau_low_s4) begin
        channel_tau[job_s4.channel] <= tau_up_s4;
      end else begin
        channel_tau[job_s4.channel] <= tau_sum_s4;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_regs_slip <= '0;
    end else begin
      front_regs_slip <= '0;
      if (job_valid_s4 && (tau_high_s4 || tau_low_s4)) begin
        front_regs_slip[job_s4.channel] <= 1'b1;
      end
    end
  end

  // phase advance over the new samples
  always_ff @(posedge clk) begin
    if (job_valid_s4) begin
      channel_s5 <= job_s4.channel;
      phase_s5 <= phase_s4;
      advance_low_s5 <= (count_s4[0] ? freq_s4 : '0) + (count_s4[1] ? freq_s4 << 1 : '0);
      advance_high_s5 <= (count_s4[2] ? freq_s4 << 2 : '0) + (count_s4[3] ? freq_s4 << 3 : '0);
    end
    if (job_valid_s5) begin
      channel_s6 <= channel_s5;
      phase_s6   <= phase_s5;
      advance_s6 <= advance_low_s5 + advance_high_s5;
    end
    if (job_valid_s6) begin
      channel_phase[channel_s6] <= phase_s6 + advance_s6;
    end
  end

  // jobs waiting for their samples
  assign nco_push_entry.angle = angle_s4;
  assign nco_push_entry.angle_step = freq_s4 << 2;

  pg_front_queue #(
      .WIDTH($bits(nco_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_nco_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid_s4),
      .push_data (nco_push_entry),
      .pop_valid (fifo_front_data_valid),
      .head_data (nco_head_entry)
  );

  pg_nco_derotator #(
      .LANES  (LANES),
      .GROUP_W(GROUP_W)
  ) u_nco_derotator (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fifo_nco_data_valid (fifo_front_data_valid),
      .fifo_nco_data       (fifo_front_data),
      .front_nco_angle     (nco_head_entry.angle),
      .front_nco_angle_step(nco_head_entry.angle_step),
      .nco_farrow_valid    (nco_farrow_valid),
      .nco_farrow_group    (nco_farrow_group),
      .nco_farrow_samples  (nco_farrow_samples)
  );

  // jobs waiting for their derotated samples
  assign farrow_push_entry.job = job_s4;
  assign farrow_push_entry.window = window_s4;
  assign farrow_push_entry.mu = mu_s4;
  assign farrow_push_entry.count = count_s4;
  assign farrow_queue_pop = nco_farrow_valid && (nco_farrow_group == '0);

  pg_front_queue #(
      .WIDTH($bits(farrow_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_farrow_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid_s4),
      .push_data (farrow_push_entry),
      .pop_valid (farrow_queue_pop),
      .head_data (farrow_head_entry)
  );

  pg_farrow #(
      .LANES   (LANES),
      .GROUP_W (GROUP_W),
      .WINDOW_W(WINDOW_W),
      .COUNT_W (COUNT_W)
  ) u_farrow (
      .clk                (clk),
      .rst_n              (rst_n),
      .front_farrow_valid (farrow_queue_pop),
      .front_farrow_job   (farrow_head_entry.job),
      .front_farrow_window(farrow_head_entry.window),
      .front_farrow_mu    (farrow_head_entry.mu),
      .front_farrow_count (farrow_head_entry.count),
      .nco_farrow_valid   (nco_farrow_valid),
      .nco_farrow_group   (nco_farrow_group),
      .nco_farrow_samples (nco_farrow_samples),
      .front_mf_valid     (front_mf_valid),
      .front_mf_job       (front_mf_job),
      .front_mf_samples   (front_mf_samples)
  );

endmodule
