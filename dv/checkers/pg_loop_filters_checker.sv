module pg_loop_filters_checker
  import pg_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic          [   NUM_CHANNELS-1:0]      regs_commit_applied,
    input logic          [   NUM_CHANNELS-1:0]      context_start,
    input logic                                     det_loop_valid,
    input job_t                                     det_loop_job,
    input logic                                     loop_sched_done_valid,
    input channel_t                                 loop_sched_done_channel,
    input logic          [   NUM_CHANNELS-1:0]      monitor_regs_lock,
    input logic          [   NUM_CHANNELS-1:0]      monitor_regs_loss,
    input logic          [   NUM_CHANNELS-1:0]      monitor_regs_false_lock,
    input logic          [   NUM_CHANNELS-1:0][1:0] monitor_regs_lock_state,
    input logic          [   NUM_CHANNELS-1:0]      monitor_regs_probe_running,
    input probe_result_t                            monitor_regs_probe,
    input chan_cfg_t     [   NUM_CHANNELS-1:0]      regs_active_cfg,
    input logic                                     valid_s1,
    input job_t                                     job_s1,
    input lock_state_e                              lock_state_s1,
    input logic          [SCHEDULE_STEP_W-1:0]      freq_step_s1,
    input gain_t                                    gain_freq_s2,
    input logic                                     probe_running_s1,
    input probe_select_e                            probe_select_s1,
    input logic                                     phase_update_s1,
    input logic                                     freq_update_s1,
    input logic                                     valid_s2,
    input logic                                     valid_s5,
    input logic                                     integrator_clear_s5,
    input logic signed   [               31:0]      integrator_s6,
    input logic                                     sched_loop_read_valid,
    input channel_t                                 sched_loop_read_channel,
    input logic          [                1:0]      read_slot,
    input logic                                     valid_s7,
    input job_t                                     job_s7
);

  localparam int unsigned WRITE_BACK_CYCLES = 32;
  localparam int unsigned SHIFT_MAX = 2 ** GAIN_SHIFT_W - 1;

  // window judgements only, a context start returns to 0 separately
  function automatic logic legal_transition(input logic [1:0] from, input logic [1:0] to);
    unique case (from)
      2'(LOCK_FREQ_ACQ): return to == 2'(LOCK_FREQ_FINE);
      2'(LOCK_FREQ_FINE): return (to == 2'(LOCK_SYNC_ACQ)) || (to == 2'(LOCK_FREQ_ACQ));
      2'(LOCK_SYNC_ACQ): return to != 2'(LOCK_SYNC_ACQ);
      2'(LOCK_TRACK): return (to == 2'(LOCK_SYNC_ACQ)) || (to == 2'(LOCK_FREQ_ACQ));
    endcase
  endfunction

  // jobs of each channel between entry and write-back
  logic [NUM_CHANNELS-1:0] in_pipeline;
  logic [NUM_CHANNELS-1:0][5:0] pipeline_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pipeline  <= '0;
      pipeline_age <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (det_loop_valid && (det_loop_job.channel == channel_t'(c))) begin
          in_pipeline[c]  <= 1'b1;
          pipeline_age[c] <= '0;
        end else if (loop_sched_done_valid && (loop_sched_done_channel == channel_t'(c))) begin
          in_pipeline[c] <= 1'b0;
        end else if (in_pipeline[c]) begin
          pipeline_age[c] <= pipeline_age[c] + 1'b1;
        end
      end
    end
  end

  // lock state and context starts of the previous cycle
  logic [NUM_CHANNELS-1:0][1:0] lock_state_r1;
  logic [NUM_CHANNELS-1:0] context_start_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state_r1    <= '0;
      context_start_r1 <= '0;
    end else begin
      lock_state_r1    <= monitor_regs_lock_state;
      context_start_r1 <= context_start;
    end
  end

  logic [NUM_CHANNELS-1:0] transition_legal;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      transition_legal[c] = legal_transition(lock_state_r1[c], monitor_regs_lock_state[c]);
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    // per-channel state is written back before the next job of the channel
    single_job_in_pipeline :
    assert property (@(posedge clk) disable iff (!rst_n)
      (det_loop_valid && (det_loop_job.channel == channel_t'(c))) |-> !in_pipeline[c]);

    write_back_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_pipeline[c] |-> (pipeline_age[c] < 6'(WRITE_BACK_CYCLES)));

    done_matches_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      (loop_sched_done_valid && (loop_sched_done_channel == channel_t'(c))) |-> in_pipeline[c]);

    commit_while_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_commit_applied[c] || context_start[c])
        |-> (!in_pipeline[c]
             || (loop_sched_done_valid && (loop_sched_done_channel == channel_t'(c)))));

    lock_state_transition_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((monitor_regs_lock_state[c] != lock_state_r1[c]) && !context_start_r1[c])
        |-> transition_legal[c]);

    context_start_to_frequency_acquisition :
    assert property (@(posedge clk) disable iff (!rst_n)
      context_start[c] |=> (monitor_regs_lock_state[c] == 2'(LOCK_FREQ_ACQ)));

    lock_from_sync_acquisition :
    assert property (@(posedge clk) disable iff (!rst_n) monitor_regs_lock[c] |-> ($past(
        monitor_regs_lock_state[c]
    ) == 2'(LOCK_SYNC_ACQ)));

    loss_from_tracking :
    assert property (@(posedge clk) disable iff (!rst_n) monitor_regs_loss[c] |-> ($past(
        monitor_regs_lock_state[c]
    ) == 2'(LOCK_TRACK)));

    no_false_lock_in_frequency_acquisition :
    assert property (@(posedge clk) disable iff (!rst_n)
      monitor_regs_false_lock[c] |-> (lock_state_r1[c] != 2'(LOCK_FREQ_ACQ)));

    no_events_while_probing :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        monitor_regs_probe_running[c]
    ) |-> !(monitor_regs_lock[c] || monitor_regs_loss[c] || monitor_regs_false_lock[c]));
  end

  // apply ring: job n reads the entry that job n - 3 wrote, so no job in
  // flight may still owe a write to the entry a job reads. A read closer
  // than the grant spacing to the channel's previous read is a bench
  // access, which is neither counted nor checked.
  localparam int unsigned RING_ENTRIES = LOOP_DELAY_JOBS + 1;
  localparam int unsigned RING_W = $clog2(RING_ENTRIES);
  localparam int unsigned SPACING_CYCLES = MIN_GRANT_SPACING_SLOTS * SLOT_CYCLES;

  logic [NUM_CHANNELS-1:0][5:0] read_age;
  logic [NUM_CHANNELS-1:0] job_read;
  logic [NUM_CHANNELS-1:0][2:0] jobs_read;
  logic [NUM_CHANNELS-1:0][RING_ENTRIES-1:0] ring_owed;
  logic [NUM_CHANNELS-1:0][RING_ENTRIES-1:0] ring_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_age   <= '1;
      jobs_read  <= '0;
      ring_owed  <= '0;
      ring_fresh <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (sched_loop_read_valid && (sched_loop_read_channel == channel_t'(c))) begin
          read_age[c] <= '0;
        end else if (read_age[c] != '1) begin
          read_age[c] <= read_age[c] + 1'b1;
        end

        if (job_read[c] && (jobs_read[c] != '1)) begin
          jobs_read[c] <= (context_start[c] ? '0 : jobs_read[c]) + 1'b1;
        end else if (context_start[c]) begin
          jobs_read[c] <= '0;
        end

        for (int e = 0; e < RING_ENTRIES; e++) begin
          if (job_read[c] && (RING_W'(read_slot - 1'b1) == RING_W'(e))) begin
            ring_owed[c][e] <= 1'b1;
          end else if (valid_s7 && (job_s7.channel == channel_t'(c))
                       && (job_s7.index[RING_W-1:0] == RING_W'(e))) begin
            ring_owed[c][e] <= 1'b0;
          end
        end

        if (context_start[c]) begin
          ring_fresh[c] <= '0;
        end else if (valid_s7 && (job_s7.channel == channel_t'(c))) begin
          ring_fresh[c][job_s7.index[RING_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ring
    logic job_past_delay;

    assign job_read[c] = sched_loop_read_valid && (sched_loop_read_channel == channel_t'(c))
        && (read_age[c] >= 6'(SPACING_CYCLES - 1));
    assign job_past_delay = !context_start[c] && (jobs_read[c] >= 3'(LOOP_DELAY_JOBS));

    // immediate assertions, so that read strobes driven by a C++ bench are
    // sampled at the same edge as the ring writes
    always_ff @(posedge clk) begin
      if (rst_n && job_read[c]) begin
        ring_read_after_write_back : assert (!ring_owed[c][read_slot]);
        if (job_past_delay) begin
          ring_read_written : assert (ring_fresh[c][read_slot]);
        end
      end
    end
  end

  logic [NUM_CHANNELS-1:0] probe_running_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_running_r1 <= '0;
    end else begin
      probe_running_r1 <= monitor_regs_probe_running;
    end
  end

  probe_done_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    monitor_regs_probe.done |-> (probe_running_r1[monitor_regs_probe.channel]
                                 && !monitor_regs_probe_running[monitor_regs_probe.channel]));

  // phase loop
  integrator_cleared_in_frequency_acquisition :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && integrator_clear_s5) |=> (integrator_s6 == '0));

  // frequency gain of the schedule step
  chan_cfg_t entry_cfg;
  int unsigned scheduled_shift;
  gain_t expected_freq_gain;

  assign entry_cfg = regs_active_cfg[job_s1.channel];
  assign scheduled_shift = int'(entry_cfg.gain_freq.acquire.shift)
      + int'(freq_step_s1) * int'(entry_cfg.freq_step_shift);

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      if (lock_state_s1 == LOCK_FREQ_ACQ) begin
        expected_freq_gain.mantissa <= entry_cfg.gain_freq.acquire.mantissa;
        if (scheduled_shift > SHIFT_MAX) begin
          expected_freq_gain.shift <= GAIN_SHIFT_W'(SHIFT_MAX);
        end else begin
          expected_freq_gain.shift <= GAIN_SHIFT_W'(scheduled_shift);
        end
      end else begin
        expected_freq_gain <= entry_cfg.gain_freq.track;
      end
    end
  end

  freq_gain_of_lock_state_and_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 |-> (gain_freq_s2 == expected_freq_gain));

  phase_held_in_frequency_acquisition :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s1 && (lock_state_s1 == LOCK_FREQ_ACQ)) |-> !phase_update_s1);

  phase_frozen_by_ped_and_fdd_probes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s1 && probe_running_s1
     && ((probe_select_s1 == PROBE_PED) || (probe_select_s1 == PROBE_FDD)))
      |-> (!phase_update_s1 && ((probe_select_s1 == PROBE_PED) || !freq_update_s1)));

  loss_not_with_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    (monitor_regs_lock & monitor_regs_loss) == '0);

endmodule

bind pg_loop_filters pg_loop_filters_checker u_loop_filters_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .regs_commit_applied       (regs_commit_applied),
    .context_start             (context_start),
    .det_loop_valid            (det_loop_valid),
    .det_loop_job              (det_loop_job),
    .loop_sched_done_valid     (loop_sched_done_valid),
    .loop_sched_done_channel   (loop_sched_done_channel),
    .monitor_regs_lock         (monitor_regs_lock),
    .monitor_regs_loss         (monitor_regs_loss),
    .monitor_regs_false_lock   (monitor_regs_false_lock),
    .monitor_regs_lock_state   (monitor_regs_lock_state),
    .monitor_regs_probe_running(monitor_regs_probe_running),
    .monitor_regs_probe        (monitor_regs_probe),
    .regs_active_cfg           (regs_active_cfg),
    .valid_s1                  (valid_s1),
    .job_s1                    (job_s1),
    .lock_state_s1             (monitor_loop_lock_state_s1),
    .freq_step_s1              (monitor_loop_freq_step_s1),
    .gain_freq_s2              (u_freq_gain.held_gain),
    .probe_running_s1          (monitor_loop_probe_running_s1),
    .probe_select_s1           (monitor_loop_probe_select_s1),
    .phase_update_s1           (control_s1.phase_update),
    .freq_update_s1            (control_s1.freq_update),
    .valid_s2                  (valid_s2),
    .valid_s5                  (valid_s5),
    .integrator_clear_s5       (control_s5.integrator_clear),
    .integrator_s6             (integrator_s6),
    .sched_loop_read_valid     (sched_loop_read_valid),
    .sched_loop_read_channel   (sched_loop_read_channel),
    .read_slot                 (read_slot),
    .valid_s7                  (valid_s7),
    .job_s7                    (job_s7)
);
