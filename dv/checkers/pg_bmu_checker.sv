module pg_bmu_checker
  import pg_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     mf_bmu_valid,
    input job_t                                     mf_bmu_job,
    input logic                                     bmu_vit_valid,
    input logic [                   1:0]            bmu_vit_cycle,
    input job_t                                     bmu_vit_job,
    input logic [BRANCHES_PER_CYCLE-1:0][ BM_W-1:0] bmu_vit_metrics,
    input logic [BRANCHES_PER_CYCLE-1:0][2*Q_W-1:0] bmu_vit_correlations
);

  localparam int unsigned GAP_W = 4;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam logic [1:0] LAST_CYCLE = 2'(SLOT_CYCLES - 1);

  function automatic logic metrics_in_range(input logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] metrics);
    for (int b = 0; b < BRANCHES_PER_CYCLE; b++) begin
      if ($signed(
              metrics[b]
          ) > $signed(
              BM_W'(BM_LIMIT)
          ) || $signed(
              metrics[b]
          ) < -$signed(
              BM_W'(BM_LIMIT)
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // strobe spacing
  logic [GAP_W-1:0] job_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_gap <= GAP_MAX;
    end else if (mf_bmu_valid) begin
      job_gap <= GAP_W'(1);
    end else if (job_gap != GAP_MAX) begin
      job_gap <= job_gap + 1'b1;
    end
  end

  // jobs on their way to the output
  logic [LATENCY-1:0] job_history;
  job_t [LATENCY-1:0] job_record;
  logic last_valid;
  logic [1:0] last_cycle;
  job_t last_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_history <= '0;
      last_valid  <= 1'b0;
      last_cycle  <= '0;
    end else begin
      job_history <= {job_history[LATENCY-2:0], mf_bmu_valid};
      last_valid  <= bmu_vit_valid;
      last_cycle  <= bmu_vit_cycle;
    end
  end

  always_ff @(posedge clk) begin
    job_record <= {job_record[LATENCY-2:0], mf_bmu_job};
    last_job   <= bmu_vit_job;
  end

  a_job_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mf_bmu_valid || (job_gap >= GAP_W'(SLOT_CYCLES)))
  else $error("branch-metric jobs closer than one slot");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({mf_bmu_valid, bmu_vit_valid}))
  else $error("branch-metric strobes unknown");

  a_group_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bmu_vit_valid && (bmu_vit_cycle == '0)) == job_history[LATENCY-1])
  else $error("branch-metric group does not follow its job");

  a_group_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bmu_vit_valid && (bmu_vit_cycle == '0)) || (bmu_vit_job == job_record[LATENCY-1]))
  else $error("branch-metric group carries the wrong job");

  a_group_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bmu_vit_valid && (bmu_vit_cycle != '0))
      || (last_valid && (bmu_vit_cycle == last_cycle + 1'b1) && (bmu_vit_job == last_job)))
  else $error("branch-metric cycles out of sequence");

  a_group_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(last_valid && (last_cycle != LAST_CYCLE)) || bmu_vit_valid)
  else $error("branch-metric group cut short");

  a_metric_range :
  assert property (@(posedge clk) disable iff (!rst_n) !bmu_vit_valid || metrics_in_range(
      bmu_vit_metrics
  ))
  else $error("branch metric outside the clamp range");

  a_values_known :
  assert property (@(posedge clk) disable iff (!rst_n) !bmu_vit_valid || !$isunknown(
      {bmu_vit_metrics, bmu_vit_correlations}
  ))
  else $error("branch metrics or correlations unknown");

endmodule

bind pg_bmu pg_bmu_checker u_bmu_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mf_bmu_valid        (mf_bmu_valid),
    .mf_bmu_job          (mf_bmu_job),
    .bmu_vit_valid       (bmu_vit_valid),
    .bmu_vit_cycle       (bmu_vit_cycle),
    .bmu_vit_job         (bmu_vit_job),
    .bmu_vit_metrics     (bmu_vit_metrics),
    .bmu_vit_correlations(bmu_vit_correlations)
);
