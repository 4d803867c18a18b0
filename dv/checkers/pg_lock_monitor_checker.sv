module pg_lock_monitor_checker
  import pg_pkg::*;
#(
    parameter int unsigned HOLDOFF_W = 4,
    parameter int unsigned STEP_COUNT_W = 37,
    parameter int unsigned SUMS = 4
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     valid_s1,
    input logic                                                     probe_running_s1,
    input logic                                                     accumulate_s1,
    input logic        [       HOLDOFF_W-1:0]                       holdoff_s1,
    input logic        [       HOLDOFF_W-1:0]                       holdoff_next_s1,
    input chan_cfg_t   [    NUM_CHANNELS-1:0]                       regs_active_cfg,
    input logic        [    NUM_CHANNELS-1:0]                       regs_commit_applied,
    input logic                                                     valid_s2,
    input logic        [ SCHEDULE_STEP_W-1:0]                       freq_step_s2,
    input logic        [ SCHEDULE_STEP_W-1:0]                       schedule_steps_s2,
    input logic                                                     valid_s5,
    input channel_t                                                 channel_s5,
    input logic                                                     judge_s5,
    input logic                                                     step_counted_s5,
    input logic        [ SCHEDULE_STEP_W-1:0]                       freq_step_s5,
    input logic        [ SCHEDULE_STEP_W-1:0]                       freq_step_next_s5,
    input logic        [    STEP_COUNT_W-1:0]                       step_count_s5,
    input logic        [    STEP_COUNT_W-1:0]                       step_count_next_s5,
    input logic        [RESEED_WINDOWS_W-1:0]                       false_run_s5,
    input logic        [REFINE_WINDOWS_W-1:0]                       refine_run_s5,
    input logic        [REFINE_WINDOWS_W-1:0]                       refine_run_next_s5,
    input logic        [ FLOOR_WINDOWS_W-1:0]                       floor_run_s5,
    input logic        [ FLOOR_WINDOWS_W-1:0]                       floor_run_next_s5,
    input logic        [  LOSS_WINDOWS_W-1:0]                       loss_run_s5,
    input logic        [  LOSS_WINDOWS_W-1:0]                       loss_run_next_s5,
    input logic        [            SUMS-1:0][      LOCK_SUM_W-1:0] window_sum_s5,
    input lock_state_e                                              lock_state_s5,
    input lock_state_e                                              lock_state_next_s5,
    input logic                                                     reseed_s5,
    input logic                                                     false_lock_s5,
    input logic                                                     freq_good_s5,
    input logic                                                     timing_good_s5,
    input logic                                                     phase_good_s5,
    input logic                                                     lock_event_s5,
    input logic                                                     loss_event_s5,
    input logic        [       HOLDOFF_W-1:0]                       holdoff_s6,
    input logic        [    NUM_CHANNELS-1:0]                       loop_monitor_context_start,
    input logic        [    NUM_CHANNELS-1:0]                       commit_applied_r1,
    input logic        [    NUM_CHANNELS-1:0]                       probe_running,
    input logic        [    NUM_CHANNELS-1:0][       HOLDOFF_W-1:0] holdoff,
    input lock_state_e [    NUM_CHANNELS-1:0]                       lock_state,
    input logic        [    NUM_CHANNELS-1:0][ SCHEDULE_STEP_W-1:0] freq_step,
    input logic        [    NUM_CHANNELS-1:0][    STEP_COUNT_W-1:0] step_count,
    input logic        [    NUM_CHANNELS-1:0][RESEED_WINDOWS_W-1:0] false_run,
    input logic        [    NUM_CHANNELS-1:0][REFINE_WINDOWS_W-1:0] refine_run,
    input logic        [    NUM_CHANNELS-1:0][ FLOOR_WINDOWS_W-1:0] floor_run,
    input logic        [    NUM_CHANNELS-1:0][  LOSS_WINDOWS_W-1:0] loss_run
);

  localparam logic [HOLDOFF_W-1:0] HOLDOFF_JOBS = HOLDOFF_W'(MONITOR_HOLDOFF_JOBS);
  localparam int unsigned SUM_REFERENCE = 0;

  // judgement
  state_changes_at_judged_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (lock_state_next_s5 != lock_state_s5)) |-> judge_s5);

  events_at_judged_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (reseed_s5 || lock_event_s5 || loss_event_s5)) |-> judge_s5);

  // frequency gain schedule
  chan_cfg_t judged_cfg;
  logic fall_back_s5;

  assign judged_cfg   = regs_active_cfg[channel_s5];
  assign fall_back_s5 = (lock_state_s5 != LOCK_FREQ_ACQ) && (lock_state_next_s5 == LOCK_FREQ_ACQ);

  // Longest step from the FREQ_SCHEDULE fields (steps 2:0, length_shift 9:8, step_length 31:16).
  // The field widths are taken from the register map, not the package, because a narrower package
  // field would shorten the bound together with the count.
  localparam int unsigned STEPS_FIELD_W = 3;
  localparam int unsigned LENGTH_SHIFT_FIELD_W = 2;
  localparam int unsigned STEP_LENGTH_FIELD_W = 16;
  localparam longint unsigned LONGEST_STEP =
      ((longint'(1) << STEP_LENGTH_FIELD_W) - 1)
      << ((2 ** STEPS_FIELD_W - 1) * (2 ** LENGTH_SHIFT_FIELD_W - 1));
  localparam int unsigned LONGEST_STEP_W = $clog2(LONGEST_STEP + 1);

  initial begin
    step_count_holds_longest_step :
    assert (STEP_COUNT_W >= LONGEST_STEP_W)
    else
      $error("step count of %0d bits, the longest step of %0d jobs needs %0d",
             STEP_COUNT_W, LONGEST_STEP, LONGEST_STEP_W);
  end

  step_within_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 |-> (freq_step_s2 <= schedule_steps_s2));

  step_advances_in_frequency_acquisition :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (freq_step_next_s5 != freq_step_s5))
      |-> ((step_counted_s5 && (freq_step_next_s5 == freq_step_s5 + 1'b1))
           || (fall_back_s5 && (freq_step_next_s5 == '0))));

  schedule_held_when_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && !step_counted_s5 && !fall_back_s5)
      |-> ((freq_step_next_s5 == freq_step_s5) && (step_count_next_s5 == step_count_s5)));

  frequency_acquisition_ends_at_last_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (lock_state_s5 == LOCK_FREQ_ACQ) && (lock_state_next_s5 != LOCK_FREQ_ACQ))
      |-> ((lock_state_next_s5 == LOCK_FREQ_FINE) && (freq_step_s5 == judged_cfg.freq_steps)));

  frequency_acquisition_one_window_without_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_FREQ_ACQ) && (judged_cfg.freq_steps == '0)
     && (judged_cfg.freq_step_length <= SCHEDULE_LENGTH_W'(1)))
      |-> (lock_state_next_s5 == LOCK_FREQ_FINE));

  // false-lock run, kept here from the judged windows alone
  logic [NUM_CHANNELS-1:0][RESEED_WINDOWS_W-1:0] expected_run;
  logic [RESEED_WINDOWS_W-1:0] reseed_windows_s5;
  logic [RESEED_WINDOWS_W:0] run_after_s5;

  assign reseed_windows_s5 = (judged_cfg.reseed_windows == '0) ? RESEED_WINDOWS_W'(1)
      : judged_cfg.reseed_windows;
  assign run_after_s5 = expected_run[channel_s5] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_run <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loop_monitor_context_start[c] || commit_applied_r1[c]) begin
          expected_run[c] <= '0;
        end else if (valid_s5 && judge_s5 && (channel_s5 == channel_t'(c))) begin
          if ((lock_state_s5 != LOCK_TRACK) || (lock_state_next_s5 != LOCK_TRACK)) begin
            expected_run[c] <= '0;
          end else if (false_lock_s5) begin
            expected_run[c] <= run_after_s5[RESEED_WINDOWS_W-1:0];
          end else if (expected_run[c] != '0) begin
            expected_run[c] <= expected_run[c] - 1'b1;
          end
        end
      end
    end
  end

  false_run_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s5 |-> (false_run_s5 == expected_run[channel_s5]));

  tracking_reseeds_after_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_TRACK) && false_lock_s5)
      |-> (reseed_s5 == (run_after_s5 >= (RESEED_WINDOWS_W + 1)'(reseed_windows_s5))));

  // refinement run, kept here from the judged windows alone
  logic [NUM_CHANNELS-1:0][REFINE_WINDOWS_W-1:0] expected_refine;
  logic refining_s5;
  logic refining_next_s5;
  logic refine_limit_hit_s5;

  assign refining_s5 = (lock_state_s5 == LOCK_FREQ_FINE) || (lock_state_s5 == LOCK_SYNC_ACQ);
  assign refining_next_s5 = (lock_state_next_s5 == LOCK_FREQ_FINE)
      || (lock_state_next_s5 == LOCK_SYNC_ACQ);
  assign refine_limit_hit_s5 = (judged_cfg.refine_windows != '0)
      && ({1'b0, expected_refine[channel_s5]} + 1'b1
          >= {1'b0, judged_cfg.refine_windows});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_refine <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loop_monitor_context_start[c] || commit_applied_r1[c]) begin
          expected_refine[c] <= '0;
        end else if (valid_s5 && judge_s5 && (channel_s5 == channel_t'(c))) begin
          if (!refining_s5 || !refining_next_s5) begin
            expected_refine[c] <= '0;
          end else if (expected_refine[c] != 4'd15) begin
            expected_refine[c] <= expected_refine[c] + 1'b1;
          end
        end
      end
    end
  end

  refine_run_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s5 |-> (refine_run_s5 == expected_refine[channel_s5]));

  refine_run_held_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && !judge_s5) |-> (refine_run_next_s5 == refine_run_s5));

  refine_run_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (refine_run_s5 == 4'd15)) |-> (refine_run_next_s5 inside {4'd0, 4'd15}));

  refinement_limit_in_frequency_refinement :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_FREQ_FINE) && refine_limit_hit_s5)
      |-> (reseed_s5 && (lock_state_next_s5 == LOCK_FREQ_ACQ)));

  // state 3 has no other way to state 0, and state 1 none with a re-seed
  fall_back_from_refinement_only_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (lock_state_s5 == LOCK_FREQ_FINE) && (lock_state_next_s5 == LOCK_FREQ_ACQ))
      |-> (refine_limit_hit_s5 && reseed_s5));

  reseed_to_frequency_acquisition_only_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && reseed_s5 && (lock_state_next_s5 == LOCK_FREQ_ACQ))
      |-> (refining_s5 && refine_limit_hit_s5));

  // floor run, kept here from the judged windows alone
  logic [NUM_CHANNELS-1:0][FLOOR_WINDOWS_W-1:0] expected_floor;
  logic signed [LOCK_SUM_W-1:0] reference_sum_s5;
  logic signed [LOCK_SUM_W-1:0] ref_floor_s5;
  logic below_floor_s5;
  logic floor_hit_s5;

  assign reference_sum_s5 = window_sum_s5[SUM_REFERENCE];
  assign ref_floor_s5 = {{(LOCK_SUM_W - 32) {judged_cfg.ref_floor[31]}}, judged_cfg.ref_floor};
  assign below_floor_s5 = reference_sum_s5 <= ref_floor_s5;
  assign floor_hit_s5 = below_floor_s5 && (judged_cfg.floor_windows != '0)
      && ({1'b0, expected_floor[channel_s5]} + 1'b1 >= {1'b0, judged_cfg.floor_windows});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_floor <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loop_monitor_context_start[c] || commit_applied_r1[c]) begin
          expected_floor[c] <= '0;
        end else if (valid_s5 && judge_s5 && (channel_s5 == channel_t'(c))) begin
          if (!refining_s5 || !refining_next_s5 || reseed_s5) begin
            expected_floor[c] <= '0;
          end else if (below_floor_s5) begin
            if (expected_floor[c] != 2'd3) begin
              expected_floor[c] <= expected_floor[c] + 1'b1;
            end
          end else if (expected_floor[c] != '0) begin
            expected_floor[c] <= expected_floor[c] - 1'b1;
          end
        end
      end
    end
  end

  floor_run_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s5 |-> (floor_run_s5 == expected_floor[channel_s5]));

  floor_run_held_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && !judge_s5) |-> (floor_run_next_s5 == floor_run_s5));

  floor_reseed_in_frequency_refinement :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_FREQ_FINE) && !refine_limit_hit_s5
     && !false_lock_s5 && !freq_good_s5 && floor_hit_s5)
      |-> (reseed_s5 && (lock_state_next_s5 == LOCK_FREQ_FINE)));

  floor_reseed_in_sync_acquisition :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_SYNC_ACQ) && !false_lock_s5 && floor_hit_s5)
      |-> (reseed_s5 && (lock_state_next_s5 == LOCK_FREQ_FINE) && !lock_event_s5));

  refinement_limit_in_sync_acquisition :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_SYNC_ACQ) && refine_limit_hit_s5
     && !false_lock_s5 && !floor_hit_s5 && freq_good_s5 && !(timing_good_s5 && phase_good_s5))
      |-> (reseed_s5 && (lock_state_next_s5 == LOCK_FREQ_ACQ)));

  reseed_only_on_false_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && reseed_s5 && (lock_state_next_s5 != LOCK_FREQ_ACQ) && !floor_hit_s5)
      |-> (false_lock_s5 && (lock_state_s5 != LOCK_FREQ_ACQ)));

  sync_acquisition_returns_to_refinement_only_by_floor_or_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (lock_state_s5 == LOCK_SYNC_ACQ) && (lock_state_next_s5 == LOCK_FREQ_FINE))
      |-> ((!false_lock_s5 && floor_hit_s5 && reseed_s5) || (!reseed_s5 && !phase_good_s5)));

  floor_reseed_never_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && reseed_s5 && (lock_state_s5 == LOCK_TRACK)) |-> false_lock_s5);

  // the run reaches its limit in storage only through the frequency-good row
  // of state 3, which needs a floor at or above the frequency threshold
  floor_run_at_limit_only_when_frequency_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (judged_cfg.floor_windows != '0)
     && (floor_run_next_s5 >= judged_cfg.floor_windows))
      |-> ((lock_state_s5 == LOCK_FREQ_FINE) && (lock_state_next_s5 == LOCK_SYNC_ACQ)
           && freq_good_s5 && below_floor_s5));

  // loss run, kept here from the judged windows alone
  logic [NUM_CHANNELS-1:0][LOSS_WINDOWS_W-1:0] expected_loss;
  logic [LOSS_WINDOWS_W-1:0] loss_windows_s5;
  logic window_bad_s5;
  logic loss_hit_s5;
  logic false_run_hit_s5;

  assign loss_windows_s5 = (judged_cfg.loss_windows == '0) ? LOSS_WINDOWS_W'(1)
      : judged_cfg.loss_windows;
  assign window_bad_s5 = !freq_good_s5 || !timing_good_s5 || !phase_good_s5;
  assign loss_hit_s5 = ({1'b0, expected_loss[channel_s5]} + 1'b1 >= {1'b0, loss_windows_s5});
  assign false_run_hit_s5 = false_lock_s5
      && (run_after_s5 >= (RESEED_WINDOWS_W + 1)'(reseed_windows_s5));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_loss <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loop_monitor_context_start[c] || commit_applied_r1[c]) begin
          expected_loss[c] <= '0;
        end else if (valid_s5 && judge_s5 && (channel_s5 == channel_t'(c))) begin
          if ((lock_state_s5 != LOCK_TRACK) || (lock_state_next_s5 != LOCK_TRACK)) begin
            expected_loss[c] <= '0;
          end else if (window_bad_s5) begin
            expected_loss[c] <= expected_loss[c] + 1'b1;
          end else if (expected_loss[c] != '0) begin
            expected_loss[c] <= expected_loss[c] - 1'b1;
          end
        end
      end
    end
  end

  loss_run_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s5 |-> (loss_run_s5 == expected_loss[channel_s5]));

  loss_run_held_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && !judge_s5) |-> (loss_run_next_s5 == loss_run_s5));

  loss_run_below_limit_after_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5) |-> (loss_run_next_s5 < loss_windows_s5));

  tracking_loss_after_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_TRACK) && !false_run_hit_s5 && window_bad_s5)
      |-> (loss_event_s5 == loss_hit_s5));

  loss_only_at_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && loss_event_s5 && !reseed_s5)
      |-> ((lock_state_s5 == LOCK_TRACK) && window_bad_s5 && loss_hit_s5));

  loss_destination_from_last_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && loss_event_s5 && !reseed_s5)
      |-> (lock_state_next_s5 == (freq_good_s5 ? LOCK_SYNC_ACQ : LOCK_FREQ_ACQ)));

  tracking_kept_below_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_TRACK) && !false_run_hit_s5
     && !(window_bad_s5 && loss_hit_s5))
      |-> ((lock_state_next_s5 == LOCK_TRACK) && !loss_event_s5 && !reseed_s5));

  fall_back_restarts_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && fall_back_s5) |-> ((freq_step_next_s5 == '0) && (step_count_next_s5 == '0)));

  // hold-off
  holdoff_after_reseed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && reseed_s5) |=> (holdoff_s6 == HOLDOFF_JOBS));

  no_window_update_while_held_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s1 && accumulate_s1) |-> (holdoff_s1 == '0));

  // probe
  probe_freezes_monitor :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s1 && probe_running_s1) |-> (!accumulate_s1 && (holdoff_next_s1 == holdoff_s1)));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    holdoff_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) holdoff[c] <= HOLDOFF_JOBS);

    context_start_ends_probe :
    assert property (@(posedge clk) disable iff (!rst_n)
      (loop_monitor_context_start[c] && !commit_applied_r1[c]) |=> !probe_running[c]);

    context_start_clears_schedule :
    assert property (@(posedge clk) disable iff (!rst_n)
      loop_monitor_context_start[c]
        |=> ((freq_step[c] == '0) && (step_count[c] == '0) && (false_run[c] == '0)));

    commit_limits_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_applied_r1[c] |=> (freq_step[c] <= regs_active_cfg[c].freq_steps));

    run_only_in_tracking :
    assert property (@(posedge clk) disable iff (!rst_n)
      (lock_state[c] != LOCK_TRACK) |-> (false_run[c] == '0));

    refine_run_only_in_refinement :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((lock_state[c] == LOCK_FREQ_ACQ) || (lock_state[c] == LOCK_TRACK)) |-> (refine_run[c] == '0));

    start_and_commit_clear_refine_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      (loop_monitor_context_start[c] || commit_applied_r1[c]) |=> (refine_run[c] == '0));

    start_and_commit_clear_floor_and_loss_runs :
    assert property (@(posedge clk) disable iff (!rst_n)
      (loop_monitor_context_start[c] || commit_applied_r1[c])
        |=> ((floor_run[c] == '0) && (loss_run[c] == '0)));

    floor_run_only_in_refinement :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((lock_state[c] == LOCK_FREQ_ACQ) || (lock_state[c] == LOCK_TRACK)) |-> (floor_run[c] == '0));

    loss_run_only_in_tracking :
    assert property (@(posedge clk) disable iff (!rst_n)
      (lock_state[c] != LOCK_TRACK) |-> (loss_run[c] == '0));

    // a new configuration reaches the monitor up to two cycles before its
    // commit clears the runs
    logic commit_clear_due;
    logic [LOSS_WINDOWS_W-1:0] loss_limit;
    logic signed [31:0] ref_floor;
    logic signed [31:0] freq_threshold;

    assign commit_clear_due = regs_commit_applied[c] || commit_applied_r1[c];
    assign loss_limit = (regs_active_cfg[c].loss_windows == '0) ? LOSS_WINDOWS_W'(1)
        : regs_active_cfg[c].loss_windows;
    assign ref_floor = regs_active_cfg[c].ref_floor;
    assign freq_threshold = regs_active_cfg[c].freq_threshold;

    loss_run_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n) (!commit_clear_due && $stable(
        regs_active_cfg[c]
    )) |-> (loss_run[c] < loss_limit));

    floor_run_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n) (!commit_clear_due && $stable(
        regs_active_cfg[c]
    ) && (regs_active_cfg[c].floor_windows != '0) && (ref_floor < freq_threshold)) |->
        (floor_run[c] < regs_active_cfg[c].floor_windows));
  end

endmodule

bind pg_lock_monitor pg_lock_monitor_checker #(
    .HOLDOFF_W   (HOLDOFF_W),
    .STEP_COUNT_W($bits(step_count[0])),
    .SUMS        (SUMS)
) u_lock_monitor_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .valid_s1                  (valid_s1),
    .probe_running_s1          (probe_running_s1),
    .accumulate_s1             (accumulate_s1),
    .holdoff_s1                (holdoff_s1),
    .holdoff_next_s1           (holdoff_next_s1),
    .regs_active_cfg           (regs_active_cfg),
    .regs_commit_applied       (regs_commit_applied),
    .valid_s2                  (valid_s2),
    .freq_step_s2              (u_lock_rules.freq_step_s2),
    .schedule_steps_s2         (u_lock_rules.schedule_steps_s2),
    .valid_s5                  (valid_s5),
    .channel_s5                (channel_s5),
    .judge_s5                  (judge_s5),
    .step_counted_s5           (u_lock_rules.step_counted_s5),
    .freq_step_s5              (u_lock_rules.freq_step_s5),
    .freq_step_next_s5         (u_lock_rules.freq_step_next_s5),
    .step_count_s5             (u_lock_rules.step_count_s5),
    .step_count_next_s5        (u_lock_rules.step_count_next_s5),
    .false_run_s5              (u_lock_rules.false_run_s5),
    .refine_run_s5             (u_lock_rules.refine_run_s5),
    .refine_run_next_s5        (u_lock_rules.refine_run_next_s5),
    .floor_run_s5              (u_lock_rules.floor_run_s5),
    .floor_run_next_s5         (u_lock_rules.floor_run_next_s5),
    .loss_run_s5               (u_lock_rules.loss_run_s5),
    .loss_run_next_s5          (u_lock_rules.loss_run_next_s5),
    .window_sum_s5             (u_lock_window.window_sum_s5),
    .lock_state_s5             (u_lock_rules.lock_state_s5),
    .lock_state_next_s5        (u_lock_rules.lock_state_next_s5),
    .reseed_s5                 (reseed_s5),
    .false_lock_s5             (u_lock_rules.false_lock_s5),
    .freq_good_s5              (u_lock_rules.freq_good_s5),
    .timing_good_s5            (u_lock_rules.timing_good_s5),
    .phase_good_s5             (u_lock_rules.phase_good_s5),
    .lock_event_s5             (u_lock_rules.lock_event_s5),
    .loss_event_s5             (u_lock_rules.loss_event_s5),
    .holdoff_s6                (holdoff_s6),
    .loop_monitor_context_start(loop_monitor_context_start),
    .commit_applied_r1         (commit_applied_r1),
    .probe_running             (probe_running),
    .holdoff                   (holdoff),
    .lock_state                (lock_state),
    .freq_step                 (freq_step),
    .step_count                (step_count),
    .false_run                 (false_run),
    .refine_run                (refine_run),
    .floor_run                 (floor_run),
    .loss_run                  (loss_run)
);
