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
  localparam int unsigned HOLDOFF_W = 4;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned THRESHOLD_W = ERR_W + 8;
  localparam int unsigned STEP_COUNT_W =
      SCHEDULE_LENGTH_W + (2 ** SCHEDULE_STEP_W - 1) * (2 ** SCHEDULE_SHIFT_W - 1);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_JOBS = HOLDOFF_W'(MONITOR_HOLDOFF_JOBS);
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

  always_comb begin
    accumulate_s1   = !probe_running_s1 && (holdoff_s1 == '0) && errors_valid_s1;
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

  // channel of the job and configuration of its channel
  channel_index_t channel_s2;
  channel_index_t channel_s3;
  channel_index_t channel_s4;
  channel_index_t channel_s5;
  channel_index_t channel_s6;
  chan_cfg_t schedule_cfg;
  chan_cfg_t magnitude_cfg;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      channel_s2 <= channel_s1;
    end
    if (valid_s2) begin
      channel_s3 <= channel_s2;
    end
    if (valid_s3) begin
      channel_s4 <= channel_s3;
    end
    if (valid_s4) begin
      channel_s5 <= channel_s4;
    end
    if (valid_s5) begin
      channel_s6 <= channel_s5;
    end
  end

  assign schedule_cfg  = regs_active_cfg[channel_s1];
  assign magnitude_cfg = regs_active_cfg[channel_s3];

  // window and probe sums, threshold compares
  logic judge_s5;
  logic [SUMS-1:0] below_s5;
  logic above_low_s5;
  logic below_floor_s5;
  logic reseed_s5;
  logic [HOLDOFF_W-1:0] holdoff_s6;
  logic [WINDOW_W-1:0] window_count_s6;
  window_sum_t [SUMS-1:0] window_sum_s6;
  logic probe_running_s6;
  logic probe_done_s6;
  logic [PROBE_COUNT_W-1:0] probe_count_s6;
  logic [PROBE_SUM_W-1:0] probe_sum_s6;

  pg_lock_window #(
      .SUMS       (SUMS),
      .HOLDOFF_W  (HOLDOFF_W),
      .WINDOW_W   (WINDOW_W),
      .THRESHOLD_W(THRESHOLD_W)
  ) u_lock_window (
      .clk(clk),
      .monitor_window_stage_valid({valid_s5, valid_s4, valid_s3, valid_s2, valid_s1}),
      .monitor_window_accumulate_s1(accumulate_s1),
      .monitor_window_holdoff_s1(holdoff_next_s1),
      .monitor_window_count_s1(window_count_s1),
      .monitor_window_sum_s1(window_sum_s1),
      .monitor_window_addend_s1(addend_s1),
      .monitor_window_probe_running_s1(probe_running_s1),
      .monitor_window_probe_add_s1(probe_add_s1),
      .monitor_window_probe_error_s1(probe_error_s1),
      .monitor_window_probe_count_s1(probe_count_s1),
      .monitor_window_probe_length_s1(probe_length_s1),
      .monitor_window_probe_sum_s1(probe_sum_s1),
      .monitor_window_cfg_s3(magnitude_cfg),
      .rules_window_reseed_s5(reseed_s5),
      .window_rules_judge_s5(judge_s5),
      .window_rules_below_s5(below_s5),
      .window_rules_above_low_s5(above_low_s5),
      .window_rules_below_floor_s5(below_floor_s5),
      .window_monitor_holdoff_s6(holdoff_s6),
      .window_monitor_count_s6(window_count_s6),
      .window_monitor_sum_s6(window_sum_s6),
      .window_monitor_probe_running_s6(probe_running_s6),
      .window_monitor_probe_done_s6(probe_done_s6),
      .window_monitor_probe_count_s6(probe_count_s6),
      .window_monitor_probe_sum_s6(probe_sum_s6)
  );

  // lock rules, schedule and runs
  lock_state_e lock_state_s6;
  logic reseed_s6;
  logic lock_event_s6;
  logic loss_event_s6;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s6;
  logic [STEP_COUNT_W-1:0] step_count_s6;
  logic [RESEED_WINDOWS_W-1:0] false_run_s6;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s6;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s6;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s6;

  pg_lock_rules #(
      .COHERENT    (COHERENT),
      .SUMS        (SUMS),
      .STEP_COUNT_W(STEP_COUNT_W)
  ) u_lock_rules (
      .clk(clk),
      .rst_n(rst_n),
      .monitor_rules_stage_valid({valid_s5, valid_s4, valid_s3, valid_s2, valid_s1}),
      .monitor_rules_lock_state_s1(lock_state_s1),
      .monitor_rules_accumulate_s1(accumulate_s1),
      .monitor_rules_freq_step_s1(freq_step_s1),
      .monitor_rules_step_count_s1(step_count_s1),
      .monitor_rules_false_run_s1(false_run_s1),
      .monitor_rules_refine_run_s1(refine_run_s1),
      .monitor_rules_floor_run_s1(floor_run_s1),
      .monitor_rules_loss_run_s1(loss_run_s1),
      .monitor_rules_cfg_s1(schedule_cfg),
      .monitor_rules_cfg_s3(magnitude_cfg),
      .window_rules_judge_s5(judge_s5),
      .window_rules_below_s5(below_s5),
      .window_rules_above_low_s5(above_low_s5),
      .window_rules_below_floor_s5(below_floor_s5),
      .rules_window_reseed_s5(reseed_s5),
      .rules_monitor_lock_state_s6(lock_state_s6),
      .rules_monitor_reseed_s6(reseed_s6),
      .rules_monitor_lock_event_s6(lock_event_s6),
      .rules_monitor_loss_event_s6(loss_event_s6),
      .rules_monitor_freq_step_s6(freq_step_s6),
      .rules_monitor_step_count_s6(step_count_s6),
      .rules_monitor_false_run_s6(false_run_s6),
      .rules_monitor_refine_run_s6(refine_run_s6),
      .rules_monitor_floor_run_s6(floor_run_s6),
      .rules_monitor_loss_run_s6(loss_run_s6)
  );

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
