module tb_ram_case #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit TWO_PORT = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output int   reads
);

  logic read_enable;
  logic write_enable;
  logic [ADDR_W-1:0] read_address;
  logic [ADDR_W-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  // reference contents and the value expected from the previous read
  logic [WIDTH-1:0] reference[DEPTH];
  logic [DEPTH-1:0] reference_written;
  logic check_pending;
  logic port_read;
  logic [WIDTH-1:0] check_value;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  assign port_read = TWO_PORT ? read_enable : (read_enable || write_enable);

  always_ff @(posedge clk or negedge rst_n) begin
    logic [ADDR_W-1:0] next_address;
    if (!rst_n) begin
      read_enable <= 1'b0;
      write_enable <= 1'b0;
      reference_written <= '0;
      check_pending <= 1'b0;
      errors <= 0;
      reads <= 0;
    end else begin
      if (check_pending && read_data !== check_value) begin
        errors <= errors + 1;
      end
      check_pending <= port_read && reference_written[read_address];
      check_value   <= reference[read_address];
      if (check_pending) begin
        reads <= reads + 1;
      end
      if (write_enable) begin
        reference[write_address] <= write_data;
        reference_written[write_address] <= 1'b1;
      end

      // next operation
      next_address = ADDR_W'($urandom_range(DEPTH - 1));
      read_address <= next_address;
      write_data   <= random_word();
      if (TWO_PORT) begin
        read_enable  <= $urandom_range(1) == 1;
        write_enable <= $urandom_range(1) == 1;
      end else begin
        read_enable  <= $urandom_range(3) != 0;
        write_enable <= $urandom_range(1) == 1;
      end
      write_address <= (!TWO_PORT || $urandom_range(
          3
      ) == 0) ? next_address : ADDR_W'($urandom_range(
          DEPTH - 1
      ));
    end
  end

  if (TWO_PORT) begin : g_two_port
    pg_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (read_data),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data)
    );
  end else begin : g_single_port
    // a single-port write cycle also reads the old word
    pg_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk         (clk),
        .enable      (read_enable || write_enable),
        .write_enable(write_enable),
        .address     (read_address),
        .write_data  (write_data),
        .read_data   (read_data)
    );
  end

endmodule
