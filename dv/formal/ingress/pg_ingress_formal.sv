module pg_ingress_formal
  import pg_pkg::*;
(
    input logic                              clk,
    input logic                              s_axis_tvalid,
    input logic           [            31:0] s_axis_tdata,
    input logic           [   CHANNEL_W-1:0] s_axis_tid,
    input logic           [NUM_CHANNELS-1:0] accept,
    input logic           [NUM_CHANNELS-1:0] flush,
    input logic                              read_valid,
    input fifo_read_req_t                    read_request
);

  // reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  logic [NUM_CHANNELS-1:0] drop;
  logic data_valid;
  sample_t [FIFO_READ_SAMPLES-1:0] data;
  logic [NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] sched_level;
  logic [NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] regs_level;

  pg_ingress u_ingress (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tdata           (s_axis_tdata),
      .s_axis_tid             (s_axis_tid),
      .regs_ingress_accept    (accept),
      .regs_ingress_flush     (flush),
      .ingress_regs_drop      (drop),
      .front_fifo_read_valid  (read_valid),
      .front_fifo_read_request(read_request),
      .fifo_front_data_valid  (data_valid),
      .fifo_front_data        (data),
      .fifo_sched_level       (sched_level),
      .fifo_regs_level        (regs_level)
  );

endmodule
