module pg_sample_fifo
  import pg_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    localparam int unsigned HEAD_W = $clog2(FIFO_SAMPLES),
    localparam int unsigned WORD_ADDR_W = $clog2(FIFO_WORDS),
    localparam int unsigned WORD_W = WORD_SAMPLES * $bits(sample_t)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // read request, already checked against the macro level
    input  logic                             ingress_fifo_read_valid,
    input  channel_t                         ingress_fifo_read_channel,
    input  logic     [           HEAD_W-1:0] ingress_fifo_read_head,
    input  logic     [                  1:0] ingress_fifo_read_words,
    // word write from the queue
    input  logic                             queue_fifo_write_valid,
    input  channel_t                         queue_fifo_write_channel,
    input  logic     [      WORD_ADDR_W-1:0] queue_fifo_write_word,
    input  logic     [           WORD_W-1:0] queue_fifo_write_data,
    output logic     [                  1:0] fifo_queue_bank_busy,
    // read data
    output logic                             fifo_front_data_valid,
    output sample_t  [FIFO_READ_SAMPLES-1:0] fifo_front_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned ROWS = CHANNELS * FIFO_WORDS / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned OFFSET_W = $clog2(WORD_SAMPLES);
  localparam int unsigned WINDOW_WORDS = 3;
  localparam int unsigned CHANNEL_INDEX_W = $clog2(CHANNELS);

  localparam bit SIZES_VALID = (CHANNELS >= 2) && (CHANNELS <= NUM_CHANNELS) &&
      ((CHANNELS & (CHANNELS - 1)) == 0);

  if (!SIZES_VALID) begin : g_size_error
    $error("pg_sample_fifo size out of range");
  end

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WORD_W-1:0] word_t;

  // request decode, with the row taken from the low channel bits
  logic [CHANNEL_INDEX_W-1:0] request_channel;
  logic [WORD_ADDR_W-1:0] request_word;
  logic [WORD_ADDR_W-2:0] request_pair;
  logic [WORD_ADDR_W-2:0] request_pair_next;
  logic [WORD_ADDR_W-2:0] request_pair_after;
  logic request_bank;
  logic [OFFSET_W-1:0] request_offset;
  logic [WINDOW_WORDS-1:0] request_word_valid;

  assign request_channel = ingress_fifo_read_channel[CHANNEL_INDEX_W-1:0];
  assign request_word = ingress_fifo_read_head[HEAD_W-1:OFFSET_W];
  assign request_offset = ingress_fifo_read_head[OFFSET_W-1:0];
  assign request_pair = request_word[WORD_ADDR_W-1:1];
  assign request_pair_next = request_pair + (WORD_ADDR_W - 1)'(request_word[0]);
  assign request_pair_after = request_pair + (WORD_ADDR_W - 1)'(1);
  assign request_bank = request_word[0];

  // the third word is fetched only when the window straddles it
  assign request_word_valid[0] = ingress_fifo_read_words >= 2'd1;
  assign request_word_valid[1] = ingress_fifo_read_words >= 2'd2;
  assign request_word_valid[2] = (ingress_fifo_read_words == 2'd3) && (request_offset != '0);

  // stage 1: first read cycle, one word from each bank
  logic read_valid_s1;
  logic [BANKS-1:0] read_first_valid_s1;
  row_t [BANKS-1:0] read_first_row_s1;
  logic read_bank_s1;
  logic [OFFSET_W-1:0] read_offset_s1;
  logic [WINDOW_WORDS-1:0] read_word_valid_s1;
  row_t read_second_row_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_first_valid_s1 <= '0;
      read_word_valid_s1 <= '0;
    end else begin
      read_valid_s1 <= ingress_fifo_read_valid;
      read_first_valid_s1[request_bank] <= ingress_fifo_read_valid && request_word_valid[0];
      read_first_valid_s1[!request_bank] <= ingress_fifo_read_valid && request_word_valid[1];
      read_word_valid_s1 <= ingress_fifo_read_valid ? request_word_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_fifo_read_valid) begin
      read_first_row_s1[request_bank] <= {request_channel, request_pair};
      read_first_row_s1[!request_bank] <= {request_channel, request_pair_next};
      read_second_row_s1 <= {request_channel, request_pair_after};
      read_bank_s1 <= request_bank;
      read_offset_s1 <= request_offset;
    end
  end

  // stage 2: second read cycle on the bank of the head word
  logic read_valid_s2;
  logic read_second_valid_s2;
  logic [1:0] read_word_valid_s2;
  row_t read_second_row_s2;
  logic read_bank_s2;
  logic [OFFSET_W-1:0] read_offset_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s2 <= 1'b0;
      read_second_valid_s2 <= 1'b0;
      read_word_valid_s2 <= '0;
    end else begin
      read_valid_s2 <= read_valid_s1;
      read_second_valid_s2 <= read_word_valid_s1[2];
      read_word_valid_s2 <= read_word_valid_s1[1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_second_row_s2 <= read_second_row_s1;
      read_bank_s2 <= read_bank_s1;
      read_offset_s2 <= read_offset_s1;
    end
  end

  // bank ports
  logic [BANKS-1:0] bank_read;
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0] bank_enable;
  row_t [BANKS-1:0] bank_address;
  word_t [BANKS-1:0] bank_read_data;
  row_t write_row;
  logic write_bank;

  assign write_row = {
    queue_fifo_write_channel[CHANNEL_INDEX_W-1:0], queue_fifo_write_word[WORD_ADDR_W-1:1]
  };
  assign write_bank = queue_fifo_write_word[0];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_read[bank] = read_first_valid_s1[bank] ||
        (read_second_valid_s2 && (read_bank_s2 == 1'(bank)));
    assign bank_write[bank] = queue_fifo_write_valid && (write_bank == 1'(bank)) &&
        !bank_read[bank];
    assign bank_enable[bank] = bank_read[bank] || bank_write[bank];

    always_comb begin
      if (read_first_valid_s1[bank]) begin
        bank_address[bank] = read_first_row_s1[bank];
      end else if (bank_read[bank]) begin
        bank_address[bank] = read_second_row_s2;
      end else begin
        bank_address[bank] = write_row;
      end
    end

    pg_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(ROWS)
    ) u_bank (
        .clk         (clk),
        .enable      (bank_enable[bank]),
        .write_enable(bank_write[bank]),
        .address     (bank_address[bank]),
        .write_data  (queue_fifo_write_data),
        .read_data   (bank_read_data[bank])
    );
  end

  // the queue selects the bank of its head word itself, so that no input reaches this output
  assign fifo_queue_bank_busy = bank_read;

  // stage 3: hold the first two words, zero words outside the macro level
  logic read_valid_s3;
  logic read_third_valid_s3;
  logic read_bank_s3;
  logic [OFFSET_W-1:0] read_offset_s3;
  word_t read_word_first_s3;
  word_t read_word_next_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s3 <= 1'b0;
      read_third_valid_s3 <= 1'b0;
    end else begin
      read_valid_s3 <= read_valid_s2;
      read_third_valid_s3 <= read_second_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s2) begin
      read_bank_s3 <= read_bank_s2;
      read_offset_s3 <= read_offset_s2;
      read_word_first_s3 <= read_word_valid_s2[0] ? bank_read_data[read_bank_s2] : '0;
      read_word_next_s3 <= read_word_valid_s2[1] ? bank_read_data[!read_bank_s2] : '0;
    end
  end

  // stage 4: align the window to the head sample
  sample_t [WINDOW_WORDS*WORD_SAMPLES-1:0] read_window;
  sample_t [FIFO_READ_SAMPLES-1:0] read_aligned;

  assign read_window = {
    read_third_valid_s3 ? bank_read_data[read_bank_s3] : word_t'(0),
    read_word_next_s3,
    read_word_first_s3
  };

  always_comb begin
    for (int sample = 0; sample < FIFO_READ_SAMPLES; sample ++) begin
      read_aligned[sample] = read_window[sample+int'(read_offset_s3)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_front_data_valid <= 1'b0;
    end else begin
      fifo_front_data_valid <= read_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s3) begin
      fifo_front_data <= read_aligned;
    end
  end

endmodule
