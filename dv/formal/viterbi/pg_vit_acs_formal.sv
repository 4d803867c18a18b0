module pg_vit_acs_formal #(
    parameter  int unsigned STATES      = 2,
    parameter  int unsigned BRANCHES    = 2,
    parameter  int unsigned METRIC_W    = 6,
    parameter  int unsigned BM_W        = 3,
    parameter  int unsigned BM_LIMIT    = 3,
    parameter  int unsigned REACH_STEPS = 2,
    localparam int unsigned STATE_W     = $clog2(STATES),
    localparam int unsigned BRANCH_W    = $clog2(BRANCHES)
) (
    input logic                                      clk,
    input logic [STATES-1:0][BRANCHES-1:0][BM_W-1:0] branch_metric
);

  localparam int unsigned SURVIVOR_W = 2;
  localparam int unsigned SYMBOL_W = 1;
  localparam int unsigned SPREAD_W = METRIC_W + 1;
  localparam int unsigned SPREAD_BOUND = 2 * REACH_STEPS * BM_LIMIT;
  localparam int unsigned SPREAD_LIMIT = 2 ** (METRIC_W - 1);
  localparam int STEP_LIMIT = int'(BM_LIMIT);

  typedef logic [STATES-1:0][STATES-1:0] reach_t;

  // reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // the table holds its arbitrary initial value
  logic [STATES-1:0][BRANCHES-1:0][STATE_W-1:0] start_state;

  always_ff @(posedge clk) begin
    start_state <= start_state;
  end

  // reach[a][b]: some path of the given length runs from a to b
  function automatic reach_t reach_after(
      input int unsigned steps, input logic [STATES-1:0][BRANCHES-1:0][STATE_W-1:0] table_start);
    reach_t reach;
    reach_t next;
    reach = '0;
    for (int a = 0; a < STATES; a++) begin
      reach[a][a] = 1'b1;
    end
    for (int unsigned step = 0; step < steps; step++) begin
      next = '0;
      for (int a = 0; a < STATES; a++) begin
        for (int e = 0; e < STATES; e++) begin
          for (int j = 0; j < BRANCHES; j++) begin
            if (reach[a][table_start[e][j]]) begin
              next[a][e] = 1'b1;
            end
          end
        end
      end
      reach = next;
    end
    return reach;
  endfunction

  function automatic logic distinct_predecessors(
      input logic [STATES-1:0][BRANCHES-1:0][STATE_W-1:0] table_start);
    for (int e = 0; e < STATES; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        for (int k = j + 1; k < BRANCHES; k++) begin
          if (table_start[e][j] == table_start[e][k]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic metrics_in_range(
      input logic [STATES-1:0][BRANCHES-1:0][BM_W-1:0] metrics);
    for (int e = 0; e < STATES; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        if ($signed(
                metrics[e][j]
            ) > $signed(
                BM_W'(BM_LIMIT)
            ) || $signed(
                metrics[e][j]
            ) < -$signed(
                BM_W'(BM_LIMIT)
            )) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  always_comb begin
    assume (reach_after(REACH_STEPS, start_state) == '1);
    assume (distinct_predecessors(start_state));
    assume (metrics_in_range(branch_metric));
  end

  // one step every two cycles, starting from zero metrics
  logic issue_phase;
  logic first_step;
  logic acs_valid_s3;
  logic [STATES-1:0][METRIC_W-1:0] old_metric;
  logic [STATES-1:0][SURVIVOR_W-1:0] old_survivor;
  logic [STATES-1:0][METRIC_W-1:0] new_metric_s3;
  logic [STATES-1:0][SURVIVOR_W-1:0] new_survivor_s3;
  logic [STATES-1:0][BRANCH_W-1:0] winner_s3;
  logic [STATES-1:0][STATE_W-1:0] winner_start_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_phase <= 1'b0;
      first_step  <= 1'b1;
    end else begin
      issue_phase <= !issue_phase;
      if (!issue_phase) begin
        first_step <= 1'b0;
      end
    end
  end

  assign old_metric   = first_step ? '0 : new_metric_s3;
  assign old_survivor = first_step ? '0 : new_survivor_s3;

  pg_vit_acs #(
      .STATES    (STATES),
      .ENDS      (STATES),
      .BRANCHES  (BRANCHES),
      .METRIC_W  (METRIC_W),
      .BM_W      (BM_W),
      .SURVIVOR_W(SURVIVOR_W),
      .SYMBOL_W  (SYMBOL_W)
  ) u_acs (
      .clk             (clk),
      .rst_n           (rst_n),
      .acs_valid_s1    (rst_n && !issue_phase),
      .old_metric_s1   (old_metric),
      .start_state_s1  (start_state),
      .symbol_s1       ('0),
      .branch_metric_s1(branch_metric),
      .branch_enable_s1('1),
      .end_enable_s1   ('1),
      .old_survivor_s2 (old_survivor),
      .acs_valid_s3    (acs_valid_s3),
      .new_metric_s3   (new_metric_s3),
      .new_survivor_s3 (new_survivor_s3),
      .winner_s3       (winner_s3),
      .winner_start_s3 (winner_start_s3)
  );

  // metrics of the last K steps, zero before the first
  logic [REACH_STEPS-1:0][STATES-1:0][METRIC_W-1:0] history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (acs_valid_s3) begin
      history <= {history[REACH_STEPS-2:0], new_metric_s3};
    end
  end

  // operands of the step in flight
  logic [STATES-1:0][METRIC_W-1:0] issued_metric;
  logic [STATES-1:0][BRANCHES-1:0][BM_W-1:0] issued_branch_metric;

  always_ff @(posedge clk) begin
    if (rst_n && !issue_phase) begin
      issued_metric <= old_metric;
      issued_branch_metric <= branch_metric;
    end
  end

  // the new metric is the candidate of its winner and the largest candidate
  logic selection_holds;

  always_comb begin
    selection_holds = 1'b1;
    for (int e = 0; e < STATES; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        logic [METRIC_W-1:0] candidate;
        logic signed [METRIC_W-1:0] margin;
        candidate = issued_metric[start_state[e][j]] +
            METRIC_W'($signed(issued_branch_metric[e][j]));
        margin = $signed(new_metric_s3[e] - candidate);
        if ((margin < 0) || (margin > METRIC_W'(SPREAD_BOUND + 2 * BM_LIMIT))) begin
          selection_holds = 1'b0;
        end
        if ((BRANCH_W'(j) == winner_s3[e])
            && ((margin != 0) || (winner_start_s3[e] != start_state[e][j]))) begin
          selection_holds = 1'b0;
        end
      end
    end
  end

  // states on the survivor paths, k symbols back
  logic [REACH_STEPS-1:0][STATES-1:0][STATE_W-1:0] ancestor;
  logic [REACH_STEPS-1:0][STATES-1:0][STATE_W-1:0] ancestor_next;

  always_comb begin
    for (int e = 0; e < STATES; e++) begin
      ancestor_next[0][e] = winner_start_s3[e];
      for (int k = 1; k < REACH_STEPS; k++) begin
        ancestor_next[k][e] = ancestor[k-1][winner_start_s3[e]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acs_valid_s3) begin
      ancestor <= ancestor_next;
    end
  end

  function automatic logic signed [METRIC_W-1:0] signed_difference(input logic [METRIC_W-1:0] a,
                                                                   input logic [METRIC_W-1:0] b);
    return $signed(a - b);
  endfunction

  // a state lies at most k * BM_LIMIT below any state that reaches it in k
  // symbols, at most SPREAD_BOUND + k * BM_LIMIT above any state of k symbols
  // ago, and within k * BM_LIMIT of its ancestor
  logic lower_bounds_hold;
  logic upper_bounds_hold;
  logic ancestors_hold;

  always_comb begin
    lower_bounds_hold = 1'b1;
    upper_bounds_hold = 1'b1;
    ancestors_hold = 1'b1;
    for (int k = 1; k <= REACH_STEPS; k++) begin
      reach_t reach;
      reach = reach_after(k, start_state);
      for (int e = 0; e < STATES; e++) begin
        logic signed [METRIC_W-1:0] path_difference;
        path_difference = signed_difference(new_metric_s3[e], history[k-1][ancestor_next[k-1][e]]);
        if ((path_difference < -METRIC_W'(k * STEP_LIMIT))
            || (path_difference > METRIC_W'(k * STEP_LIMIT))) begin
          ancestors_hold = 1'b0;
        end
        for (int a = 0; a < STATES; a++) begin
          logic signed [METRIC_W-1:0] difference;
          logic signed [METRIC_W-1:0] step_bound;
          logic signed [METRIC_W-1:0] far_bound;
          difference = signed_difference(new_metric_s3[e], history[k-1][a]);
          step_bound = METRIC_W'(k * STEP_LIMIT);
          far_bound  = METRIC_W'(int'(SPREAD_BOUND) + k * STEP_LIMIT);
          if (reach[a][e] && (difference < -step_bound)) begin
            lower_bounds_hold = 1'b0;
          end
          if (difference > far_bound) begin
            upper_bounds_hold = 1'b0;
          end
        end
      end
    end
  end

  // spread of a set of metrics, as signed differences to state 0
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

  logic [SPREAD_W-1:0] spread;
  logic history_spread_hold;

  always_comb begin
    spread = spread_of(new_metric_s3);
    history_spread_hold = 1'b1;
    for (int k = 0; k < REACH_STEPS; k++) begin
      if (spread_of(history[k]) > SPREAD_W'(SPREAD_BOUND)) begin
        history_spread_hold = 1'b0;
      end
    end
  end

  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      acs_valid_s3 == (!issue_phase && !first_step));

  a_first_history :
  assert property (@(posedge clk) disable iff (!rst_n) !first_step || (history == '0));

  a_selection :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || selection_holds);

  a_history_spread :
  assert property (@(posedge clk) disable iff (!rst_n) history_spread_hold);

  a_lower_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || lower_bounds_hold);

  a_upper_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || upper_bounds_hold);

  a_ancestors :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || ancestors_hold);

  a_spread_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !acs_valid_s3 || (spread <= SPREAD_W'(SPREAD_BOUND)));

  a_spread_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !acs_valid_s3 || (spread < SPREAD_W'(SPREAD_LIMIT)));

endmodule
