module tb_scheduler
  import pg_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic       [  NUM_CHANNELS-1:0]                   enable,
    input  logic       [  NUM_CHANNELS-1:0][            15:0] symrate,
    input  logic       [  NUM_CHANNELS-1:0]                   hold,
    input  logic       [  NUM_CHANNELS-1:0]                   context_start,
    input  logic       [  NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] level,
    input  logic                                              done_valid,
    input  logic       [     CHANNEL_W-1:0]                   done_channel,
    input  logic       [EGRESS_QUEUE_W-1:0]                   egress_free,
    output logic                                              job_valid,
    output logic       [     CHANNEL_W-1:0]                   job_channel,
    output logic       [              31:0]                   job_index,
    output logic       [               5:0]                   job_age,
    output logic       [  NUM_CHANNELS-1:0][             1:0] in_flight,
    output job_index_t [  NUM_CHANNELS-1:0]                   job_index_count,
    output logic       [               5:0]                   in_flight_total
);

  chan_cfg_t [NUM_CHANNELS-1:0] active_cfg;
  job_t job;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      active_cfg[c]              = '0;
      active_cfg[c].enable       = enable[c];
      active_cfg[c].symrate_ksps = symrate[c];
      active_cfg[c].sps          = 16'h4000;
    end
  end

  pg_scheduler u_scheduler (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_active_cfg             (active_cfg),
      .regs_sched_hold             (hold),
      .regs_context_start          (context_start),
      .fifo_sched_level            (level),
      .loop_sched_done_valid       (done_valid),
      .loop_sched_done_channel     (done_channel),
      .egress_sched_free           (egress_free),
      .sched_front_job_valid       (job_valid),
      .sched_front_job             (job),
      .sched_regs_in_flight        (in_flight),
      .sched_regs_job_index        (job_index_count),
      .sched_egress_in_flight_total(in_flight_total)
  );

  assign job_channel = job.channel;
  assign job_index   = job.index;
  assign job_age     = job.age;

endmodule
