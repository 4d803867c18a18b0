module pg_lock_window
  import pg_pkg::*;
#(
    parameter int unsigned SUMS = 4,
    parameter int unsigned HOLDOFF_W = 4,
    parameter int unsigned WINDOW_W = 16,
    parameter int unsigned THRESHOLD_W = ERR_W + 8
) (
    input logic clk,
    input logic [5:1] monitor_window_stage_valid,
    input logic monitor_window_accumulate_s1,
    input logic [HOLDOFF_W-1:0] monitor_window_holdoff_s1,
    input logic [WINDOW_W-1:0] monitor_window_count_s1,
    input logic [SUMS-1:0][LOCK_SUM_W-1:0] monitor_window_sum_s1,
    input logic [SUMS-1:0][LOCK_SUM_W-1:0] monitor_window_addend_s1,
    input logic monitor_window_probe_running_s1,
    input logic monitor_window_probe_add_s1,
    input logic signed [ERR_W-1:0] monitor_window_probe_error_s1,
    input logic [PROBE_COUNT_W-1:0] monitor_window_probe_count_s1,
    input logic [PROBE_COUNT_W-1:0] monitor_window_probe_length_s1,
    input logic [PROBE_SUM_W-1:0] monitor_window_probe_sum_s1,
    input chan_cfg_t monitor_window_cfg_s3,
    input logic rules_window_reseed_s5,
    output logic window_rules_judge_s5,
    output logic [SUMS-1:0] window_rules_below_s5,
    output logic window_rules_above_low_s5,
    output logic window_rules_below_floor_s5,
    output logic [HOLDOFF_W-1:0] window_monitor_holdoff_s6,
    output logic [WINDOW_W-1:0] window_monitor_count_s6,
    output logic [SUMS-1:0][LOCK_SUM_W-1:0] window_monitor_sum_s6,
    output logic window_monitor_probe_running_s6,
    output logic window_monitor_probe_done_s6,
    output logic [PROBE_COUNT_W-1:0] window_monitor_probe_count_s6,
    output logic [PROBE_SUM_W-1:0] window_monitor_probe_sum_s6
);

  localparam int unsigned SUM_REFERENCE = 0;
  localparam int unsigned SUM_TIMING = 1;
  localparam int unsigned SUM_PHASE = 2;
  localparam int unsigned SUM_MONITOR = 3;
  localparam int unsigned HALF_W = LOCK_SUM_W / 2;
  localparam int unsigned PROBE_HALF_W = PROBE_SUM_W / 2;
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_JOBS = HOLDOFF_W'(MONITOR_HOLDOFF_JOBS);
  localparam logic signed [LOCK_SUM_W-1:0] SUM_MAX = {1'b0, {(LOCK_SUM_W - 1) {1'b1}}};
  localparam logic signed [LOCK_SUM_W-1:0] SUM_MIN = {1'b1, {(LOCK_SUM_W - 1) {1'b0}}};

  typedef logic signed [LOCK_SUM_W-1:0] window_sum_t;

  // job inputs
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic accumulate_s1;
  logic [HOLDOFF_W-1:0] holdoff_next_s1;
  logic [WINDOW_W-1:0] window_count_s1;
  window_sum_t [SUMS-1:0] window_sum_s1;
  window_sum_t [SUMS-1:0] addend_s1;
  logic probe_running_s1;
  logic probe_add_s1;
  logic signed [ERR_W-1:0] probe_error_s1;
  logic [PROBE_COUNT_W-1:0] probe_count_s1;
  logic [PROBE_COUNT_W-1:0] probe_length_s1;
  logic [PROBE_SUM_W-1:0] probe_sum_s1;
  chan_cfg_t magnitude_cfg;

  assign valid_s1         = monitor_window_stage_valid[1];
  assign valid_s2         = monitor_window_stage_valid[2];
  assign valid_s3         = monitor_window_stage_valid[3];
  assign valid_s4         = monitor_window_stage_valid[4];
  assign valid_s5         = monitor_window_stage_valid[5];
  assign accumulate_s1    = monitor_window_accumulate_s1;
  assign holdoff_next_s1  = monitor_window_holdoff_s1;
  assign window_count_s1  = monitor_window_count_s1;
  assign window_sum_s1    = monitor_window_sum_s1;
  assign addend_s1        = monitor_window_addend_s1;
  assign probe_running_s1 = monitor_window_probe_running_s1;
  assign probe_add_s1     = monitor_window_probe_add_s1;
  assign probe_error_s1   = monitor_window_probe_error_s1;
  assign probe_count_s1   = monitor_window_probe_count_s1;
  assign probe_length_s1  = monitor_window_probe_length_s1;
  assign probe_sum_s1     = monitor_window_probe_sum_s1;
  assign magnitude_cfg    = monitor_window_cfg_s3;

  // low halves of the window sums and the probe sum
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

  always_ff @(posedge clk) begin
    if (valid_s1) begin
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

  logic accumulate_s3;
  logic [HOLDOFF_W-1:0] holdoff_s3;
  logic [WINDOW_W-1:0] window_count_s3;
  window_sum_t [SUMS-1:0] window_sum_s3;
  logic probe_running_s3;
  logic probe_done_s3;
  logic [PROBE_COUNT_W-1:0] probe_count_s3;
  logic [PROBE_SUM_W-1:0] probe_sum_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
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

  // timing magnitude, window end and thresholds
  logic judge_s4;
  logic [HOLDOFF_W-1:0] holdoff_s4;
  logic [WINDOW_W-1:0] window_count_s4;
  window_sum_t [SUMS-1:0] window_sum_s4;
  logic [LOCK_SUM_W-1:0] timing_magnitude_s4;
  logic [SUMS-1:0][THRESHOLD_W-1:0] threshold_s4;
  logic [THRESHOLD_W-1:0] false_low_s4;
  logic [THRESHOLD_W-1:0] ref_floor_s4;
  logic probe_running_s4;
  logic probe_done_s4;
  logic [PROBE_COUNT_W-1:0] probe_count_s4;
  logic [PROBE_SUM_W-1:0] probe_sum_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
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
  logic judge_s5;
  logic [HOLDOFF_W-1:0] holdoff_s5;
  logic [WINDOW_W-1:0] window_count_s5;
  window_sum_t [SUMS-1:0] window_sum_s5;
  logic [SUMS-1:0] below_s5;
  logic above_low_s5;
  logic below_floor_s5;
  logic probe_running_s5;
  logic probe_done_s5;
  logic [PROBE_COUNT_W-1:0] probe_count_s5;
  logic [PROBE_SUM_W-1:0] probe_sum_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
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

  assign window_rules_judge_s5       = judge_s5;
  assign window_rules_below_s5       = below_s5;
  assign window_rules_above_low_s5   = above_low_s5;
  assign window_rules_below_floor_s5 = below_floor_s5;

  // a judged window restarts, and a re-seed holds off the next jobs
  logic reseed_s5;
  logic [HOLDOFF_W-1:0] holdoff_s6;
  logic [WINDOW_W-1:0] window_count_s6;
  window_sum_t [SUMS-1:0] window_sum_s6;
  logic probe_running_s6;
  logic probe_done_s6;
  logic [PROBE_COUNT_W-1:0] probe_count_s6;
  logic [PROBE_SUM_W-1:0] probe_sum_s6;

  assign reseed_s5 = rules_window_reseed_s5;

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      holdoff_s6       <= reseed_s5 ? HOLDOFF_JOBS : holdoff_s5;
      window_count_s6  <= judge_s5 ? '0 : window_count_s5;
      window_sum_s6    <= judge_s5 ? '0 : window_sum_s5;
      probe_running_s6 <= probe_running_s5 && !probe_done_s5;
      probe_done_s6    <= probe_done_s5;
      probe_count_s6   <= probe_count_s5;
      probe_sum_s6     <= probe_sum_s5;
    end
  end

  assign window_monitor_holdoff_s6       = holdoff_s6;
  assign window_monitor_count_s6         = window_count_s6;
  assign window_monitor_sum_s6           = window_sum_s6;
  assign window_monitor_probe_running_s6 = probe_running_s6;
  assign window_monitor_probe_done_s6    = probe_done_s6;
  assign window_monitor_probe_count_s6   = probe_count_s6;
  assign window_monitor_probe_sum_s6     = probe_sum_s6;

endmodule
