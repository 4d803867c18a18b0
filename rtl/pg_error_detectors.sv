module pg_error_detectors
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1,
    parameter int unsigned PROJECTIONS = PULSES,
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  chan_cfg_t       [CHANNELS-1:0] regs_active_cfg,
    input  profile_header_t [PROFILES-1:0] regs_profile_headers,
    input  logic                           mf_bmu_valid,
    input  job_t                           mf_bmu_job,
    input  mf_outputs_t                    mf_bmu_fresh,
    input  mf_outputs_t                    mf_bmu_prev,
    input  logic                           vit_det_valid,
    input  job_t                           vit_det_job,
    input  depth_one_t                     vit_det_branch,
    output logic                           det_loop_valid,
    output job_t                           det_loop_job,
    output logic                           det_loop_errors_valid,
    output errors_t                        det_loop_errors
);

  // the depth-one branch comes 20 cycles (25 noncoherent) after the filter
  // outputs at one job a slot, so up to 5 (7) jobs wait in the 8 entries
  localparam int unsigned BRANCH_LATENCY = COHERENT ? 20 : 25;
  localparam int unsigned QUEUE_FILL_MAX = (BRANCH_LATENCY + SLOT_CYCLES - 1) / SLOT_CYCLES;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned DL_W = MF_W + 1;
  localparam int unsigned DL_PROJ_W = DL_W + 1;
  localparam int unsigned ON_PROJ_W = MF_W + 1;
  localparam int unsigned TREE_W = DL_PROJ_W + 2;
  localparam int unsigned MON_SPLIT_W = DL_PROJ_W / 2;
  localparam int unsigned MON_PARTIAL_W = MON_Q_W + MON_SPLIT_W + 1;
  localparam int unsigned MON_PARTIAL_SUM_W = MON_PARTIAL_W + 2;
  localparam int unsigned MON_SUM_W = MON_Q_W + DL_PROJ_W + 2;
  localparam int unsigned ERROR_SHIFT = 16;
  localparam int unsigned STAGES = 11;
  localparam int unsigned PROJECT_STAGES = 4;
  localparam int unsigned REF_STAGES = 7;
  localparam int unsigned Q_DIFF_W = MON_Q_W + 2;
  localparam int unsigned Q_SHIFT = 3;
  localparam int unsigned Q_SUM_W = MON_Q_W + 1;

  localparam logic signed [MON_PARTIAL_SUM_W-1:0] MON_ROUND =
      MON_PARTIAL_SUM_W'(1) <<< (ERROR_SHIFT - 1);
  localparam logic signed [Q_DIFF_W-1:0] Q_ROUND = Q_DIFF_W'(1) <<< (Q_SHIFT - 1);

  typedef struct packed {
    logic signed [DL_W-1:0] q;
    logic signed [DL_W-1:0] i;
  } det_diff_t;

  // queued work of one job, reduced to what the detectors read
  typedef struct packed {
    job_t job;
    det_diff_t [PROJECTIONS-1:0] early_late;
    mf_value_t [PROJECTIONS-1:0] ontime;
    mf_value_t fdd_x0;
    det_diff_t fdd_d0;
    mf_value_t fdd_x1;
    det_diff_t fdd_d1;
  } det_entry_t;

  typedef struct packed {
    job_t job;
    logic errors_valid;
  } det_tag_t;

  // A reduced build projects the first PROJECTIONS pulses and reads the low
  // pulse and channel bits, so a higher number selects a lower one. A queue
  // shallower than QUEUE_FILL_MAX overflows, so such a build is for layout only.
  localparam bit SIZES_VALID = (PROJECTIONS >= 2) && (PROJECTIONS <= PULSES) &&
      ((PROJECTIONS & (PROJECTIONS - 1)) == 0) && (CHANNELS <= NUM_CHANNELS) &&
      ((CHANNELS & (CHANNELS - 1)) == 0) && (QUEUE_DEPTH >= 2) &&
      ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) == 0);

  if (!SIZES_VALID) begin : g_size_error
    $error("pg_error_detectors size out of range");
  end

  function automatic logic signed [ERR_W-1:0] saturate_error(
      input logic signed [MON_SUM_W-1:0] value);
    localparam logic signed [MON_SUM_W-1:0] ERR_MAX = MON_SUM_W'((64'sd1 <<< (ERR_W - 1)) - 1);
    localparam logic signed [MON_SUM_W-1:0] ERR_MIN = -MON_SUM_W'(64'sd1 <<< (ERR_W - 1));
    if (value > ERR_MAX) begin
      return ERR_MAX[ERR_W-1:0];
    end else if (value < ERR_MIN) begin
      return ERR_MIN[ERR_W-1:0];
    end
    return value[ERR_W-1:0];
  endfunction

  function automatic logic signed [MON_Q_W-1:0] saturate_reference(
      input logic signed [Q_SUM_W-1:0] value);
    localparam logic signed [Q_SUM_W-1:0] Q_MAX = Q_SUM_W'((64'sd1 <<< (MON_Q_W - 1)) - 1);
    localparam logic signed [Q_SUM_W-1:0] Q_MIN = -Q_SUM_W'(64'sd1 <<< (MON_Q_W - 1));
    if (value > Q_MAX) begin
      return Q_MAX[MON_Q_W-1:0];
    end else if (value < Q_MIN) begin
      return Q_MIN[MON_Q_W-1:0];
    end
    return value[MON_Q_W-1:0];
  endfunction

  // registered push inputs
  // the push is a cycle late so that the differences start from flops. The
  // depth-one branch of a job comes several cycles after its filter outputs,
  // so the pop never overtakes the push.
  channel_t push_channel;
  chan_cfg_t push_cfg;
  logic [PULSE_W-1:0] push_fdd_pulse;

  assign push_channel   = mf_bmu_job.channel & channel_t'(CHANNELS - 1);
  assign push_cfg       = regs_active_cfg[push_channel];
  assign push_fdd_pulse = push_cfg.fdd_pulse;

  logic push_valid_s1;
  job_t push_job_s1;
  mf_outputs_t push_prev_s1;
  logic [PULSE_W-1:0] push_fdd_pulse_s1;
  mf_value_t push_fresh_ontime_s1;
  mf_value_t push_fresh_early_s1;
  mf_value_t push_fresh_late_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_s1 <= 1'b0;
    end else begin
      push_valid_s1 <= mf_bmu_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mf_bmu_valid) begin
      push_job_s1          <= mf_bmu_job;
      push_prev_s1         <= mf_bmu_prev;
      push_fdd_pulse_s1    <= push_fdd_pulse;
      push_fresh_ontime_s1 <= mf_bmu_fresh.ontime[push_fdd_pulse];
      push_fresh_early_s1  <= mf_bmu_fresh.early[push_fdd_pulse];
      push_fresh_late_s1   <= mf_bmu_fresh.late[push_fdd_pulse];
    end
  end

  // queue push
  det_entry_t push_entry;

  always_comb begin
    push_entry.job = push_job_s1;
    for (int p = 0; p < PROJECTIONS; p++) begin
      push_entry.early_late[p].i = DL_W'(push_prev_s1.late[p].i) - DL_W'(push_prev_s1.early[p].i);
      push_entry.early_late[p].q = DL_W'(push_prev_s1.late[p].q) - DL_W'(push_prev_s1.early[p].q);
      push_entry.ontime[p]       = push_prev_s1.ontime[p];
    end
    push_entry.fdd_x0 = push_prev_s1.mid;
    push_entry.fdd_d0.i = DL_W'(push_fresh_early_s1.i)
        - DL_W'(push_prev_s1.late[push_fdd_pulse_s1].i);
    push_entry.fdd_d0.q = DL_W'(push_fresh_early_s1.q)
        - DL_W'(push_prev_s1.late[push_fdd_pulse_s1].q);
    push_entry.fdd_x1 = push_fresh_ontime_s1;
    push_entry.fdd_d1.i = DL_W'(push_fresh_late_s1.i) - DL_W'(push_fresh_early_s1.i);
    push_entry.fdd_d1.q = DL_W'(push_fresh_late_s1.q) - DL_W'(push_fresh_early_s1.q);
  end

  // the job tag and the fill count are read only by the bound checker
  det_entry_t head_entry;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  pg_det_queue #(
      .WIDTH($bits(det_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .det_queue_push (push_valid_s1),
      .det_queue_entry(push_entry),
      .det_queue_pop  (vit_det_valid),
      .queue_det_head (head_entry),
      .queue_det_count(queue_count)
  );

  // pop and per-job selections
  channel_t pop_channel;
  chan_cfg_t pop_cfg;
  logic [PULSE_W-1:0] pop_monitor_pulse;
  logic [ANGLE_W-1:0] pop_monitor_angle;
  logic pop_errors_valid;
  logic pop_first_error;
  logic [COHERENCE_WEIGHT_W-1:0] pop_coherence_weight;

  assign pop_channel          = vit_det_job.channel & channel_t'(CHANNELS - 1);
  assign pop_cfg              = regs_active_cfg[pop_channel];
  assign pop_monitor_pulse    = pop_cfg.monitor_pulse & PULSE_W'(PROJECTIONS - 1);
  assign pop_monitor_angle    = vit_det_branch.angle[pop_monitor_pulse];
  assign pop_errors_valid     = (vit_det_job.age >= JOB_AGE_W'(FIRST_ERROR_JOB));
  assign pop_first_error      = (vit_det_job.age == JOB_AGE_W'(FIRST_ERROR_JOB));
  assign pop_coherence_weight = regs_profile_headers[pop_cfg.profile].coherence_weight;

  // stage valids
  logic [STAGES:1] valid_s;
  logic [STAGES:0] stage_valid;

  assign stage_valid = {valid_s, vit_det_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= stage_valid[STAGES-1:0];
    end
  end

  // job tags and configuration along the pipeline
  det_tag_t [STAGES:1] tag_s;
  logic [PROJECT_STAGES:1][PROJECTIONS-1:0] ted_mask_s;
  logic [PROJECT_STAGES:1][PROJECTIONS-1:0] ped_mask_s;
  logic [PROJECT_STAGES:1][PULSE_W-1:0] monitor_pulse_s;

  always_ff @(posedge clk) begin
    if (vit_det_valid) begin
      tag_s[1].job          <= vit_det_job;
      tag_s[1].errors_valid <= pop_errors_valid;
      ted_mask_s[1]         <= pop_cfg.ted_mask[PROJECTIONS-1:0];
      ped_mask_s[1]         <= pop_cfg.ped_mask[PROJECTIONS-1:0];
      monitor_pulse_s[1]    <= pop_monitor_pulse;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        tag_s[stage] <= tag_s[stage-1];
      end
    end
    for (int stage = 2; stage <= PROJECT_STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        ted_mask_s[stage]      <= ted_mask_s[stage-1];
        ped_mask_s[stage]      <= ped_mask_s[stage-1];
        monitor_pulse_s[stage] <= monitor_pulse_s[stage-1];
      end
    end
  end

  // projections, results in stage 4
  logic signed [PROJECTIONS-1:0][DL_PROJ_W-1:0] ted_proj_s4;
  logic signed [PROJECTIONS-1:0][ON_PROJ_W-1:0] ped_proj_s4;
  logic signed [DL_PROJ_W-1:0] monitor_dyq_s4;
  logic signed [ON_PROJ_W-1:0] monitor_yi_s4;

  for (genvar p = 0; p < PROJECTIONS; p++) begin : g_pulse
    pg_det_project #(
        .VALUE_W (DL_W),
        .RESULT_W(DL_PROJ_W)
    ) u_ted_project (
        .clk                   (clk),
        .load_operands_s0      (stage_valid[0]),
        .load_products_s1      (stage_valid[1]),
        .load_sum_s2           (stage_valid[2]),
        .load_result_s3        (stage_valid[3]),
        .det_project_value_i_s0(head_entry.early_late[p].i),
        .det_project_value_q_s0(head_entry.early_late[p].q),
        .det_project_angle_s0  (vit_det_branch.angle[p]),
        .project_det_result_s4 (ted_proj_s4[p])
    );

    pg_det_project #(
        .VALUE_W (MF_W),
        .RESULT_W(ON_PROJ_W)
    ) u_ped_project (
        .clk                   (clk),
        .load_operands_s0      (stage_valid[0]),
        .load_products_s1      (stage_valid[1]),
        .load_sum_s2           (stage_valid[2]),
        .load_result_s3        (stage_valid[3]),
        .det_project_value_i_s0(head_entry.ontime[p].i),
        .det_project_value_q_s0(head_entry.ontime[p].q),
        .det_project_angle_s0  (vit_det_branch.angle[p] + ANGLE_W'(4)),
        .project_det_result_s4 (ped_proj_s4[p])
    );
  end

  pg_det_project #(
      .VALUE_W (DL_W),
      .RESULT_W(DL_PROJ_W)
  ) u_monitor_dyq_project (
      .clk                   (clk),
      .load_operands_s0      (stage_valid[0]),
      .load_products_s1      (stage_valid[1]),
      .load_sum_s2           (stage_valid[2]),
      .load_result_s3        (stage_valid[3]),
      .det_project_value_i_s0(head_entry.early_late[pop_monitor_pulse].i),
      .det_project_value_q_s0(head_entry.early_late[pop_monitor_pulse].q),
      .det_project_angle_s0  (pop_monitor_angle + ANGLE_W'(4)),
      .project_det_result_s4 (monitor_dyq_s4)
  );

  pg_det_project #(
      .VALUE_W (MF_W),
      .RESULT_W(ON_PROJ_W)
  ) u_monitor_yi_project (
      .clk                   (clk),
      .load_operands_s0      (stage_valid[0]),
      .load_products_s1      (stage_valid[1]),
      .load_sum_s2           (stage_valid[2]),
      .load_result_s3        (stage_valid[3]),
      .det_project_value_i_s0(head_entry.ontime[pop_monitor_pulse].i),
      .det_project_value_q_s0(head_entry.ontime[pop_monitor_pulse].q),
      .det_project_angle_s0  (pop_monitor_angle),
      .project_det_result_s4 (monitor_yi_s4)
  );

  // frequency difference detector
  logic signed [ERR_W-1:0] fdd_error_s5;

  pg_det_fdd #(
      .DIFF_W(DL_W)
  ) u_fdd (
      .clk                (clk),
      .det_fdd_stage_valid(stage_valid[4:0]),
      .det_fdd_x0_s0      (head_entry.fdd_x0),
      .det_fdd_d0_i_s0    (head_entry.fdd_d0.i),
      .det_fdd_d0_q_s0    (head_entry.fdd_d0.q),
      .det_fdd_x1_s0      (head_entry.fdd_x1),
      .det_fdd_d1_i_s0    (head_entry.fdd_d1.i),
      .det_fdd_d1_q_s0    (head_entry.fdd_d1.q),
      .fdd_det_error_s5   (fdd_error_s5)
  );

  // monitor phase reference per channel
  // job 6 is the first reader, so it takes the zero of a new context
  // instead of the stored value
  logic [CHANNELS-1:0][MON_Q_W-1:0] monitor_ref_i;
  logic [CHANNELS-1:0][MON_Q_W-1:0] monitor_ref_q;
  logic signed [MON_Q_W-1:0] ref_i_s[1:REF_STAGES];
  logic signed [MON_Q_W-1:0] ref_q_s[1:REF_STAGES];

  always_ff @(posedge clk) begin
    if (vit_det_valid) begin
      ref_i_s[1] <= pop_first_error ? '0 : monitor_ref_i[pop_channel];
      ref_q_s[1] <= pop_first_error ? '0 : monitor_ref_q[pop_channel];
    end
    for (int stage = 2; stage <= REF_STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        ref_i_s[stage] <= ref_i_s[stage-1];
        ref_q_s[stage] <= ref_q_s[stage-1];
      end
    end
  end

  // masked sums
  logic signed [TREE_W-1:0] ted_sum_s6;
  logic signed [TREE_W-1:0] ped_sum_s6;

  pg_det_masked_sum #(
      .TERMS (PROJECTIONS),
      .TERM_W(DL_PROJ_W),
      .SUM_W (TREE_W)
  ) u_ted_sum (
      .clk             (clk),
      .load_pairs_s4   (stage_valid[4]),
      .load_total_s5   (stage_valid[5]),
      .det_sum_mask_s4 (ted_mask_s[4]),
      .det_sum_terms_s4(ted_proj_s4),
      .sum_det_total_s6(ted_sum_s6)
  );

  pg_det_masked_sum #(
      .TERMS (PROJECTIONS),
      .TERM_W(ON_PROJ_W),
      .SUM_W (TREE_W)
  ) u_ped_sum (
      .clk             (clk),
      .load_pairs_s4   (stage_valid[4]),
      .load_total_s5   (stage_valid[5]),
      .det_sum_mask_s4 (ped_mask_s[4]),
      .det_sum_terms_s4(ped_proj_s4),
      .sum_det_total_s6(ped_sum_s6)
  );

  // monitor pulse selection
  logic signed [DL_PROJ_W-1:0] monitor_dyi_s5;
  logic signed [DL_PROJ_W-1:0] monitor_dyq_s5;
  logic signed [ON_PROJ_W-1:0] monitor_yi_s5;
  logic signed [ON_PROJ_W-1:0] monitor_yq_s5;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      monitor_dyi_s5 <= ted_proj_s4[monitor_pulse_s[4]];
      monitor_dyq_s5 <= monitor_dyq_s4;
      monitor_yi_s5  <= monitor_yi_s4;
      monitor_yq_s5  <= ped_proj_s4[monitor_pulse_s[4]];
    end
  end

  // monitor partial products and reference differences
  logic signed [MON_PARTIAL_W-1:0] monitor_partial_low_i_s6;
  logic signed [MON_PARTIAL_W-1:0] monitor_partial_high_i_s6;
  logic signed [MON_PARTIAL_W-1:0] monitor_partial_low_q_s6;
  logic signed [MON_PARTIAL_W-1:0] monitor_partial_high_q_s6;
  logic signed [Q_DIFF_W-1:0] ref_diff_i_s6;
  logic signed [Q_DIFF_W-1:0] ref_diff_q_s6;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      monitor_partial_low_i_s6 <= ref_i_s[5] * $signed({1'b0, monitor_dyi_s5[MON_SPLIT_W-1:0]});
      monitor_partial_high_i_s6 <= ref_i_s[5] * $signed(monitor_dyi_s5[DL_PROJ_W-1:MON_SPLIT_W]);
      monitor_partial_low_q_s6 <= ref_q_s[5] * $signed({1'b0, monitor_dyq_s5[MON_SPLIT_W-1:0]});
      monitor_partial_high_q_s6 <= ref_q_s[5] * $signed(monitor_dyq_s5[DL_PROJ_W-1:MON_SPLIT_W]);
      ref_diff_i_s6 <= Q_DIFF_W'(monitor_yi_s5) - Q_DIFF_W'(ref_i_s[5]);
      ref_diff_q_s6 <= Q_DIFF_W'(monitor_yq_s5) - Q_DIFF_W'(ref_q_s[5]);
    end
  end

  // ped saturation, monitor low and high sums and reference rounding
  logic signed [ERR_W-1:0] ped_error_s7;
  logic signed [MON_PARTIAL_SUM_W-1:0] monitor_low_s7;
  logic signed [MON_PARTIAL_SUM_W-1:0] monitor_high_s7;
  logic signed [Q_DIFF_W-1:0] ref_step_i_s7;
  logic signed [Q_DIFF_W-1:0] ref_step_q_s7;

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      ped_error_s7 <= COHERENT ? saturate_error(MON_SUM_W'(ped_sum_s6)) : '0;
      monitor_low_s7 <= MON_PARTIAL_SUM_W'(monitor_partial_low_i_s6)
          + MON_PARTIAL_SUM_W'(monitor_partial_low_q_s6) + MON_ROUND;
      monitor_high_s7 <= MON_PARTIAL_SUM_W'(monitor_partial_high_i_s6)
          + MON_PARTIAL_SUM_W'(monitor_partial_high_q_s6);
      ref_step_i_s7 <= ref_diff_i_s6 + Q_ROUND;
      ref_step_q_s7 <= ref_diff_q_s6 + Q_ROUND;
    end
  end

  // monitor sum and reference update
  logic signed [MON_SUM_W-1:0] monitor_sum_s8;
  logic signed [  MON_Q_W-1:0] ref_next_i_s8;
  logic signed [  MON_Q_W-1:0] ref_next_q_s8;

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      monitor_sum_s8 <= (MON_SUM_W'(monitor_high_s7) <<< MON_SPLIT_W) + MON_SUM_W'(monitor_low_s7);
      ref_next_i_s8 <= saturate_reference(
          Q_SUM_W'(ref_i_s[7]) + Q_SUM_W'(ref_step_i_s7 >>> Q_SHIFT)
      );
      ref_next_q_s8 <= saturate_reference(
          Q_SUM_W'(ref_q_s[7]) + Q_SUM_W'(ref_step_q_s7 >>> Q_SHIFT)
      );
    end
  end

  // reference write-back
  channel_t write_channel_s8;

  assign write_channel_s8 = tag_s[8].job.channel & channel_t'(CHANNELS - 1);

  always_ff @(posedge clk) begin
    if (stage_valid[8] && tag_s[8].errors_valid) begin
      monitor_ref_i[write_channel_s8] <= ref_next_i_s8;
      monitor_ref_q[write_channel_s8] <= ref_next_q_s8;
    end
  end

  // monitor error
  logic signed [ERR_W-1:0] monitor_error_s9;

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      monitor_error_s9 <= saturate_error(monitor_sum_s8 >>> ERROR_SHIFT);
    end
  end

  // timing error of either build
  logic signed [ERR_W-1:0] ted_error_s10;

  if (COHERENT) begin : g_coherent_ted
    logic signed [ERR_W-1:0] ted_error_s[7:9];

    always_ff @(posedge clk) begin
      if (stage_valid[6]) begin
        ted_error_s[7] <= saturate_error(MON_SUM_W'(ted_sum_s6));
      end
      for (int stage = 8; stage <= 9; stage++) begin
        if (stage_valid[stage-1]) begin
          ted_error_s[stage] <= ted_error_s[stage-1];
        end
      end
      if (stage_valid[9]) begin
        ted_error_s10 <= ted_error_s[9];
      end
    end
  end else begin : g_noncoherent_ted
    logic [PROJECTIONS-1:0][DL_W-1:0] early_late_i;
    logic [PROJECTIONS-1:0][DL_W-1:0] early_late_q;

    always_comb begin
      for (int p = 0; p < PROJECTIONS; p++) begin
        early_late_i[p] = head_entry.early_late[p].i;
        early_late_q[p] = head_entry.early_late[p].q;
      end
    end

    pg_det_ted #(
        .PROJECTIONS(PROJECTIONS),
        .VALUE_W    (DL_W),
        .RESULT_W   (DL_PROJ_W),
        .SUM_W      (TREE_W)
    ) u_ted (
        .clk                    (clk),
        .det_ted_stage_valid    (stage_valid[9:0]),
        .det_ted_early_late_i_s0(early_late_i),
        .det_ted_early_late_q_s0(early_late_q),
        .det_ted_angle_s0       (vit_det_branch.angle[PROJECTIONS-1:0]),
        .det_ted_start_ref_i_s0 (vit_det_branch.start_ref_i),
        .det_ted_start_ref_q_s0 (vit_det_branch.start_ref_q),
        .det_ted_mask_s4        (ted_mask_s[4]),
        .det_ted_in_phase_s6    (ted_sum_s6),
        .ted_det_error_s10      (ted_error_s10)
    );
  end

  // lock statistics, results in stage 11
  logic signed [ERR_W-1:0] c_ref_s11;
  logic signed [ERR_W-1:0] c_phase_s11;
  logic signed [ERR_W-1:0] vq_s11;

  pg_det_lock_stats #(
      .COHERENT   (COHERENT),
      .PROJECTIONS(PROJECTIONS),
      .Y_W        (ON_PROJ_W),
      .SUM_W      (TREE_W)
  ) u_lock_stats (
      .clk                    (clk),
      .det_stats_stage_valid  (stage_valid[10:0]),
      .det_stats_ontime_s0    (head_entry.ontime),
      .det_stats_angle_s0     (vit_det_branch.angle[PROJECTIONS-1:0]),
      .det_stats_weight_s0    (pop_coherence_weight),
      .det_stats_mask_s3      (ped_mask_s[3]),
      .det_stats_ref_i_s4     (ref_i_s[4]),
      .det_stats_ref_q_s4     (ref_q_s[4]),
      .det_stats_yi_s4        (monitor_yi_s4),
      .det_stats_yq_s4        (ped_proj_s4[monitor_pulse_s[4]]),
      .det_stats_quadrature_s6(ped_sum_s6),
      .stats_det_c_ref_s11    (c_ref_s11),
      .stats_det_vq_s11       (vq_s11),
      .stats_det_c_phase_s11  (c_phase_s11)
  );

  // errors wait for the lock statistics
  logic signed [ERR_W-1:0] ted_error_s11;
  logic signed [ERR_W-1:0] ped_error_s[8:STAGES];
  logic signed [ERR_W-1:0] fdd_error_s[6:STAGES];
  logic signed [ERR_W-1:0] monitor_error_s10;
  logic signed [ERR_W-1:0] monitor_error_s11;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      fdd_error_s[6] <= fdd_error_s5;
    end
    for (int stage = 7; stage <= STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        fdd_error_s[stage] <= fdd_error_s[stage-1];
      end
    end
    if (stage_valid[7]) begin
      ped_error_s[8] <= ped_error_s7;
    end
    for (int stage = 9; stage <= STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        ped_error_s[stage] <= ped_error_s[stage-1];
      end
    end
    if (stage_valid[9]) begin
      monitor_error_s10 <= monitor_error_s9;
    end
    if (stage_valid[10]) begin
      ted_error_s11     <= ted_error_s10;
      monitor_error_s11 <= monitor_error_s10;
    end
  end

  errors_t errors_final;

  assign errors_final.ted     = ted_error_s11;
  assign errors_final.ped     = ped_error_s[11];
  assign errors_final.fdd     = fdd_error_s[11];
  assign errors_final.monitor = monitor_error_s11;
  assign errors_final.c_ref   = c_ref_s11;
  assign errors_final.c_phase = c_phase_s11;
  assign errors_final.vq      = vq_s11;

  // outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_loop_valid <= 1'b0;
    end else begin
      det_loop_valid <= stage_valid[11];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[11]) begin
      det_loop_job          <= tag_s[11].job;
      det_loop_errors_valid <= tag_s[11].errors_valid;
      if (tag_s[11].errors_valid) begin
        det_loop_errors <= errors_final;
      end else begin
        det_loop_errors <= '0;
      end
    end
  end

endmodule
