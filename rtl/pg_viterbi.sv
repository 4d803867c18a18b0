module pg_viterbi
  import pg_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  chan_cfg_t  [      NUM_CHANNELS-1:0]           regs_active_cfg,
    input  profile_t   [          PROFILES-1:0]           regs_profiles,
    input  logic                                          bmu_vit_valid,
    input  logic       [                   1:0]           bmu_vit_cycle,
    input  job_t                                          bmu_vit_job,
    input  logic       [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] bmu_vit_metrics,
    output logic                                          vit_det_valid,
    output job_t                                          vit_det_job,
    output depth_one_t                                    vit_det_branch,
    output logic                                          vit_egress_valid,
    output decision_t                                     vit_egress_decision
);

  localparam int unsigned CYCLE_W = 2;
  localparam int unsigned ENDS = BRANCHES_PER_CYCLE / BRANCHES;
  localparam int unsigned QUARTERS = STATES / ENDS;
  localparam int unsigned ROWS = NUM_CHANNELS * QUARTERS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned JOB_SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(JOB_SLOTS);
  localparam int unsigned BANKS = 2;
  localparam int unsigned NUM_STATES_W = STATE_W + 1;
  localparam int unsigned PAYLOAD_W = 2 * SYMBOL_W + STATE_W;
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(SLOT_CYCLES - 1);
  localparam int unsigned DEPTH_ONE_JOB = FIRST_MF_JOB + 1;

  typedef struct packed {
    logic [PM_W-1:0]   metric;
    logic [SURV_W-1:0] survivor;
  } state_context_t;

  typedef state_context_t [ENDS-1:0] context_row_t;

  typedef struct packed {
    logic valid;
    logic [CYCLE_W-1:0] cycle;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  typedef struct packed {
    job_t job;
    logic [PROFILE_W-1:0] profile;
    logic [NUM_STATES_W-1:0] num_states;
    logic [1:0] bits_per_symbol;
    logic [ANGLE_W-1:0] tilt_step;
    logic fresh_context;
    logic write_context;
    logic send_decision;
    logic [STATES-1:0][BRANCH_W-1:0] predecessor;
  } job_entry_t;

  typedef struct packed {
    logic [SYMBOL_W-1:0] decision;
    logic [SYMBOL_W-1:0] symbol;
    logic [STATE_W-1:0]  start_state;
  } best_payload_t;

  function automatic logic [BRANCHES-1:0] branch_enables(input logic [1:0] bits_per_symbol);
    logic [BRANCHES-1:0] enables;
    for (int j = 0; j < BRANCHES; j++) begin
      enables[j] = (BRANCH_W'(j) >> bits_per_symbol) == '0;
    end
    return enables;
  endfunction

  // job slots
  chan_cfg_t input_cfg;
  profile_header_t input_header;
  logic [SLOT_W-1:0] input_slot;
  logic input_first_cycle;
  job_entry_t input_entry;
  job_entry_t [JOB_SLOTS-1:0] job_table;
  logic [NUM_CHANNELS-1:0][STATES-1:0][BRANCH_W-1:0] predecessor_table;

  assign input_cfg = regs_active_cfg[bmu_vit_job.channel];
  assign input_header = regs_profiles[input_cfg.profile].header;
  assign input_first_cycle = bmu_vit_valid && (bmu_vit_cycle == '0);

  always_comb begin
    input_entry.job = bmu_vit_job;
    input_entry.profile = input_cfg.profile;
    input_entry.num_states = input_header.num_states;
    input_entry.bits_per_symbol = input_header.bits_per_symbol;
    input_entry.tilt_step = input_header.tilt_step;
    input_entry.fresh_context = bmu_vit_job.age <= JOB_AGE_W'(FIRST_MF_JOB);
    input_entry.write_context = bmu_vit_job.age >= JOB_AGE_W'(FIRST_MF_JOB);
    input_entry.send_decision = bmu_vit_job.age >= JOB_AGE_W'(FIRST_DECISION_JOB);
    input_entry.predecessor = input_entry.fresh_context ? '0
        : predecessor_table[bmu_vit_job.channel];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_slot <= '0;
    end else if (bmu_vit_valid && (bmu_vit_cycle == LAST_CYCLE)) begin
      input_slot <= input_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (input_first_cycle) begin
      job_table[input_slot] <= input_entry;
    end
  end

  // context read, one row per cycle
  tag_t tag_s0;
  logic context_read_enable;
  logic [ROW_ADDR_W-1:0] context_read_address;
  context_row_t context_read_data;
  logic context_write_enable;
  logic [ROW_ADDR_W-1:0] context_write_address;
  context_row_t context_write_data;

  assign tag_s0.valid = bmu_vit_valid;
  assign tag_s0.cycle = bmu_vit_cycle;
  assign tag_s0.slot = input_slot;
  assign context_read_enable = bmu_vit_valid && !input_entry.fresh_context;
  assign context_read_address = {bmu_vit_job.channel, bmu_vit_cycle};

  pg_ram_1r1w #(
      .WIDTH($bits(context_row_t)),
      .DEPTH(ROWS)
  ) u_context_ram (
      .clk          (clk),
      .read_enable  (context_read_enable),
      .read_address (context_read_address),
      .read_data    (context_read_data),
      .write_enable (context_write_enable),
      .write_address(context_write_address),
      .write_data   (context_write_data)
  );

  // branch metrics wait for the last context row
  tag_t tag_s1;
  tag_t tag_s2;
  tag_t tag_s3;
  tag_t tag_s4;
  tag_t tag_s5;
  tag_t tag_s6;
  tag_t tag_s7;
  logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] metrics_s1;
  logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] metrics_s2;
  logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] metrics_s3;
  logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] metrics_s4;
  logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] metrics_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1 <= '0;
      tag_s2 <= '0;
      tag_s3 <= '0;
      tag_s4 <= '0;
      tag_s5 <= '0;
      tag_s6 <= '0;
      tag_s7 <= '0;
    end else begin
      tag_s1 <= tag_s0;
      tag_s2 <= tag_s1;
      tag_s3 <= tag_s2;
      tag_s4 <= tag_s3;
      tag_s5 <= tag_s4;
      tag_s6 <= tag_s5;
      tag_s7 <= tag_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s0.valid) begin
      metrics_s1 <= bmu_vit_metrics;
    end
    if (tag_s1.valid) begin
      metrics_s2 <= metrics_s1;
    end
    if (tag_s2.valid) begin
      metrics_s3 <= metrics_s2;
    end
    if (tag_s3.valid) begin
      metrics_s4 <= metrics_s3;
    end
    if (tag_s4.valid) begin
      metrics_s5 <= metrics_s4;
    end
  end

  // context banks, alternating between jobs
  // two banks let the ACS of one job read its operands while the rows of the
  // next job arrive, and a fresh context is loaded as zero
  context_row_t [BANKS-1:0][QUARTERS-1:0] bank;
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_s1;
  // verilator lint_on UNUSEDSIGNAL

  assign entry_s1 = job_table[tag_s1.slot];

  always_ff @(posedge clk) begin
    if (tag_s1.valid) begin
      bank[tag_s1.slot[0]][tag_s1.cycle] <= entry_s1.fresh_context ? '0 : context_read_data;
    end
  end

  // branches of the ending states
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_s4;
  // verilator lint_on UNUSEDSIGNAL
  branch_t [ENDS-1:0][BRANCHES-1:0] branches_s4;
  logic [ENDS-1:0][BRANCHES-1:0][STATE_W-1:0] start_state_s5;
  logic [ENDS-1:0][BRANCHES-1:0][SYMBOL_W-1:0] symbol_s5;
  logic [BRANCHES-1:0] branch_enable_s5;
  logic [ENDS-1:0] end_enable_s5;

  assign entry_s4 = job_table[tag_s4.slot];

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      branches_s4[k] = regs_profiles[entry_s4.profile].table_entries[{tag_s4.cycle, CYCLE_W'(k)}];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s4.valid) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          start_state_s5[k][j] <= branches_s4[k][j].start_state;
          symbol_s5[k][j] <= branches_s4[k][j].symbol;
        end
        end_enable_s5[k] <= NUM_STATES_W'({tag_s4.cycle, CYCLE_W'(k)}) < entry_s4.num_states;
      end
      branch_enable_s5 <= branch_enables(entry_s4.bits_per_symbol);
    end
  end

  // add, compare, select
  logic [STATES-1:0][PM_W-1:0] old_metric_s5;
  logic [STATES-1:0][SURV_W-1:0] old_survivor_s6;
  logic acs_valid_s7;
  logic [ENDS-1:0][PM_W-1:0] new_metric_s7;
  logic [ENDS-1:0][SURV_W-1:0] new_survivor_s7;
  logic [ENDS-1:0][BRANCH_W-1:0] winner_s7;
  logic [ENDS-1:0][STATE_W-1:0] winner_start_s7;

  // survivors are selected a cycle after the metrics, from the same bank
  always_comb begin
    for (int e = 0; e < STATES; e++) begin
      old_metric_s5[e]   = bank[tag_s5.slot[0]][e/ENDS][e%ENDS].metric;
      old_survivor_s6[e] = bank[tag_s6.slot[0]][e/ENDS][e%ENDS].survivor;
    end
  end

  pg_vit_acs #(
      .STATES    (STATES),
      .ENDS      (ENDS),
      .BRANCHES  (BRANCHES),
      .METRIC_W  (PM_W),
      .BM_W      (BM_W),
      .SURVIVOR_W(SURV_W),
      .SYMBOL_W  (SYMBOL_W)
  ) u_acs (
      .clk             (clk),
      .rst_n           (rst_n),
      .acs_valid_s1    (tag_s5.valid),
      .old_metric_s1   (old_metric_s5),
      .start_state_s1  (start_state_s5),
      .symbol_s1       (symbol_s5),
      .branch_metric_s1(metrics_s5),
      .branch_enable_s1(branch_enable_s5),
      .end_enable_s1   (end_enable_s5),
      .old_survivor_s2 (old_survivor_s6),
      .acs_valid_s3    (acs_valid_s7),
      .new_metric_s3   (new_metric_s7),
      .new_survivor_s3 (new_survivor_s7),
      .winner_s3       (winner_s7),
      .winner_start_s3 (winner_start_s7)
  );

  // write back
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_s7;
  // verilator lint_on UNUSEDSIGNAL
  logic [ENDS-1:0] end_enable_s7;

  assign entry_s7 = job_table[tag_s7.slot];
  assign context_write_enable = tag_s7.valid && entry_s7.write_context;
  assign context_write_address = {entry_s7.job.channel, tag_s7.cycle};

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      context_write_data[k].metric = new_metric_s7[k];
      context_write_data[k].survivor = new_survivor_s7[k];
      end_enable_s7[k] = NUM_STATES_W'({tag_s7.cycle, CYCLE_W'(k)}) < entry_s7.num_states;
    end
  end

  always_ff @(posedge clk) begin
    if (context_write_enable) begin
      for (int k = 0; k < ENDS; k++) begin
        predecessor_table[entry_s7.job.channel][{tag_s7.cycle, CYCLE_W'(k)}] <= winner_s7[k];
      end
    end
  end

  // best state
  best_payload_t [ENDS-1:0] payload_s7;
  logic best_valid_s10;
  logic [SLOT_W-1:0] best_slot_s10;
  best_payload_t best_payload_s10;

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      payload_s7[k].decision = new_survivor_s7[k][SURV_W-1-:SYMBOL_W];
      payload_s7[k].symbol = new_survivor_s7[k][2*SYMBOL_W-1-:SYMBOL_W];
      payload_s7[k].start_state = winner_start_s7[k];
    end
  end

  pg_vit_best #(
      .METRIC_W (PM_W),
      .PAYLOAD_W(PAYLOAD_W),
      .TAG_W    (SLOT_W),
      .CYCLE_W  (CYCLE_W)
  ) u_best (
      .clk             (clk),
      .rst_n           (rst_n),
      .group_valid_s1  (acs_valid_s7),
      .group_cycle_s1  (tag_s7.cycle),
      .group_tag_s1    (tag_s7.slot),
      .group_enable_s1 (end_enable_s7),
      .group_metric_s1 (new_metric_s7),
      .group_payload_s1(payload_s7),
      .best_valid_s4   (best_valid_s10),
      .best_tag_s4     (best_slot_s10),
      .best_payload_s4 (best_payload_s10)
  );

  // depth-one branch and decision
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_s10;
  // verilator lint_on UNUSEDSIGNAL
  logic [BRANCH_W-1:0] depth_one_predecessor_s10;
  logic [PULSES-1:0][ANGLE_W-1:0] depth_one_angle_s10;
  logic [ANGLE_W-1:0] depth_one_tilt_s10;
  logic [ANGLE_W-1:0] depth_one_symbol_low_s10;

  assign entry_s10 = job_table[best_slot_s10];
  assign depth_one_predecessor_s10 = entry_s10.predecessor[best_payload_s10.start_state];
  assign depth_one_angle_s10 = regs_profiles[entry_s10.profile]
      .table_entries[best_payload_s10.start_state][depth_one_predecessor_s10].angle;
  assign depth_one_symbol_low_s10 = entry_s10.job.index[ANGLE_W-1:0] - ANGLE_W'(DEPTH_ONE_JOB);
  assign depth_one_tilt_s10 = tilt_of_symbol(depth_one_symbol_low_s10, entry_s10.tilt_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_det_valid <= 1'b0;
      vit_egress_valid <= 1'b0;
    end else begin
      vit_det_valid <= best_valid_s10;
      vit_egress_valid <= best_valid_s10 && entry_s10.send_decision;
    end
  end

  always_ff @(posedge clk) begin
    if (best_valid_s10) begin
      vit_det_job <= entry_s10.job;
      for (int p = 0; p < PULSES; p++) begin
        vit_det_branch.angle[p] <= depth_one_angle_s10[p] + depth_one_tilt_s10;
      end
      vit_det_branch.symbol <= best_payload_s10.symbol;
      vit_det_branch.end_state <= best_payload_s10.start_state;
      vit_det_branch.predecessor <= depth_one_predecessor_s10;
      vit_egress_decision.channel <= entry_s10.job.channel;
      vit_egress_decision.symbol_number <= entry_s10.job.index - job_index_t'(FIRST_DECISION_JOB);
      vit_egress_decision.value <= best_payload_s10.decision;
      vit_egress_decision.bits_per_symbol <= entry_s10.bits_per_symbol;
    end
  end

endmodule
