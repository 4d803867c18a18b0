module pg_loop_filters
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1,
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  chan_cfg_t     [CHANNELS-1:0]      regs_active_cfg,
    input  logic          [CHANNELS-1:0]      regs_commit_applied,
    input  logic          [CHANNELS-1:0]      regs_context_start,
    input  logic                              det_loop_valid,
    input  job_t                              det_loop_job,
    input  logic                              det_loop_errors_valid,
    input  errors_t                           det_loop_errors,
    input  logic                              sched_loop_read_valid,
    input  channel_t                          sched_loop_read_channel,
    input  logic          [         1:0]      sched_loop_read_index,
    output loop_apply_t                       loop_front_apply,
    output logic                              loop_sched_done_valid,
    output channel_t                          loop_sched_done_channel,
    output logic          [CHANNELS-1:0]      monitor_regs_lock,
    output logic          [CHANNELS-1:0]      monitor_regs_loss,
    output logic          [CHANNELS-1:0]      monitor_regs_false_lock,
    output logic          [CHANNELS-1:0][1:0] monitor_regs_lock_state,
    output logic          [CHANNELS-1:0]      monitor_regs_probe_running,
    output probe_result_t                     monitor_regs_probe
);

  localparam int unsigned RING_ENTRIES = LOOP_DELAY_JOBS + 1;
  localparam int unsigned RING_W = $clog2(RING_ENTRIES);
  localparam int unsigned GAIN_W = 32;
  localparam int unsigned SCHEDULE_SUM_W = GAIN_SHIFT_W + 1;
  localparam logic [GAIN_SHIFT_W-1:0] SHIFT_MAX = '1;
  localparam int unsigned CLAMP_W = TIMING_DELTA_W - 2;
  localparam logic signed [GAIN_W-1:0] CLAMP_MAX = TIMING_CLAMP;
  localparam logic signed [GAIN_W-1:0] CLAMP_MIN = -TIMING_CLAMP;
  localparam logic signed [GAIN_W:0] INTEGRATOR_MAX = (GAIN_W + 1)'((64'sd1 <<< (GAIN_W - 1)) - 1);
  localparam logic signed [GAIN_W:0] INTEGRATOR_MIN = -(GAIN_W + 1)'(64'sd1 <<< (GAIN_W - 1));
  localparam int unsigned CHANNEL_INDEX_W = $clog2(CHANNELS);

  typedef logic [CHANNEL_INDEX_W-1:0] channel_index_t;

  // loop controls of one job
  typedef struct packed {
    logic timing_update;
    logic freq_update;
    logic phase_update;
    logic second_order;
    logic integrator_clear;
  } loop_control_t;

  // context start, by a commit that starts one or by a soft reset
  logic [CHANNELS-1:0] context_start;

  assign context_start = regs_context_start;

  // lock monitor
  lock_state_e monitor_loop_lock_state_s1;
  logic [SCHEDULE_STEP_W-1:0] monitor_loop_freq_step_s1;
  logic monitor_loop_probe_running_s1;
  probe_select_e monitor_loop_probe_select_s1;
  logic monitor_loop_reseed_s6;

  pg_lock_monitor #(
      .COHERENT(COHERENT),
      .CHANNELS(CHANNELS)
  ) u_lock_monitor (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_active_cfg              (regs_active_cfg),
      .regs_commit_applied          (regs_commit_applied),
      .loop_monitor_context_start   (context_start),
      .det_loop_valid               (det_loop_valid),
      .det_loop_job                 (det_loop_job),
      .det_loop_errors_valid        (det_loop_errors_valid),
      .det_loop_errors              (det_loop_errors),
      .monitor_loop_lock_state_s1   (monitor_loop_lock_state_s1),
      .monitor_loop_freq_step_s1    (monitor_loop_freq_step_s1),
      .monitor_loop_probe_running_s1(monitor_loop_probe_running_s1),
      .monitor_loop_probe_select_s1 (monitor_loop_probe_select_s1),
      .monitor_loop_reseed_s6       (monitor_loop_reseed_s6),
      .monitor_regs_lock            (monitor_regs_lock),
      .monitor_regs_loss            (monitor_regs_loss),
      .monitor_regs_false_lock      (monitor_regs_false_lock),
      .monitor_regs_lock_state      (monitor_regs_lock_state),
      .monitor_regs_probe_running   (monitor_regs_probe_running),
      .monitor_regs_probe           (monitor_regs_probe)
  );

  // stage valids
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s1 <= det_loop_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  // job entry, where the schedule fields are read a stage ahead of the
  // other fields so that the scheduled shift has a stage of its own
  chan_cfg_t entry_cfg;
  job_t job_s1;
  logic errors_valid_s1;
  logic signed [ERR_W-1:0] ted_error_s1;
  logic signed [ERR_W-1:0] fdd_error_s1;
  logic signed [ERR_W-1:0] vq_error_s1;
  logic signed [ERR_W-1:0] ped_error_s1;
  logic [GAIN_SHIFT_W-1:0] freq_acquire_shift_s1;
  logic [SCHEDULE_SHIFT_W-1:0] freq_step_shift_s1;

  assign entry_cfg = regs_active_cfg[det_loop_job.channel[CHANNEL_INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    if (det_loop_valid) begin
      job_s1                <= det_loop_job;
      errors_valid_s1       <= det_loop_errors_valid;
      ted_error_s1          <= det_loop_errors.ted;
      fdd_error_s1          <= det_loop_errors.fdd;
      vq_error_s1           <= det_loop_errors.vq;
      ped_error_s1          <= det_loop_errors.ped;
      freq_acquire_shift_s1 <= entry_cfg.gain_freq.acquire.shift;
      freq_step_shift_s1    <= entry_cfg.freq_step_shift;
    end
  end

  // loop enables and gain selection from the lock state read at entry
  // a running probe of the FDD also freezes the phase loop, which would
  // otherwise absorb the offset that the probe measures
  chan_cfg_t select_cfg;
  logic tracking_s1;
  logic freq_tracking_s1;
  logic probe_ted_s1;
  logic probe_ped_s1;
  logic probe_fdd_s1;
  logic freq_vq_s1;
  loop_control_t control_s1;

  assign select_cfg = regs_active_cfg[job_s1.channel[CHANNEL_INDEX_W-1:0]];
  assign tracking_s1 = (monitor_loop_lock_state_s1 == LOCK_TRACK);
  assign freq_tracking_s1 = (monitor_loop_lock_state_s1 != LOCK_FREQ_ACQ);
  assign probe_ted_s1 = monitor_loop_probe_running_s1 && (monitor_loop_probe_select_s1 == PROBE_TED);
  assign probe_ped_s1 = monitor_loop_probe_running_s1 && (monitor_loop_probe_select_s1 == PROBE_PED);
  assign probe_fdd_s1 = monitor_loop_probe_running_s1 && (monitor_loop_probe_select_s1 == PROBE_FDD);

  // the noncoherent build holds the frequency on the quadrature correlation
  // once the FDD estimate has been refined
  assign freq_vq_s1 = !COHERENT && ((monitor_loop_lock_state_s1 == LOCK_SYNC_ACQ)
      || (monitor_loop_lock_state_s1 == LOCK_TRACK));

  always_comb begin
    control_s1.timing_update = errors_valid_s1 && !probe_ted_s1;
    control_s1.freq_update = errors_valid_s1 && !probe_fdd_s1
        && (!COHERENT || (monitor_loop_lock_state_s1 == LOCK_FREQ_ACQ)
            || (monitor_loop_lock_state_s1 == LOCK_FREQ_FINE));
    control_s1.phase_update = COHERENT && errors_valid_s1 && !probe_ped_s1 && !probe_fdd_s1
        && (monitor_loop_lock_state_s1 != LOCK_FREQ_ACQ);
    control_s1.second_order = !tracking_s1 || select_cfg.phase_second_order;
    control_s1.integrator_clear = (monitor_loop_lock_state_s1 == LOCK_FREQ_ACQ);
  end

  // frequency acquisition shift of the schedule step
  logic [SCHEDULE_SUM_W-1:0] schedule_sum_s1;
  gain_t freq_acquire_gain_s1;

  assign schedule_sum_s1 = SCHEDULE_SUM_W'(freq_acquire_shift_s1)
      + (freq_step_shift_s1[0] ? SCHEDULE_SUM_W'(monitor_loop_freq_step_s1) : '0)
      + (freq_step_shift_s1[1] ? SCHEDULE_SUM_W'({monitor_loop_freq_step_s1, 1'b0}) : '0);

  always_comb begin
    freq_acquire_gain_s1.mantissa = select_cfg.gain_freq.acquire.mantissa;
    if (schedule_sum_s1 > SCHEDULE_SUM_W'(SHIFT_MAX)) begin
      freq_acquire_gain_s1.shift = SHIFT_MAX;
    end else begin
      freq_acquire_gain_s1.shift = schedule_sum_s1[GAIN_SHIFT_W-1:0];
    end
  end

  job_t job_s2;
  loop_control_t control_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      job_s2 <= job_s1;
      control_s2 <= control_s1;
    end
  end

  // errors and gains, registered in stage 2 by each gain unit, results in stage 5
  logic signed [ERR_W-1:0] freq_error_s1;

  assign freq_error_s1 = freq_vq_s1 ? vq_error_s1 : fdd_error_s1;

  gain_t gain_timing_s1;
  gain_t gain_freq_s1;
  gain_t gain_phase_s1;
  gain_t gain_phase_int_s1;
  logic signed [GAIN_W-1:0] timing_gain_s5;
  logic signed [GAIN_W-1:0] freq_gain_s5;
  logic signed [GAIN_W-1:0] phase_gain_s5;
  logic signed [GAIN_W-1:0] phase_int_gain_s5;

  assign gain_timing_s1 = tracking_s1 ? select_cfg.gain_timing.track : select_cfg.gain_timing.acquire;
  assign gain_freq_s1 = freq_tracking_s1 ? select_cfg.gain_freq.track : freq_acquire_gain_s1;
  assign gain_phase_s1 = tracking_s1 ? select_cfg.gain_phase.track : select_cfg.gain_phase.acquire;
  assign gain_phase_int_s1 = tracking_s1 ? select_cfg.gain_phase_int.track
                                         : select_cfg.gain_phase_int.acquire;

  pg_loop_gain #(
      .RESULT_W(GAIN_W)
  ) u_timing_gain (
      .clk          (clk),
      .load_inputs  (valid_s1),
      .load_products(valid_s2),
      .load_sum     (valid_s3),
      .load_result  (valid_s4),
      .error        (ted_error_s1),
      .gain         (gain_timing_s1),
      .result       (timing_gain_s5)
  );

  pg_loop_gain #(
      .RESULT_W(GAIN_W)
  ) u_freq_gain (
      .clk          (clk),
      .load_inputs  (valid_s1),
      .load_products(valid_s2),
      .load_sum     (valid_s3),
      .load_result  (valid_s4),
      .error        (freq_error_s1),
      .gain         (gain_freq_s1),
      .result       (freq_gain_s5)
  );

  pg_loop_gain #(
      .RESULT_W(GAIN_W)
  ) u_phase_gain (
      .clk          (clk),
      .load_inputs  (valid_s1),
      .load_products(valid_s2),
      .load_sum     (valid_s3),
      .load_result  (valid_s4),
      .error        (ped_error_s1),
      .gain         (gain_phase_s1),
      .result       (phase_gain_s5)
  );

  pg_loop_gain #(
      .RESULT_W(GAIN_W)
  ) u_phase_int_gain (
      .clk          (clk),
      .load_inputs  (valid_s1),
      .load_products(valid_s2),
      .load_sum     (valid_s3),
      .load_result  (valid_s4),
      .error        (ped_error_s1),
      .gain         (gain_phase_int_s1),
      .result       (phase_int_gain_s5)
  );

  job_t job_s3;
  job_t job_s4;
  job_t job_s5;
  loop_control_t control_s3;
  loop_control_t control_s4;
  loop_control_t control_s5;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      job_s3     <= job_s2;
      control_s3 <= control_s2;
    end
    if (valid_s3) begin
      job_s4     <= job_s3;
      control_s4 <= control_s3;
    end
    if (valid_s4) begin
      job_s5     <= job_s4;
      control_s5 <= control_s4;
    end
  end

  // loop state read, initial values for job 0
  logic [CHANNELS-1:0][PHASE_W-1:0] loop_freq;
  logic [CHANNELS-1:0][PHASE_W-1:0] loop_phase;
  logic [CHANNELS-1:0][GAIN_W-1:0] loop_integrator;

  channel_index_t channel_index_s4;
  chan_cfg_t read_state_cfg;
  logic context_start_s4;
  logic [PHASE_W-1:0] freq_s5;
  logic [PHASE_W-1:0] phase_s5;
  logic signed [GAIN_W-1:0] integrator_s5;
  logic signed [GAIN_W:0] integrator_sum_s5;

  assign channel_index_s4 = job_s4.channel[CHANNEL_INDEX_W-1:0];
  assign read_state_cfg   = regs_active_cfg[channel_index_s4];
  assign context_start_s4 = (job_s4.age == '0);

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      if (context_start_s4) begin
        freq_s5       <= read_state_cfg.freq_init;
        phase_s5      <= '0;
        integrator_s5 <= '0;
      end else begin
        freq_s5       <= loop_freq[channel_index_s4];
        phase_s5      <= loop_phase[channel_index_s4];
        integrator_s5 <= loop_integrator[channel_index_s4];
      end
    end
  end

  assign integrator_sum_s5 = (GAIN_W + 1)'(integrator_s5) + (GAIN_W + 1)'(phase_int_gain_s5);

  // clamp, frequency, integrator and proportional phase
  job_t job_s6;
  logic phase_update_s6;
  logic signed [CLAMP_W-1:0] timing_clamped_s6;
  logic [PHASE_W-1:0] freq_s6;
  logic [PHASE_W-1:0] phase_partial_s6;
  logic signed [GAIN_W-1:0] integrator_s6;

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      job_s6          <= job_s5;
      phase_update_s6 <= control_s5.phase_update;

      if (!control_s5.timing_update) begin
        timing_clamped_s6 <= '0;
      end else if (timing_gain_s5 > CLAMP_MAX) begin
        timing_clamped_s6 <= CLAMP_MAX[CLAMP_W-1:0];
      end else if (timing_gain_s5 < CLAMP_MIN) begin
        timing_clamped_s6 <= CLAMP_MIN[CLAMP_W-1:0];
      end else begin
        timing_clamped_s6 <= timing_gain_s5[CLAMP_W-1:0];
      end

      freq_s6 <= control_s5.freq_update ? freq_s5 + freq_gain_s5 : freq_s5;

      phase_partial_s6 <= control_s5.phase_update ? phase_s5 + phase_gain_s5 : phase_s5;

      if (control_s5.integrator_clear) begin
        integrator_s6 <= '0;
      end else if (!(control_s5.phase_update && control_s5.second_order)) begin
        integrator_s6 <= integrator_s5;
      end else if (integrator_sum_s5 > INTEGRATOR_MAX) begin
        integrator_s6 <= INTEGRATOR_MAX[GAIN_W-1:0];
      end else if (integrator_sum_s5 < INTEGRATOR_MIN) begin
        integrator_s6 <= INTEGRATOR_MIN[GAIN_W-1:0];
      end else begin
        integrator_s6 <= integrator_sum_s5[GAIN_W-1:0];
      end
    end
  end

  // re-seed jump and integral phase term, which a first-order loop holds but
  // still adds
  chan_cfg_t jump_cfg;
  assign jump_cfg = regs_active_cfg[job_s6.channel[CHANNEL_INDEX_W-1:0]];

  job_t job_s7;
  loop_apply_t apply_s7;
  logic signed [GAIN_W-1:0] integrator_s7;

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      job_s7 <= job_s6;
      integrator_s7 <= integrator_s6;
      apply_s7.freq <= freq_s6;
      apply_s7.timing_delta  <= TIMING_DELTA_W'(timing_clamped_s6)
          + (monitor_loop_reseed_s6 ? TIMING_DELTA_W'(jump_cfg.reseed_jump) : '0);
      apply_s7.phase <= phase_update_s6 ? phase_partial_s6 + integrator_s6 : phase_partial_s6;
    end
  end

  // loop state and apply ring write-back
  channel_index_t channel_index_s7;
  logic [RING_W-1:0] ring_entry_s7;
  loop_apply_t [CHANNELS-1:0][RING_ENTRIES-1:0] apply_ring;
  logic [CHANNELS-1:0][RING_ENTRIES-1:0] apply_ring_written;

  assign channel_index_s7 = job_s7.channel[CHANNEL_INDEX_W-1:0];
  assign ring_entry_s7 = job_s7.index[RING_W-1:0];

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      loop_freq[channel_index_s7]                 <= apply_s7.freq;
      loop_phase[channel_index_s7]                <= apply_s7.phase;
      loop_integrator[channel_index_s7]           <= integrator_s7;
      apply_ring[channel_index_s7][ring_entry_s7] <= apply_s7;
    end
  end

  // an entry counts as written only within the current context, so jobs 0
  // to 2 of a context read the initial values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_ring_written <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (context_start[c]) begin
          apply_ring_written[c] <= '0;
        end else if (valid_s7 && (channel_index_s7 == channel_index_t'(c))) begin
          if (job_s7.age == '0) begin
            apply_ring_written[c] <= RING_ENTRIES'(1);
          end else begin
            apply_ring_written[c][ring_entry_s7] <= 1'b1;
          end
        end
      end
    end
  end

  // front-end read of entry (n + 1) mod 4, issued with the grant of job n
  channel_index_t read_channel_index;
  logic [RING_W-1:0] read_slot;
  chan_cfg_t read_cfg;

  assign read_channel_index = sched_loop_read_channel[CHANNEL_INDEX_W-1:0];
  assign read_slot = sched_loop_read_index + RING_W'(1);
  assign read_cfg = regs_active_cfg[read_channel_index];

  always_ff @(posedge clk) begin
    if (sched_loop_read_valid) begin
      if (apply_ring_written[read_channel_index][read_slot]
          && !context_start[read_channel_index]) begin
        loop_front_apply <= apply_ring[read_channel_index][read_slot];
      end else begin
        loop_front_apply.timing_delta <= '0;
        loop_front_apply.freq         <= read_cfg.freq_init;
        loop_front_apply.phase        <= '0;
      end
    end
  end

  // write-back done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_sched_done_valid <= 1'b0;
    end else begin
      loop_sched_done_valid <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      loop_sched_done_channel <= job_s7.channel;
    end
  end

endmodule
