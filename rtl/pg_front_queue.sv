module pg_front_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop_valid,
    output logic [WIDTH-1:0] head_data
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);

  logic [DEPTH-1:0][WIDTH-1:0] entry_data;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W:0] occupancy;

  // pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      occupancy     <= '0;
    end else begin
      if (push_valid) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? '0 : write_pointer + 1'b1;
      end
      if (pop_valid) begin
        read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + 1'b1;
      end
      if (push_valid != pop_valid) begin
        occupancy <= push_valid ? occupancy + 1'b1 : occupancy - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry_data[write_pointer] <= push_data;
    end
  end

  assign head_data = entry_data[read_pointer];

endmodule
