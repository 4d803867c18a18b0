/* verilator lint_off SYNCASYNCNET */
module pg_mf_bank_tb
  import pg_pkg::*;
(
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic [                   31:0]                                     tb_fill,
    input  logic [       NUM_CHANNELS-1:0][PROFILE_W-1:0]                      tb_profile,
    input  logic [       NUM_CHANNELS-1:0][   PULSES-1:0]                      tb_detect_mask,
    input  logic [       NUM_CHANNELS-1:0][   PULSES-1:0]                      tb_ted_mask,
    input  logic [       NUM_CHANNELS-1:0][   PULSES-1:0]                      tb_ped_mask,
    input  logic [       NUM_CHANNELS-1:0][  PULSE_W-1:0]                      tb_fdd_pulse,
    input  logic [       NUM_CHANNELS-1:0][  PULSE_W-1:0]                      tb_monitor_pulse,
    input  logic [           PROFILES-1:0][   PULSES-1:0][TAPS-1:0][TAP_W-1:0] tb_taps,
    input  logic                                                               front_mf_valid,
    input  logic [          CHANNEL_W-1:0]                                     front_mf_channel,
    input  logic [        JOB_INDEX_W-1:0]                                     front_mf_index,
    input  logic [          JOB_AGE_W-1:0]                                     front_mf_age,
    input  logic [     FARROW_OUTPUTS-1:0][         31:0]                      front_mf_samples,
    output logic                                                               mf_bmu_valid,
    output logic [          CHANNEL_W-1:0]                                     mf_bmu_channel,
    output logic [        JOB_INDEX_W-1:0]                                     mf_bmu_index,
    output logic [          JOB_AGE_W-1:0]                                     mf_bmu_age,
    output logic [$bits(mf_outputs_t)-1:0]                                     mf_bmu_fresh,
    output logic [$bits(mf_outputs_t)-1:0]                                     mf_bmu_prev
);

  localparam int unsigned CFG_WORDS = $bits(chan_cfg_t) / 32 + 1;
  localparam int unsigned PROFILE_WORDS_FILL = $bits(profile_t) / 32 + 1;

  chan_cfg_t [NUM_CHANNELS-1:0] regs_active_cfg;
  profile_t [PROFILES-1:0] regs_profiles;
  job_t front_mf_job;
  job_t mf_bmu_job;
  mf_outputs_t fresh;
  mf_outputs_t prev;

  // unused fields carry a fill pattern so that nothing depends on them
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      regs_active_cfg[c]               = chan_cfg_t'({CFG_WORDS{tb_fill}});
      regs_active_cfg[c].profile       = tb_profile[c];
      regs_active_cfg[c].detect_mask   = tb_detect_mask[c];
      regs_active_cfg[c].ted_mask      = tb_ted_mask[c];
      regs_active_cfg[c].ped_mask      = tb_ped_mask[c];
      regs_active_cfg[c].fdd_pulse     = tb_fdd_pulse[c];
      regs_active_cfg[c].monitor_pulse = tb_monitor_pulse[c];
    end
    for (int p = 0; p < PROFILES; p++) begin
      regs_profiles[p]      = profile_t'({PROFILE_WORDS_FILL{~tb_fill}});
      regs_profiles[p].taps = tb_taps[p];
    end
  end

  assign front_mf_job.channel = front_mf_channel;
  assign front_mf_job.index   = front_mf_index;
  assign front_mf_job.age     = front_mf_age;

  pg_mf_bank u_mf_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_active_cfg (regs_active_cfg),
      .regs_profiles   (regs_profiles),
      .front_mf_valid  (front_mf_valid),
      .front_mf_job    (front_mf_job),
      .front_mf_samples(front_mf_samples),
      .mf_bmu_valid    (mf_bmu_valid),
      .mf_bmu_job      (mf_bmu_job),
      .mf_bmu_fresh    (fresh),
      .mf_bmu_prev     (prev)
  );

  assign mf_bmu_channel = mf_bmu_job.channel;
  assign mf_bmu_index   = mf_bmu_job.index;
  assign mf_bmu_age     = mf_bmu_job.age;
  assign mf_bmu_fresh   = fresh;
  assign mf_bmu_prev    = prev;

endmodule
