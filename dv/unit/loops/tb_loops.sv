module tb_loops
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     cfg_write,
    input  channel_t                                                 cfg_channel,
    input  chan_cfg_t                                                cfg_data,
    output logic          [            15:0]                         cfg_bits,
    output logic          [            15:0]                         errors_bits,
    input  logic          [    PROFILES-1:0][COHERENCE_WEIGHT_W-1:0] profile_coherence_weight,
    input  logic          [NUM_CHANNELS-1:0]                         regs_commit_applied,
    input  logic          [NUM_CHANNELS-1:0]                         regs_context_start,
    input  logic                                                     mf_bmu_valid,
    input  job_t                                                     mf_bmu_job,
    input  mf_outputs_t                                              mf_bmu_fresh,
    input  mf_outputs_t                                              mf_bmu_prev,
    input  logic                                                     vit_det_valid,
    input  job_t                                                     vit_det_job,
    input  depth_one_t                                               vit_det_branch,
    output logic                                                     det_loop_valid,
    output job_t                                                     det_loop_job,
    output logic                                                     det_loop_errors_valid,
    output errors_t                                                  det_loop_errors,
    input  logic                                                     front_loop_read_valid,
    input  channel_t                                                 front_loop_read_channel,
    input  logic          [             1:0]                         front_loop_read_slot,
    output loop_apply_t                                              loop_front_apply,
    output logic                                                     loop_sched_done_valid,
    output channel_t                                                 loop_sched_done_channel,
    output logic          [NUM_CHANNELS-1:0]                         monitor_regs_lock,
    output logic          [NUM_CHANNELS-1:0]                         monitor_regs_loss,
    output logic          [NUM_CHANNELS-1:0]                         monitor_regs_false_lock,
    output logic          [NUM_CHANNELS-1:0][                   1:0] monitor_regs_lock_state,
    output logic          [NUM_CHANNELS-1:0]                         monitor_regs_probe_running,
    output probe_result_t                                            monitor_regs_probe
);

  chan_cfg_t [NUM_CHANNELS-1:0] regs_active_cfg;
  profile_header_t [PROFILES-1:0] regs_profile_headers;

  assign cfg_bits    = 16'($bits(chan_cfg_t));
  assign errors_bits = 16'($bits(errors_t));

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      regs_profile_headers[p] = '0;
      regs_profile_headers[p].coherence_weight = profile_coherence_weight[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_active_cfg <= '0;
    end else if (cfg_write) begin
      regs_active_cfg[cfg_channel] <= cfg_data;
    end
  end

  pg_error_detectors #(
      .COHERENT(COHERENT)
  ) u_error_detectors (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_active_cfg      (regs_active_cfg),
      .regs_profile_headers (regs_profile_headers),
      .mf_bmu_valid         (mf_bmu_valid),
      .mf_bmu_job           (mf_bmu_job),
      .mf_bmu_fresh         (mf_bmu_fresh),
      .mf_bmu_prev          (mf_bmu_prev),
      .vit_det_valid        (vit_det_valid),
      .vit_det_job          (vit_det_job),
      .vit_det_branch       (vit_det_branch),
      .det_loop_valid       (det_loop_valid),
      .det_loop_job         (det_loop_job),
      .det_loop_errors_valid(det_loop_errors_valid),
      .det_loop_errors      (det_loop_errors)
  );

  pg_loop_filters #(
      .COHERENT(COHERENT)
  ) u_loop_filters (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_active_cfg           (regs_active_cfg),
      .regs_commit_applied       (regs_commit_applied),
      .regs_context_start        (regs_context_start),
      .det_loop_valid            (det_loop_valid),
      .det_loop_job              (det_loop_job),
      .det_loop_errors_valid     (det_loop_errors_valid),
      .det_loop_errors           (det_loop_errors),
      .front_loop_read_valid     (front_loop_read_valid),
      .front_loop_read_channel   (front_loop_read_channel),
      .front_loop_read_slot      (front_loop_read_slot),
      .loop_front_apply          (loop_front_apply),
      .loop_sched_done_valid     (loop_sched_done_valid),
      .loop_sched_done_channel   (loop_sched_done_channel),
      .monitor_regs_lock         (monitor_regs_lock),
      .monitor_regs_loss         (monitor_regs_loss),
      .monitor_regs_false_lock   (monitor_regs_false_lock),
      .monitor_regs_lock_state   (monitor_regs_lock_state),
      .monitor_regs_probe_running(monitor_regs_probe_running),
      .monitor_regs_probe        (monitor_regs_probe)
  );

endmodule
