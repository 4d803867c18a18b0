module tb_loops
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_write,
    input channel_t cfg_channel,
    input logic cfg_enable,
    input logic [PROFILE_W-1:0] cfg_profile,
    input logic [PULSES-1:0] cfg_detect_mask,
    input logic [PULSES-1:0] cfg_ted_mask,
    input logic [PULSES-1:0] cfg_ped_mask,
    input logic [PULSE_W-1:0] cfg_fdd_pulse,
    input logic [PULSE_W-1:0] cfg_monitor_pulse,
    input logic cfg_phase_second_order,
    input logic [BM_SHIFT_W-1:0] cfg_bm_shift,
    input logic [SYMRATE_W-1:0] cfg_symrate_ksps,
    input logic [SPS_W-1:0] cfg_sps,
    input logic [PHASE_W-1:0] cfg_freq_init,
    input logic [7:0][GAIN_MANT_W-1:0] cfg_gain_mantissa,
    input logic [7:0][GAIN_SHIFT_W-1:0] cfg_gain_shift,
    input logic [15:0] cfg_lock_window,
    input logic [RESEED_WINDOWS_W-1:0] cfg_reseed_windows,
    input logic [REFINE_WINDOWS_W-1:0] cfg_refine_windows,
    input logic [FLOOR_WINDOWS_W-1:0] cfg_floor_windows,
    input logic [LOSS_WINDOWS_W-1:0] cfg_loss_windows,
    input logic [31:0] cfg_ref_floor,
    input logic [31:0] cfg_freq_threshold,
    input logic [31:0] cfg_timing_threshold,
    input logic [31:0] cfg_phase_threshold,
    input logic [31:0] cfg_false_high,
    input logic [31:0] cfg_false_low,
    input logic [TIMING_DELTA_W-2:0] cfg_reseed_jump,
    input logic [SCHEDULE_STEP_W-1:0] cfg_freq_steps,
    input logic [SCHEDULE_SHIFT_W-1:0] cfg_freq_step_shift,
    input logic [SCHEDULE_SHIFT_W-1:0] cfg_freq_length_shift,
    input logic [SCHEDULE_LENGTH_W-1:0] cfg_freq_step_length,
    input logic cfg_probe_enable,
    input logic [1:0] cfg_probe_select,
    input logic [PROBE_COUNT_W-1:0] cfg_probe_length,
    output logic [15:0] cfg_bits,
    output logic cfg_complete,
    output logic [15:0] errors_bits,
    input logic [PROFILES-1:0][COHERENCE_WEIGHT_W-1:0] profile_coherence_weight,
    input logic [NUM_CHANNELS-1:0] regs_commit_applied,
    input logic [NUM_CHANNELS-1:0] regs_context_start,
    input logic mf_bmu_valid,
    input job_t mf_bmu_job,
    input mf_outputs_t mf_bmu_fresh,
    input mf_outputs_t mf_bmu_prev,
    input logic vit_det_valid,
    input job_t vit_det_job,
    input depth_one_t vit_det_branch,
    output logic det_loop_valid,
    output job_t det_loop_job,
    output logic det_loop_errors_valid,
    output errors_t det_loop_errors,
    input logic sched_loop_read_valid,
    input channel_t sched_loop_read_channel,
    input logic [1:0] sched_loop_read_index,
    output loop_apply_t loop_front_apply,
    output logic loop_sched_done_valid,
    output channel_t loop_sched_done_channel,
    output logic [NUM_CHANNELS-1:0] monitor_regs_lock,
    output logic [NUM_CHANNELS-1:0] monitor_regs_loss,
    output logic [NUM_CHANNELS-1:0] monitor_regs_false_lock,
    output logic [NUM_CHANNELS-1:0][1:0] monitor_regs_lock_state,
    output logic [NUM_CHANNELS-1:0] monitor_regs_probe_running,
    output probe_result_t monitor_regs_probe
);

  chan_cfg_t [NUM_CHANNELS-1:0] regs_active_cfg;
  profile_header_t [PROFILES-1:0] regs_profile_headers;
  chan_cfg_t cfg_data;

  // fields by name, so that the package alone places them
  function automatic chan_cfg_t pack_cfg(input chan_cfg_t base);
    chan_cfg_t cfg;
    cfg                                 = base;
    cfg.enable                          = cfg_enable;
    cfg.profile                         = cfg_profile;
    cfg.detect_mask                     = cfg_detect_mask;
    cfg.ted_mask                        = cfg_ted_mask;
    cfg.ped_mask                        = cfg_ped_mask;
    cfg.fdd_pulse                       = cfg_fdd_pulse;
    cfg.monitor_pulse                   = cfg_monitor_pulse;
    cfg.phase_second_order              = cfg_phase_second_order;
    cfg.bm_shift                        = cfg_bm_shift;
    cfg.symrate_ksps                    = cfg_symrate_ksps;
    cfg.sps                             = cfg_sps;
    cfg.freq_init                       = cfg_freq_init;
    cfg.gain_timing.acquire.mantissa    = cfg_gain_mantissa[0];
    cfg.gain_timing.acquire.shift       = cfg_gain_shift[0];
    cfg.gain_timing.track.mantissa      = cfg_gain_mantissa[1];
    cfg.gain_timing.track.shift         = cfg_gain_shift[1];
    cfg.gain_freq.acquire.mantissa      = cfg_gain_mantissa[2];
    cfg.gain_freq.acquire.shift         = cfg_gain_shift[2];
    cfg.gain_freq.track.mantissa        = cfg_gain_mantissa[3];
    cfg.gain_freq.track.shift           = cfg_gain_shift[3];
    cfg.gain_phase.acquire.mantissa     = cfg_gain_mantissa[4];
    cfg.gain_phase.acquire.shift        = cfg_gain_shift[4];
    cfg.gain_phase.track.mantissa       = cfg_gain_mantissa[5];
    cfg.gain_phase.track.shift          = cfg_gain_shift[5];
    cfg.gain_phase_int.acquire.mantissa = cfg_gain_mantissa[6];
    cfg.gain_phase_int.acquire.shift    = cfg_gain_shift[6];
    cfg.gain_phase_int.track.mantissa   = cfg_gain_mantissa[7];
    cfg.gain_phase_int.track.shift      = cfg_gain_shift[7];
    cfg.lock_window                     = cfg_lock_window;
    cfg.reseed_windows                  = cfg_reseed_windows;
    cfg.refine_windows                  = cfg_refine_windows;
    cfg.floor_windows                   = cfg_floor_windows;
    cfg.loss_windows                    = cfg_loss_windows;
    cfg.ref_floor                       = cfg_ref_floor;
    cfg.freq_threshold                  = cfg_freq_threshold;
    cfg.timing_threshold                = cfg_timing_threshold;
    cfg.phase_threshold                 = cfg_phase_threshold;
    cfg.false_high                      = cfg_false_high;
    cfg.false_low                       = cfg_false_low;
    cfg.reseed_jump                     = cfg_reseed_jump;
    cfg.freq_steps                      = cfg_freq_steps;
    cfg.freq_step_shift                 = cfg_freq_step_shift;
    cfg.freq_length_shift               = cfg_freq_length_shift;
    cfg.freq_step_length                = cfg_freq_step_length;
    cfg.probe_enable                    = cfg_probe_enable;
    cfg.probe_select                    = probe_select_e'(cfg_probe_select);
    cfg.probe_length                    = cfg_probe_length;
    return cfg;
  endfunction

  // a package field that the bench leaves undriven differs between the two
  assign cfg_data     = pack_cfg('0);
  assign cfg_complete = pack_cfg('1) == cfg_data;
  assign cfg_bits     = 16'($bits(chan_cfg_t));
  assign errors_bits  = 16'($bits(errors_t));

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      regs_profile_headers[p]                  = '0;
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
      .sched_loop_read_valid     (sched_loop_read_valid),
      .sched_loop_read_channel   (sched_loop_read_channel),
      .sched_loop_read_index     (sched_loop_read_index),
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
