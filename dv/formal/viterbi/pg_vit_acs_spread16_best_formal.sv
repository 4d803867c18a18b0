module pg_vit_acs_spread16_best_formal #(
    parameter  int unsigned STATES      = 16,
    parameter  int unsigned METRIC_W    = 16,
    parameter  int unsigned BM_LIMIT    = 3276,
    parameter  int unsigned MERGE_STEPS = 4,
    localparam int unsigned STATE_W     = $clog2(STATES)
) (
    input logic [    STATE_W:0]               state_count,
    input logic [   STATES-1:0][METRIC_W-1:0] metric,
    input logic [MERGE_STEPS:1][METRIC_W-1:0] depth_best,
    input logic [MERGE_STEPS:1][ STATE_W-1:0] witness,
    input logic [  STATE_W-1:0]               best,
    input logic [  STATE_W-1:0]               first,
    input logic [  STATE_W-1:0]               second
);

  localparam int STEP_BOUND = BM_LIMIT;
  localparam int SPREAD_BOUND = 2 * MERGE_STEPS * BM_LIMIT;
  localparam int MERGE_REACH = MERGE_STEPS * BM_LIMIT;

  typedef logic signed [METRIC_W-1:0] difference_t;

  function automatic logic in_window(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b,
                                     input int low, input int high);
    difference_t difference;
    difference = $signed(a - b);
    return (difference >= low) && (difference <= high);
  endfunction

  function automatic logic beats(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b);
    difference_t difference;
    difference = $signed(a - b);
    return difference > 0;
  endfunction

  // hypotheses from the step lemmas
  logic ceiling_holds;
  logic merge_floor_holds;
  logic witness_floor_holds;
  logic previous_drift_holds;

  always_comb begin
    ceiling_holds = 1'b1;
    merge_floor_holds = 1'b1;
    for (int e = 0; e < STATES; e++) begin
      if ((e < state_count) && !in_window(
              metric[e], depth_best[1], -(SPREAD_BOUND + STEP_BOUND), STEP_BOUND
          )) begin
        ceiling_holds = 1'b0;
      end
      if ((e < state_count) && !in_window(
              metric[e], depth_best[MERGE_STEPS], -MERGE_REACH, MERGE_REACH
          )) begin
        merge_floor_holds = 1'b0;
      end
    end
    witness_floor_holds  = 1'b1;
    previous_drift_holds = 1'b1;
    for (int k = 1; k < MERGE_STEPS; k++) begin
      if ((witness[k] >= state_count) || !in_window(
              metric[witness[k]], depth_best[k], -k * STEP_BOUND, k * STEP_BOUND
          )) begin
        witness_floor_holds = 1'b0;
      end
    end
    for (int k = 2; k <= MERGE_STEPS; k++) begin
      if (!in_window(
              depth_best[1], depth_best[k], -(k - 1) * STEP_BOUND, (k - 1) * STEP_BOUND
          )) begin
        previous_drift_holds = 1'b0;
      end
    end
  end

  // a state that no other state beats
  logic best_holds;

  always_comb begin
    best_holds = best < state_count;
    for (int e = 0; e < STATES; e++) begin
      if ((e < state_count) && beats(metric[e], metric[best])) begin
        best_holds = 1'b0;
      end
    end
  end

  always_comb begin
    assume ((state_count >= 1) && (state_count <= STATES));
    assume (ceiling_holds);
    assume (merge_floor_holds);
    assume (witness_floor_holds);
    assume (previous_drift_holds);
    assume (best_holds);
  end

  // spread against the new best, drift of the new best
  logic spread_holds;
  logic drift_holds;
  logic spread_at_bound;
  logic drift_at_bound;

  always_comb begin
    spread_holds = 1'b1;
    spread_at_bound = 1'b0;
    for (int e = 0; e < STATES; e++) begin
      if ((e < state_count) && !in_window(metric[e], metric[best], -SPREAD_BOUND, 0)) begin
        spread_holds = 1'b0;
      end
      if ((e < state_count) && in_window(
              metric[e], metric[best], -SPREAD_BOUND, -SPREAD_BOUND
          )) begin
        spread_at_bound = 1'b1;
      end
    end
    drift_holds = 1'b1;
    drift_at_bound = 1'b1;
    for (int k = 1; k <= MERGE_STEPS; k++) begin
      if (!in_window(metric[best], depth_best[k], -k * STEP_BOUND, k * STEP_BOUND)) begin
        drift_holds = 1'b0;
      end
      if (!in_window(metric[best], depth_best[k], k * STEP_BOUND, k * STEP_BOUND)) begin
        drift_at_bound = 1'b0;
      end
    end
  end

  // beats agrees with the order of the offsets from the merge reference, so
  // the state of largest offset is one that no other state beats
  difference_t first_offset;
  difference_t second_offset;
  logic order_holds;

  assign first_offset = $signed(metric[first] - depth_best[MERGE_STEPS]);
  assign second_offset = $signed(metric[second] - depth_best[MERGE_STEPS]);
  assign order_holds = (first >= state_count) || (second >= state_count) || (beats(
      metric[first], metric[second]
  ) == (first_offset > second_offset));

  always_comb begin
    a_order : assert (order_holds);
    a_spread : assert (spread_holds);
    a_drift : assert (drift_holds);
    c_spread_at_bound : cover (spread_at_bound && (state_count == STATES));
    c_drift_at_bound : cover (drift_at_bound);
  end

endmodule
