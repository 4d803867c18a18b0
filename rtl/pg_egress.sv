module pg_egress
  import pg_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           vit_egress_valid,
    input  decision_t                      vit_egress_decision,
    input  logic      [  NUM_CHANNELS-1:0] regs_egress_flush_request,
    input  logic      [  NUM_CHANNELS-1:0] regs_egress_discard,
    output logic      [  NUM_CHANNELS-1:0] egress_regs_flush_done,
    input  logic      [               5:0] sched_egress_in_flight_total,
    output logic      [EGRESS_QUEUE_W-1:0] egress_sched_free,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic      [ EGRESS_WORD_W-1:0] m_axis_tdata,
    output logic      [     CHANNEL_W-1:0] m_axis_tid,
    output logic      [              37:0] m_axis_tuser
);

  localparam int unsigned BINARY_SYMBOLS = EGRESS_WORD_W;
  localparam int unsigned QUATERNARY_SYMBOLS = EGRESS_WORD_W / 2;

  typedef logic [EGRESS_COUNT_W-1:0] count_t;

  typedef struct packed {
    job_index_t first_symbol;
    count_t count;
  } beat_user_t;

  typedef struct packed {
    channel_t channel;
    beat_user_t user;
    logic [EGRESS_WORD_W-1:0] data;
  } beat_t;

  // per-channel packing state
  count_t [NUM_CHANNELS-1:0] pack_count;
  logic [NUM_CHANNELS-1:0][EGRESS_WORD_W-1:0] pack_word;
  job_index_t [NUM_CHANNELS-1:0] pack_first_symbol;

  // decision register
  logic decision_valid_s1;
  decision_t decision_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid_s1 <= 1'b0;
    end else begin
      decision_valid_s1 <= vit_egress_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (vit_egress_valid) begin
      decision_s1 <= vit_egress_decision;
    end
  end

  // packing
  channel_t decision_channel;
  logic decision_keep;
  logic decision_quaternary;
  count_t decision_count;
  count_t decision_count_next;
  logic [EGRESS_WORD_W-1:0] decision_word_next;
  job_index_t decision_first_symbol;
  logic decision_word_full;
  logic decision_push;

  assign decision_channel = decision_s1.channel;
  assign decision_keep = decision_valid_s1 && !regs_egress_discard[decision_channel];
  assign decision_quaternary = decision_s1.bits_per_symbol[1];
  assign decision_count = pack_count[decision_channel];
  assign decision_count_next = decision_count + count_t'(1);
  assign decision_first_symbol = (decision_count == '0) ? decision_s1.symbol_number :
      pack_first_symbol[decision_channel];
  assign decision_word_full = decision_count_next == (decision_quaternary ?
      count_t'(QUATERNARY_SYMBOLS) : count_t'(BINARY_SYMBOLS));
  assign decision_push = decision_keep && decision_word_full;

  always_comb begin
    decision_word_next = (decision_count == '0) ? '0 : pack_word[decision_channel];
    for (int bit_index = 0; bit_index < EGRESS_WORD_W; bit_index++) begin
      if (decision_quaternary) begin
        if (decision_count == count_t'(bit_index / 2)) begin
          decision_word_next[bit_index] = (bit_index % 2 == 1) ? decision_s1.value[1] :
              decision_s1.value[0];
        end
      end else if (decision_count == count_t'(bit_index)) begin
        decision_word_next[bit_index] = decision_s1.value[0];
      end
    end
  end

  // flush of partial words
  logic [EGRESS_QUEUE_W-1:0] queue_free;
  logic [NUM_CHANNELS-1:0] flush_served;
  logic [NUM_CHANNELS-1:0] flush_pending;
  logic [NUM_CHANNELS-1:0] flush_empty;
  logic [NUM_CHANNELS-1:0] flush_partial;
  logic flush_space;
  logic flush_found;
  channel_t flush_channel;
  logic flush_push;
  logic [NUM_CHANNELS-1:0] flush_done;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_flush_state
    assign flush_pending[channel] = regs_egress_flush_request[channel] && !flush_served[channel];
    assign flush_empty[channel]   = (pack_count[channel] == '0) || regs_egress_discard[channel];
    assign flush_partial[channel] = flush_pending[channel] && !flush_empty[channel];
  end

  always_comb begin
    flush_found   = 1'b0;
    flush_channel = '0;
    for (int channel = NUM_CHANNELS - 1; channel >= 0; channel--) begin
      if (flush_partial[channel]) begin
        flush_found   = 1'b1;
        flush_channel = channel_t'(channel);
      end
    end
  end

  // one entry stays reserved for every job in flight or being granted, and a
  // decision push goes first
  assign flush_space = queue_free > sched_egress_in_flight_total;
  assign flush_push  = flush_found && flush_space && !decision_push;

  always_comb begin
    flush_done = flush_pending & flush_empty;
    if (flush_push) begin
      flush_done[flush_channel] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_served <= '0;
      egress_regs_flush_done <= '0;
    end else begin
      flush_served <= (flush_served | flush_done) & regs_egress_flush_request;
      egress_regs_flush_done <= flush_done;
    end
  end

  // packing state update
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_pack
    logic decision_here;

    assign decision_here = decision_keep && (decision_channel == channel_t'(channel));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pack_count[channel] <= '0;
      end else if (regs_egress_discard[channel] || flush_done[channel]) begin
        pack_count[channel] <= '0;
      end else if (decision_here) begin
        pack_count[channel] <= decision_word_full ? '0 : decision_count_next;
      end
    end

    always_ff @(posedge clk) begin
      if (decision_here) begin
        pack_word[channel] <= decision_word_next;
        pack_first_symbol[channel] <= decision_first_symbol;
      end
    end
  end

  // output queue
  logic  queue_push;
  beat_t queue_push_beat;
  beat_t queue_axis_beat;

  assign queue_push = decision_push || flush_push;

  always_comb begin
    if (decision_push) begin
      queue_push_beat.channel = decision_channel;
      queue_push_beat.user.first_symbol = decision_first_symbol;
      queue_push_beat.user.count = decision_count_next;
      queue_push_beat.data = decision_word_next;
    end else begin
      queue_push_beat.channel = flush_channel;
      queue_push_beat.user.first_symbol = pack_first_symbol[flush_channel];
      queue_push_beat.user.count = pack_count[flush_channel];
      queue_push_beat.data = pack_word[flush_channel];
    end
  end

  logic queue_axis_valid;
  logic axis_queue_ready;

  pg_egress_queue #(
      .BEAT_W($bits(beat_t))
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .packer_queue_push(queue_push),
      .packer_queue_beat(queue_push_beat),
      .queue_free       (queue_free),
      .queue_axis_valid (queue_axis_valid),
      .axis_queue_ready (axis_queue_ready),
      .queue_axis_beat  (queue_axis_beat)
  );

  assign m_axis_tvalid = queue_axis_valid;
  assign axis_queue_ready = m_axis_tready;

  assign egress_sched_free = queue_free;
  assign m_axis_tdata = queue_axis_beat.data;
  assign m_axis_tid = queue_axis_beat.channel;
  assign m_axis_tuser = queue_axis_beat.user;

endmodule
