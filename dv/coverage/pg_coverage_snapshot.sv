module pg_coverage_snapshot #(
    parameter int unsigned INTERVAL_W = 10
) (
    input logic clk
);

  import "DPI-C" context function void pg_coverage_write_snapshot();

  logic [INTERVAL_W-1:0] cycle_count = '0;

  // the bench never calls final(), so the database is rewritten every 2^INTERVAL_W cycles
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1'b1;
    if (cycle_count == '1) begin
      pg_coverage_write_snapshot();
    end
  end

endmodule
