module pg_vit_acs_exact_formal #(
    parameter  int unsigned STATES   = 16,
    parameter  int unsigned ENDS     = 4,
    parameter  int unsigned BRANCHES = 4,
    parameter  int unsigned METRIC_W = 16,
    parameter  int unsigned BM_W     = 13,
    parameter  int unsigned BM_LIMIT = 3276,
    localparam int unsigned STATE_W  = $clog2(STATES),
    localparam int unsigned BRANCH_W = $clog2(BRANCHES)
) (
    input logic                                           clk,
    input logic [  STATES-1:0][METRIC_W-1:0]              old_metric,
    input logic [    ENDS-1:0][BRANCHES-1:0][STATE_W-1:0] start_state,
    input logic [    ENDS-1:0][BRANCHES-1:0][   BM_W-1:0] branch_metric,
    input logic [BRANCHES-1:0]                            branch_enable,
    input logic [    ENDS-1:0]                            end_enable
);

  localparam int unsigned SURVIVOR_W = 2;
  localparam int unsigned SYMBOL_W = 2;
  localparam int unsigned SPREAD_W = METRIC_W + 1;
  localparam int unsigned SPREAD_LIMIT = 2 ** (METRIC_W - 1) - 1 - 2 * BM_LIMIT;

  // reset in the first cycle only, one step issued right after it
  logic rst_n;
  logic started = 1'b0;
  logic issue;
  logic issued = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    issued  <= issued || issue;
  end

  assign rst_n = started;
  assign issue = started && !issued;

  function automatic logic [SPREAD_W-1:0] spread_of(input logic [STATES-1:0][METRIC_W-1:0] metric);
    logic signed [SPREAD_W-1:0] high;
    logic signed [SPREAD_W-1:0] low;
    high = '0;
    low  = '0;
    for (int e = 1; e < STATES; e++) begin
      logic signed [METRIC_W-1:0] difference;
      difference = $signed(metric[e] - metric[0]);
      if (SPREAD_W'(difference) > high) begin
        high = SPREAD_W'(difference);
      end
      if (SPREAD_W'(difference) < low) begin
        low = SPREAD_W'(difference);
      end
    end
    return high - low;
  endfunction

  // operands held from the issue on
  logic [STATES-1:0][METRIC_W-1:0] held_metric;
  logic [ENDS-1:0][BRANCHES-1:0][STATE_W-1:0] held_start;
  logic [ENDS-1:0][BRANCHES-1:0][BM_W-1:0] held_branch_metric;
  logic [BRANCHES-1:0] held_branch_enable;
  logic [ENDS-1:0] held_end_enable;

  always_ff @(posedge clk) begin
    if (!started) begin
      held_start <= start_state;
    end
    if (issue) begin
      held_metric <= old_metric;
      held_branch_metric <= branch_metric;
      held_branch_enable <= branch_enable;
      held_end_enable <= end_enable;
    end
  end

  always_comb begin
    if (issue) begin
      assume (spread_of(old_metric) <= SPREAD_W'(SPREAD_LIMIT));
      assume (branch_enable[0]);
      for (int e = 0; e < ENDS; e++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          assume ($signed(branch_metric[e][j]) <= $signed(BM_W'(BM_LIMIT)));
          assume ($signed(branch_metric[e][j]) >= -$signed(BM_W'(BM_LIMIT)));
        end
      end
    end
  end

  logic acs_valid_s3;
  logic [ENDS-1:0][METRIC_W-1:0] new_metric_s3;
  logic [ENDS-1:0][SURVIVOR_W-1:0] new_survivor_s3;
  logic [ENDS-1:0][BRANCH_W-1:0] winner_s3;
  logic [ENDS-1:0][STATE_W-1:0] winner_start_s3;

  pg_vit_acs #(
      .STATES    (STATES),
      .ENDS      (ENDS),
      .BRANCHES  (BRANCHES),
      .METRIC_W  (METRIC_W),
      .BM_W      (BM_W),
      .SURVIVOR_W(SURVIVOR_W),
      .SYMBOL_W  (SYMBOL_W)
  ) u_acs (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_load_s0   (!started),
      .start_state_s0  (start_state),
      .acs_valid_s1    (issue),
      .old_metric_s1   (old_metric),
      .symbol_s1       ('0),
      .branch_metric_s1(branch_metric),
      .branch_enable_s1(branch_enable),
      .end_enable_s1   (end_enable),
      .old_survivor_s2 ('0),
      .acs_valid_s3    (acs_valid_s3),
      .new_metric_s3   (new_metric_s3),
      .new_survivor_s3 (new_survivor_s3),
      .winner_s3       (winner_s3),
      .winner_start_s3 (winner_start_s3)
  );

  // the winner is the lowest enabled branch with the largest candidate
  logic selection_exact;

  always_comb begin
    selection_exact = 1'b1;
    for (int e = 0; e < ENDS; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        logic [METRIC_W-1:0] candidate;
        logic signed [METRIC_W-1:0] margin;
        candidate = held_metric[held_start[e][j]] + METRIC_W'($signed(held_branch_metric[e][j]));
        margin = $signed(new_metric_s3[e] - candidate);
        if (held_end_enable[e] && held_branch_enable[j]) begin
          if ((margin < 0) || ((BRANCH_W'(j) < winner_s3[e]) && (margin == 0))) begin
            selection_exact = 1'b0;
          end
          if ((BRANCH_W'(j) == winner_s3[e])
              && ((margin != 0) || (winner_start_s3[e] != held_start[e][j]))) begin
            selection_exact = 1'b0;
          end
        end
      end
      if (held_end_enable[e] && !held_branch_enable[winner_s3[e]]) begin
        selection_exact = 1'b0;
      end
      if (!held_end_enable[e] && (new_metric_s3[e] != '0)) begin
        selection_exact = 1'b0;
      end
    end
  end

  a_selection_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || selection_exact);

  c_selection :
  cover property (@(posedge clk) disable iff (!rst_n) acs_valid_s3);

endmodule
