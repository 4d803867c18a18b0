module pg_ingress
  import pg_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned QUEUE_WORDS = WRITE_QUEUE_WORDS
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     s_axis_tvalid,
    input  logic           [                 31:0]                   s_axis_tdata,
    input  logic           [        CHANNEL_W-1:0]                   s_axis_tid,
    input  logic           [         CHANNELS-1:0]                   regs_ingress_accept,
    input  logic           [         CHANNELS-1:0]                   regs_ingress_flush,
    output logic           [         CHANNELS-1:0]                   ingress_regs_drop,
    input  logic                                                     front_fifo_read_valid,
    input  fifo_read_req_t                                           front_fifo_read_request,
    output logic                                                     fifo_front_data_valid,
    output sample_t        [FIFO_READ_SAMPLES-1:0]                   fifo_front_data,
    output logic           [         CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_sched_level,
    output logic           [         CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level
);

  localparam int unsigned HEAD_W = $clog2(FIFO_SAMPLES);
  localparam int unsigned WORD_ADDR_W = $clog2(FIFO_WORDS);
  localparam int unsigned OFFSET_W = $clog2(WORD_SAMPLES);
  localparam int unsigned WORD_W = WORD_SAMPLES * $bits(sample_t);
  localparam int unsigned CHANNEL_INDEX_W = $clog2(CHANNELS);

  typedef logic [FIFO_COUNT_W-1:0] level_t;
  typedef logic [CHANNEL_INDEX_W-1:0] channel_index_t;

  // per-channel state
  logic [CHANNELS-1:0][HEAD_W-1:0] channel_head;
  level_t [CHANNELS-1:0] channel_macro_level;
  level_t [CHANNELS-1:0] channel_held_level;
  logic [CHANNELS-1:0][OFFSET_W-1:0] channel_stage_fill;
  logic [CHANNELS-1:0][WORD_ADDR_W-1:0] channel_push_word;
  sample_t [CHANNELS-1:0][WORD_SAMPLES-2:0] channel_stage_samples;

  // input register
  logic beat_valid_s1;
  channel_t beat_channel_s1;
  channel_index_t beat_index_s1;
  sample_t beat_sample_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= s_axis_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid) begin
      beat_channel_s1 <= s_axis_tid;
      beat_sample_s1  <= s_axis_tdata;
    end
  end

  // a build with fewer channels than the channel field keeps only its low bits
  assign beat_index_s1 = beat_channel_s1[CHANNEL_INDEX_W-1:0];

  // admission
  logic beat_accept_s1;
  logic beat_drop_s1;
  logic beat_word_complete_s1;
  logic staging_queue_push;
  logic [WORD_W-1:0] staging_queue_data;

  // a beat that meets the flush of its channel is dropped and counted, because the flush
  // clears the staging slot and level it would be stored in
  assign beat_accept_s1 = beat_valid_s1 && regs_ingress_accept[beat_index_s1] &&
      !regs_ingress_flush[beat_index_s1] &&
      (channel_held_level[beat_index_s1] < level_t'(FIFO_SAMPLES));
  assign beat_drop_s1 = beat_valid_s1 && !beat_accept_s1;
  assign beat_word_complete_s1 = beat_accept_s1 &&
      (channel_stage_fill[beat_index_s1] == OFFSET_W'(WORD_SAMPLES - 1));
  assign staging_queue_push = beat_word_complete_s1;
  assign staging_queue_data = {beat_sample_s1, channel_stage_samples[beat_index_s1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_regs_drop <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        ingress_regs_drop[channel] <= beat_drop_s1 && (beat_index_s1 == channel_index_t'(channel));
      end
    end
  end

  // staging words
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_stage
    for (genvar slot = 0; slot < WORD_SAMPLES - 1; slot++) begin : g_slot
      always_ff @(posedge clk) begin
        if (beat_accept_s1 && (beat_index_s1 == channel_index_t'(channel)) &&
            (channel_stage_fill[channel] == OFFSET_W'(slot))) begin
          channel_stage_samples[channel][slot] <= beat_sample_s1;
        end
      end
    end
  end

  // write queue
  logic queue_head_valid;
  logic queue_head_live;
  channel_t queue_head_channel;
  logic [WORD_ADDR_W-1:0] queue_head_word;
  logic [WORD_W-1:0] queue_head_data;
  logic queue_pop;
  logic queue_fifo_write_valid;
  logic [1:0] fifo_queue_bank_busy;
  logic fifo_queue_write_ready;
  logic queue_write_done;

  pg_ingress_write_queue #(
      .CHANNELS   (CHANNELS),
      .QUEUE_WORDS(QUEUE_WORDS)
  ) u_write_queue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .staging_queue_push   (staging_queue_push),
      .staging_queue_channel(beat_channel_s1),
      .staging_queue_word   (channel_push_word[beat_index_s1]),
      .staging_queue_data   (staging_queue_data),
      .regs_ingress_flush   (regs_ingress_flush),
      .queue_pop            (queue_pop),
      .queue_head_valid     (queue_head_valid),
      .queue_head_live      (queue_head_live),
      .queue_head_channel   (queue_head_channel),
      .queue_head_word      (queue_head_word),
      .queue_head_data      (queue_head_data)
  );

  assign queue_fifo_write_valid = queue_head_valid && queue_head_live;
  assign fifo_queue_write_ready = !fifo_queue_bank_busy[queue_head_word[0]];
  assign queue_write_done = queue_fifo_write_valid && fifo_queue_write_ready;
  assign queue_pop = queue_write_done || (queue_head_valid && !queue_head_live);

  // read request
  channel_t read_channel;
  channel_index_t read_index;
  level_t read_count;
  logic [HEAD_W-1:0] read_head;
  logic [FIFO_COUNT_W:0] read_reach;
  logic [1:0] read_words;

  assign read_channel = front_fifo_read_request.channel;
  assign read_index = read_channel[CHANNEL_INDEX_W-1:0];
  assign read_count = front_fifo_read_request.count;
  assign read_head = channel_head[read_index];
  assign read_reach = (FIFO_COUNT_W + 1)'(read_head[OFFSET_W-1:0]) +
      (FIFO_COUNT_W + 1)'(channel_macro_level[read_index]);
  assign read_words = (read_reach >= (FIFO_COUNT_W + 1)'(3 * WORD_SAMPLES)) ? 2'd3 :
      2'(read_reach >> OFFSET_W);

  // fifo_front_data_valid follows front_fifo_read_valid by exactly four cycles
  pg_sample_fifo #(
      .CHANNELS(CHANNELS)
  ) u_sample_fifo (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ingress_fifo_read_valid  (front_fifo_read_valid),
      .ingress_fifo_read_channel(read_channel),
      .ingress_fifo_read_head   (read_head),
      .ingress_fifo_read_words  (read_words),
      .queue_fifo_write_valid   (queue_fifo_write_valid),
      .queue_fifo_write_channel (queue_head_channel),
      .queue_fifo_write_word    (queue_head_word),
      .queue_fifo_write_data    (queue_head_data),
      .fifo_queue_bank_busy     (fifo_queue_bank_busy),
      .fifo_front_data_valid    (fifo_front_data_valid),
      .fifo_front_data          (fifo_front_data)
  );

  // level and pointer update
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic   sample_here;
    logic   push_here;
    logic   write_here;
    level_t consumed;

    assign sample_here = beat_accept_s1 && (beat_index_s1 == channel_index_t'(channel));
    assign push_here = beat_word_complete_s1 && (beat_index_s1 == channel_index_t'(channel));
    assign write_here = queue_write_done &&
        (queue_head_channel[CHANNEL_INDEX_W-1:0] == channel_index_t'(channel));
    assign consumed = (front_fifo_read_valid && (read_index == channel_index_t'(channel))) ?
        read_count : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        channel_head[channel] <= '0;
        channel_macro_level[channel] <= '0;
        channel_held_level[channel] <= '0;
        channel_stage_fill[channel] <= '0;
        channel_push_word[channel] <= '0;
      end else if (regs_ingress_flush[channel]) begin
        channel_head[channel] <= '0;
        channel_macro_level[channel] <= '0;
        channel_held_level[channel] <= '0;
        channel_stage_fill[channel] <= '0;
        channel_push_word[channel] <= '0;
      end else begin
        channel_head[channel] <= channel_head[channel] + HEAD_W'(consumed);
        channel_macro_level[channel] <= channel_macro_level[channel] +
            (write_here ? level_t'(WORD_SAMPLES) : '0) - consumed;
        channel_held_level[channel] <= channel_held_level[channel] + level_t'(sample_here) -
            consumed;
        if (sample_here) begin
          channel_stage_fill[channel] <= channel_stage_fill[channel] + OFFSET_W'(1);
        end
        if (push_here) begin
          channel_push_word[channel] <= channel_push_word[channel] + WORD_ADDR_W'(1);
        end
      end
    end
  end

  assign fifo_sched_level = channel_macro_level;
  assign fifo_regs_level  = channel_held_level;

endmodule
