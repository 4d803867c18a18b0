module pg_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic reset_port_ready
);

  logic reset_meta_n;

  // the handshake ports take a release flop of their own rather than a branch
  // of the reset tree. The two release flops are identical, and synthesis must
  // not merge them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_meta_n     <= 1'b0;
      rst_sync_n       <= 1'b0;
      reset_port_ready <= 1'b0;
    end else begin
      reset_meta_n     <= 1'b1;
      rst_sync_n       <= reset_meta_n;
      reset_port_ready <= reset_meta_n;
    end
  end

endmodule
