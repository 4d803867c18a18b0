module pg_lock_rules
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1,
    parameter int unsigned SUMS = 4,
    parameter int unsigned STEP_COUNT_W =
        SCHEDULE_LENGTH_W + (2 ** SCHEDULE_STEP_W - 1) * (2 ** SCHEDULE_SHIFT_W - 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [5:1] monitor_rules_stage_valid,
    input lock_state_e monitor_rules_lock_state_s1,
    input logic monitor_rules_accumulate_s1,
    input logic [SCHEDULE_STEP_W-1:0] monitor_rules_freq_step_s1,
    input logic [STEP_COUNT_W-1:0] monitor_rules_step_count_s1,
    input logic [RESEED_WINDOWS_W-1:0] monitor_rules_false_run_s1,
    input logic [REFINE_WINDOWS_W-1:0] monitor_rules_refine_run_s1,
    input logic [FLOOR_WINDOWS_W-1:0] monitor_rules_floor_run_s1,
    input logic [LOSS_WINDOWS_W-1:0] monitor_rules_loss_run_s1,
    input chan_cfg_t monitor_rules_cfg_s1,
    input chan_cfg_t monitor_rules_cfg_s3,
    input logic window_rules_judge_s5,
    input logic [SUMS-1:0] window_rules_below_s5,
    input logic window_rules_above_low_s5,
    input logic window_rules_below_floor_s5,
    output logic rules_window_reseed_s5,
    output lock_state_e rules_monitor_lock_state_s6,
    output logic rules_monitor_reseed_s6,
    output logic rules_monitor_lock_event_s6,
    output logic rules_monitor_loss_event_s6,
    output logic [SCHEDULE_STEP_W-1:0] rules_monitor_freq_step_s6,
    output logic [STEP_COUNT_W-1:0] rules_monitor_step_count_s6,
    output logic [RESEED_WINDOWS_W-1:0] rules_monitor_false_run_s6,
    output logic [REFINE_WINDOWS_W-1:0] rules_monitor_refine_run_s6,
    output logic [FLOOR_WINDOWS_W-1:0] rules_monitor_floor_run_s6,
    output logic [LOSS_WINDOWS_W-1:0] rules_monitor_loss_run_s6
);

  localparam int unsigned SUM_REFERENCE = 0;
  localparam int unsigned SUM_TIMING = 1;
  localparam int unsigned SUM_PHASE = 2;
  localparam int unsigned SUM_MONITOR = 3;
  localparam int unsigned STEP_EXPONENT_W = 5;

  // job inputs
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  lock_state_e lock_state_s1;
  logic [SCHEDULE_STEP_W-1:0] freq_step_s1;
  logic [STEP_COUNT_W-1:0] step_count_s1;
  logic [RESEED_WINDOWS_W-1:0] false_run_s1;
  logic [REFINE_WINDOWS_W-1:0] refine_run_s1;
  logic [FLOOR_WINDOWS_W-1:0] floor_run_s1;
  logic [LOSS_WINDOWS_W-1:0] loss_run_s1;
  logic step_counted_s1;
  chan_cfg_t schedule_cfg;
  chan_cfg_t magnitude_cfg;

  assign valid_s1        = monitor_rules_stage_valid[1];
  assign valid_s2        = monitor_rules_stage_valid[2];
  assign valid_s3        = monitor_rules_stage_valid[3];
  assign valid_s4        = monitor_rules_stage_valid[4];
  assign valid_s5        = monitor_rules_stage_valid[5];
  assign lock_state_s1   = monitor_rules_lock_state_s1;
  assign freq_step_s1    = monitor_rules_freq_step_s1;
  assign step_count_s1   = monitor_rules_step_count_s1;
  assign false_run_s1    = monitor_rules_false_run_s1;
  assign refine_run_s1   = monitor_rules_refine_run_s1;
  assign floor_run_s1    = monitor_rules_floor_run_s1;
  assign loss_run_s1     = monitor_rules_loss_run_s1;
  assign step_counted_s1 = monitor_rules_accumulate_s1 && (lock_state_s1 == LOCK_FREQ_ACQ);
  assign schedule_cfg    = monitor_rules_cfg_s1;
  assign magnitude_cfg   = monitor_rules_cfg_s3;

  // schedule of the job's channel
  lock_state_e lock_state_s2;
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
      lock_state_s2            <= lock_state_s1;
      freq_step_s2             <= freq_step_s1;
      step_count_s2            <= step_count_s1;
      step_count_inc_s2        <= step_count_s1 + 1'b1;
      false_run_s2             <= false_run_s1;
      schedule_steps_s2        <= schedule_cfg.freq_steps;
      schedule_length_shift_s2 <= schedule_cfg.freq_length_shift;
      schedule_step_length_s2  <= schedule_cfg.freq_step_length;
    end
  end

  // step length exponent and base, a zero length reads as one
  lock_state_e lock_state_s3;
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

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      lock_state_s3 <= lock_state_s2;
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

  lock_state_e lock_state_s4;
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
      lock_state_s4     <= lock_state_s3;
      reseed_windows_s4 <= magnitude_cfg.reseed_windows;
      freq_step_s4      <= freq_step_s3;
      step_count_s4     <= step_count_s3;
      step_count_inc_s4 <= step_count_inc_s3;
      false_run_s4      <= false_run_s3;
      step_length_s4    <= STEP_COUNT_W'(step_base_s3) << step_exponent_s3;
    end
  end

  // step length reached before and after this job's count
  lock_state_e lock_state_s5;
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
      lock_state_s5     <= lock_state_s4;
      reseed_windows_s5 <= reseed_windows_s4;
      freq_step_s5      <= freq_step_s4;
      step_count_s5     <= step_count_s4;
      step_count_inc_s5 <= step_count_inc_s4;
      false_run_s5      <= false_run_s4;
    end
  end

  // window judgement
  logic judge_s5;
  logic [SUMS-1:0] below_s5;
  logic above_low_s5;
  logic below_floor_s5;
  logic freq_good_s5;
  logic timing_good_s5;
  logic phase_good_s5;
  logic false_lock_s5;
  lock_state_e lock_state_next_s5;
  logic reseed_s5;
  logic lock_event_s5;
  logic loss_event_s5;

  assign judge_s5       = window_rules_judge_s5;
  assign below_s5       = window_rules_below_s5;
  assign above_low_s5   = window_rules_above_low_s5;
  assign below_floor_s5 = window_rules_below_floor_s5;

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

  assign rules_window_reseed_s5 = reseed_s5;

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

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      lock_state_s6 <= lock_state_next_s5;
      reseed_s6     <= reseed_s5;
      lock_event_s6 <= lock_event_s5;
      loss_event_s6 <= loss_event_s5;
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

  assign rules_monitor_lock_state_s6 = lock_state_s6;
  assign rules_monitor_reseed_s6     = reseed_s6;
  assign rules_monitor_lock_event_s6 = lock_event_s6;
  assign rules_monitor_loss_event_s6 = loss_event_s6;
  assign rules_monitor_freq_step_s6  = freq_step_s6;
  assign rules_monitor_step_count_s6 = step_count_s6;
  assign rules_monitor_false_run_s6  = false_run_s6;
  assign rules_monitor_refine_run_s6 = refine_run_s6;
  assign rules_monitor_floor_run_s6  = floor_run_s6;
  assign rules_monitor_loss_run_s6   = loss_run_s6;

endmodule
