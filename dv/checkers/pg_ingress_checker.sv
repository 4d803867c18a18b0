module pg_ingress_checker
  import pg_pkg::*;
#(
    localparam int unsigned HEAD_W = $clog2(FIFO_SAMPLES),
    localparam int unsigned WORD_ADDR_W = $clog2(FIFO_WORDS),
    localparam int unsigned QUEUE_COUNT_W = $clog2(WRITE_QUEUE_WORDS + 1)
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 s_axis_tready,
    input logic           [ NUM_CHANNELS-1:0]                   regs_ingress_flush,
    input logic                                                 front_fifo_read_valid,
    input fifo_read_req_t                                       front_fifo_read_request,
    input logic           [ NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_sched_level,
    input logic           [ NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level,
    input logic           [ NUM_CHANNELS-1:0][      HEAD_W-1:0] channel_head,
    input logic                                                 staging_queue_push,
    input logic           [QUEUE_COUNT_W-1:0]                   queue_count,
    input logic                                                 queue_write_done,
    input channel_t                                             queue_head_channel,
    input logic           [  WORD_ADDR_W-1:0]                   queue_head_word
);

  localparam int unsigned READ_PIPELINE_CYCLES = 4;

  // read history for spacing and flush checks
  logic [2:0] cycles_since_read;
  logic [READ_PIPELINE_CYCLES-1:0] read_history_valid;
  channel_t [READ_PIPELINE_CYCLES-1:0] read_history_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_read  <= 3'(SLOT_CYCLES);
      read_history_valid <= '0;
    end else begin
      if (front_fifo_read_valid) begin
        cycles_since_read <= 3'd1;
      end else if (cycles_since_read < 3'(SLOT_CYCLES)) begin
        cycles_since_read <= cycles_since_read + 3'd1;
      end
      read_history_valid <= {read_history_valid[READ_PIPELINE_CYCLES-2:0], front_fifo_read_valid};
    end
  end

  always_ff @(posedge clk) begin
    read_history_channel <= {
      read_history_channel[READ_PIPELINE_CYCLES-2:0], front_fifo_read_request.channel
    };
  end

  logic [HEAD_W-1:0] expected_write_sample;
  logic [WORD_ADDR_W-1:0] expected_write_word;

  assign expected_write_sample = channel_head[queue_head_channel] +
      HEAD_W'(fifo_sched_level[queue_head_channel]);
  assign expected_write_word = WORD_ADDR_W'(expected_write_sample >> (HEAD_W - WORD_ADDR_W));

  /* verilator lint_off SYNCASYNCNET */
  tready_follows_reset :
  assert property (@(posedge clk) s_axis_tready == rst_n);
  /* verilator lint_on SYNCASYNCNET */

  write_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      staging_queue_push |-> queue_count < QUEUE_COUNT_W'(WRITE_QUEUE_WORDS));

  read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_fifo_read_valid |-> cycles_since_read >= 3'(SLOT_CYCLES));

  read_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_fifo_read_valid |-> front_fifo_read_request.count <= FIFO_COUNT_W'(JOB_MAX_SAMPLES));

  read_within_macro_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_fifo_read_valid |->
      front_fifo_read_request.count <= fifo_sched_level[front_fifo_read_request.channel]);

  // words of one channel reach the macro in order, at the tail of the partition
  write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_write_done && !regs_ingress_flush[queue_head_channel] |->
      queue_head_word == expected_write_word);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    logic read_in_flight;

    assign read_in_flight = |(read_history_valid &
        {read_history_channel[3] == channel_t'(channel),
         read_history_channel[2] == channel_t'(channel),
         read_history_channel[1] == channel_t'(channel),
         read_history_channel[0] == channel_t'(channel)});

    held_level_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_regs_level[channel] <= FIFO_COUNT_W'(FIFO_SAMPLES));

    macro_level_within_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_sched_level[channel] <= fifo_regs_level[channel]);

    macro_level_whole_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        3'(channel_head[channel] + HEAD_W'(fifo_sched_level[channel])) == 3'd0);

    flush_without_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_ingress_flush[channel] |->
        !read_in_flight &&
        !(front_fifo_read_valid && front_fifo_read_request.channel == channel_t'(channel)));
  end

endmodule

bind pg_ingress pg_ingress_checker u_ingress_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axis_tready          (s_axis_tready),
    .regs_ingress_flush     (regs_ingress_flush),
    .front_fifo_read_valid  (front_fifo_read_valid),
    .front_fifo_read_request(front_fifo_read_request),
    .fifo_sched_level       (fifo_sched_level),
    .fifo_regs_level        (fifo_regs_level),
    .channel_head           (channel_head),
    .staging_queue_push     (staging_queue_push),
    .queue_count            (u_write_queue.queue_count),
    .queue_write_done       (queue_write_done),
    .queue_head_channel     (queue_head_channel),
    .queue_head_word        (queue_head_word)
);
