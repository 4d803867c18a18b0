module pg_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic reset_meta_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_meta_n <= 1'b0;
      rst_sync_n   <= 1'b0;
    end else begin
      reset_meta_n <= 1'b1;
      rst_sync_n   <= reset_meta_n;
    end
  end

endmodule
