module tb_ram_wrappers;

  localparam int unsigned CASES = 6;
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors[CASES];
  int reads[CASES];

  tb_ram_case #(
      .WIDTH   (256),
      .DEPTH   (256),
      .TWO_PORT(1'b0)
  ) u_fifo_bank (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[0]),
      .reads (reads[0])
  );

  tb_ram_case #(
      .WIDTH   (40),
      .DEPTH   (512),
      .TWO_PORT(1'b0)
  ) u_deep_single (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[1]),
      .reads (reads[1])
  );

  tb_ram_case #(
      .WIDTH   (16),
      .DEPTH   (64),
      .TWO_PORT(1'b0)
  ) u_flop_single (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[2]),
      .reads (reads[2])
  );

  tb_ram_case #(
      .WIDTH   (320),
      .DEPTH   (64),
      .TWO_PORT(1'b1)
  ) u_viterbi_context (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[3]),
      .reads (reads[3])
  );

  tb_ram_case #(
      .WIDTH   (64),
      .DEPTH   (64),
      .TWO_PORT(1'b1)
  ) u_filter_line (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[4]),
      .reads (reads[4])
  );

  tb_ram_case #(
      .WIDTH   (20),
      .DEPTH   (200),
      .TWO_PORT(1'b1)
  ) u_deep_two_port (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[5]),
      .reads (reads[5])
  );

  always #1 clk = !clk;

  initial begin
    int passed;
    int failed;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    passed = 0;
    failed = 0;
    for (int index = 0; index < CASES; index++) begin
      if (errors[index] == 0 && reads[index] > 1000) begin
        passed++;
      end else begin
        failed++;
        $display("ram case %0d: %0d errors in %0d reads", index, errors[index], reads[index]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ram wrapper mismatch");
    end
    $finish;
  end

endmodule
