module pg_loop_filters_checker
  import pg_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic          [NUM_CHANNELS-1:0]      regs_commit_applied,
    input logic          [NUM_CHANNELS-1:0]      context_start,
    input logic                                  det_loop_valid,
    input job_t                                  det_loop_job,
    input logic                                  loop_sched_done_valid,
    input channel_t                              loop_sched_done_channel,
    input logic          [NUM_CHANNELS-1:0]      monitor_regs_lock,
    input logic          [NUM_CHANNELS-1:0]      monitor_regs_loss,
    input logic          [NUM_CHANNELS-1:0]      monitor_regs_false_lock,
    input logic          [NUM_CHANNELS-1:0][1:0] monitor_regs_lock_state,
    input logic          [NUM_CHANNELS-1:0]      monitor_regs_probe_running,
    input probe_result_t                         monitor_regs_probe
);

  localparam int unsigned WRITE_BACK_CYCLES = 32;

  // jobs of each channel between entry and write-back
  logic [NUM_CHANNELS-1:0] in_pipeline;
  logic [NUM_CHANNELS-1:0][5:0] pipeline_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pipeline  <= '0;
      pipeline_age <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (det_loop_valid && (det_loop_job.channel == channel_t'(c))) begin
          in_pipeline[c]  <= 1'b1;
          pipeline_age[c] <= '0;
        end else if (loop_sched_done_valid && (loop_sched_done_channel == channel_t'(c))) begin
          in_pipeline[c] <= 1'b0;
        end else if (in_pipeline[c]) begin
          pipeline_age[c] <= pipeline_age[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    // per-channel state is written back before the next job of the channel
    single_job_in_pipeline :
    assert property (@(posedge clk) disable iff (!rst_n)
      (det_loop_valid && (det_loop_job.channel == channel_t'(c))) |-> !in_pipeline[c]);

    write_back_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_pipeline[c] |-> (pipeline_age[c] < 6'(WRITE_BACK_CYCLES)));

    done_matches_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      (loop_sched_done_valid && (loop_sched_done_channel == channel_t'(c))) |-> in_pipeline[c]);

    commit_while_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_commit_applied[c] || context_start[c])
        |-> (!in_pipeline[c]
             || (loop_sched_done_valid && (loop_sched_done_channel == channel_t'(c)))));

    lock_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) monitor_regs_lock_state[c] != 2'd3);

    lock_from_sync_acquisition :
    assert property (@(posedge clk) disable iff (!rst_n) monitor_regs_lock[c] |-> ($past(
        monitor_regs_lock_state[c]
    ) == 2'(LOCK_SYNC_ACQ)));

    loss_from_tracking :
    assert property (@(posedge clk) disable iff (!rst_n) monitor_regs_loss[c] |-> ($past(
        monitor_regs_lock_state[c]
    ) == 2'(LOCK_TRACK)));

    false_lock_not_acquiring_frequency :
    assert property (@(posedge clk) disable iff (!rst_n) monitor_regs_false_lock[c] |-> ($past(
        monitor_regs_lock_state[c]
    ) != 2'(LOCK_FREQ_ACQ)));

    no_events_while_probing :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        monitor_regs_probe_running[c]
    ) |-> !(monitor_regs_lock[c] || monitor_regs_loss[c] || monitor_regs_false_lock[c]));
  end

  logic [NUM_CHANNELS-1:0] probe_running_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_running_r1 <= '0;
    end else begin
      probe_running_r1 <= monitor_regs_probe_running;
    end
  end

  probe_done_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    monitor_regs_probe.done |-> (probe_running_r1[monitor_regs_probe.channel]
                                 && !monitor_regs_probe_running[monitor_regs_probe.channel]));

  loss_not_with_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    (monitor_regs_lock & monitor_regs_loss) == '0);

endmodule

bind pg_loop_filters pg_loop_filters_checker u_loop_filters_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .regs_commit_applied       (regs_commit_applied),
    .context_start             (context_start),
    .det_loop_valid            (det_loop_valid),
    .det_loop_job              (det_loop_job),
    .loop_sched_done_valid     (loop_sched_done_valid),
    .loop_sched_done_channel   (loop_sched_done_channel),
    .monitor_regs_lock         (monitor_regs_lock),
    .monitor_regs_loss         (monitor_regs_loss),
    .monitor_regs_false_lock   (monitor_regs_false_lock),
    .monitor_regs_lock_state   (monitor_regs_lock_state),
    .monitor_regs_probe_running(monitor_regs_probe_running),
    .monitor_regs_probe        (monitor_regs_probe)
);
