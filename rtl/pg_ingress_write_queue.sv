module pg_ingress_write_queue
  import pg_pkg::*;
#(
    localparam int unsigned WORD_ADDR_W = $clog2(FIFO_WORDS),
    localparam int unsigned WORD_W = WORD_SAMPLES * $bits(sample_t),
    localparam int unsigned COUNT_W = $clog2(WRITE_QUEUE_WORDS + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        staging_queue_push,
    input  channel_t                    staging_queue_channel,
    input  logic     [ WORD_ADDR_W-1:0] staging_queue_word,
    input  logic     [      WORD_W-1:0] staging_queue_data,
    input  logic     [NUM_CHANNELS-1:0] regs_ingress_flush,
    input  logic                        queue_pop,
    output logic                        queue_head_valid,
    output logic                        queue_head_live,
    output channel_t                    queue_head_channel,
    output logic     [ WORD_ADDR_W-1:0] queue_head_word,
    output logic     [      WORD_W-1:0] queue_head_data
);

  localparam int unsigned POINTER_W = $clog2(WRITE_QUEUE_WORDS);

  typedef struct packed {
    channel_t channel;
    logic [WORD_ADDR_W-1:0] word;
  } entry_tag_t;

  entry_tag_t [WRITE_QUEUE_WORDS-1:0] entry_tag;
  logic [WRITE_QUEUE_WORDS-1:0][WORD_W-1:0] entry_data;
  logic [WRITE_QUEUE_WORDS-1:0] entry_live;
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
      for (int entry = 0; entry < WRITE_QUEUE_WORDS; entry++) begin
        if (staging_queue_push && (write_pointer == POINTER_W'(entry))) begin
          entry_live[entry] <= 1'b1;
        end else if (regs_ingress_flush[entry_tag[entry].channel]) begin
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
