module pg_viterbi_checker
  import pg_pkg::*;
#(
    parameter int unsigned LATENCY = 14,
    parameter int unsigned ENDS = 4,
    parameter int unsigned ROW_ADDR_W = 6,
    parameter int unsigned JOB_SLOTS = 4
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                bmu_vit_valid,
    input logic       [           1:0]                         bmu_vit_cycle,
    input job_t                                                bmu_vit_job,
    input logic                                                context_read_enable,
    input logic       [ROW_ADDR_W-1:0]                         context_read_address,
    input logic                                                context_write_enable,
    input logic       [ROW_ADDR_W-1:0]                         context_write_address,
    input logic                                                acs_valid,
    input logic       [           1:0]                         acs_cycle,
    input logic       [     STATE_W:0]                         acs_num_states,
    input logic                                                acs_write,
    input logic       [      ENDS-1:0][    PM_W-1:0]           acs_metric,
    input logic       [      ENDS-1:0][BRANCH_W-1:0]           acs_winner,
    input logic                                                candidate_valid,
    input logic       [      ENDS-1:0][BRANCHES-1:0][PM_W-1:0] candidate,
    input logic       [  BRANCHES-1:0]                         candidate_branch_enable,
    input logic       [      ENDS-1:0]                         candidate_end_enable,
    input logic                                                vit_det_valid,
    input job_t                                                vit_det_job,
    input depth_one_t                                          vit_det_branch,
    input logic                                                vit_egress_valid,
    input decision_t                                           vit_egress_decision
);

  localparam int unsigned SPREAD_W = PM_W + 2;
  localparam int unsigned SPREAD_LIMIT = 2 ** (PM_W - 1);
  localparam int unsigned MERGE_STEPS = 4;
  localparam int unsigned SPREAD_BOUND = 2 * MERGE_STEPS * BM_LIMIT;
  localparam int unsigned CANDIDATE_BOUND = SPREAD_BOUND + 2 * BM_LIMIT;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned WRITE_BACK_LIMIT = 32;
  localparam logic [1:0] LAST_CYCLE = 2'(SLOT_CYCLES - 1);
  localparam int unsigned COUNT_W = 4;

  // metric spread over the valid states of one job
  logic [STATES-1:0][PM_W-1:0] metric_gathered;
  logic [STATES-1:0][PM_W-1:0] metric_complete;
  logic signed [SPREAD_W-1:0] spread_high;
  logic signed [SPREAD_W-1:0] spread_low;
  logic [SPREAD_W-1:0] spread;

  always_ff @(posedge clk) begin
    if (acs_valid) begin
      for (int k = 0; k < ENDS; k++) begin
        metric_gathered[{acs_cycle, 2'(k)}] <= acs_metric[k];
      end
    end
  end

  always_comb begin
    metric_complete = metric_gathered;
    for (int k = 0; k < ENDS; k++) begin
      metric_complete[{acs_cycle, 2'(k)}] = acs_metric[k];
    end
    spread_high = '0;
    spread_low  = '0;
    for (int e = 1; e < STATES; e++) begin
      logic signed [PM_W-1:0] difference;
      difference = $signed(metric_complete[e] - metric_complete[0]);
      if ((STATE_W + 1)'(e) < acs_num_states) begin
        if (SPREAD_W'(difference) > spread_high) begin
          spread_high = SPREAD_W'(difference);
        end
        if (SPREAD_W'(difference) < spread_low) begin
          spread_low = SPREAD_W'(difference);
        end
      end
    end
    spread = spread_high - spread_low;
  end

  a_metric_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(acs_valid && acs_write && (acs_cycle == LAST_CYCLE))
      || (spread < SPREAD_W'(SPREAD_LIMIT)))
  else $error("path metric spread %0d reaches 2^%0d", spread, PM_W - 1);

  a_metric_spread_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(acs_valid && acs_write && (acs_cycle == LAST_CYCLE))
      || (spread <= SPREAD_W'(SPREAD_BOUND)))
  else $error("path metric spread %0d above the merge bound %0d", spread, SPREAD_BOUND);

  // candidates of one compare, relative to branch 0
  logic [ENDS-1:0][SPREAD_W-1:0] candidate_spread;

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      logic signed [SPREAD_W-1:0] high;
      logic signed [SPREAD_W-1:0] low;
      high = '0;
      low  = '0;
      for (int j = 1; j < BRANCHES; j++) begin
        logic signed [PM_W-1:0] difference;
        difference = $signed(candidate[k][j] - candidate[k][0]);
        if (candidate_branch_enable[j]) begin
          if (SPREAD_W'(difference) > high) begin
            high = SPREAD_W'(difference);
          end
          if (SPREAD_W'(difference) < low) begin
            low = SPREAD_W'(difference);
          end
        end
      end
      candidate_spread[k] = high - low;
    end
  end

  a_candidate_branch_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !candidate_valid || candidate_branch_enable[0])
  else $error("compare without branch 0");

  for (genvar k = 0; k < ENDS; k++) begin : g_end
    a_candidate_spread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(candidate_valid && candidate_end_enable[k])
        || (candidate_spread[k] <= SPREAD_W'(CANDIDATE_BOUND)))
    else $error("candidates of end %0d spread over %0d", k, candidate_spread[k]);
  end

  // the winner is the lowest enabled branch with the largest candidate
  logic [ENDS-1:0][BRANCHES-1:0][PM_W-1:0] candidate_held;
  logic [BRANCHES-1:0] branch_enable_held;
  logic [ENDS-1:0] end_enable_held;
  logic selection_exact;

  always_ff @(posedge clk) begin
    if (candidate_valid) begin
      candidate_held <= candidate;
      branch_enable_held <= candidate_branch_enable;
      end_enable_held <= candidate_end_enable;
    end
  end

  always_comb begin
    selection_exact = 1'b1;
    for (int k = 0; k < ENDS; k++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        logic signed [PM_W-1:0] margin;
        margin = $signed(acs_metric[k] - candidate_held[k][j]);
        if (end_enable_held[k] && branch_enable_held[j]) begin
          if ((margin < 0) || ((BRANCH_W'(j) < acs_winner[k]) && (margin == 0))) begin
            selection_exact = 1'b0;
          end
          if ((BRANCH_W'(j) == acs_winner[k]) && (margin != 0)) begin
            selection_exact = 1'b0;
          end
        end
      end
      if (end_enable_held[k] && !branch_enable_held[acs_winner[k]]) begin
        selection_exact = 1'b0;
      end
    end
  end

  a_selection_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_valid || selection_exact)
  else $error("compare-select did not take the largest candidate");

  // input groups
  logic last_valid;
  logic [1:0] last_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_cycle <= '0;
    end else begin
      last_valid <= bmu_vit_valid;
      last_cycle <= bmu_vit_cycle;
    end
  end

  a_input_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bmu_vit_valid || (bmu_vit_cycle == ((last_valid && (last_cycle != LAST_CYCLE))
      ? last_cycle + 1'b1 : 2'd0)))
  else $error("branch-metric cycles out of sequence");

  a_input_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(last_valid && (last_cycle != LAST_CYCLE)) || bmu_vit_valid)
  else $error("branch-metric group cut short");

  // context rows
  logic [NUM_CHANNELS-1:0][AGE_W-1:0] context_age;
  logic [NUM_CHANNELS-1:0] context_busy;
  channel_t write_channel;

  assign write_channel = channel_t'(context_write_address >> 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_busy <= '0;
      context_age  <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (bmu_vit_valid && (bmu_vit_cycle == '0) && (bmu_vit_job.channel == channel_t'(c))
            && (bmu_vit_job.index >= job_index_t'(FIRST_MF_JOB))) begin
          context_busy[c] <= 1'b1;
          context_age[c]  <= '0;
        end else if (context_write_enable && (write_channel == channel_t'(c))
            && (context_write_address[1:0] == LAST_CYCLE)) begin
          context_busy[c] <= 1'b0;
        end else if (context_busy[c] && (context_age[c] != '1)) begin
          context_age[c] <= context_age[c] + 1'b1;
        end
      end
    end
  end

  a_context_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(context_read_enable && context_write_enable
      && (context_read_address == context_write_address)))
  else $error("context row read while it is written");

  a_context_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(context_write_enable && (context_write_address[1:0] == LAST_CYCLE))
      || (context_busy[write_channel] && (context_age[write_channel] < AGE_W'(WRITE_BACK_LIMIT))))
  else $error("context written back late");

  a_context_reentry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bmu_vit_valid && (bmu_vit_cycle == '0)) || !context_busy[bmu_vit_job.channel])
  else $error("channel re-entered before its context was written back");

  // jobs in flight, one depth-one strobe each at a fixed latency
  logic [LATENCY-1:0] job_history;
  job_t [LATENCY-1:0] job_record;
  logic [COUNT_W-1:0] jobs_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_history <= '0;
      jobs_in_flight <= '0;
    end else begin
      job_history <= {job_history[LATENCY-2:0], bmu_vit_valid && (bmu_vit_cycle == '0)};
      jobs_in_flight <= jobs_in_flight + COUNT_W'(bmu_vit_valid && (bmu_vit_cycle == '0))
          - COUNT_W'(vit_det_valid);
    end
  end

  always_ff @(posedge clk) begin
    job_record <= {job_record[LATENCY-2:0], bmu_vit_job};
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bmu_vit_valid, vit_det_valid, vit_egress_valid}
  ))
  else $error("Viterbi strobes unknown");

  a_det_branch_known :
  assert property (@(posedge clk) disable iff (!rst_n) !vit_det_valid || !$isunknown(
      vit_det_branch
  ))
  else $error("depth-one branch unknown");

  a_det_latency :
  assert property (@(posedge clk) disable iff (!rst_n) vit_det_valid == job_history[LATENCY-1])
  else $error("depth-one strobe does not follow its job");

  a_det_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      !vit_det_valid || (vit_det_job == job_record[LATENCY-1]))
  else $error("depth-one strobe carries the wrong job");

  a_job_slots :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_in_flight <= COUNT_W'(JOB_SLOTS))
  else $error("more Viterbi jobs in flight than job slots");

  a_decision_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_egress_valid == (vit_det_valid
      && (vit_det_job.index >= job_index_t'(FIRST_DECISION_JOB))))
  else $error("decision strobe without a decision job");

  a_decision_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !vit_egress_valid || ((vit_egress_decision.channel == vit_det_job.channel)
      && (vit_egress_decision.symbol_number
      == vit_det_job.index - job_index_t'(FIRST_DECISION_JOB))))
  else $error("decision carries the wrong symbol number");

endmodule

bind pg_viterbi pg_viterbi_checker #(
    .LATENCY  (BEST_STAGE + 4),
    .JOB_SLOTS(JOB_SLOTS)
) u_viterbi_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bmu_vit_valid          (bmu_vit_valid),
    .bmu_vit_cycle          (bmu_vit_cycle),
    .bmu_vit_job            (bmu_vit_job),
    .context_read_enable    (context_read_enable),
    .context_read_address   (context_read_address),
    .context_write_enable   (context_write_enable),
    .context_write_address  (context_write_address),
    .acs_valid              (acs_valid_write),
    .acs_cycle              (tag_s[WRITE_STAGE].cycle),
    .acs_num_states         (entry_write.num_states),
    .acs_write              (entry_write.write_context),
    .acs_metric             (new_metric_write),
    .acs_winner             (winner_write),
    .candidate_valid        (u_acs.acs_valid_s2),
    .candidate              (u_acs.candidate_s2),
    .candidate_branch_enable(u_acs.branch_enable_s2),
    .candidate_end_enable   (u_acs.end_enable_s2),
    .vit_det_valid          (vit_det_valid),
    .vit_det_job            (vit_det_job),
    .vit_det_branch         (vit_det_branch),
    .vit_egress_valid       (vit_egress_valid),
    .vit_egress_decision    (vit_egress_decision)
);
