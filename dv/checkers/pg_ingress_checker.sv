// verilator lint_off SYNCASYNCNET
// front-end and register-file contracts are assumed in formal runs and checked in simulation
`ifdef FORMAL
`define PG_INGRESS_CHECK(name, expr) \
  always_ff @(posedge clk) begin \
    if (rst_n) name: assert (expr); \
  end
`define PG_INGRESS_INPUT(name, expr) \
  always_ff @(posedge clk) begin \
    if (rst_n) name: assume (expr); \
  end
`else
`define PG_INGRESS_CHECK(name, expr) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (expr));
`define PG_INGRESS_INPUT(name, expr) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (expr));
`endif

module pg_ingress_checker
  import pg_pkg::*;
#(
    localparam int unsigned HEAD_W = $clog2(FIFO_SAMPLES),
    localparam int unsigned WORD_ADDR_W = $clog2(FIFO_WORDS),
    localparam int unsigned OFFSET_W = $clog2(WORD_SAMPLES),
    localparam int unsigned WORD_W = WORD_SAMPLES * $bits(sample_t),
    localparam int unsigned QUEUE_COUNT_W = $clog2(WRITE_QUEUE_WORDS + 1),
    localparam int unsigned POINTER_W = $clog2(WRITE_QUEUE_WORDS),
    localparam int unsigned TAG_W = CHANNEL_W + WORD_ADDR_W
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic           [     NUM_CHANNELS-1:0]                   regs_ingress_flush,
    input logic                                                     front_fifo_read_valid,
    input fifo_read_req_t                                           front_fifo_read_request,
    input logic           [     NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_sched_level,
    input logic           [     NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level,
    input logic           [     NUM_CHANNELS-1:0][      HEAD_W-1:0] channel_head,
    input logic           [     NUM_CHANNELS-1:0][    OFFSET_W-1:0] channel_stage_fill,
    input logic                                                     staging_queue_push,
    input channel_t                                                 staging_queue_channel,
    input logic           [      WORD_ADDR_W-1:0]                   staging_queue_word,
    input logic           [           WORD_W-1:0]                   staging_queue_data,
    input logic                                                     queue_pop,
    input logic                                                     queue_head_valid,
    input logic                                                     queue_head_live,
    input logic                                                     queue_write_done,
    input channel_t                                                 queue_head_channel,
    input logic           [      WORD_ADDR_W-1:0]                   queue_head_word,
    input logic           [           WORD_W-1:0]                   queue_head_data,
    input logic           [    QUEUE_COUNT_W-1:0]                   queue_count,
    input logic           [        POINTER_W-1:0]                   queue_write_pointer,
    input logic           [        POINTER_W-1:0]                   queue_read_pointer,
    input logic           [WRITE_QUEUE_WORDS-1:0][       TAG_W-1:0] queue_entry_tag,
    input logic           [WRITE_QUEUE_WORDS-1:0][      WORD_W-1:0] queue_entry_data,
    input logic           [WRITE_QUEUE_WORDS-1:0]                   queue_entry_live,
    input logic           [                  1:0]                   fifo_bank_read,
    input logic           [                  1:0]                   fifo_first_read_s1,
    input logic                                                     fifo_third_word_s1,
    input logic                                                     fifo_second_read_s2
);

  localparam int unsigned READ_PIPELINE_CYCLES = 4;
  localparam int unsigned LOAD_W = 9;
  // A read blocks the write port of a bank for at most two cycles of every
  // slot, so the load passes the full staging words by at most three.
  localparam int unsigned LOAD_LIMIT = NUM_CHANNELS * (WORD_SAMPLES - 1) + 3;
  localparam int unsigned QUEUE_WORD_LIMIT = LOAD_LIMIT / WORD_SAMPLES;
  // the word pops after at most QUEUE_WORD_LIMIT - 1 others, one in every two cycles
  localparam int unsigned WATCH_AGE_LIMIT = 2 * (QUEUE_WORD_LIMIT - 1) + 2;
  localparam int unsigned WATCH_AGE_W = 6;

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

  // queue load: one per staged sample, eight per queued word
  logic [LOAD_W-1:0] queue_load;

  always_comb begin
    queue_load = LOAD_W'(queue_count) << OFFSET_W;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      queue_load = queue_load + LOAD_W'(channel_stage_fill[channel]);
    end
  end

  // watched word, any word in formal runs and the next word after each in simulation
  logic watch_choice;
  logic watch_start;
  logic watch_leave;
  logic watch_active;
  logic watch_killed;
  logic [QUEUE_COUNT_W-1:0] watch_ahead;
  logic [QUEUE_COUNT_W-1:0] watch_pops;
  logic [WATCH_AGE_W-1:0] watch_age;
  logic [POINTER_W-1:0] watch_entry;
  channel_t watch_channel;
  logic [WORD_ADDR_W-1:0] watch_word;
  logic [WORD_W-1:0] watch_data;

`ifndef FORMAL
  assign watch_choice = 1'b1;
