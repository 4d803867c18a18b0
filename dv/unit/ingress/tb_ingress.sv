module tb_ingress
  import pg_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    output logic                                                     reset_sync_n,
    input  logic                                                     s_axis_tvalid,
    output logic                                                     s_axis_tready,
    input  logic           [                 31:0]                   s_axis_tdata,
    input  logic           [        CHANNEL_W-1:0]                   s_axis_tid,
    input  logic           [     NUM_CHANNELS-1:0]                   regs_ingress_accept,
    input  logic           [     NUM_CHANNELS-1:0]                   regs_ingress_flush,
    output logic           [     NUM_CHANNELS-1:0]                   ingress_regs_drop,
    input  logic                                                     front_fifo_read_valid,
    input  fifo_read_req_t                                           front_fifo_read_request,
    output logic                                                     fifo_front_data_valid,
    output sample_t        [FIFO_READ_SAMPLES-1:0]                   fifo_front_data,
    output logic           [     NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_sched_level,
    output logic           [     NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level,
    output logic           [                  4:0]                   queue_count
);

  pg_reset_sync u_reset_sync (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_sync_n      (reset_sync_n),
      .reset_port_ready(s_axis_tready)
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

  assign queue_count = u_ingress.u_write_queue.queue_count;

endmodule
