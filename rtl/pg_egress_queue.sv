module pg_egress_queue
  import pg_pkg::*;
#(
    parameter int unsigned BEAT_W = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      packer_queue_push,
    input  logic [        BEAT_W-1:0] packer_queue_beat,
    output logic [EGRESS_QUEUE_W-1:0] queue_free,
    output logic                      queue_axis_valid,
    input  logic                      axis_queue_ready,
    output logic [        BEAT_W-1:0] queue_axis_beat
);

  localparam int unsigned POINTER_W = $clog2(EGRESS_QUEUE_BEATS);
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(EGRESS_QUEUE_BEATS - 1);

  logic [EGRESS_QUEUE_BEATS-1:0][BEAT_W-1:0] entry_beat;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic queue_pop;

  assign queue_axis_valid = queue_free != EGRESS_QUEUE_W'(EGRESS_QUEUE_BEATS);
  assign queue_pop = queue_axis_valid && axis_queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      queue_free <= EGRESS_QUEUE_W'(EGRESS_QUEUE_BEATS);
    end else begin
      if (packer_queue_push) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? '0 : write_pointer + POINTER_W'(1);
      end
      if (queue_pop) begin
        read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + POINTER_W'(1);
      end
      queue_free <= queue_free - EGRESS_QUEUE_W'(packer_queue_push) + EGRESS_QUEUE_W'(queue_pop);
    end
  end

  // The push decision arrives late from the ports, so a pushed beat is held
  // for a cycle before it is written into its entry. The head is taken from
  // the held beat while it waits, so the output sees every push at once.
  logic staged_valid;
  logic [POINTER_W-1:0] staged_pointer;
  logic [BEAT_W-1:0] staged_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else begin
      staged_valid <= packer_queue_push;
    end
  end

  always_ff @(posedge clk) begin
    staged_pointer <= write_pointer;
    staged_beat    <= packer_queue_beat;
    if (staged_valid) begin
      entry_beat[staged_pointer] <= staged_beat;
    end
  end

  assign queue_axis_beat = (staged_valid && (staged_pointer == read_pointer)) ? staged_beat :
      entry_beat[read_pointer];

endmodule
