module pg_ingress_write_queue
  import pg_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned QUEUE_WORDS = WRITE_QUEUE_WORDS,
    localparam int unsigned WORD_ADDR_W = $clog2(FIFO_WORDS),
    localparam int unsigned WORD_W = WORD_SAMPLES * $bits(sample_t),
    localparam int unsigned COUNT_W = $clog2(QUEUE_WORDS + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       staging_queue_push,
    input  channel_t                   staging_queue_channel,
    input  logic     [WORD_ADDR_W-1:0] staging_queue_word,
    input  logic     [     WORD_W-1:0] staging_queue_data,
    input  logic     [   CHANNELS-1:0] regs_ingress_flush,
    input  logic                       queue_pop,
    output logic                       queue_head_valid,
    output logic                       queue_head_live,
    output channel_t                   queue_head_channel,
    output logic     [WORD_ADDR_W-1:0] queue_head_word,
    output logic     [     WORD_W-1:0] queue_head_data
);

  localparam int unsigned POINTER_W = $clog2(QUEUE_WORDS);
  localparam int unsigned CHANNEL_INDEX_W = $clog2(CHANNELS);

  // the pointers wrap, so the queue holds a power of two of words
  localparam bit SIZES_VALID = (CHANNELS >= 2) && (CHANNELS <= NUM_CHANNELS) &&
      ((CHANNELS & (CHANNELS - 1)) == 0) && (QUEUE_WORDS >= 2) &&
      ((QUEUE_WORDS & (QUEUE_WORDS - 1)) == 0);

  if (!SIZES_VALID) begin : g_size_error
    $error("pg_ingress_write_queue size out of range");
  end

  typedef struct packed {
    channel_t channel;
    logic [WORD_ADDR_W-1:0] word;
  } entry_tag_t;

  entry_tag_t [QUEUE_WORDS-1:0] entry_tag;
  logic [QUEUE_WORDS-1:0][WORD_W-1:0] entry_data;
  logic [QUEUE_WORDS-1:0] entry_live;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [COUNT_W-1:0] queue_count;

  // pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      queue_count   <= '0;
    end else begin
      if (staging_queue_push) begin
        write_pointer <= write_pointer + POINTER_W'(1);
      end
      if (queue_pop) begin
        read_pointer <= read_pointer + POINTER_W'(1);
      end
      queue_count <= queue_count + COUNT_W'(staging_queue_push) - COUNT_W'(queue_pop);
    end
  end

  // a flush kills the queued words of its channel, which are then popped without a write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_live <= '0;
    end else begin
      for (int entry = 0; entry < QUEUE_WORDS; entry++) begin
        if (staging_queue_push && (write_pointer == POINTER_W'(entry))) begin
          entry_live[entry] <= 1'b1;
        end else if (regs_ingress_flush[entry_tag[entry].channel[CHANNEL_INDEX_W-1:0]]) begin
          entry_live[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (staging_queue_push) begin
      entry_tag[write_pointer]  <= {staging_queue_channel, staging_queue_word};
      entry_data[write_pointer] <= staging_queue_data;
    end
  end

  assign queue_head_valid = queue_count != '0;
  assign queue_head_live = entry_live[read_pointer];
  assign queue_head_channel = entry_tag[read_pointer].channel;
  assign queue_head_word = entry_tag[read_pointer].word;
  assign queue_head_data = entry_data[read_pointer];

endmodule
