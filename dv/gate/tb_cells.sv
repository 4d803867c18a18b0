`timescale 1ns / 10ps

// the liberty models carry the suffix _liberty here, so both sets can be instantiated side by side
`define PAIR(cell, out, pins) \
  wire cell``_behavioural; \
  wire cell``_liberty; \
  cell``_ASAP7_75t_R behavioural_``cell (.out(cell``_behavioural), pins); \
  cell``_ASAP7_75t_R_liberty liberty_``cell (.out(cell``_liberty), pins); \
  always @(posedge sample) compare(`"cell`", cell``_behavioural, cell``_liberty);

`define FLOP .CLK(clk), .D(d)
`define SCAN .CLK(clk), .D(d), .SE(se), .SI(si)
`define ASYNC .CLK(clk), .D(d), .RESETN(resetn), .SETN(setn)

module tb_cells;

  reg clk = 1'b0;
  reg d = 1'b0;
  reg se = 1'b0;
  reg si = 1'b0;
  reg resetn = 1'b1;
  reg setn = 1'b1;
  reg sample = 1'b0;

  integer steps = 20000;
  integer compared = 0;
  integer unknown = 0;
  integer mismatches = 0;
  integer seed = 1;

  task automatic compare(input string name, input behavioural, input liberty);
    begin
      if (behavioural === 1'bx || liberty === 1'bx) begin
        unknown = unknown + 1;
      end else begin
        compared = compared + 1;
        if (behavioural !== liberty) begin
          mismatches = mismatches + 1;
          if (mismatches <= 20)
            $display("  %0s at %0t: behavioural %b, liberty %b (clk %b d %b se %b si %b resetn %b setn %b)", name,
                     $time, behavioural, liberty, clk, d, se, si, resetn, setn);
        end
      end
    end
  endtask

  `PAIR(DFFHQNx1, QN, `FLOP)
  `PAIR(DFFHQNx2, QN, `FLOP)
  `PAIR(DFFHQNx3, QN, `FLOP)
  `PAIR(DFFHQx4, Q, `FLOP)
  `PAIR(DFFLQNx1, QN, `FLOP)
  `PAIR(DFFLQNx2, QN, `FLOP)
  `PAIR(DFFLQNx3, QN, `FLOP)
  `PAIR(DFFLQx4, Q, `FLOP)
  `PAIR(DHLx1, Q, `FLOP)
  `PAIR(DHLx2, Q, `FLOP)
  `PAIR(DHLx3, Q, `FLOP)
  `PAIR(DLLx1, Q, `FLOP)
  `PAIR(DLLx2, Q, `FLOP)
  `PAIR(DLLx3, Q, `FLOP)
  `PAIR(SDFHx1, QN, `SCAN)
  `PAIR(SDFHx2, QN, `SCAN)
  `PAIR(SDFHx3, QN, `SCAN)
  `PAIR(SDFHx4, QN, `SCAN)
  `PAIR(SDFLx1, QN, `SCAN)
  `PAIR(SDFLx2, QN, `SCAN)
  `PAIR(SDFLx3, QN, `SCAN)
  `PAIR(SDFLx4, QN, `SCAN)
  `PAIR(DFFASRHQNx1, QN, `ASYNC)

  // each step: inputs change, clock toggles, outputs are sampled, with a settling time between events
  initial begin
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("seed=%d", seed));
    repeat (steps) begin
      #1;
      d = $random(seed);
      se = $random(seed);
      si = $random(seed);
      resetn = ($random(seed) & 7) != 0;
      setn = ($random(seed) & 7) != 0;
      #1 sample = 1'b1;
      #1 sample = 1'b0;
      clk = $random(seed);
      #1 sample = 1'b1;
      #1 sample = 1'b0;
    end
    if (mismatches != 0 || compared == 0)
      $display("tb_cells: FAIL, %0d of %0d samples differ (%0d unknown)", mismatches, compared, unknown);
    else $display("tb_cells: PASS, %0d samples of 23 sequential cells equal (%0d unknown)", compared, unknown);
    $finish;
  end

endmodule