`endif

  assign watch_start = staging_queue_push && watch_choice && !watch_active;
  assign watch_leave = watch_active && queue_pop && (watch_ahead == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_active <= 1'b0;
      watch_killed <= 1'b0;
      watch_ahead  <= '0;
      watch_pops   <= '0;
      watch_age    <= '0;
    end else if (watch_start) begin
      watch_active <= 1'b1;
      watch_killed <= 1'b0;
      watch_ahead  <= queue_count - QUEUE_COUNT_W'(queue_pop);
      watch_pops   <= '0;
      watch_age    <= '0;
    end else if (watch_leave) begin
      watch_active <= 1'b0;
    end else if (watch_active) begin
      if (regs_ingress_flush[watch_channel]) begin
        watch_killed <= 1'b1;
      end
      if (queue_pop) begin
        watch_ahead <= watch_ahead - 1'b1;
        watch_pops  <= watch_pops + 1'b1;
      end
      if (watch_age != '1) begin
        watch_age <= watch_age + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_entry   <= queue_write_pointer;
      watch_channel <= staging_queue_channel;
      watch_word    <= staging_queue_word;
      watch_data    <= staging_queue_data;
    end
  end

  // a read refuses the write port in its first two cycles at most, so a word
  // waiting in the queue needs two cycles of reserve before them and one between
  logic [1:0] refusal_reserve;

  always_comb begin
    case (cycles_since_read)
      3'd1:    refusal_reserve = 2'd2;
      3'd2:    refusal_reserve = 2'd1;
      3'd3:    refusal_reserve = 2'd0;
      default: refusal_reserve = 2'd1;
    endcase
  end

  logic watch_head_match;
  logic watch_entry_match;

  assign watch_head_match = queue_head_valid && (queue_head_channel == watch_channel)
      && (queue_head_word == watch_word) && (queue_head_data == watch_data)
      && (queue_head_live == !watch_killed);
  assign watch_entry_match = (queue_entry_tag[watch_entry] == {watch_channel, watch_word})
      && (queue_entry_data[watch_entry] == watch_data)
      && (queue_entry_live[watch_entry] == !watch_killed)
      && (watch_entry == queue_read_pointer + POINTER_W'(watch_ahead));

  // contracts of the front end and the register file
  logic read_count_within;
  logic read_within_level;

  assign read_count_within = front_fifo_read_request.count <= FIFO_COUNT_W'(JOB_MAX_SAMPLES);
  assign read_within_level = front_fifo_read_request.count
      <= fifo_sched_level[front_fifo_read_request.channel];

  `PG_INGRESS_INPUT(read_spacing, !front_fifo_read_valid || (cycles_since_read >= 3'(SLOT_CYCLES)))
  `PG_INGRESS_INPUT(read_count_limit, !front_fifo_read_valid || read_count_within)
  `PG_INGRESS_INPUT(read_within_macro_level, !front_fifo_read_valid || read_within_level)

  // write queue occupancy
  logic load_within_limit;
  logic load_within_reserve;
  logic bank_read_in_phase;
  logic read_stages_in_phase;
  logic pointers_consistent;

  assign load_within_limit = (queue_load <= LOAD_W'(LOAD_LIMIT))
      && (queue_count <= QUEUE_COUNT_W'(QUEUE_WORD_LIMIT));
  assign load_within_reserve = (queue_count == '0)
      || (queue_load + LOAD_W'(refusal_reserve) <= LOAD_W'(LOAD_LIMIT));
  assign bank_read_in_phase = (fifo_bank_read == '0) || (cycles_since_read == 3'd1)
      || (cycles_since_read == 3'd2);
  assign read_stages_in_phase = (((fifo_first_read_s1 == '0) && !fifo_third_word_s1)
      || (cycles_since_read == 3'd1)) && (!fifo_second_read_s2 || (cycles_since_read == 3'd2));
  assign pointers_consistent = (queue_count <= QUEUE_COUNT_W'(WRITE_QUEUE_WORDS))
      && (POINTER_W'(queue_count) == queue_write_pointer - queue_read_pointer)
      && ((queue_count == QUEUE_COUNT_W'(WRITE_QUEUE_WORDS))
      == ((queue_count != '0) && (queue_write_pointer == queue_read_pointer)));

  `PG_INGRESS_CHECK(write_queue_no_overflow,
                    !staging_queue_push || (queue_count < QUEUE_COUNT_W'(WRITE_QUEUE_WORDS)))
  `PG_INGRESS_CHECK(write_queue_load_limit, load_within_limit)
  `PG_INGRESS_CHECK(write_queue_load_reserve, load_within_reserve)
  `PG_INGRESS_CHECK(bank_read_phase, bank_read_in_phase)
  `PG_INGRESS_CHECK(read_stage_phase, read_stages_in_phase)
  `PG_INGRESS_CHECK(write_queue_pointers, pointers_consistent)
  `PG_INGRESS_CHECK(write_queue_pop_valid, !queue_pop || queue_head_valid)
  `PG_INGRESS_CHECK(write_queue_live_written, !(queue_pop && queue_head_live) || queue_write_done)

  // every queued word leaves once, in order, unchanged and within the age limit
  logic watch_rate_kept;

  assign watch_rate_kept = (watch_age + WATCH_AGE_W'(refusal_reserve)
      <= (WATCH_AGE_W'(watch_pops) << 1) + WATCH_AGE_W'(2))
      && (WATCH_AGE_W'(watch_pops) + WATCH_AGE_W'(watch_ahead) < WATCH_AGE_W'(QUEUE_WORD_LIMIT));

  `PG_INGRESS_CHECK(watch_leaves_intact, !watch_leave || watch_head_match)
  `PG_INGRESS_CHECK(watch_still_queued,
                    !watch_active || ((watch_ahead < queue_count) && watch_entry_match))
  `PG_INGRESS_CHECK(watch_pop_rate, !watch_active || watch_rate_kept)
  `PG_INGRESS_CHECK(watch_leaves_in_time,
                    !watch_active || (watch_age <= WATCH_AGE_W'(WATCH_AGE_LIMIT)))

`ifndef FORMAL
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
`endif

endmodule

`undef PG_INGRESS_CHECK
`undef PG_INGRESS_INPUT

bind pg_ingress pg_ingress_checker u_ingress_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_ingress_flush     (regs_ingress_flush),
    .front_fifo_read_valid  (front_fifo_read_valid),
    .front_fifo_read_request(front_fifo_read_request),
    .fifo_sched_level       (fifo_sched_level),
    .fifo_regs_level        (fifo_regs_level),
    .channel_head           (channel_head),
    .channel_stage_fill     (channel_stage_fill),
    .staging_queue_push     (staging_queue_push),
    .staging_queue_channel  (beat_channel_s1),
    .staging_queue_word     (channel_push_word[beat_channel_s1]),
    .staging_queue_data     (staging_queue_data),
    .queue_pop              (queue_pop),
    .queue_head_valid       (queue_head_valid),
    .queue_head_live        (queue_head_live),
    .queue_write_done       (queue_write_done),
    .queue_head_channel     (queue_head_channel),
    .queue_head_word        (queue_head_word),
    .queue_head_data        (queue_head_data),
    .queue_count            (u_write_queue.queue_count),
    .queue_write_pointer    (u_write_queue.write_pointer),
    .queue_read_pointer     (u_write_queue.read_pointer),
    .queue_entry_tag        (u_write_queue.entry_tag),
    .queue_entry_data       (u_write_queue.entry_data),
    .queue_entry_live       (u_write_queue.entry_live),
    .fifo_bank_read         (u_sample_fifo.bank_read),
    .fifo_first_read_s1     (u_sample_fifo.read_first_valid_s1),
    .fifo_third_word_s1     (u_sample_fifo.read_word_valid_s1[2]),
    .fifo_second_read_s2    (u_sample_fifo.read_second_valid_s2)
);
