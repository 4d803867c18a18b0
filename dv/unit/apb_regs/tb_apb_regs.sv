module tb_apb_regs
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    output logic       [NUM_CHANNELS-1:0]                   regs_sched_hold,
    output logic       [NUM_CHANNELS-1:0]                   regs_context_start,
    output logic       [NUM_CHANNELS-1:0]                   regs_commit_applied,
    output logic       [NUM_CHANNELS-1:0]                   regs_ingress_accept,
    output logic       [NUM_CHANNELS-1:0]                   regs_ingress_flush,
    output logic       [NUM_CHANNELS-1:0]                   regs_egress_flush_request,
    output logic       [NUM_CHANNELS-1:0]                   regs_egress_discard,
    input  logic       [NUM_CHANNELS-1:0]                   egress_regs_flush_done,
    input  logic       [NUM_CHANNELS-1:0][             1:0] sched_regs_in_flight,
    input  job_index_t [NUM_CHANNELS-1:0]                   sched_regs_job_index,
    input  logic       [NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level,
    input  logic       [NUM_CHANNELS-1:0]                   ingress_regs_drop,
    input  logic       [NUM_CHANNELS-1:0]                   front_regs_slip,
    input  logic       [NUM_CHANNELS-1:0]                   monitor_regs_lock,
    input  logic       [NUM_CHANNELS-1:0]                   monitor_regs_loss,
    input  logic       [NUM_CHANNELS-1:0]                   monitor_regs_false_lock,
    input  logic       [NUM_CHANNELS-1:0][             1:0] monitor_regs_lock_state,
    input  logic       [NUM_CHANNELS-1:0]                   monitor_regs_probe_running,
    input  logic                                            probe_done,
    input  logic       [   CHANNEL_W-1:0]                   probe_channel,
    input  logic       [ PROBE_SUM_W-1:0]                   probe_sum,

    // active configuration and profile views
    input  logic [   CHANNEL_W-1:0]       view_channel,
    output logic [NUM_CHANNELS-1:0]       view_enable,
    output logic [NUM_CHANNELS-1:0][15:0] view_symrate,
    output logic [NUM_CHANNELS-1:0][15:0] view_sps,
    output logic [             1:0]       view_profile,
    output logic [             3:0]       view_detect_mask,
    output logic [             3:0]       view_ted_mask,
    output logic [             3:0]       view_ped_mask,
    output logic [             1:0]       view_fdd_pulse,
    output logic [             1:0]       view_monitor_pulse,
    output logic                          view_phase_second_order,
    output logic [             3:0]       view_bm_shift,
    output logic [            31:0]       view_freq_init,
    output logic [             7:0][20:0] view_gains,
    output logic [            15:0]       view_lock_window,
    output logic [             1:0]       view_reseed_windows,
    output logic [             3:0]       view_refine_windows,
    output logic [             1:0]       view_floor_windows,
    output logic [             1:0]       view_loss_windows,
    output logic [            31:0]       view_ref_floor,
    output logic [             3:0][31:0] view_thresholds,
    output logic [            31:0]       view_false_low,
    output logic [            18:0]       view_reseed_jump,
    output logic                          view_probe_enable,
    output logic [             1:0]       view_probe_select,
    output logic [            15:0]       view_probe_length,
    output logic [             2:0]       view_freq_steps,
    output logic [             1:0]       view_freq_step_shift,
    output logic [             1:0]       view_freq_length_shift,
    output logic [            15:0]       view_freq_step_length,
    input  logic [   PROFILE_W-1:0]       view_profile_index,
    input  logic [             1:0]       view_pulse,
    input  logic [             4:0]       view_tap,
    input  logic [             3:0]       view_state,
    input  logic [             1:0]       view_branch,
    output logic [            15:0]       view_header,
    output logic [            15:0]       view_tap_value,
    output logic [            23:0]       view_branch_value
);

  chan_cfg_t [NUM_CHANNELS-1:0] active_cfg;
  profile_t [PROFILES-1:0] profiles;
  probe_result_t probe;
  chan_cfg_t view;
  branch_t view_branch_entry;

  assign probe.done    = probe_done;
  assign probe.channel = probe_channel;
  assign probe.sum     = probe_sum;

  pg_apb_regs #(
      .COHERENT(COHERENT)
  ) u_apb_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .apb_psel                  (apb_psel),
      .apb_penable               (apb_penable),
      .apb_pwrite                (apb_pwrite),
      .apb_paddr                 (apb_paddr),
      .apb_pwdata                (apb_pwdata),
      .apb_prdata                (apb_prdata),
      .apb_pready                (apb_pready),
      .apb_pslverr               (apb_pslverr),
      .irq                       (irq),
      .regs_active_cfg           (active_cfg),
      .regs_profiles             (profiles),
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
      .monitor_regs_probe        (probe)
  );

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      view_enable[c]  = active_cfg[c].enable;
      view_symrate[c] = active_cfg[c].symrate_ksps;
      view_sps[c]     = active_cfg[c].sps;
    end
  end

  assign view = active_cfg[view_channel];
  assign view_profile = view.profile;
  assign view_detect_mask = view.detect_mask;
  assign view_ted_mask = view.ted_mask;
  assign view_ped_mask = view.ped_mask;
  assign view_fdd_pulse = view.fdd_pulse;
  assign view_monitor_pulse = view.monitor_pulse;
  assign view_phase_second_order = view.phase_second_order;
  assign view_bm_shift = view.bm_shift;
  assign view_freq_init = view.freq_init;
  assign view_gains = {
    view.gain_phase_int.track,
    view.gain_phase_int.acquire,
    view.gain_phase.track,
    view.gain_phase.acquire,
    view.gain_freq.track,
    view.gain_freq.acquire,
    view.gain_timing.track,
    view.gain_timing.acquire
  };
  assign view_lock_window = view.lock_window;
  assign view_reseed_windows = view.reseed_windows;
  assign view_refine_windows = view.refine_windows;
  assign view_floor_windows = view.floor_windows;
  assign view_loss_windows = view.loss_windows;
  assign view_ref_floor = view.ref_floor;
  assign view_thresholds = {
    view.false_high, view.phase_threshold, view.timing_threshold, view.freq_threshold
  };
  assign view_false_low = view.false_low;
  assign view_reseed_jump = view.reseed_jump;
  assign view_probe_enable = view.probe_enable;
  assign view_probe_select = view.probe_select;
  assign view_probe_length = view.probe_length;
  assign view_freq_steps = view.freq_steps;
  assign view_freq_step_shift = view.freq_step_shift;
  assign view_freq_length_shift = view.freq_length_shift;
  assign view_freq_step_length = view.freq_step_length;

  assign view_header = profiles[view_profile_index].header;
  assign view_tap_value = profiles[view_profile_index].taps[view_pulse][view_tap];
  assign view_branch_entry = profiles[view_profile_index].table_entries[view_state][view_branch];
  assign view_branch_value = {
    view_branch_entry.angle[3],
    view_branch_entry.angle[2],
    view_branch_entry.angle[1],
    view_branch_entry.angle[0],
    2'b00,
    view_branch_entry.symbol,
    view_branch_entry.start_state
  };

endmodule
