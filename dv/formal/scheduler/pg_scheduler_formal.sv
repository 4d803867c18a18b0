module pg_scheduler_formal
  import pg_pkg::*;
(
    input logic                                            clk,
    input logic     [               3:0][   SYMRATE_W-1:0] symrate,
    input logic     [               3:0]                   enable,
    input logic     [               3:0]                   hold,
    input logic     [               3:0]                   context_start,
    input logic     [               3:0][FIFO_COUNT_W-1:0] level,
    input logic                                            done_valid,
    input channel_t                                        done_channel,
    input logic     [EGRESS_QUEUE_W-1:0]                   egress_free
);

  localparam int unsigned FORMAL_CHANNELS = 4;

  logic rst_n;
  logic started = 1'b0;
  chan_cfg_t [FORMAL_CHANNELS-1:0] active_cfg;
  logic job_valid;
  job_t job;
  logic [FORMAL_CHANNELS-1:0][1:0] in_flight;
  job_index_t [FORMAL_CHANNELS-1:0] job_index;
  logic [5:0] in_flight_total;
  logic [FORMAL_CHANNELS-1:0][2:0] hold_cycles;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  always_comb begin
    for (int c = 0; c < FORMAL_CHANNELS; c++) begin
      active_cfg[c]              = '0;
      active_cfg[c].enable       = enable[c];
      active_cfg[c].symrate_ksps = symrate[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < FORMAL_CHANNELS; c++) begin
      if (!rst_n || !hold[c]) begin
        hold_cycles[c] <= '0;
      end else if (hold_cycles[c] != 3'd4) begin
        hold_cycles[c] <= hold_cycles[c] + 1'b1;
      end
    end
  end

  // environment: write-backs only for channels with jobs in flight, and a
  // context start only on an idle channel held for a full slot, as the
  // register file does
  always_comb begin
    assume (!done_valid || (int'(done_channel) < FORMAL_CHANNELS));
    if (done_valid && (int'(done_channel) < FORMAL_CHANNELS)) begin
      assume (in_flight[done_channel[1:0]] != '0);
    end
    for (int c = 0; c < FORMAL_CHANNELS; c++) begin
      if (context_start[c]) begin
        assume ((in_flight[c] == '0) && hold[c] && (hold_cycles[c] == 3'd4));
      end
    end
  end

  pg_scheduler #(
      .NUM_CHANNELS(FORMAL_CHANNELS)
  ) u_scheduler (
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
      .sched_regs_job_index        (job_index),
      .sched_egress_in_flight_total(in_flight_total)
  );

endmodule
