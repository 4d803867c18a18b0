module pg_softreset_checker
  import pg_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                s_axis_tvalid,
    input logic           [   CHANNEL_W-1:0]                   s_axis_tid,
    input logic           [NUM_CHANNELS-1:0]                   regs_ingress_accept,
    input logic           [NUM_CHANNELS-1:0]                   regs_ingress_flush,
    input logic           [NUM_CHANNELS-1:0]                   ingress_regs_drop,
    input logic                                                front_fifo_read_valid,
    input fifo_read_req_t                                      front_fifo_read_request,
    input logic           [NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level
);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    logic beat_here;
    logic [FIFO_COUNT_W-1:0] consumed;
    logic [FIFO_COUNT_W-1:0] level_with_beat;
    logic [FIFO_COUNT_W-1:0] level_with_beat_q;

    assign beat_here = s_axis_tvalid && rst_n && (s_axis_tid == CHANNEL_W'(channel));
    assign consumed = (front_fifo_read_valid &&
        (front_fifo_read_request.channel == channel_t'(channel))) ?
        front_fifo_read_request.count : '0;
    assign level_with_beat = fifo_regs_level[channel] + FIFO_COUNT_W'(1) - consumed;

    always_ff @(posedge clk) begin
      level_with_beat_q <= level_with_beat;
    end

    // every beat is either stored or counted
    beat_stored_or_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_here ##1 1'b1 |=>
        ingress_regs_drop[channel] || (fifo_regs_level[channel] == level_with_beat_q));

    // boundary at the flush
    beat_before_flush_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_here ##1 regs_ingress_flush[channel] |=> ingress_regs_drop[channel]);

    beat_with_flush_stored :
    assert property (@(posedge clk) disable iff (!rst_n)
        (beat_here && regs_ingress_flush[channel]) ##1
        (regs_ingress_accept[channel] && !regs_ingress_flush[channel]) |=>
        !ingress_regs_drop[channel]);
  end

endmodule

bind pg_ingress pg_softreset_checker u_softreset_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axis_tvalid          (s_axis_tvalid),
    .s_axis_tid             (s_axis_tid),
    .regs_ingress_accept    (regs_ingress_accept),
    .regs_ingress_flush     (regs_ingress_flush),
    .ingress_regs_drop      (ingress_regs_drop),
    .front_fifo_read_valid  (front_fifo_read_valid),
    .front_fifo_read_request(front_fifo_read_request),
    .fifo_regs_level        (fifo_regs_level)
);
