module pg_vit_acs_spread16_step_formal #(
    parameter  int unsigned STATES      = 16,
    parameter  int unsigned ENDS        = 4,
    parameter  int unsigned BRANCHES    = 4,
    parameter  int unsigned METRIC_W    = 16,
    parameter  int unsigned BM_W        = 13,
    parameter  int unsigned BM_LIMIT    = 3276,
    parameter  int unsigned MERGE_STEPS = 4,
    parameter  int unsigned DEPTH       = 0,
    localparam int unsigned STATE_W     = $clog2(STATES)
) (
    input logic                                           clk,
    input logic                                           acs_valid,
    input logic [  STATES-1:0][METRIC_W-1:0]              old_metric,
    input logic [    ENDS-1:0][BRANCHES-1:0][STATE_W-1:0] start_state,
    input logic [    ENDS-1:0][BRANCHES-1:0][   BM_W-1:0] branch_metric,
    input logic [BRANCHES-1:0]                            branch_enable,
    input logic [    ENDS-1:0]                            end_enable,
    input logic [METRIC_W-1:0]                            previous_best,
    input logic [METRIC_W-1:0]                            depth_best
);

  localparam int STEP_BOUND = BM_LIMIT;
  localparam int SPREAD_BOUND = 2 * MERGE_STEPS * BM_LIMIT;
  localparam int OLD_REACH = (DEPTH > 0) ? (DEPTH - 1) * BM_LIMIT : 0;
  localparam int NEW_REACH = DEPTH * BM_LIMIT;

  typedef logic signed [METRIC_W-1:0] difference_t;

  function automatic logic in_window(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b,
                                     input int low, input int high);
    difference_t difference;
    difference = $signed(a - b);
    return (difference >= low) && (difference <= high);
  endfunction

  function automatic logic in_range(input logic [BM_W-1:0] value);
    return ($signed(value) <= $signed(BM_W'(BM_LIMIT))) &&
        ($signed(value) >= -$signed(BM_W'(BM_LIMIT)));
  endfunction

  // reset in the first cycle only
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // hypotheses on the step issued
  logic branch_metrics_hold;
  logic spread_holds;
  logic drift_holds;
  logic [ENDS-1:0] floor_predecessor;

  always_comb begin
    branch_metrics_hold = 1'b1;
    spread_holds = 1'b1;
    floor_predecessor = '0;
    for (int e = 0; e < ENDS; e++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        if (!in_range(branch_metric[e][j])) begin
          branch_metrics_hold = 1'b0;
        end
        if (branch_enable[j] && !in_window(
                old_metric[u_acs.start_state_s1[e][j]], previous_best, -SPREAD_BOUND, 0
            )) begin
          spread_holds = 1'b0;
        end
        if (branch_enable[j] && in_window(
                old_metric[u_acs.start_state_s1[e][j]], depth_best, -OLD_REACH, OLD_REACH
            )) begin
          floor_predecessor[e] = 1'b1;
        end
      end
    end
    drift_holds = (DEPTH == 0) || in_window(previous_best, depth_best, -OLD_REACH, OLD_REACH);
  end

  always_comb begin
    if (rst_n && acs_valid) begin
      assume (branch_enable[0]);
      assume (branch_metrics_hold);
      assume (spread_holds);
      assume (drift_holds);
    end
  end

  // unit under proof
  logic acs_valid_s3;
  logic [ENDS-1:0][METRIC_W-1:0] new_metric_s3;

  pg_vit_acs #(
      .STATES  (STATES),
      .ENDS    (ENDS),
      .BRANCHES(BRANCHES),
      .METRIC_W(METRIC_W),
      .BM_W    (BM_W)
  ) u_acs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start_load_s0        (1'b1),
      .start_state_s0       (start_state),
      .acs_valid_s1         (rst_n && acs_valid),
      .old_metric_s1        (old_metric),
      .symbol_s1            ('0),
      .branch_metric_s1     (branch_metric),
      .branch_enable_s1     (branch_enable),
      .end_enable_s1        (end_enable),
      .branch_payload_s1    ('0),
      .old_survivor_s2      ('0),
      .old_state_payload_s2 ('0),
      .acs_valid_s3         (acs_valid_s3),
      .new_metric_s3        (new_metric_s3),
      .new_survivor_s3      (),
      .winner_s3            (),
      .winner_start_s3      (),
      .new_branch_payload_s3(),
      .new_state_payload_s3 ()
  );

  // references along the pipeline
  logic [METRIC_W-1:0] previous_best_s2;
  logic [METRIC_W-1:0] previous_best_s3;
  logic [METRIC_W-1:0] depth_best_s2;
  logic [METRIC_W-1:0] depth_best_s3;
  logic [ENDS-1:0] floor_predecessor_s2;
  logic [ENDS-1:0] floor_predecessor_s3;
  logic [ENDS-1:0] end_enable_s3;

  always_ff @(posedge clk) begin
    if (rst_n && acs_valid) begin
      previous_best_s2 <= previous_best;
      depth_best_s2 <= depth_best;
      floor_predecessor_s2 <= floor_predecessor;
    end
    if (u_acs.acs_valid_s2) begin
      previous_best_s3 <= previous_best_s2;
      depth_best_s3 <= depth_best_s2;
      floor_predecessor_s3 <= floor_predecessor_s2;
      end_enable_s3 <= u_acs.end_enable_s2;
    end
  end

  // ceiling against the previous best, floor against the best of DEPTH steps back
  logic [ENDS-1:0] ceiling_holds;
  logic [ENDS-1:0] floor_holds;
  logic [ENDS-1:0] ceiling_high;
  logic [ENDS-1:0] ceiling_low;
  logic [ENDS-1:0] floor_high;
  logic [ENDS-1:0] floor_low;

  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      ceiling_holds[e] = !end_enable_s3[e] ||
          in_window(new_metric_s3[e], previous_best_s3, -(SPREAD_BOUND + STEP_BOUND), STEP_BOUND);
      floor_holds[e] = !end_enable_s3[e] || !floor_predecessor_s3[e] ||
          in_window(new_metric_s3[e], depth_best_s3, -NEW_REACH, NEW_REACH);
      ceiling_high[e] = end_enable_s3[e] &&
          in_window(new_metric_s3[e], previous_best_s3, STEP_BOUND, STEP_BOUND);
      ceiling_low[e] = end_enable_s3[e] && in_window(
        new_metric_s3[e],
        previous_best_s3,
        -(SPREAD_BOUND + STEP_BOUND),
        -(SPREAD_BOUND + STEP_BOUND)
      );
      floor_high[e] = end_enable_s3[e] && floor_predecessor_s3[e] &&
          in_window(new_metric_s3[e], depth_best_s3, NEW_REACH, NEW_REACH);
      floor_low[e] = end_enable_s3[e] && floor_predecessor_s3[e] &&
          in_window(new_metric_s3[e], depth_best_s3, -NEW_REACH, -NEW_REACH);
    end
  end

  always_comb begin
    if (rst_n && acs_valid_s3) begin
      a_lemma : assert ((DEPTH == 0) ? (ceiling_holds == '1) : (floor_holds == '1));
    end
  end

  // both ends of the bound are reached
  c_ceiling_high :
  cover property (@(posedge clk) disable iff (!rst_n) acs_valid_s3 && (ceiling_high != '0));
  c_ceiling_low :
  cover property (@(posedge clk) disable iff (!rst_n) acs_valid_s3 && (ceiling_low != '0));
  c_floor_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      (DEPTH > 0) && acs_valid_s3 && (floor_high != '0));
  c_floor_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      (DEPTH > 0) && acs_valid_s3 && (floor_low != '0));

endmodule
