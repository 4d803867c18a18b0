module pg_vit_acs_merge_formal #(
    parameter  int unsigned STATES      = 4,
    parameter  int unsigned BRANCHES    = 2,
    parameter  int unsigned METRIC_W    = 7,
    parameter  int unsigned BM_W        = 3,
    parameter  int unsigned BM_LIMIT    = 3,
    parameter  int unsigned MERGE_STEPS = 4,
    localparam int unsigned STATE_W     = $clog2(STATES),
    localparam int unsigned BRANCH_W    = $clog2(BRANCHES)
) (
    input logic                                      clk,
    input logic [STATES-1:0][BRANCHES-1:0][BM_W-1:0] branch_metric
);

  localparam int unsigned SURVIVOR_W = 2;
  localparam int unsigned SYMBOL_W = 1;
  localparam int unsigned SPREAD_W = METRIC_W + 1;
  localparam int unsigned SPREAD_BOUND = 2 * MERGE_STEPS * BM_LIMIT;
  localparam int unsigned CANDIDATE_BOUND = SPREAD_BOUND + 2 * BM_LIMIT;
  localparam int STEP_LIMIT = int'(BM_LIMIT);

  typedef logic [STATES-1:0][STATES-1:0] reach_t;
  typedef logic [STATES-1:0][BRANCHES-1:0][STATE_W-1:0] table_t;
  typedef logic [STATES-1:0][METRIC_W-1:0] metrics_t;

  // reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // any table with distinct predecessors that merges in exactly MERGE_STEPS
  // symbols, held from the first cycle on
  table_t start_state;

  always_ff @(posedge clk) begin
    start_state <= start_state;
  end

  // reach[a][b]: some path of the given length runs from a to b
  function automatic reach_t reach_after(input int unsigned steps, input table_t table_start);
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

  function automatic logic distinct_predecessors(input table_t table_start);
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
        if (($signed(
                metrics[e][j]
            ) > $signed(
                BM_W'(BM_LIMIT)
            )) || ($signed(
                metrics[e][j]
            ) < -$signed(
                BM_W'(BM_LIMIT)
            ))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic signed [METRIC_W-1:0] signed_difference(input logic [METRIC_W-1:0] a,
                                                                   input logic [METRIC_W-1:0] b);
    return $signed(a - b);
  endfunction

  reach_t [MERGE_STEPS:1] reach;

  always_comb begin
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      reach[k] = reach_after(k, start_state);
    end
  end

  always_comb begin
    assume (reach[MERGE_STEPS] == '1);
    assume (distinct_predecessors(start_state));
    assume (metrics_in_range(branch_metric));
  end

  // one step every two cycles, starting from zero metrics
  logic issue_phase;
  logic first_step;
  logic acs_valid_s3;
  metrics_t old_metric;
  logic [STATES-1:0][SURVIVOR_W-1:0] old_survivor;
  metrics_t new_metric_s3;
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
      .clk                  (clk),
      .rst_n                (rst_n),
      .acs_valid_s1         (rst_n && !issue_phase),
      .old_metric_s1        (old_metric),
      .start_state_s1       (start_state),
      .symbol_s1            ('0),
      .branch_metric_s1     (branch_metric),
      .branch_enable_s1     ('1),
      .end_enable_s1        ('1),
      .branch_payload_s1    ('0),
      .old_survivor_s2      (old_survivor),
      .old_state_payload_s2 ('0),
      .acs_valid_s3         (acs_valid_s3),
      .new_metric_s3        (new_metric_s3),
      .new_survivor_s3      (new_survivor_s3),
      .winner_s3            (winner_s3),
      .winner_start_s3      (winner_start_s3),
      .new_branch_payload_s3(),
      .new_state_payload_s3 ()
  );

  // metrics of the last MERGE_STEPS + 1 symbols, zero before the first
  metrics_t [MERGE_STEPS+1:1] history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (acs_valid_s3) begin
      history <= {history[MERGE_STEPS:1], new_metric_s3};
    end
  end

  // operands of the step in flight
  metrics_t issued_metric;
  logic [STATES-1:0][BRANCHES-1:0][BM_W-1:0] issued_branch_metric;

  always_ff @(posedge clk) begin
    if (rst_n && !issue_phase) begin
      issued_metric <= old_metric;
      issued_branch_metric <= branch_metric;
    end
  end

  // candidates of the step in flight, as the compare stage must hold them
  logic candidates_hold;

  always_comb begin
    candidates_hold = 1'b1;
    for (int e = 0; e < STATES; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        if (u_acs.candidate_s2[e][j] != issued_metric[start_state[e][j]] + METRIC_W'($signed(
                issued_branch_metric[e][j]
            ))) begin
          candidates_hold = 1'b0;
        end
      end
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
        margin = signed_difference(new_metric_s3[e], candidate);
        if ((margin < 0) || (margin > METRIC_W'(CANDIDATE_BOUND))) begin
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
  logic [MERGE_STEPS:1][STATES-1:0][STATE_W-1:0] ancestor;
  logic [MERGE_STEPS:1][STATES-1:0][STATE_W-1:0] ancestor_next;

  always_comb begin
    for (int e = 0; e < STATES; e++) begin
      ancestor_next[1][e] = winner_start_s3[e];
      for (int k = 2; k <= MERGE_STEPS; k++) begin
        ancestor_next[k][e] = ancestor[k-1][winner_start_s3[e]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acs_valid_s3) begin
      ancestor <= ancestor_next;
    end
  end

  // every pair of metrics, now and in the history, within the spread bound
  function automatic logic spread_holds(input metrics_t metric);
    for (int a = 0; a < STATES; a++) begin
      for (int b = 0; b < STATES; b++) begin
        if (signed_difference(metric[a], metric[b]) > $signed(METRIC_W'(SPREAD_BOUND))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // a state lies within k * BM_LIMIT of its ancestor k symbols back, at most
  // k * BM_LIMIT below any state that reaches it in k symbols, and at most
  // SPREAD_BOUND + k * BM_LIMIT above any state of k symbols ago
  function automatic logic path_bounds_hold(input metrics_t metric, input metrics_t earlier,
                                            input int unsigned steps, input reach_t reach_steps,
                                            input logic [STATES-1:0][STATE_W-1:0] path_start);
    for (int e = 0; e < STATES; e++) begin
      logic signed [METRIC_W-1:0] path_difference;
      path_difference = signed_difference(metric[e], earlier[path_start[e]]);
      if ((path_difference < -METRIC_W'(int'(steps) * STEP_LIMIT))
          || (path_difference > METRIC_W'(int'(steps) * STEP_LIMIT))) begin
        return 1'b0;
      end
      for (int a = 0; a < STATES; a++) begin
        logic signed [METRIC_W-1:0] difference;
        difference = signed_difference(metric[e], earlier[a]);
        if (reach_steps[a][e] && (difference < -METRIC_W'(int'(steps) * STEP_LIMIT))) begin
          return 1'b0;
        end
        if (difference > METRIC_W'(int'(SPREAD_BOUND) + int'(steps) * STEP_LIMIT)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // the same bounds between the stored metrics, so each step starts from them
  logic history_bounds_hold;

  always_comb begin
    history_bounds_hold = 1'b1;
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      if (!path_bounds_hold(history[1], history[k+1], k, reach[k], ancestor[k])) begin
        history_bounds_hold = 1'b0;
      end
    end
  end

  logic bounds_hold;
  logic history_spread_holds;

  always_comb begin
    bounds_hold = 1'b1;
    history_spread_holds = 1'b1;
    for (int k = 1; k <= MERGE_STEPS + 1; k++) begin
      if (!spread_holds(history[k])) begin
        history_spread_holds = 1'b0;
      end
    end
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      for (int e = 0; e < STATES; e++) begin
        logic signed [METRIC_W-1:0] path_difference;
        path_difference = signed_difference(new_metric_s3[e], history[k][ancestor_next[k][e]]);
        if ((path_difference < -METRIC_W'(k * STEP_LIMIT))
            || (path_difference > METRIC_W'(k * STEP_LIMIT))) begin
          bounds_hold = 1'b0;
        end
        for (int a = 0; a < STATES; a++) begin
          logic signed [METRIC_W-1:0] difference;
          difference = signed_difference(new_metric_s3[e], history[k][a]);
          if (reach[k][a][e] && (difference < -METRIC_W'(k * STEP_LIMIT))) begin
            bounds_hold = 1'b0;
          end
          if (difference > METRIC_W'(int'(SPREAD_BOUND) + k * STEP_LIMIT)) begin
            bounds_hold = 1'b0;
          end
        end
      end
    end
  end

  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acs_valid_s3 == (!issue_phase && !first_step)) && (u_acs.acs_valid_s2 == issue_phase));

  a_first_history :
  assert property (@(posedge clk) disable iff (!rst_n) !first_step || (history == '0));

  a_issued_history :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_phase || (issued_metric == history[1]));

  a_candidates :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_phase || candidates_hold);

  a_selection :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || selection_holds);

  a_history_spread :
  assert property (@(posedge clk) disable iff (!rst_n) history_spread_holds);

  a_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || bounds_hold);

  a_history_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) history_bounds_hold);

  a_spread_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid_s3 || spread_holds(
      new_metric_s3
  ));

endmodule
