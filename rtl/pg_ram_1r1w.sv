module pg_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_ADDR_W = 6;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory_rows[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory_rows[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory_rows[read_address];
      end
    end

  end else begin : g_macros

    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_SELECT_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int unsigned LOW_ADDR_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [PADDED_WIDTH-1:0] write_data_padded;
    logic [PADDED_WIDTH-1:0] write_mask;
    logic [MACRO_ADDR_W-1:0] macro_read_address;
    logic [MACRO_ADDR_W-1:0] macro_write_address;
    logic [ROW_SELECT_W-1:0] read_row_select;
    logic [ROW_SELECT_W-1:0] write_row_select;
    logic [ROW_SELECT_W-1:0] read_row_select_s1;
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;
    // padding columns of the last macro are left unconnected
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] selected_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      write_data_padded = '0;
      write_data_padded[WIDTH-1:0] = write_data;
      write_mask = '0;
      write_mask[WIDTH-1:0] = '1;
      macro_read_address = '0;
      macro_read_address[LOW_ADDR_W-1:0] = read_address[LOW_ADDR_W-1:0];
      macro_write_address = '0;
      macro_write_address[LOW_ADDR_W-1:0] = write_address[LOW_ADDR_W-1:0];
    end

    if (ROWS > 1) begin : g_row_select
      assign read_row_select  = ROW_SELECT_W'(read_address >> MACRO_ADDR_W);
      assign write_row_select = ROW_SELECT_W'(write_address >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign read_row_select  = '0;
      assign write_row_select = '0;
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_select_s1 <= read_row_select;
      end
    end

    assign selected_read_data = row_read_data[read_row_select_s1];
    assign read_data = selected_read_data[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read_enable;
      logic row_write_enable;

      assign row_read_enable  = read_enable && (read_row_select == ROW_SELECT_W'(row));
      assign row_write_enable = write_enable && (write_row_select == ROW_SELECT_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_read_enable),
            .raddr_in (macro_read_address),
            .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (row_write_enable),
            .waddr_in (macro_write_address),
            .wdata_in (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (write_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end

endmodule
