module pg_error_detectors_checker
  import pg_pkg::*;
#(
    parameter int unsigned QUEUE_FILL_MAX = 7,
    parameter int unsigned QUEUE_COUNT_W  = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     mf_bmu_valid,
    input job_t                     mf_bmu_job,
    input logic                     queue_push_valid,
    input logic                     vit_det_valid,
    input job_t                     vit_det_job,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input job_t                     queue_head_job,
    input logic                     det_loop_valid,
    input job_t                     det_loop_job,
    input logic                     det_loop_errors_valid
);

  // queue bounds
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(queue_push_valid && !vit_det_valid && (queue_count >= QUEUE_COUNT_W'(QUEUE_FILL_MAX))));

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(vit_det_valid && (queue_count == '0)));

  // the popped entry belongs to the arriving job
  queue_job_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    vit_det_valid |-> (queue_head_job.channel == vit_det_job.channel)
                      && (queue_head_job.index == vit_det_job.index));

  // one job per slot
  mf_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    mf_bmu_valid |=> !mf_bmu_valid ##1 !mf_bmu_valid ##1 !mf_bmu_valid);

  vit_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    vit_det_valid |=> !vit_det_valid ##1 !vit_det_valid ##1 !vit_det_valid);

  errors_valid_from_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_loop_valid
      |-> (det_loop_errors_valid == (det_loop_job.age >= JOB_AGE_W'(FIRST_ERROR_JOB))));

  // no job pushed twice
  // A descriptor names a job only within its context, and this unit sees a
  // context start only as the job 0 that follows it. Every other push must
  // therefore be the next job of its channel.
  job_t [NUM_CHANNELS-1:0] next_job;
  logic [NUM_CHANNELS-1:0] next_job_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_job_valid <= '0;
    end else if (mf_bmu_valid) begin
      next_job_valid[mf_bmu_job.channel] <= 1'b1;
    end
  end

  // The next descriptor is kept in flops, because a bench that drives the
  // inputs at the clock edge would find logic derived from them not yet
  // updated. The age stays saturated when the job number wraps.
  always_ff @(posedge clk) begin
    if (mf_bmu_valid) begin
      next_job[mf_bmu_job.channel].channel <= mf_bmu_job.channel;
      next_job[mf_bmu_job.channel].index   <= mf_bmu_job.index + 1'b1;
      next_job[mf_bmu_job.channel].age     <= (mf_bmu_job.age == '1) ? '1 : mf_bmu_job.age + 1'b1;
    end
  end

  push_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
    mf_bmu_valid |-> ((mf_bmu_job.index == '0) && (mf_bmu_job.age == '0))
                     || (next_job_valid[mf_bmu_job.channel]
                         && (mf_bmu_job == next_job[mf_bmu_job.channel])));

endmodule

bind pg_error_detectors pg_error_detectors_checker #(
    .QUEUE_FILL_MAX(QUEUE_FILL_MAX),
    .QUEUE_COUNT_W (QUEUE_COUNT_W)
) u_error_detectors_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mf_bmu_valid         (mf_bmu_valid),
    .mf_bmu_job           (mf_bmu_job),
    .queue_push_valid     (push_valid_s1),
    .vit_det_valid        (vit_det_valid),
    .vit_det_job          (vit_det_job),
    .queue_count          (queue_count),
    .queue_head_job       (head_entry.job),
    .det_loop_valid       (det_loop_valid),
    .det_loop_job         (det_loop_job),
    .det_loop_errors_valid(det_loop_errors_valid)
);
