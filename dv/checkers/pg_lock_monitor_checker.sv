module pg_lock_monitor_checker
  import pg_pkg::*;
#(
    parameter int unsigned HOLDOFF_W = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          valid_s1,
    input logic                                          probe_running_s1,
    input logic                                          accumulate_s1,
    input logic        [   HOLDOFF_W-1:0]                holdoff_s1,
    input logic        [   HOLDOFF_W-1:0]                holdoff_next_s1,
    input logic                                          valid_s5,
    input logic                                          judge_s5,
    input lock_state_e                                   lock_state_s5,
    input lock_state_e                                   lock_state_next_s5,
    input logic                                          reseed_s5,
    input logic                                          false_lock_s5,
    input logic                                          lock_event_s5,
    input logic                                          loss_event_s5,
    input logic        [   HOLDOFF_W-1:0]                holdoff_s6,
    input logic        [NUM_CHANNELS-1:0]                loop_monitor_context_start,
    input logic        [NUM_CHANNELS-1:0]                commit_applied_r1,
    input logic        [NUM_CHANNELS-1:0]                probe_running,
    input logic        [NUM_CHANNELS-1:0][HOLDOFF_W-1:0] holdoff
);

  localparam logic [HOLDOFF_W-1:0] HOLDOFF_JOBS = HOLDOFF_W'(MONITOR_HOLDOFF_JOBS);

  // judgement
  state_changes_at_judged_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (lock_state_next_s5 != lock_state_s5)) |-> judge_s5);

  events_at_judged_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && (reseed_s5 || lock_event_s5 || loss_event_s5)) |-> judge_s5);

  reseed_only_on_false_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && reseed_s5) |-> (false_lock_s5 && (lock_state_s5 != LOCK_FREQ_ACQ)));

  frequency_acquisition_lasts_one_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && judge_s5 && (lock_state_s5 == LOCK_FREQ_ACQ))
      |-> (lock_state_next_s5 == LOCK_FREQ_FINE));

  // hold-off
  holdoff_after_reseed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && reseed_s5) |=> (holdoff_s6 == HOLDOFF_JOBS));

  no_window_update_while_held_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s1 && accumulate_s1) |-> (holdoff_s1 == '0));

  // probe
  probe_freezes_monitor :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s1 && probe_running_s1) |-> (!accumulate_s1 && (holdoff_next_s1 == holdoff_s1)));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    holdoff_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) holdoff[c] <= HOLDOFF_JOBS);

    context_start_ends_probe :
    assert property (@(posedge clk) disable iff (!rst_n)
      (loop_monitor_context_start[c] && !commit_applied_r1[c]) |=> !probe_running[c]);
  end

endmodule

bind pg_lock_monitor pg_lock_monitor_checker #(
    .HOLDOFF_W(HOLDOFF_W)
) u_lock_monitor_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .valid_s1                  (valid_s1),
    .probe_running_s1          (probe_running_s1),
    .accumulate_s1             (accumulate_s1),
    .holdoff_s1                (holdoff_s1),
    .holdoff_next_s1           (holdoff_next_s1),
    .valid_s5                  (valid_s5),
    .judge_s5                  (judge_s5),
    .lock_state_s5             (lock_state_s5),
    .lock_state_next_s5        (lock_state_next_s5),
    .reseed_s5                 (reseed_s5),
    .false_lock_s5             (false_lock_s5),
    .lock_event_s5             (lock_event_s5),
    .loss_event_s5             (loss_event_s5),
    .holdoff_s6                (holdoff_s6),
    .loop_monitor_context_start(loop_monitor_context_start),
    .commit_applied_r1         (commit_applied_r1),
    .probe_running             (probe_running),
    .holdoff                   (holdoff)
);
