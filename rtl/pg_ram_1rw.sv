module pg_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory_rows[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_enable) begin
          memory_rows[address] <= write_data;
        end
        read_data <= memory_rows[address];
      end
    end

  end else begin : g_macros

    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_SELECT_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned LOW_ADDR_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [COLUMNS*MACRO_WIDTH-1:0] write_data_padded;
    logic [MACRO_ADDR_W-1:0] macro_address;
    logic [ROW_SELECT_W-1:0] row_select;
    logic [ROW_SELECT_W-1:0] row_select_s1;
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_read_data;
    // padding columns of the last macro are left unconnected
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLUMNS*MACRO_WIDTH-1:0] selected_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      write_data_padded = '0;
      write_data_padded[WIDTH-1:0] = write_data;
      macro_address = '0;
      macro_address[LOW_ADDR_W-1:0] = address[LOW_ADDR_W-1:0];
    end

    if (ROWS > 1) begin : g_row_select
      assign row_select = ROW_SELECT_W'(address >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign row_select = '0;
    end

    // a write cycle also reads the old word, so the select follows every access
    always_ff @(posedge clk) begin
      if (enable) begin
        row_select_s1 <= row_select;
      end
    end

    assign selected_read_data = row_read_data[row_select_s1];
    assign read_data = selected_read_data[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (row_select == ROW_SELECT_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write_enable),
            .addr_in(macro_address),
            .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end

endmodule
