module pg_front_end_harness
  import pg_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [     NUM_CHANNELS-1:0][     SPS_W-1:0] cfg_sps,
    input  logic [     NUM_CHANNELS-1:0][   PHASE_W-1:0] cfg_freq_init,
    input  logic [                 31:0]                 cfg_other,
    input  logic                                         job_valid,
    input  logic [        CHANNEL_W-1:0]                 job_channel,
    input  logic [      JOB_INDEX_W-1:0]                 job_index,
    input  logic [        JOB_AGE_W-1:0]                 job_age,
    output logic                                         read_valid,
    output logic [        CHANNEL_W-1:0]                 read_channel,
    output logic [     FIFO_COUNT_W-1:0]                 read_count,
    input  logic                                         data_valid,
    input  logic [FIFO_READ_SAMPLES-1:0][2*SAMPLE_W-1:0] data_samples,
    input  logic [   TIMING_DELTA_W-1:0]                 apply_delta,
    input  logic [          PHASE_W-1:0]                 apply_freq,
    input  logic [          PHASE_W-1:0]                 apply_phase,
    output logic                                         mf_valid,
    output logic [        CHANNEL_W-1:0]                 mf_channel,
    output logic [      JOB_INDEX_W-1:0]                 mf_index,
    output logic [        JOB_AGE_W-1:0]                 mf_age,
    output logic [   FARROW_OUTPUTS-1:0][2*SAMPLE_W-1:0] mf_samples,
    output logic [     NUM_CHANNELS-1:0]                 slip,
    input  logic [        CHANNEL_W-1:0]                 probe_channel,
    output logic [          PHASE_W-1:0]                 probe_phase
);

  chan_cfg_t [NUM_CHANNELS-1:0] regs_active_cfg;
  job_t sched_front_job;
  fifo_read_req_t front_fifo_read_request;
  loop_apply_t loop_front_apply;
  job_t front_mf_job;
  sample_t [FARROW_OUTPUTS-1:0] front_mf_samples;

  // unused configuration fields carry a pattern from the testbench
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      regs_active_cfg[channel] = $bits(chan_cfg_t)'({($bits(chan_cfg_t) / 32 + 1) {cfg_other}});
      regs_active_cfg[channel].sps = cfg_sps[channel];
      regs_active_cfg[channel].freq_init = cfg_freq_init[channel];
    end
  end

  assign sched_front_job.channel = job_channel;
  assign sched_front_job.index = job_index;
  assign sched_front_job.age = job_age;
  assign read_channel = front_fifo_read_request.channel;
  assign read_count = front_fifo_read_request.count;
  assign loop_front_apply.timing_delta = apply_delta;
  assign loop_front_apply.freq = apply_freq;
  assign loop_front_apply.phase = apply_phase;
  assign mf_channel = front_mf_job.channel;
  assign mf_index = front_mf_job.index;
  assign mf_age = front_mf_job.age;
  assign mf_samples = front_mf_samples;
  assign probe_phase = u_front_end.channel_phase[probe_channel];

  pg_front_end u_front_end (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_active_cfg        (regs_active_cfg),
      .sched_front_job_valid  (job_valid),
      .sched_front_job        (sched_front_job),
      .front_fifo_read_valid  (read_valid),
      .front_fifo_read_request(front_fifo_read_request),
      .fifo_front_data_valid  (data_valid),
      .fifo_front_data        (data_samples),
      .loop_front_apply       (loop_front_apply),
      .front_mf_valid         (mf_valid),
      .front_mf_job           (front_mf_job),
      .front_mf_samples       (front_mf_samples),
      .front_regs_slip        (slip)
  );

endmodule
