module pg_det_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    input  logic [      WIDTH-1:0] push_data,
    input  logic                   pop_valid,
    output logic [      WIDTH-1:0] head_data,
    output logic [$clog2(DEPTH):0] count
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] entries;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;

  // pointers and fill count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (pop_valid) begin
        read_pointer <= read_pointer + 1'b1;
      end
      if (push_valid && !pop_valid) begin
        count <= count + 1'b1;
      end else if (pop_valid && !push_valid) begin
        count <= count - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push_valid) begin
      entries[write_pointer] <= push_data;
    end
  end

  assign head_data = entries[read_pointer];

endmodule
