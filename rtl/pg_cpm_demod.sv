module pg_cpm_demod
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [         31:0] s_axis_tdata,
    input  logic [CHANNEL_W-1:0] s_axis_tid,

    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [         31:0] m_axis_tdata,
    output logic [CHANNEL_W-1:0] m_axis_tid,
    output logic [         37:0] m_axis_tuser,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  logic reset_sync_n;
  logic reset_port_ready;
  logic egress_axis_valid;
  logic regs_apb_ready;

  // register file outputs
  chan_cfg_t [NUM_CHANNELS-1:0] regs_active_cfg;
  profile_t [PROFILES-1:0] regs_profiles;
  profile_header_t [PROFILES-1:0] regs_profile_headers;
  logic [NUM_CHANNELS-1:0] regs_sched_hold;
  logic [NUM_CHANNELS-1:0] regs_context_start;
  logic [NUM_CHANNELS-1:0] regs_commit_applied;
  logic [NUM_CHANNELS-1:0] regs_ingress_accept;
  logic [NUM_CHANNELS-1:0] regs_ingress_flush;
  logic [NUM_CHANNELS-1:0] regs_egress_flush_request;
  logic [NUM_CHANNELS-1:0] regs_egress_discard;

  // scheduler
  logic sched_front_job_valid;
  job_t sched_front_job;
  logic [NUM_CHANNELS-1:0][1:0] sched_regs_in_flight;
  job_index_t [NUM_CHANNELS-1:0] sched_regs_job_index;
  logic [5:0] sched_egress_in_flight_total;

  // sample FIFO
  logic [NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_sched_level;
  logic [NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level;
  logic [NUM_CHANNELS-1:0] ingress_regs_drop;
  logic front_fifo_read_valid;
  fifo_read_req_t front_fifo_read_request;
  logic fifo_front_data_valid;
  sample_t [FIFO_READ_SAMPLES-1:0] fifo_front_data;

  // front end
  loop_apply_t loop_front_apply;
  logic front_mf_valid;
  job_t front_mf_job;
  sample_t [FARROW_OUTPUTS-1:0] front_mf_samples;
  logic [NUM_CHANNELS-1:0] front_regs_slip;

  // matched filters
  logic mf_bmu_valid;
  job_t mf_bmu_job;
  mf_outputs_t mf_bmu_fresh;
  mf_outputs_t mf_bmu_prev;

  // branch metrics and Viterbi
  logic bmu_vit_valid;
  logic [1:0] bmu_vit_cycle;
  job_t bmu_vit_job;
  logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] bmu_vit_metrics;
  logic [BRANCHES_PER_CYCLE-1:0][2*Q_W-1:0] bmu_vit_correlations;
  logic vit_det_valid;
  job_t vit_det_job;
  depth_one_t vit_det_branch;
  logic vit_egress_valid;
  decision_t vit_egress_decision;

  // detectors, loops and monitor
  logic det_loop_valid;
  job_t det_loop_job;
  logic det_loop_errors_valid;
  errors_t det_loop_errors;
  logic loop_sched_done_valid;
  channel_t loop_sched_done_channel;
  logic [NUM_CHANNELS-1:0] monitor_regs_lock;
  logic [NUM_CHANNELS-1:0] monitor_regs_loss;
  logic [NUM_CHANNELS-1:0] monitor_regs_false_lock;
  logic [NUM_CHANNELS-1:0][1:0] monitor_regs_lock_state;
  logic [NUM_CHANNELS-1:0] monitor_regs_probe_running;
  probe_result_t monitor_regs_probe;

  // egress
  logic [EGRESS_QUEUE_W-1:0] egress_sched_free;
  logic [NUM_CHANNELS-1:0] egress_regs_flush_done;


  pg_reset_sync u_reset_sync (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_sync_n      (reset_sync_n),
      .reset_port_ready(reset_port_ready)
  );

  // A unit whose reset is already low when simulation starts sees no reset
  // edge before the first clock, so TVALID and PREADY are also gated with the
  // release flop, which the raw reset clears.
  assign s_axis_tready = reset_port_ready;
  assign m_axis_tvalid = egress_axis_valid && reset_port_ready;
  assign apb_pready = regs_apb_ready && reset_port_ready;

  pg_apb_regs #(
      .COHERENT(COHERENT)
  ) u_apb_regs (
      .clk                       (clk),
      .rst_n                     (reset_sync_n),
      .apb_psel                  (apb_psel),
      .apb_penable               (apb_penable),
      .apb_pwrite                (apb_pwrite),
      .apb_paddr                 (apb_paddr),
      .apb_pwdata                (apb_pwdata),
      .apb_prdata                (apb_prdata),
      .apb_pready                (regs_apb_ready),
      .apb_pslverr               (apb_pslverr),
      .irq                       (irq),
      .regs_active_cfg           (regs_active_cfg),
      .regs_profiles             (regs_profiles),
      .regs_sched_hold           (regs_sched_hold),
      .regs_context_start        (regs_context_start),
      .regs_commit_applied       (regs_commit_applied),
      .regs_ingress_accept       (regs_ingress_accept),
      .regs_ingress_flush        (regs_ingress_flush),
      .regs_egress_flush_request (regs_egress_flush_request),
      .regs_egress_discard       (regs_egress_discard),
      .egress_regs_flush_done    (egress_regs_flush_done),
      .sched_regs_in_flight      (sched_regs_in_flight),
      .sched_regs_job_index      (sched_regs_job_index),
      .fifo_regs_level           (fifo_regs_level),
      .ingress_regs_drop         (ingress_regs_drop),
      .front_regs_slip           (front_regs_slip),
      .monitor_regs_lock         (monitor_regs_lock),
      .monitor_regs_loss         (monitor_regs_loss),
      .monitor_regs_false_lock   (monitor_regs_false_lock),
      .monitor_regs_lock_state   (monitor_regs_lock_state),
      .monitor_regs_probe_running(monitor_regs_probe_running),
      .monitor_regs_probe        (monitor_regs_probe)
  );

  pg_ingress u_ingress (
      .clk                    (clk),
      .rst_n                  (reset_sync_n),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tdata           (s_axis_tdata),
      .s_axis_tid             (s_axis_tid),
      .regs_ingress_accept    (regs_ingress_accept),
      .regs_ingress_flush     (regs_ingress_flush),
      .ingress_regs_drop      (ingress_regs_drop),
      .front_fifo_read_valid  (front_fifo_read_valid),
      .front_fifo_read_request(front_fifo_read_request),
      .fifo_front_data_valid  (fifo_front_data_valid),
      .fifo_front_data        (fifo_front_data),
      .fifo_sched_level       (fifo_sched_level),
      .fifo_regs_level        (fifo_regs_level)
  );

  pg_scheduler u_scheduler (
      .clk                         (clk),
      .rst_n                       (reset_sync_n),
      .regs_active_cfg             (regs_active_cfg),
      .regs_sched_hold             (regs_sched_hold),
      .regs_context_start          (regs_context_start),
      .fifo_sched_level            (fifo_sched_level),
      .loop_sched_done_valid       (loop_sched_done_valid),
      .loop_sched_done_channel     (loop_sched_done_channel),
      .egress_sched_free           (egress_sched_free),
      .sched_front_job_valid       (sched_front_job_valid),
      .sched_front_job             (sched_front_job),
      .sched_regs_in_flight        (sched_regs_in_flight),
      .sched_regs_job_index        (sched_regs_job_index),
      .sched_egress_in_flight_total(sched_egress_in_flight_total)
  );

  pg_front_end u_front_end (
      .clk                    (clk),
      .rst_n                  (reset_sync_n),
      .regs_active_cfg        (regs_active_cfg),
      .sched_front_job_valid  (sched_front_job_valid),
      .sched_front_job        (sched_front_job),
      .front_fifo_read_valid  (front_fifo_read_valid),
      .front_fifo_read_request(front_fifo_read_request),
      .fifo_front_data_valid  (fifo_front_data_valid),
      .fifo_front_data        (fifo_front_data),
      .loop_front_apply       (loop_front_apply),
      .front_mf_valid         (front_mf_valid),
      .front_mf_job           (front_mf_job),
      .front_mf_samples       (front_mf_samples),
      .front_regs_slip        (front_regs_slip)
  );

  pg_mf_bank u_mf_bank (
      .clk             (clk),
      .rst_n           (reset_sync_n),
      .regs_active_cfg (regs_active_cfg),
      .regs_profiles   (regs_profiles),
      .front_mf_valid  (front_mf_valid),
      .front_mf_job    (front_mf_job),
      .front_mf_samples(front_mf_samples),
      .mf_bmu_valid    (mf_bmu_valid),
      .mf_bmu_job      (mf_bmu_job),
      .mf_bmu_fresh    (mf_bmu_fresh),
      .mf_bmu_prev     (mf_bmu_prev)
  );

  pg_bmu #(
      .COHERENT(COHERENT)
  ) u_bmu (
      .clk                 (clk),
      .rst_n               (reset_sync_n),
      .regs_active_cfg     (regs_active_cfg),
      .regs_profiles       (regs_profiles),
      .mf_bmu_valid        (mf_bmu_valid),
      .mf_bmu_job          (mf_bmu_job),
      .mf_bmu_fresh        (mf_bmu_fresh),
      .bmu_vit_valid       (bmu_vit_valid),
      .bmu_vit_cycle       (bmu_vit_cycle),
      .bmu_vit_job         (bmu_vit_job),
      .bmu_vit_metrics     (bmu_vit_metrics),
      .bmu_vit_correlations(bmu_vit_correlations)
  );

  pg_viterbi #(
      .COHERENT(COHERENT)
  ) u_viterbi (
      .clk                 (clk),
      .rst_n               (reset_sync_n),
      .regs_active_cfg     (regs_active_cfg),
      .regs_profiles       (regs_profiles),
      .bmu_vit_valid       (bmu_vit_valid),
      .bmu_vit_cycle       (bmu_vit_cycle),
      .bmu_vit_job         (bmu_vit_job),
      .bmu_vit_metrics     (bmu_vit_metrics),
      .bmu_vit_correlations(bmu_vit_correlations),
      .vit_det_valid       (vit_det_valid),
      .vit_det_job         (vit_det_job),
      .vit_det_branch      (vit_det_branch),
      .vit_egress_valid    (vit_egress_valid),
      .vit_egress_decision (vit_egress_decision)
  );

  for (genvar p = 0; p < PROFILES; p++) begin : g_profile_header
    assign regs_profile_headers[p] = regs_profiles[p].header;
  end

  pg_error_detectors #(
      .COHERENT(COHERENT)
  ) u_error_detectors (
      .clk                  (clk),
      .rst_n                (reset_sync_n),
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
      .rst_n                     (reset_sync_n),
      .regs_active_cfg           (regs_active_cfg),
      .regs_commit_applied       (regs_commit_applied),
      .regs_context_start        (regs_context_start),
      .det_loop_valid            (det_loop_valid),
      .det_loop_job              (det_loop_job),
      .det_loop_errors_valid     (det_loop_errors_valid),
      .det_loop_errors           (det_loop_errors),
      .sched_loop_read_valid     (sched_front_job_valid),
      .sched_loop_read_channel   (sched_front_job.channel),
      .sched_loop_read_index     (sched_front_job.index[1:0]),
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

  pg_egress u_egress (
      .clk                         (clk),
      .rst_n                       (reset_sync_n),
      .vit_egress_valid            (vit_egress_valid),
      .vit_egress_decision         (vit_egress_decision),
      .regs_egress_flush_request   (regs_egress_flush_request),
      .regs_egress_discard         (regs_egress_discard),
      .egress_regs_flush_done      (egress_regs_flush_done),
      .sched_egress_in_flight_total(sched_egress_in_flight_total),
      .egress_sched_free           (egress_sched_free),
      .m_axis_tvalid               (egress_axis_valid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tid                  (m_axis_tid),
      .m_axis_tuser                (m_axis_tuser)
  );

endmodule
