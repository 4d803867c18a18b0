module pg_bmu
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1,
    parameter int unsigned ENDS = BRANCHES_PER_CYCLE / BRANCHES,
    parameter int unsigned PROJECTIONS = PULSES,
    parameter int unsigned CONFIG_CHANNELS = NUM_CHANNELS,
    parameter int unsigned CONFIG_PROFILES = PROFILES
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  chan_cfg_t   [CONFIG_CHANNELS-1:0]            regs_active_cfg,
    input  profile_t    [CONFIG_PROFILES-1:0]            regs_profiles,
    input  logic                                         mf_bmu_valid,
    input  job_t                                         mf_bmu_job,
    input  mf_outputs_t                                  mf_bmu_fresh,
    output logic                                         bmu_vit_valid,
    output logic        [                1:0]            bmu_vit_cycle,
    output job_t                                         bmu_vit_job,
    output logic        [  ENDS*BRANCHES-1:0][ BM_W-1:0] bmu_vit_metrics,
    output logic        [  ENDS*BRANCHES-1:0][2*Q_W-1:0] bmu_vit_correlations
);

  localparam int unsigned HALF_TURN = 2 ** (ANGLE_W - 1);
  localparam int unsigned PAIRS = PROJECTIONS / 2;
  localparam int unsigned PAIR_W = PROJ_W + 1;
  localparam int unsigned CARRY_W = $clog2(PAIRS + 1);
  localparam int unsigned METRICS = ENDS * BRANCHES;
  localparam int unsigned LAMBDA_W = PROJ_W + 2;
  localparam int unsigned CYCLE_W = 2;
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(SLOT_CYCLES - 1);
  localparam logic signed [LAMBDA_W-1:0] LAMBDA_LIMIT = LAMBDA_W'(BM_LIMIT);
  localparam int unsigned CORRELATION_SHIFT = 4;
  localparam logic signed [LAMBDA_W-1:0] CORRELATION_MAX = LAMBDA_W'(2 ** (Q_W - 1) - 1);
  localparam logic signed [LAMBDA_W-1:0] CORRELATION_MIN = -LAMBDA_W'(2 ** (Q_W - 1));
  localparam int unsigned QUARTER_TURN = 2 ** (ANGLE_W - 2);

  typedef logic [HALF_TURN-1:0][PROJ_W-1:0] proj_set_t;

  typedef struct packed {
    job_t job;
    logic [PROFILE_W-1:0] profile;
    logic [PULSES-1:0] detect_mask;
    logic [BM_SHIFT_W-1:0] bm_shift;
  } job_control_t;

  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    job_t job;
    logic [BM_SHIFT_W-1:0] bm_shift;
  } metric_tag_t;

  typedef struct packed {
    logic enable;
    logic negate;
    logic [ANGLE_W-2:0] index;
  } term_select_t;

  typedef term_select_t [ENDS-1:0][BRANCHES-1:0][PROJECTIONS-1:0] term_selects_t;
  typedef logic [ENDS-1:0][BRANCHES-1:0][PAIRS-1:0][PAIR_W-1:0] pair_sums_t;
  typedef logic [ENDS-1:0][BRANCHES-1:0][CARRY_W-1:0] pair_carries_t;

  // Pulses are summed in pairs. A reduced build reads the configuration of
  // the low channels and profiles only, and a higher index wraps onto them.
  localparam bit SIZES_VALID = (PROJECTIONS % 2 == 0) && (PROJECTIONS <= PULSES) &&
      (METRICS <= BRANCHES_PER_CYCLE) && (CONFIG_CHANNELS <= NUM_CHANNELS) &&
      ((CONFIG_CHANNELS & (CONFIG_CHANNELS - 1)) == 0) && (CONFIG_PROFILES <= PROFILES) &&
      ((CONFIG_PROFILES & (CONFIG_PROFILES - 1)) == 0);

  if (!SIZES_VALID) begin : g_size_error
    $error("pg_bmu size out of range");
  end

  // a projection on the upper half turn is the negated one below, and the
  // increment of the inversion is deferred to the final sum
  function automatic logic [PROJ_W-1:0] select_term(input proj_set_t proj,
                                                    input term_select_t term_select);
    logic [PROJ_W-1:0] term;
    term = proj[term_select.index] ^ {PROJ_W{term_select.negate}};
    return term_select.enable ? term : '0;
  endfunction

  function automatic logic [LAMBDA_W-1:0] round_constant(input logic [BM_SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : LAMBDA_W'(1) << (shift - 1'b1);
  endfunction

  function automatic term_select_t angle_select(input logic enable,
                                                input logic [ANGLE_W-1:0] angle);
    term_select_t term_select;
    term_select.enable = enable;
    term_select.negate = angle[ANGLE_W-1];
    term_select.index  = angle[ANGLE_W-2:0];
    return term_select;
  endfunction

  function automatic logic [PAIR_W-1:0] pair_sum(
      input proj_set_t low_proj, input proj_set_t high_proj, input term_select_t low_select,
      input term_select_t high_select);
    return PAIR_W'($signed(select_term(low_proj, low_select))) +
        PAIR_W'($signed(select_term(high_proj, high_select))) +
        PAIR_W'(low_select.enable && low_select.negate);
  endfunction

  // the odd pulse of every pair defers its inversion increment to here
  function automatic logic [CARRY_W-1:0] pair_carry(input term_select_t [PROJECTIONS-1:0] selects);
    logic [CARRY_W-1:0] carry;
    carry = '0;
    for (int h = 0; h < PAIRS; h++) begin
      carry = carry + CARRY_W'(selects[2*h+1].enable && selects[2*h+1].negate);
    end
    return carry;
  endfunction

  function automatic logic [LAMBDA_W-1:0] branch_sum(input logic [PAIRS-1:0][PAIR_W-1:0] sums,
                                                     input logic [CARRY_W-1:0] carry);
    logic [LAMBDA_W-1:0] total;
    total = LAMBDA_W'($signed(sums[0]));
    for (int h = 1; h < PAIRS; h++) begin
      total = total + LAMBDA_W'($signed(sums[h]));
    end
    return total + LAMBDA_W'(carry);
  endfunction

  function automatic logic [Q_W-1:0] correlation(input logic [LAMBDA_W-1:0] rounded);
    logic signed [LAMBDA_W-1:0] shifted;
    shifted = $signed(rounded) >>> CORRELATION_SHIFT;
    if (shifted > CORRELATION_MAX) begin
      return CORRELATION_MAX[Q_W-1:0];
    end else if (shifted < CORRELATION_MIN) begin
      return CORRELATION_MIN[Q_W-1:0];
    end
    return shifted[Q_W-1:0];
  endfunction

  // capture
  channel_t job_channel;
  chan_cfg_t job_cfg;
  logic capture_valid_s1;
  job_control_t capture_control_s1;

  assign job_channel = mf_bmu_job.channel & channel_t'(CONFIG_CHANNELS - 1);
  assign job_cfg = regs_active_cfg[job_channel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid_s1 <= 1'b0;
    end else begin
      capture_valid_s1 <= mf_bmu_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mf_bmu_valid) begin
      capture_control_s1.job <= mf_bmu_job;
      capture_control_s1.profile <= job_cfg.profile;
      capture_control_s1.detect_mask <= job_cfg.detect_mask;
      capture_control_s1.bm_shift <= job_cfg.bm_shift;
    end
  end

  // projections, held for the four metric cycles of the job
  logic product_valid_s2;
  proj_set_t [PROJECTIONS-1:0] proj_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_s2 <= 1'b0;
    end else begin
      product_valid_s2 <= capture_valid_s1;
    end
  end

  for (genvar p = 0; p < PROJECTIONS; p++) begin : g_project
    pg_bmu_project u_project (
        .clk             (clk),
        .fresh_valid     (mf_bmu_valid),
        .fresh_ontime    (mf_bmu_fresh.ontime[p]),
        .capture_valid_s1(capture_valid_s1),
        .product_valid_s2(product_valid_s2),
        .proj_s3         (proj_s3[p])
    );
  end

  // job control and cycle sequence
  logic [PROFILE_W-1:0] capture_profile_s1;
  logic [ANGLE_W-1:0] symbol_low_s1;
  logic [ANGLE_W-1:0] tilt_step_s1;
  job_control_t control_s2;
  logic [ANGLE_W-1:0] tilt_s2;
  logic issue_active_s2;
  logic [CYCLE_W-1:0] issue_cycle_s2;

  assign capture_profile_s1 = capture_control_s1.profile & PROFILE_W'(CONFIG_PROFILES - 1);
  assign symbol_low_s1 = capture_control_s1.job.index[ANGLE_W-1:0] - ANGLE_W'(FIRST_MF_JOB);
  assign tilt_step_s1 = regs_profiles[capture_profile_s1].header.tilt_step;

  always_ff @(posedge clk) begin
    if (capture_valid_s1) begin
      control_s2 <= capture_control_s1;
      tilt_s2 <= tilt_of_symbol(symbol_low_s1, tilt_step_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_s2 <= 1'b0;
      issue_cycle_s2  <= '0;
    end else if (capture_valid_s1) begin
      issue_active_s2 <= 1'b1;
      issue_cycle_s2  <= '0;
    end else if (issue_active_s2) begin
      issue_active_s2 <= (issue_cycle_s2 != LAST_CYCLE);
      issue_cycle_s2  <= issue_cycle_s2 + 1'b1;
    end
  end

  // branch angles
  logic [PROFILE_W-1:0] issue_profile_s2;
  branch_t [ENDS-1:0][BRANCHES-1:0] issue_branches_s2;
  term_selects_t term_selects_next;
  logic angle_valid_s3;
  metric_tag_t angle_tag_s3;
  term_selects_t term_selects_s3;

  assign issue_profile_s2 = control_s2.profile & PROFILE_W'(CONFIG_PROFILES - 1);

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      issue_branches_s2[k] = regs_profiles[issue_profile_s2].table_entries[{
        issue_cycle_s2, CYCLE_W'(k)
      }];
    end
  end

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        for (int p = 0; p < PROJECTIONS; p++) begin
          term_selects_next[k][j][p] =
              angle_select(control_s2.detect_mask[p], issue_branches_s2[k][j].angle[p] + tilt_s2);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_valid_s3 <= 1'b0;
    end else begin
      angle_valid_s3 <= issue_active_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_active_s2) begin
      angle_tag_s3.cycle <= issue_cycle_s2;
      angle_tag_s3.job <= control_s2.job;
      angle_tag_s3.bm_shift <= control_s2.bm_shift;
      term_selects_s3 <= term_selects_next;
    end
  end

  // pair sums
  logic pair_valid_s4;
  metric_tag_t pair_tag_s4;
  pair_sums_t pair_sum_s4;
  pair_carries_t pair_carry_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s4 <= 1'b0;
    end else begin
      pair_valid_s4 <= angle_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid_s3) begin
      pair_tag_s4 <= angle_tag_s3;
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          for (int h = 0; h < PAIRS; h++) begin
            pair_sum_s4[k][j][h] <= pair_sum(
                proj_s3[2*h],
                proj_s3[2*h+1],
                term_selects_s3[k][j][2*h],
                term_selects_s3[k][j][2*h+1]
            );
          end
          pair_carry_s4[k][j] <= pair_carry(term_selects_s3[k][j]);
        end
      end
    end
  end

  // branch sums with the rounding constant
  logic lambda_valid_s5;
  // the noncoherent build leaves the shift unread
  // verilator lint_off UNUSEDSIGNAL
  metric_tag_t lambda_tag_s5;
  // verilator lint_on UNUSEDSIGNAL
  logic [ENDS-1:0][BRANCHES-1:0][LAMBDA_W-1:0] lambda_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lambda_valid_s5 <= 1'b0;
    end else begin
      lambda_valid_s5 <= pair_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_s4) begin
      lambda_tag_s5 <= pair_tag_s4;
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          lambda_s5[k][j] <= branch_sum(pair_sum_s4[k][j], pair_carry_s4[k][j]) +
              (COHERENT ? round_constant(pair_tag_s4.bm_shift) :
               round_constant(BM_SHIFT_W'(CORRELATION_SHIFT)));
        end
      end
    end
  end

  // shift and clamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmu_vit_valid <= 1'b0;
      bmu_vit_cycle <= '0;
    end else begin
      bmu_vit_valid <= lambda_valid_s5;
      if (lambda_valid_s5) begin
        bmu_vit_cycle <= lambda_tag_s5.cycle;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lambda_valid_s5) begin
      bmu_vit_job <= lambda_tag_s5.job;
    end
  end

  if (COHERENT) begin : g_metrics
    logic [METRICS-1:0][BM_W-1:0] metrics_next;

    always_comb begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          logic signed [LAMBDA_W-1:0] shifted;
          shifted = $signed(lambda_s5[k][j]) >>> lambda_tag_s5.bm_shift;
          if (shifted > LAMBDA_LIMIT) begin
            metrics_next[BRANCHES*k+j] = BM_W'(LAMBDA_LIMIT);
          end else if (shifted < -LAMBDA_LIMIT) begin
            metrics_next[BRANCHES*k+j] = BM_W'(-LAMBDA_LIMIT);
          end else begin
            metrics_next[BRANCHES*k+j] = BM_W'(shifted);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (lambda_valid_s5) begin
        bmu_vit_metrics <= metrics_next;
      end
    end

    assign bmu_vit_correlations = '0;
  end else begin : g_correlations
    // the in-phase sums are those of the coherent metric, and the quadrature
    // sums use the same projections a quarter turn on
    term_selects_t quadrature_selects_s3;
    pair_sums_t quadrature_pair_sum_s4;
    pair_carries_t quadrature_pair_carry_s4;
    logic [ENDS-1:0][BRANCHES-1:0][LAMBDA_W-1:0] quadrature_s5;

    always_ff @(posedge clk) begin
      if (issue_active_s2) begin
        for (int k = 0; k < ENDS; k++) begin
          for (int j = 0; j < BRANCHES; j++) begin
            for (int p = 0; p < PROJECTIONS; p++) begin
              quadrature_selects_s3[k][j][p] <= angle_select(
                  control_s2.detect_mask[p],
                  issue_branches_s2[k][j].angle[p] + tilt_s2 + ANGLE_W'(QUARTER_TURN)
              );
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (angle_valid_s3) begin
        for (int k = 0; k < ENDS; k++) begin
          for (int j = 0; j < BRANCHES; j++) begin
            for (int h = 0; h < PAIRS; h++) begin
              quadrature_pair_sum_s4[k][j][h] <= pair_sum(
                  proj_s3[2*h],
                  proj_s3[2*h+1],
                  quadrature_selects_s3[k][j][2*h],
                  quadrature_selects_s3[k][j][2*h+1]
              );
            end
            quadrature_pair_carry_s4[k][j] <= pair_carry(quadrature_selects_s3[k][j]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pair_valid_s4) begin
        for (int k = 0; k < ENDS; k++) begin
          for (int j = 0; j < BRANCHES; j++) begin
            quadrature_s5[k][j] <=
                branch_sum(quadrature_pair_sum_s4[k][j], quadrature_pair_carry_s4[k][j]) +
                round_constant(BM_SHIFT_W'(CORRELATION_SHIFT));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (lambda_valid_s5) begin
        for (int k = 0; k < ENDS; k++) begin
          for (int j = 0; j < BRANCHES; j++) begin
            bmu_vit_correlations[BRANCHES*k+j] <= {
              correlation(quadrature_s5[k][j]), correlation(lambda_s5[k][j])
            };
          end
        end
      end
    end

    assign bmu_vit_metrics = '0;
  end

endmodule
