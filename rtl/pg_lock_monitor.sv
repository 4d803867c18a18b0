module pg_lock_monitor
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1,
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  chan_cfg_t     [       CHANNELS-1:0]      regs_active_cfg,
    input  logic          [       CHANNELS-1:0]      regs_commit_applied,
    input  logic          [       CHANNELS-1:0]      loop_monitor_context_start,
    input  logic                                     det_loop_valid,
    input  job_t                                     det_loop_job,
    input  logic                                     det_loop_errors_valid,
    input  errors_t                                  det_loop_errors,
    output lock_state_e                              monitor_loop_lock_state_s1,
    output logic          [SCHEDULE_STEP_W-1:0]      monitor_loop_freq_step_s1,
    output logic                                     monitor_loop_probe_running_s1,
    output probe_select_e                            monitor_loop_probe_select_s1,
    output logic                                     monitor_loop_reseed_s6,
    output logic          [       CHANNELS-1:0]      monitor_regs_lock,
    output logic          [       CHANNELS-1:0]      monitor_regs_loss,
    output logic          [       CHANNELS-1:0]      monitor_regs_false_lock,
    output logic          [       CHANNELS-1:0][1:0] monitor_regs_lock_state,
    output logic          [       CHANNELS-1:0]      monitor_regs_probe_running,
    output probe_result_t                            monitor_regs_probe
);

  localparam int unsigned SUMS = 4;
  localparam int unsigned SUM_REFERENCE = 0;
  localparam int unsigned SUM_TIMING = 1;
  localparam int unsigned SUM_PHASE = 2;
  localparam int unsigned SUM_MONITOR = 3;
  localparam int unsigned HALF_W = LOCK_SUM_W / 2;
  localparam int unsigned PROBE_HALF_W = PROBE_SUM_W / 2;
  localparam int unsigned HOLDOFF_W = 4;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned THRESHOLD_W = ERR_W + 8;
  localparam int unsigned STEP_EXPONENT_W = 5;
  localparam int unsigned STEP_COUNT_W =
      SCHEDULE_LENGTH_W + (2 ** SCHEDULE_STEP_W - 1) * (2 ** SCHEDULE_SHIFT_W - 1);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_JOBS = HOLDOFF_W'(MONITOR_HOLDOFF_JOBS);
  localparam logic signed [LOCK_SUM_W-1:0] SUM_MAX = {1'b0, {(LOCK_SUM_W - 1) {1'b1}}};
  localparam logic signed [LOCK_SUM_W-1:0] SUM_MIN = {1'b1, {(LOCK_SUM_W - 1) {1'b0}}};
  localparam int unsigned CHANNEL_INDEX_W = $clog2(CHANNELS);

  typedef logic signed [LOCK_SUM_W-1:0] window_sum_t;
  typedef logic [CHANNEL_INDEX_W-1:0] channel_index_t;

  // A reduced build keeps the low channel bits only, so a higher channel
  // shares the state of a lower one.
  localparam bit SIZES_VALID = (CHANNELS >= 2) && (CHANNELS <= NUM_CHANNELS)
      && ((CHANNELS & (CHANNELS - 1)) == 0);

  if (!SIZES_VALID) begin : g_size_error
    $error(
        "pg_lock_monitor: CHANNELS %0d is not a power of two from 2 to %0d", CHANNELS, NUM_CHANNELS
    );
  end

  // per-channel state
  lock_state_e [CHANNELS-1:0] lock_state;
  logic [CHANNELS-1:0][HOLDOFF_W-1:0] holdoff;
  logic [CHANNELS-1:0][WINDOW_W-1:0] window_count;
  window_sum_t [CHANNELS-1:0][SUMS-1:0] window_sum;
  logic [CHANNELS-1:0][SCHEDULE_STEP_W-1:0] freq_step;
  logic [CHANNELS-1:0][STEP_COUNT_W-1:0] step_count;
  logic [CHANNELS-1:0][RESEED_WINDOWS_W-1:0] false_run;
  logic [CHANNELS-1:0][REFINE_WINDOWS_W-1:0] refine_run;
  logic [CHANNELS-1:0][FLOOR_WINDOWS_W-1:0] floor_run;
  logic [CHANNELS-1:0][LOSS_WINDOWS_W-1:0] loss_run;
  logic [CHANNELS-1:0] probe_running;
  probe_select_e [CHANNELS-1:0] probe_select;
  logic [CHANNELS-1:0][PROBE_COUNT_W-1:0] probe_length;
  logic [CHANNELS-1:0][PROBE_COUNT_W-1:0] probe_count;
  logic [CHANNELS-1:0][PROBE_SUM_W-1:0] probe_sum;

  // commits act one cycle after the pulse, so the new active configuration
  // is visible whichever edge the register file updates it on
  logic [CHANNELS-1:0] commit_applied_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_applied_r1 <= '0;
    end else begin
      commit_applied_r1 <= regs_commit_applied;
    end
  end

  // stage valids
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s1 <= det_loop_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  // state read, with the initial values for job 0 of a context
  logic entry_context_start;
  channel_index_t entry_channel;

  assign entry_context_start = (det_loop_job.age == '0);
  assign entry_channel = det_loop_job.channel[CHANNEL_INDEX_W-1:0];

  channel_index_t channel_s1;
  lock_state_e lock_state_s1;
  logic [HOLDOFF_W-1:0] holdoff_s1;
  logic [WINDOW_W-1:0] window_count_s1;
  window_sum_t [SUMS-1:0] window_sum_s1;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s1;
  logic [STEP_COUNT_W-1:0] step_count_s1;
  logic [RESEED_WINDOWS_W-1:0] false_run_s1;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s1;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s1;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s1;
  logic errors_valid_s1;
  errors_t errors_s1;
  logic probe_running_s1;
  probe_select_e probe_select_s1;
  logic [PROBE_COUNT_W-1:0] probe_length_s1;
  logic [PROBE_COUNT_W-1:0] probe_count_s1;
  logic [PROBE_SUM_W-1:0] probe_sum_s1;

  always_ff @(posedge clk) begin
    if (det_loop_valid) begin
      channel_s1       <= entry_channel;
      errors_valid_s1  <= det_loop_errors_valid;
      errors_s1        <= det_loop_errors;
      probe_running_s1 <= probe_running[entry_channel];
      probe_select_s1  <= probe_select[entry_channel];
      probe_length_s1  <= probe_length[entry_channel];
      probe_count_s1   <= probe_count[entry_channel];
      probe_sum_s1     <= probe_sum[entry_channel];
      if (entry_context_start) begin
        lock_state_s1   <= LOCK_FREQ_ACQ;
        holdoff_s1      <= HOLDOFF_JOBS;
        window_count_s1 <= '0;
        window_sum_s1   <= '0;
        freq_step_s1    <= '0;
        step_count_s1   <= '0;
        false_run_s1    <= '0;
      end else begin
        lock_state_s1   <= lock_state[entry_channel];
        holdoff_s1      <= holdoff[entry_channel];
        window_count_s1 <= window_count[entry_channel];
        window_sum_s1   <= window_sum[entry_channel];
        freq_step_s1    <= freq_step[entry_channel];
        step_count_s1   <= step_count[entry_channel];
        false_run_s1    <= false_run[entry_channel];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refine_run_s1 <= '0;
      floor_run_s1  <= '0;
      loss_run_s1   <= '0;
    end else if (det_loop_valid) begin
      refine_run_s1 <= entry_context_start ? '0 : refine_run[entry_channel];
      floor_run_s1  <= entry_context_start ? '0 : floor_run[entry_channel];
      loss_run_s1   <= entry_context_start ? '0 : loss_run[entry_channel];
    end
  end

  assign monitor_loop_lock_state_s1    = lock_state_s1;
  assign monitor_loop_freq_step_s1     = freq_step_s1;
  assign monitor_loop_probe_running_s1 = probe_running_s1;
  assign monitor_loop_probe_select_s1  = probe_select_s1;

  // job class: frozen by the probe, held off, or accumulating
  logic accumulate_s1;
  logic [HOLDOFF_W-1:0] holdoff_next_s1;
  logic probe_add_s1;
  logic signed [ERR_W-1:0] probe_error_s1;
  window_sum_t [SUMS-1:0] addend_s1;
  logic step_counted_s1;

  always_comb begin
    accumulate_s1   = !probe_running_s1 && (holdoff_s1 == '0) && errors_valid_s1;
    step_counted_s1 = accumulate_s1 && (lock_state_s1 == LOCK_FREQ_ACQ);
    holdoff_next_s1 = holdoff_s1;
    if (!probe_running_s1 && (holdoff_s1 != '0)) begin
      holdoff_next_s1 = holdoff_s1 - 1'b1;
    end

    addend_s1[SUM_REFERENCE] = accumulate_s1 ? LOCK_SUM_W'(errors_s1.c_ref) : '0;
    addend_s1[SUM_TIMING] = accumulate_s1 ? LOCK_SUM_W'(errors_s1.ted) : '0;
    addend_s1[SUM_PHASE] = accumulate_s1 ? LOCK_SUM_W'(errors_s1.c_phase) : '0;
    addend_s1[SUM_MONITOR] = accumulate_s1 ? LOCK_SUM_W'(errors_s1.monitor) : '0;

    probe_add_s1 = probe_running_s1 && errors_valid_s1 && (probe_count_s1 != probe_length_s1);
    unique case (probe_select_s1)
      PROBE_TED: probe_error_s1 = errors_s1.ted;
      PROBE_PED: probe_error_s1 = errors_s1.ped;
      PROBE_FDD: probe_error_s1 = errors_s1.fdd;
      PROBE_MONITOR: probe_error_s1 = errors_s1.monitor;
    endcase
  end

  // low halves of the window sums and the probe sum
  channel_index_t channel_s2;
  lock_state_e lock_state_s2;
  logic accumulate_s2;
  logic [HOLDOFF_W-1:0] holdoff_s2;
  logic [WINDOW_W-1:0] window_count_s2;
  logic [SUMS-1:0][HALF_W:0] sum_low_s2;
  logic [SUMS-1:0][HALF_W-1:0] sum_high_s2;
  logic [SUMS-1:0][HALF_W-1:0] addend_high_s2;
  logic probe_running_s2;
  logic [PROBE_COUNT_W-1:0] probe_count_s2;
  logic [PROBE_COUNT_W-1:0] probe_length_s2;
  logic [PROBE_HALF_W:0] probe_low_s2;
  logic [PROBE_HALF_W-1:0] probe_high_s2;
  logic [PROBE_HALF_W-1:0] probe_addend_high_s2;
  chan_cfg_t schedule_cfg;
  logic step_counted_s2;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s2;
  logic [STEP_COUNT_W-1:0] step_count_s2;
  logic [STEP_COUNT_W-1:0] step_count_inc_s2;
  logic [RESEED_WINDOWS_W-1:0] false_run_s2;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s2;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s2;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s2;
  logic [SCHEDULE_STEP_W-1:0] schedule_steps_s2;
  logic [SCHEDULE_SHIFT_W-1:0] schedule_length_shift_s2;
  logic [SCHEDULE_LENGTH_W-1:0] schedule_step_length_s2;

  assign schedule_cfg = regs_active_cfg[channel_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_counted_s2 <= 1'b0;
      refine_run_s2   <= '0;
      floor_run_s2    <= '0;
      loss_run_s2     <= '0;
    end else if (valid_s1) begin
      step_counted_s2 <= step_counted_s1;
      refine_run_s2   <= refine_run_s1;
      floor_run_s2    <= floor_run_s1;
      loss_run_s2     <= loss_run_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      freq_step_s2             <= freq_step_s1;
      step_count_s2            <= step_count_s1;
      step_count_inc_s2        <= step_count_s1 + 1'b1;
      false_run_s2             <= false_run_s1;
      schedule_steps_s2        <= schedule_cfg.freq_steps;
      schedule_length_shift_s2 <= schedule_cfg.freq_length_shift;
      schedule_step_length_s2  <= schedule_cfg.freq_step_length;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      channel_s2       <= channel_s1;
      lock_state_s2    <= lock_state_s1;
      accumulate_s2    <= accumulate_s1;
      holdoff_s2       <= holdoff_next_s1;
      window_count_s2  <= window_count_s1 + WINDOW_W'(accumulate_s1);
      probe_running_s2 <= probe_running_s1;
      probe_count_s2   <= probe_count_s1 + PROBE_COUNT_W'(probe_add_s1);
      probe_length_s2  <= probe_length_s1;
      for (int k = 0; k < SUMS; k++) begin
        sum_low_s2[k] <= {1'b0, window_sum_s1[k][HALF_W-1:0]} + {1'b0, addend_s1[k][HALF_W-1:0]};
        sum_high_s2[k] <= window_sum_s1[k][LOCK_SUM_W-1:HALF_W];
        addend_high_s2[k] <= addend_s1[k][LOCK_SUM_W-1:HALF_W];
      end
      if (probe_add_s1) begin
        probe_low_s2 <= {1'b0, probe_sum_s1[PROBE_HALF_W-1:0]} + {1'b0, probe_error_s1};
        probe_addend_high_s2 <= {PROBE_HALF_W{probe_error_s1[ERR_W-1]}};
      end else begin
        probe_low_s2         <= {1'b0, probe_sum_s1[PROBE_HALF_W-1:0]};
        probe_addend_high_s2 <= '0;
      end
      probe_high_s2 <= probe_sum_s1[PROBE_SUM_W-1:PROBE_HALF_W];
    end
  end

  // high halves with saturation
  window_sum_t [SUMS-1:0] sum_raw_s2;
  logic [SUMS-1:0] sum_overflow_s2;

  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      sum_raw_s2[k] = {
        sum_high_s2[k] + addend_high_s2[k] + HALF_W'(sum_low_s2[k][HALF_W]),
        sum_low_s2[k][HALF_W-1:0]
      };
      sum_overflow_s2[k] = (sum_high_s2[k][HALF_W-1] == addend_high_s2[k][HALF_W-1])
          && (sum_raw_s2[k][LOCK_SUM_W-1] != sum_high_s2[k][HALF_W-1]);
    end
  end

  channel_index_t channel_s3;
  lock_state_e lock_state_s3;
  logic accumulate_s3;
  logic [HOLDOFF_W-1:0] holdoff_s3;
  logic [WINDOW_W-1:0] window_count_s3;
  window_sum_t [SUMS-1:0] window_sum_s3;
  logic probe_running_s3;
  logic probe_done_s3;
  logic [PROBE_COUNT_W-1:0] probe_count_s3;
  logic [PROBE_SUM_W-1:0] probe_sum_s3;
  logic step_counted_s3;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s3;
  logic [STEP_COUNT_W-1:0] step_count_s3;
  logic [STEP_COUNT_W-1:0] step_count_inc_s3;
  logic [RESEED_WINDOWS_W-1:0] false_run_s3;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s3;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s3;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s3;
  logic step_below_last_s3;
  logic [STEP_EXPONENT_W-1:0] step_exponent_s3;
  logic [SCHEDULE_LENGTH_W-1:0] step_base_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_counted_s3    <= 1'b0;
      step_below_last_s3 <= 1'b0;
      refine_run_s3      <= '0;
      floor_run_s3       <= '0;
      loss_run_s3        <= '0;
    end else if (valid_s2) begin
      step_counted_s3    <= step_counted_s2;
      step_below_last_s3 <= freq_step_s2 < schedule_steps_s2;
      refine_run_s3      <= refine_run_s2;
      floor_run_s3       <= floor_run_s2;
      loss_run_s3        <= loss_run_s2;
    end
  end

  // step length exponent and base, a zero length reads as one
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      freq_step_s3 <= freq_step_s2;
      step_count_s3 <= step_count_s2;
      step_count_inc_s3 <= step_count_inc_s2;
      false_run_s3 <= false_run_s2;
      step_exponent_s3 <= STEP_EXPONENT_W'(freq_step_s2)
          * STEP_EXPONENT_W'(schedule_length_shift_s2);
      if (schedule_step_length_s2 == '0) begin
        step_base_s3 <= SCHEDULE_LENGTH_W'(1);
      end else begin
        step_base_s3 <= schedule_step_length_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      channel_s3 <= channel_s2;
      lock_state_s3 <= lock_state_s2;
      accumulate_s3 <= accumulate_s2;
      holdoff_s3 <= holdoff_s2;
      window_count_s3 <= window_count_s2;
      probe_running_s3 <= probe_running_s2;
      probe_done_s3 <= probe_running_s2 && (probe_count_s2 == probe_length_s2);
      probe_count_s3 <= probe_count_s2;
      probe_sum_s3 <= {
        probe_high_s2 + probe_addend_high_s2 + PROBE_HALF_W'(probe_low_s2[PROBE_HALF_W]),
        probe_low_s2[PROBE_HALF_W-1:0]
      };
      for (int k = 0; k < SUMS; k++) begin
        if (sum_overflow_s2[k]) begin
          window_sum_s3[k] <= sum_high_s2[k][HALF_W-1] ? SUM_MIN : SUM_MAX;
        end else begin
          window_sum_s3[k] <= sum_raw_s2[k];
        end
      end
    end
  end

  // timing magnitude, window end and step length
  chan_cfg_t magnitude_cfg;
  assign magnitude_cfg = regs_active_cfg[channel_s3];

  channel_index_t channel_s4;
  lock_state_e lock_state_s4;
  logic judge_s4;
  logic [HOLDOFF_W-1:0] holdoff_s4;
  logic [WINDOW_W-1:0] window_count_s4;
  window_sum_t [SUMS-1:0] window_sum_s4;
  logic [LOCK_SUM_W-1:0] timing_magnitude_s4;
  logic [SUMS-1:0][THRESHOLD_W-1:0] threshold_s4;
  logic [THRESHOLD_W-1:0] false_low_s4;
  logic [THRESHOLD_W-1:0] ref_floor_s4;
  logic [RESEED_WINDOWS_W-1:0] reseed_windows_s4;
  logic step_counted_s4;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s4;
  logic [STEP_COUNT_W-1:0] step_count_s4;
  logic [STEP_COUNT_W-1:0] step_count_inc_s4;
  logic [RESEED_WINDOWS_W-1:0] false_run_s4;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s4;
  logic refine_limit_s4;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s4;
  logic floor_limit_s4;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s4;
  logic loss_limit_s4;
  logic step_below_last_s4;
  logic [STEP_COUNT_W-1:0] step_length_s4;
  logic probe_running_s4;
  logic probe_done_s4;
  logic [PROBE_COUNT_W-1:0] probe_count_s4;
  logic [PROBE_SUM_W-1:0] probe_sum_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      channel_s4 <= channel_s3;
      lock_state_s4 <= lock_state_s3;
      judge_s4 <= accumulate_s3 && (window_count_s3 == magnitude_cfg.lock_window);
      holdoff_s4 <= holdoff_s3;
      window_count_s4 <= window_count_s3;
      window_sum_s4 <= window_sum_s3;
      threshold_s4[SUM_REFERENCE] <= magnitude_cfg.freq_threshold;
      threshold_s4[SUM_TIMING] <= magnitude_cfg.timing_threshold;
      threshold_s4[SUM_PHASE] <= magnitude_cfg.phase_threshold;
      threshold_s4[SUM_MONITOR] <= magnitude_cfg.false_high;
      false_low_s4 <= magnitude_cfg.false_low;
      ref_floor_s4 <= magnitude_cfg.ref_floor;
      reseed_windows_s4 <= magnitude_cfg.reseed_windows;
      probe_running_s4 <= probe_running_s3;
      probe_done_s4 <= probe_done_s3;
      probe_count_s4 <= probe_count_s3;
      probe_sum_s4 <= probe_sum_s3;
      if (window_sum_s3[SUM_TIMING][LOCK_SUM_W-1]) begin
        timing_magnitude_s4 <= -window_sum_s3[SUM_TIMING];
      end else begin
        timing_magnitude_s4 <= window_sum_s3[SUM_TIMING];
      end
    end
  end

  // run limits, where a zero refinement or floor field sets none and a zero
  // loss field reads as one
  logic refine_limit_s3;
  logic floor_limit_s3;
  logic loss_limit_s3;

  assign refine_limit_s3 = (magnitude_cfg.refine_windows != '0)
      && (refine_run_s3 >= magnitude_cfg.refine_windows - 1'b1);
  assign floor_limit_s3 = (magnitude_cfg.floor_windows != '0)
      && (floor_run_s3 >= magnitude_cfg.floor_windows - 1'b1);
  assign loss_limit_s3 = (magnitude_cfg.loss_windows == '0)
      || (loss_run_s3 >= magnitude_cfg.loss_windows - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_counted_s4    <= 1'b0;
      step_below_last_s4 <= 1'b0;
      refine_run_s4      <= '0;
      refine_limit_s4    <= 1'b0;
      floor_run_s4       <= '0;
      floor_limit_s4     <= 1'b0;
      loss_run_s4        <= '0;
      loss_limit_s4      <= 1'b0;
    end else if (valid_s3) begin
      step_counted_s4    <= step_counted_s3;
      step_below_last_s4 <= step_below_last_s3;
      refine_run_s4      <= refine_run_s3;
      refine_limit_s4    <= refine_limit_s3;
      floor_run_s4       <= floor_run_s3;
      floor_limit_s4     <= floor_limit_s3;
      loss_run_s4        <= loss_run_s3;
      loss_limit_s4      <= loss_limit_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      freq_step_s4      <= freq_step_s3;
      step_count_s4     <= step_count_s3;
      step_count_inc_s4 <= step_count_inc_s3;
      false_run_s4      <= false_run_s3;
      step_length_s4    <= STEP_COUNT_W'(step_base_s3) << step_exponent_s3;
    end
  end

  // only the timing threshold is unsigned and meets a magnitude
  logic [SUMS-1:0] below_s4;
  logic above_low_s4;
  logic below_floor_s4;
  window_sum_t reference_threshold_s4;
  window_sum_t phase_threshold_s4;
  window_sum_t false_high_s4;
  window_sum_t false_low_wide_s4;
  window_sum_t ref_floor_wide_s4;

  assign reference_threshold_s4 = LOCK_SUM_W'($signed(threshold_s4[SUM_REFERENCE]));
  assign phase_threshold_s4 = LOCK_SUM_W'($signed(threshold_s4[SUM_PHASE]));
  assign false_high_s4 = LOCK_SUM_W'($signed(threshold_s4[SUM_MONITOR]));
  assign false_low_wide_s4 = LOCK_SUM_W'($signed(false_low_s4));
  assign ref_floor_wide_s4 = LOCK_SUM_W'($signed(ref_floor_s4));

  always_comb begin
    below_s4[SUM_REFERENCE] = window_sum_s4[SUM_REFERENCE] < reference_threshold_s4;
    below_s4[SUM_TIMING] = timing_magnitude_s4 < LOCK_SUM_W'(threshold_s4[SUM_TIMING]);
    below_s4[SUM_PHASE] = window_sum_s4[SUM_PHASE] < phase_threshold_s4;
    below_s4[SUM_MONITOR] = window_sum_s4[SUM_MONITOR] < false_high_s4;
    above_low_s4 = window_sum_s4[SUM_MONITOR] > false_low_wide_s4;
    below_floor_s4 = window_sum_s4[SUM_REFERENCE] <= ref_floor_wide_s4;
  end

  // threshold compares
  channel_index_t channel_s5;
  lock_state_e lock_state_s5;
  logic judge_s5;
  logic [HOLDOFF_W-1:0] holdoff_s5;
  logic [WINDOW_W-1:0] window_count_s5;
  window_sum_t [SUMS-1:0] window_sum_s5;
  logic [SUMS-1:0] below_s5;
  logic above_low_s5;
  logic below_floor_s5;
  logic [RESEED_WINDOWS_W-1:0] reseed_windows_s5;
  logic step_counted_s5;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s5;
  logic [STEP_COUNT_W-1:0] step_count_s5;
  logic [STEP_COUNT_W-1:0] step_count_inc_s5;
  logic [RESEED_WINDOWS_W-1:0] false_run_s5;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s5;
  logic refine_limit_s5;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s5;
  logic floor_limit_s5;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s5;
  logic loss_limit_s5;
  logic step_below_last_s5;
  logic step_full_s5;
  logic step_done_s5;
  logic probe_running_s5;
  logic probe_done_s5;
  logic [PROBE_COUNT_W-1:0] probe_count_s5;
  logic [PROBE_SUM_W-1:0] probe_sum_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      channel_s5       <= channel_s4;
      lock_state_s5    <= lock_state_s4;
      judge_s5         <= judge_s4;
      holdoff_s5       <= holdoff_s4;
      window_count_s5  <= window_count_s4;
      window_sum_s5    <= window_sum_s4;
      probe_running_s5 <= probe_running_s4;
      probe_done_s5    <= probe_done_s4;
      probe_count_s5   <= probe_count_s4;
      probe_sum_s5     <= probe_sum_s4;
      below_s5         <= below_s4;
      above_low_s5     <= above_low_s4;
      below_floor_s5   <= below_floor_s4;
    end
  end

  // step length reached before and after this job's count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_counted_s5    <= 1'b0;
      step_below_last_s5 <= 1'b0;
      step_full_s5       <= 1'b0;
      step_done_s5       <= 1'b0;
      refine_run_s5      <= '0;
      refine_limit_s5    <= 1'b0;
      floor_run_s5       <= '0;
      floor_limit_s5     <= 1'b0;
      loss_run_s5        <= '0;
      loss_limit_s5      <= 1'b0;
    end else if (valid_s4) begin
      step_counted_s5    <= step_counted_s4;
      step_below_last_s5 <= step_below_last_s4;
      step_full_s5       <= step_count_s4 >= step_length_s4;
      step_done_s5       <= step_count_inc_s4 >= step_length_s4;
      refine_run_s5      <= refine_run_s4;
      refine_limit_s5    <= refine_limit_s4;
      floor_run_s5       <= floor_run_s4;
      floor_limit_s5     <= floor_limit_s4;
      loss_run_s5        <= loss_run_s4;
      loss_limit_s5      <= loss_limit_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      reseed_windows_s5 <= reseed_windows_s4;
      freq_step_s5      <= freq_step_s4;
      step_count_s5     <= step_count_s4;
      step_count_inc_s5 <= step_count_inc_s4;
      false_run_s5      <= false_run_s4;
    end
  end

  // window judgement
  logic freq_good_s5;
  logic timing_good_s5;
  logic phase_good_s5;
  logic false_lock_s5;
  lock_state_e lock_state_next_s5;
  logic reseed_s5;
  logic lock_event_s5;
  logic loss_event_s5;

  assign freq_good_s5   = !below_s5[SUM_REFERENCE];
  assign timing_good_s5 = below_s5[SUM_TIMING];
  assign phase_good_s5  = COHERENT ? !below_s5[SUM_PHASE] : 1'b1;
  assign false_lock_s5  = !(below_s5[SUM_MONITOR] && above_low_s5) && timing_good_s5;

  // schedule step and step count
  logic [SCHEDULE_STEP_W-1:0] freq_step_advanced_s5;
  logic [STEP_COUNT_W-1:0] step_count_advanced_s5;
  logic schedule_complete_s5;

  always_comb begin
    freq_step_advanced_s5  = freq_step_s5;
    step_count_advanced_s5 = step_count_s5;
    if (step_counted_s5) begin
      if (step_below_last_s5 && step_done_s5) begin
        freq_step_advanced_s5  = freq_step_s5 + 1'b1;
        step_count_advanced_s5 = '0;
      end else if (step_below_last_s5 || !step_full_s5) begin
        step_count_advanced_s5 = step_count_inc_s5;
      end
    end
  end

  // a judged job is always counted in state 0, so the last step is complete
  // exactly when this job's count reaches its length
  assign schedule_complete_s5 = !step_below_last_s5 && step_done_s5;

  // re-seed run in tracking
  logic [RESEED_WINDOWS_W:0] false_run_inc_s5;
  logic [RESEED_WINDOWS_W-1:0] reseed_run_s5;
  logic false_run_full_s5;

  assign false_run_inc_s5 = false_run_s5 + 1'b1;
  assign reseed_run_s5 = (reseed_windows_s5 == '0) ? RESEED_WINDOWS_W'(1) : reseed_windows_s5;
  assign false_run_full_s5 = false_run_inc_s5 >= (RESEED_WINDOWS_W + 1)'(reseed_run_s5);

  // floor re-seed in states 3 and 1, loss run in tracking
  logic floor_reseed_s5;
  logic window_bad_s5;

  assign floor_reseed_s5 = below_floor_s5 && floor_limit_s5;
  assign window_bad_s5   = !freq_good_s5 || !timing_good_s5 || !phase_good_s5;

  // state 0 never re-seeds
  always_comb begin
    lock_state_next_s5 = lock_state_s5;
    reseed_s5          = 1'b0;
    lock_event_s5      = 1'b0;
    loss_event_s5      = 1'b0;
    if (judge_s5) begin
      unique case (lock_state_s5)
        LOCK_FREQ_ACQ: begin
          if (schedule_complete_s5) begin
            lock_state_next_s5 = LOCK_FREQ_FINE;
          end
        end
        LOCK_FREQ_FINE: begin
          if (refine_limit_s5) begin
            reseed_s5          = 1'b1;
            lock_state_next_s5 = LOCK_FREQ_ACQ;
          end else if (false_lock_s5) begin
            reseed_s5 = 1'b1;
          end else if (freq_good_s5) begin
            lock_state_next_s5 = LOCK_SYNC_ACQ;
          end else if (floor_reseed_s5) begin
            reseed_s5 = 1'b1;
          end
        end
        LOCK_SYNC_ACQ: begin
          if (false_lock_s5) begin
            reseed_s5 = 1'b1;
          end else if (floor_reseed_s5) begin
            reseed_s5          = 1'b1;
            lock_state_next_s5 = LOCK_FREQ_FINE;
          end else if (!freq_good_s5) begin
            lock_state_next_s5 = LOCK_FREQ_ACQ;
          end else if (timing_good_s5 && phase_good_s5) begin
            lock_state_next_s5 = LOCK_TRACK;
            lock_event_s5      = 1'b1;
          end else if (refine_limit_s5) begin
            reseed_s5          = 1'b1;
            lock_state_next_s5 = LOCK_FREQ_ACQ;
          end else if (!phase_good_s5) begin
            lock_state_next_s5 = LOCK_FREQ_FINE;
          end
        end
        LOCK_TRACK: begin
          if (false_lock_s5 && false_run_full_s5) begin
            reseed_s5          = 1'b1;
            loss_event_s5      = 1'b1;
            lock_state_next_s5 = LOCK_SYNC_ACQ;
          end else if (!freq_good_s5 && loss_limit_s5) begin
            loss_event_s5      = 1'b1;
            lock_state_next_s5 = LOCK_FREQ_ACQ;
          end else if (window_bad_s5 && loss_limit_s5) begin
            loss_event_s5      = 1'b1;
            lock_state_next_s5 = LOCK_SYNC_ACQ;
          end
        end
      endcase
    end
  end

  // schedule restart and runs
  logic [SCHEDULE_STEP_W-1:0] freq_step_next_s5;
  logic [STEP_COUNT_W-1:0] step_count_next_s5;
  logic [RESEED_WINDOWS_W-1:0] false_run_next_s5;
  logic refining_s5;
  logic refining_next_s5;
  logic [REFINE_WINDOWS_W-1:0] refine_run_next_s5;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_next_s5;
  logic [LOSS_WINDOWS_W-1:0] loss_run_next_s5;

  assign refining_s5 = (lock_state_s5 == LOCK_FREQ_FINE) || (lock_state_s5 == LOCK_SYNC_ACQ);
  assign refining_next_s5 = (lock_state_next_s5 == LOCK_FREQ_FINE)
      || (lock_state_next_s5 == LOCK_SYNC_ACQ);

  always_comb begin
    freq_step_next_s5  = freq_step_advanced_s5;
    step_count_next_s5 = step_count_advanced_s5;
    if ((lock_state_s5 != LOCK_FREQ_ACQ) && (lock_state_next_s5 == LOCK_FREQ_ACQ)) begin
      freq_step_next_s5  = '0;
      step_count_next_s5 = '0;
    end

    false_run_next_s5 = false_run_s5;
    if (judge_s5) begin
      if ((lock_state_s5 != LOCK_TRACK) || (lock_state_next_s5 != LOCK_TRACK)) begin
        false_run_next_s5 = '0;
      end else if (false_lock_s5) begin
        false_run_next_s5 = false_run_inc_s5[RESEED_WINDOWS_W-1:0];
      end else if (false_run_s5 != '0) begin
        false_run_next_s5 = false_run_s5 - 1'b1;
      end
    end

    refine_run_next_s5 = refine_run_s5;
    if (judge_s5) begin
      if (!refining_s5 || !refining_next_s5) begin
        refine_run_next_s5 = '0;
      end else if (refine_run_s5 != '1) begin
        refine_run_next_s5 = refine_run_s5 + 1'b1;
      end
    end

    floor_run_next_s5 = floor_run_s5;
    if (judge_s5) begin
      if (!refining_s5 || !refining_next_s5 || reseed_s5) begin
        floor_run_next_s5 = '0;
      end else if (below_floor_s5) begin
        if (floor_run_s5 != '1) begin
          floor_run_next_s5 = floor_run_s5 + 1'b1;
        end
      end else if (floor_run_s5 != '0) begin
        floor_run_next_s5 = floor_run_s5 - 1'b1;
      end
    end

    // a bad window that stays in tracking leaves the run below its limit
    loss_run_next_s5 = loss_run_s5;
    if (judge_s5) begin
      if ((lock_state_s5 != LOCK_TRACK) || (lock_state_next_s5 != LOCK_TRACK)) begin
        loss_run_next_s5 = '0;
      end else if (window_bad_s5) begin
        loss_run_next_s5 = loss_run_s5 + 1'b1;
      end else if (loss_run_s5 != '0) begin
        loss_run_next_s5 = loss_run_s5 - 1'b1;
      end
    end
  end

  channel_index_t channel_s6;
  lock_state_e lock_state_s6;
  logic [HOLDOFF_W-1:0] holdoff_s6;
  logic [WINDOW_W-1:0] window_count_s6;
  window_sum_t [SUMS-1:0] window_sum_s6;
  logic reseed_s6;
  logic lock_event_s6;
  logic loss_event_s6;
  logic probe_running_s6;
  logic probe_done_s6;
  logic [PROBE_COUNT_W-1:0] probe_count_s6;
  logic [PROBE_SUM_W-1:0] probe_sum_s6;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s6;
  logic [STEP_COUNT_W-1:0] step_count_s6;
  logic [RESEED_WINDOWS_W-1:0] false_run_s6;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s6;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s6;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s6;

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      freq_step_s6  <= freq_step_next_s5;
      step_count_s6 <= step_count_next_s5;
      false_run_s6  <= false_run_next_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refine_run_s6 <= '0;
      floor_run_s6  <= '0;
      loss_run_s6   <= '0;
    end else if (valid_s5) begin
      refine_run_s6 <= refine_run_next_s5;
      floor_run_s6  <= floor_run_next_s5;
      loss_run_s6   <= loss_run_next_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      channel_s6       <= channel_s5;
      lock_state_s6    <= lock_state_next_s5;
      holdoff_s6       <= reseed_s5 ? HOLDOFF_JOBS : holdoff_s5;
      window_count_s6  <= judge_s5 ? '0 : window_count_s5;
      window_sum_s6    <= judge_s5 ? '0 : window_sum_s5;
      reseed_s6        <= reseed_s5;
      lock_event_s6    <= lock_event_s5;
      loss_event_s6    <= loss_event_s5;
      probe_running_s6 <= probe_running_s5 && !probe_done_s5;
      probe_done_s6    <= probe_done_s5;
      probe_count_s6   <= probe_count_s5;
      probe_sum_s6     <= probe_sum_s5;
    end
  end

  assign monitor_loop_reseed_s6 = reseed_s6;

  // state write-back
  // commits and context starts only come while the channel has no job in
  // flight, so they never meet a job write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state    <= {CHANNELS{LOCK_FREQ_ACQ}};
      holdoff       <= '0;
      window_count  <= '0;
      probe_running <= '0;
      probe_select  <= {CHANNELS{PROBE_TED}};
      probe_length  <= '0;
      probe_count   <= '0;
      freq_step     <= '0;
      step_count    <= '0;
      false_run     <= '0;
      refine_run    <= '0;
      floor_run     <= '0;
      loss_run      <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        // a commit keeps the step count and holds the step within the new
        // schedule
        if (loop_monitor_context_start[c]) begin
          freq_step[c]  <= '0;
          step_count[c] <= '0;
        end else if (commit_applied_r1[c]) begin
          if (freq_step[c] > regs_active_cfg[c].freq_steps) begin
            freq_step[c] <= regs_active_cfg[c].freq_steps;
          end
        end else if (valid_s6 && (channel_s6 == channel_index_t'(c))) begin
          freq_step[c]  <= freq_step_s6;
          step_count[c] <= step_count_s6;
        end

        if (commit_applied_r1[c] || loop_monitor_context_start[c]) begin
          false_run[c]  <= '0;
          refine_run[c] <= '0;
          floor_run[c]  <= '0;
          loss_run[c]   <= '0;
        end else if (valid_s6 && (channel_s6 == channel_index_t'(c))) begin
          false_run[c]  <= false_run_s6;
          refine_run[c] <= refine_run_s6;
          floor_run[c]  <= floor_run_s6;
          loss_run[c]   <= loss_run_s6;
        end

        if (commit_applied_r1[c] || loop_monitor_context_start[c]) begin
          holdoff[c]      <= HOLDOFF_JOBS;
          window_count[c] <= '0;
        end else if (valid_s6 && (channel_s6 == channel_index_t'(c))) begin
          holdoff[c]      <= holdoff_s6;
          window_count[c] <= window_count_s6;
        end

        if (loop_monitor_context_start[c]) begin
          lock_state[c] <= LOCK_FREQ_ACQ;
        end else if (valid_s6 && (channel_s6 == channel_index_t'(c))) begin
          lock_state[c] <= lock_state_s6;
        end

        // a commit with the probe enabled restarts it, and a context start
        // without one ends it with no probe-done event. A probe of length zero
        // completes in the register file at its commit.
        if (commit_applied_r1[c] && regs_active_cfg[c].probe_enable) begin
          probe_running[c] <= (regs_active_cfg[c].probe_length != '0);
          probe_select[c]  <= regs_active_cfg[c].probe_select;
          probe_length[c]  <= regs_active_cfg[c].probe_length;
          probe_count[c]   <= '0;
        end else if (loop_monitor_context_start[c]) begin
          probe_running[c] <= 1'b0;
          probe_count[c]   <= '0;
        end else if (valid_s6 && (channel_s6 == channel_index_t'(c))) begin
          probe_running[c] <= probe_running_s6;
          probe_count[c]   <= probe_count_s6;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (commit_applied_r1[c] || loop_monitor_context_start[c]) begin
        window_sum[c] <= '0;
      end else if (valid_s6 && (channel_s6 == channel_index_t'(c))) begin
        window_sum[c] <= window_sum_s6;
      end

      if (loop_monitor_context_start[c]
          || (commit_applied_r1[c] && regs_active_cfg[c].probe_enable)) begin
        probe_sum[c] <= '0;
      end else if (valid_s6 && (channel_s6 == channel_index_t'(c))) begin
        probe_sum[c] <= probe_sum_s6;
      end
    end
  end

  // events
  logic probe_done_out;
  channel_t probe_channel_out;
  logic [PROBE_SUM_W-1:0] probe_sum_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_regs_lock       <= '0;
      monitor_regs_loss       <= '0;
      monitor_regs_false_lock <= '0;
      probe_done_out          <= 1'b0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        monitor_regs_lock[c] <= valid_s6 && lock_event_s6 && (channel_s6 == channel_index_t'(c));
        monitor_regs_loss[c] <= valid_s6 && loss_event_s6 && (channel_s6 == channel_index_t'(c));
        monitor_regs_false_lock[c] <= valid_s6 && reseed_s6 && (channel_s6 == channel_index_t'(c));
      end
      probe_done_out <= valid_s6 && probe_done_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6 && probe_done_s6) begin
      probe_channel_out <= channel_t'(channel_s6);
      probe_sum_out     <= probe_sum_s6;
    end
  end

  assign monitor_regs_probe.done    = probe_done_out;
  assign monitor_regs_probe.channel = probe_channel_out;
  assign monitor_regs_probe.sum     = probe_sum_out;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_status
    assign monitor_regs_lock_state[c] = lock_state[c];
  end

  assign monitor_regs_probe_running = probe_running;

endmodule
