module pg_vit_acs_spread_formal #(
    parameter  int unsigned STATES      = 4,
    parameter  int unsigned BRANCHES    = 2,
    parameter  int unsigned METRIC_W    = 6,
    parameter  int unsigned BM_W        = 3,
    parameter  int unsigned BM_LIMIT    = 3,
    parameter  int unsigned MERGE_STEPS = 4,
    parameter  int          GOAL        = -1,
    localparam int unsigned STATE_W     = $clog2(STATES),
    localparam int unsigned BRANCH_W    = $clog2(BRANCHES)
) (
    input logic                                      clk,
    input logic [STATES-1:0][BRANCHES-1:0][BM_W-1:0] branch_metric
);

  localparam int unsigned SYMBOL_W = 1;
  localparam int unsigned SPREAD_BOUND = 2 * MERGE_STEPS * BM_LIMIT;
  localparam int unsigned CANDIDATE_BOUND = SPREAD_BOUND + 2 * BM_LIMIT;
  localparam int unsigned REACH_LEMMA = STATES + 2;
  localparam int unsigned SPREAD_LEMMA = REACH_LEMMA + 2 * MERGE_STEPS;
  localparam int unsigned LEMMAS = SPREAD_LEMMA + MERGE_STEPS + 3;
  localparam logic signed [BM_W-1:0] BM_HIGHEST = BM_W'(BM_LIMIT);

  typedef logic [STATES-1:0][STATES-1:0] reach_t;
  typedef logic [STATES-1:0][BRANCHES-1:0][STATE_W-1:0] table_t;
  typedef logic [STATES-1:0][BRANCHES-1:0][BM_W-1:0] branch_metrics_t;
  typedef logic [STATES-1:0][METRIC_W-1:0] metrics_t;
  typedef logic signed [METRIC_W-1:0] difference_t;

  function automatic difference_t signed_difference(input logic [METRIC_W-1:0] a,
                                                    input logic [METRIC_W-1:0] b);
    return $signed(a - b);
  endfunction

  function automatic difference_t limit(input int unsigned value);
    return $signed(METRIC_W'(value));
  endfunction

  function automatic logic near(input difference_t difference, input int unsigned bound);
    return (difference <= limit(bound)) && (difference >= -limit(bound));
  endfunction

  function automatic logic in_range(input branch_metrics_t metrics);
    for (int e = 0; e < STATES; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        logic signed [BM_W-1:0] value;
        value = $signed(metrics[e][j]);
        if ((value > BM_HIGHEST) || (value < -BM_HIGHEST)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // table and branch enables hold their arbitrary first values
  table_t start_state;
  logic [BRANCHES-1:0] branch_enable;

  always_ff @(posedge clk) begin
    start_state   <= start_state;
    branch_enable <= branch_enable;
  end

  // reach[k][a][e]: a path of k enabled branches runs from a to e
  reach_t [MERGE_STEPS:0] reach;

  always_comb begin
    reach[0] = '0;
    for (int a = 0; a < STATES; a++) begin
      reach[0][a][a] = 1'b1;
    end
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      reach[k] = '0;
      for (int a = 0; a < STATES; a++) begin
        for (int e = 0; e < STATES; e++) begin
          for (int j = 0; j < BRANCHES; j++) begin
            if (branch_enable[j] && reach[k-1][a][start_state[e][j]]) begin
              reach[k][a][e] = 1'b1;
            end
          end
        end
      end
    end
  end

  // environment
  always_comb begin
    assume (reach[MERGE_STEPS] == '1);
    assume (branch_enable[0]);
    assume (in_range(branch_metric));
  end

  // one step every two cycles, starting from zero metrics
  logic issue_phase;
  logic first_step;
  logic acs_valid_s3;
  metrics_t old_metric;
  metrics_t new_metric_s3;
  logic [STATES-1:0][BRANCH_W-1:0] winner_s3;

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

  assign old_metric = first_step ? '0 : new_metric_s3;

  pg_vit_acs #(
      .STATES  (STATES),
      .ENDS    (STATES),
      .BRANCHES(BRANCHES),
      .METRIC_W(METRIC_W),
      .BM_W    (BM_W),
      .SYMBOL_W(SYMBOL_W)
  ) u_acs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start_load_s0        (1'b1),
      .start_state_s0       (start_state),
      .acs_valid_s1         (rst_n && !issue_phase),
      .old_metric_s1        (old_metric),
      .symbol_s1            ('0),
      .branch_metric_s1     (branch_metric),
      .branch_enable_s1     (branch_enable),
      .end_enable_s1        ('1),
      .branch_payload_s1    ('0),
      .old_survivor_s2      ('0),
      .old_state_payload_s2 ('0),
      .acs_valid_s3         (acs_valid_s3),
      .new_metric_s3        (new_metric_s3),
      .new_survivor_s3      (),
      .winner_s3            (winner_s3),
      .winner_start_s3      (),
      .new_branch_payload_s3(),
      .new_state_payload_s3 ()
  );

  // metrics of the last completed step
  metrics_t metric;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric <= '0;
    end else if (acs_valid_s3) begin
      metric <= new_metric_s3;
    end
  end

  // branch metrics of the step in flight
  branch_metrics_t issued_branch_metric;

  always_ff @(posedge clk) begin
    if (rst_n && !issue_phase) begin
      issued_branch_metric <= branch_metric;
    end
  end

  // best state now
  logic [STATE_W-1:0] best_now;

  always_comb begin
    best_now = '0;
    for (int e = 1; e < STATES; e++) begin
      if (signed_difference(metric[e], metric[best_now]) > 0) begin
        best_now = STATE_W'(e);
      end
    end
  end

  // best state and metric k steps back, zero before the first step
  logic [MERGE_STEPS:1][ STATE_W-1:0] best_state;
  logic [MERGE_STEPS:1][METRIC_W-1:0] best_metric;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_state  <= '0;
      best_metric <= '0;
    end else if (acs_valid_s3) begin
      best_state  <= {best_state[MERGE_STEPS-1:1], best_now};
      best_metric <= {best_metric[MERGE_STEPS-1:1], metric[best_now]};
    end
  end

  // candidates of the step in flight
  logic [STATES-1:0][BRANCHES-1:0][METRIC_W-1:0] candidate;

  always_comb begin
    for (int e = 0; e < STATES; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        candidate[e][j] = metric[start_state[e][j]] +
            METRIC_W'($signed(issued_branch_metric[e][j]));
      end
    end
  end

  // pipeline
  logic phase_holds;
  logic issued_in_range;
  logic operands_hold;
  logic pipeline_holds;

  assign phase_holds = (acs_valid_s3 == (!issue_phase && !first_step))
      && (u_acs.acs_valid_s2 == issue_phase) && (!first_step || (metric == '0));
  assign issued_in_range = in_range(issued_branch_metric);
  assign operands_hold = issued_in_range && (u_acs.start_state_s2 == start_state)
      && (u_acs.branch_enable_s2 == branch_enable) && (u_acs.end_enable_s2 == '1);
  assign pipeline_holds = phase_holds
      && ((first_step && !issue_phase) || (operands_hold && (u_acs.candidate_s2 == candidate)));

  // every state has a successor
  logic successors_exist;

  always_comb begin
    successors_exist = 1'b1;
    for (int a = 0; a < STATES; a++) begin
      if (reach[1][a] == '0) begin
        successors_exist = 1'b0;
      end
    end
  end

  // enabled candidates of one end lie within CANDIDATE_BOUND of each other
  logic candidate_spread_holds;

  always_comb begin
    candidate_spread_holds = 1'b1;
    for (int e = 0; e < STATES; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        for (int k = 0; k < BRANCHES; k++) begin
          difference_t difference;
          difference = signed_difference(u_acs.candidate_s2[e][j], u_acs.candidate_s2[e][k]);
          if (branch_enable[j] && branch_enable[k] && (difference > limit(CANDIDATE_BOUND))) begin
            candidate_spread_holds = 1'b0;
          end
        end
      end
    end
  end

  // each new metric is its winner's candidate, and no enabled candidate is larger
  logic [STATES-1:0] selection_holds;

  always_comb begin
    for (int e = 0; e < STATES; e++) begin
      selection_holds[e] = 1'b1;
      for (int j = 0; j < BRANCHES; j++) begin
        difference_t margin;
        margin = signed_difference(new_metric_s3[e], u_acs.candidate_s2[e][j]);
        if (branch_enable[j] && ((margin < 0) || (margin > limit(CANDIDATE_BOUND)))) begin
          selection_holds[e] = 1'b0;
        end
        if ((BRANCH_W'(j) == winner_s3[e]) && ((margin != 0) || !branch_enable[j])) begin
          selection_holds[e] = 1'b0;
        end
      end
    end
  end

  // a state that the best state of k steps back reaches in k steps lies
  // within k * BM_LIMIT of that best metric, below and above
  logic [MERGE_STEPS:1] reach_floor_holds;
  logic [MERGE_STEPS:1] reach_ceiling_holds;

  always_comb begin
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      reach_floor_holds[k]   = 1'b1;
      reach_ceiling_holds[k] = 1'b1;
      for (int e = 0; e < STATES; e++) begin
        difference_t difference;
        difference = signed_difference(metric[e], best_metric[k]);
        if (reach[k][best_state[k]][e] && (difference < -limit(k * BM_LIMIT))) begin
          reach_floor_holds[k] = 1'b0;
        end
        if (reach[k][best_state[k]][e] && (difference > limit(k * BM_LIMIT))) begin
          reach_ceiling_holds[k] = 1'b0;
        end
      end
    end
  end

  // spread and best state
  logic spread_holds;
  logic best_holds;

  always_comb begin
    spread_holds = 1'b1;
    best_holds   = 1'b1;
    for (int a = 0; a < STATES; a++) begin
      for (int b = 0; b < STATES; b++) begin
        if (signed_difference(metric[a], metric[b]) > limit(SPREAD_BOUND)) begin
          spread_holds = 1'b0;
        end
      end
      if (signed_difference(metric[best_now], metric[a]) < 0) begin
        best_holds = 1'b0;
      end
    end
  end

  // the best metric drifts by at most k * BM_LIMIT in k steps
  logic [MERGE_STEPS:1] best_drift_holds;

  always_comb begin
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      best_drift_holds[k] = near(signed_difference(metric[best_now], best_metric[k]), k * BM_LIMIT);
    end
  end

  // lemmas in proof order
  logic [LEMMAS-1:0] lemma;

  always_comb begin
    lemma[0] = pipeline_holds;
    lemma[1] = successors_exist;
    for (int e = 0; e < STATES; e++) begin
      lemma[e+2] = !acs_valid_s3 || selection_holds[e];
    end
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      lemma[REACH_LEMMA+2*k-2] = reach_floor_holds[k];
      lemma[REACH_LEMMA+2*k-1] = reach_ceiling_holds[k];
    end
    lemma[SPREAD_LEMMA]   = spread_holds;
    lemma[SPREAD_LEMMA+1] = (first_step && !issue_phase) || candidate_spread_holds;
    lemma[SPREAD_LEMMA+2] = best_holds;
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      lemma[SPREAD_LEMMA+k+2] = best_drift_holds[k];
    end
  end

  // the goal is proved from every lemma in the cycles before and from the
  // lemmas of lower number in the same cycle
  logic [LEMMAS-1:0] lemma_before;
  logic [LEMMAS-1:0] lemma_assumed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lemma_before <= '1;
    end else begin
      lemma_before <= lemma;
    end
  end

  always_comb begin
    for (int i = 0; i < LEMMAS; i++) begin
      lemma_assumed[i] = (i >= GOAL) || lemma[i];
    end
  end

  // keep the goal an immediate assertion, because a concurrent one samples the
  // cycle before, which lemma_before already assumes, and would pass vacuously
  always_comb begin
    if (rst_n) begin
      assume (lemma_before == '1);
      assume (lemma_assumed == '1);
      a_lemma : assert ((GOAL < 0) ? (lemma == '1) : lemma[GOAL]);
    end
  end

  // a table that needs every merge step, with the spread at its bound
  logic spread_at_bound;

  always_comb begin
    spread_at_bound = 1'b0;
    for (int a = 0; a < STATES; a++) begin
      for (int b = 0; b < STATES; b++) begin
        if (signed_difference(metric[a], metric[b]) == limit(SPREAD_BOUND)) begin
          spread_at_bound = 1'b1;
        end
      end
    end
  end

  c_spread_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      (reach[MERGE_STEPS-1] != '1) && spread_at_bound);

endmodule
