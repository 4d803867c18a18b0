module pg_viterbi
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1,
    parameter int unsigned ENDS = BRANCHES_PER_CYCLE / BRANCHES,
    parameter int unsigned CONFIG_CHANNELS = NUM_CHANNELS,
    parameter int unsigned CONFIG_PROFILES = PROFILES
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  chan_cfg_t  [CONFIG_CHANNELS-1:0]            regs_active_cfg,
    input  profile_t   [CONFIG_PROFILES-1:0]            regs_profiles,
    input  logic                                        bmu_vit_valid,
    input  logic       [                1:0]            bmu_vit_cycle,
    input  job_t                                        bmu_vit_job,
    // each build reads one of the two metric inputs
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [  ENDS*BRANCHES-1:0][ BM_W-1:0] bmu_vit_metrics,
    input  logic       [  ENDS*BRANCHES-1:0][2*Q_W-1:0] bmu_vit_correlations,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                        vit_det_valid,
    output job_t                                        vit_det_job,
    output depth_one_t                                  vit_det_branch,
    output logic                                        vit_egress_valid,
    output decision_t                                   vit_egress_decision
);

  localparam int unsigned CYCLE_W = 2;
  localparam int unsigned END_W = $clog2(ENDS);
  localparam int unsigned METRICS = ENDS * BRANCHES;
  localparam int unsigned TRELLIS_STATES = ENDS * SLOT_CYCLES;
  localparam int unsigned TRELLIS_STATE_W = $clog2(TRELLIS_STATES);
  localparam int unsigned QUARTERS = TRELLIS_STATES / ENDS;
  localparam int unsigned ROWS = NUM_CHANNELS * QUARTERS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned REF_W = 2 * Q_W;
  localparam int unsigned BRANCH_PAYLOAD_W = COHERENT ? 1 : REF_W;
  localparam int unsigned STATE_PAYLOAD_W = COHERENT ? 1 : 2 * REF_W;
  localparam int unsigned REFERENCE_STAGES = 5;
  localparam int unsigned ACS_STAGE = COHERENT ? 5 : 5 + REFERENCE_STAGES;
  localparam int unsigned WRITE_STAGE = ACS_STAGE + 2;
  localparam int unsigned BEST_STAGE = WRITE_STAGE + 3;
  // the noncoherent metric holds a job five cycles longer, past the arrival
  // of the fourth job after it, so that build has more job slots and banks
  localparam int unsigned JOB_SLOTS = COHERENT ? 4 : 8;
  localparam int unsigned SLOT_W = $clog2(JOB_SLOTS);
  localparam int unsigned BANKS = COHERENT ? 2 : 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned NUM_STATES_W = STATE_W + 1;
  localparam int unsigned STATE_CONTEXT_W = COHERENT ? PM_W + SURV_W : PM_W + SURV_W + 2 * REF_W;
  localparam int unsigned PAYLOAD_W = COHERENT ? 2 * SYMBOL_W + TRELLIS_STATE_W
      : 2 * SYMBOL_W + TRELLIS_STATE_W + REF_W;
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(SLOT_CYCLES - 1);
  localparam int unsigned DEPTH_ONE_JOB = FIRST_MF_JOB + 1;
  localparam int unsigned BEST_GROUP = 4;

  // A reduced build takes ENDS ending states a cycle, so its trellis has four
  // times as many states, and it keeps the low bits of the start states in the
  // profile tables. It reads the configuration of the low channels and
  // profiles only, so a higher number reads that of a lower one.
  localparam bit SIZES_VALID = ((ENDS == 2) || (ENDS == BEST_GROUP)) &&
      (METRICS <= BRANCHES_PER_CYCLE) && (CONFIG_CHANNELS <= NUM_CHANNELS) &&
      ((CONFIG_CHANNELS & (CONFIG_CHANNELS - 1)) == 0) && (CONFIG_PROFILES <= PROFILES) &&
      ((CONFIG_PROFILES & (CONFIG_PROFILES - 1)) == 0);

  if (!SIZES_VALID) begin : g_size_error
    $error("pg_viterbi size out of range");
  end

  typedef struct packed {
    logic signed [Q_W-1:0] q;
    logic signed [Q_W-1:0] i;
  } reference_t;

  // the coherent build stores only the low fields
  typedef struct packed {
    reference_t state_reference;
    reference_t start_reference;
    logic [PM_W-1:0] metric;
    logic [SURV_W-1:0] survivor;
  } state_context_t;

  typedef state_context_t [ENDS-1:0] context_row_t;
  typedef logic [ENDS-1:0][STATE_CONTEXT_W-1:0] stored_row_t;

  typedef logic [ENDS-1:0][BRANCHES-1:0][TRELLIS_STATE_W-1:0] start_states_t;

  typedef struct packed {
    logic [ENDS-1:0][BRANCHES-1:0][SYMBOL_W-1:0] symbol;
    logic [BRANCHES-1:0] branch_enable;
    logic [ENDS-1:0] end_enable;
  } trellis_group_t;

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
    logic [BM_SHIFT_W-1:0] bm_shift;
    logic fresh_context;
    logic write_context;
    logic send_decision;
    logic [TRELLIS_STATES-1:0][BRANCH_W-1:0] predecessor;
  } job_entry_t;

  typedef struct packed {
    reference_t start_reference;
    logic [SYMBOL_W-1:0] decision;
    logic [SYMBOL_W-1:0] symbol;
    logic [TRELLIS_STATE_W-1:0] start_state;
  } best_payload_t;

  function automatic logic [BRANCHES-1:0] branch_enables(input logic [1:0] bits_per_symbol);
    logic [BRANCHES-1:0] enables;
    for (int j = 0; j < BRANCHES; j++) begin
      enables[j] = (BRANCH_W'(j) >> bits_per_symbol) == '0;
    end
    return enables;
  endfunction

  // job slots
  channel_t input_channel;
  chan_cfg_t input_cfg;
  logic [PROFILE_W-1:0] input_profile;
  profile_header_t input_header;
  logic [SLOT_W-1:0] input_slot;
  logic input_first_cycle;
  job_entry_t input_entry;
  job_entry_t [JOB_SLOTS-1:0] job_table;
  logic [NUM_CHANNELS-1:0][TRELLIS_STATES-1:0][BRANCH_W-1:0] predecessor_table;

  assign input_channel = bmu_vit_job.channel & channel_t'(CONFIG_CHANNELS - 1);
  assign input_cfg = regs_active_cfg[input_channel];
  assign input_profile = input_cfg.profile & PROFILE_W'(CONFIG_PROFILES - 1);
  assign input_header = regs_profiles[input_profile].header;
  assign input_first_cycle = bmu_vit_valid && (bmu_vit_cycle == '0);

  always_comb begin
    input_entry.job = bmu_vit_job;
    input_entry.profile = input_profile;
    input_entry.num_states = input_header.num_states;
    input_entry.bits_per_symbol = input_header.bits_per_symbol;
    input_entry.tilt_step = input_header.tilt_step;
    input_entry.bm_shift = input_cfg.bm_shift;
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
  tag_t [BEST_STAGE:1] tag_s;
  logic context_read_enable;
  logic [ROW_ADDR_W-1:0] context_read_address;
  stored_row_t context_read_data;
  logic context_write_enable;
  logic [ROW_ADDR_W-1:0] context_write_address;
  stored_row_t context_write_data;

  assign tag_s0.valid = bmu_vit_valid;
  assign tag_s0.cycle = bmu_vit_cycle;
  assign tag_s0.slot = input_slot;
  assign context_read_enable = bmu_vit_valid && !input_entry.fresh_context;
  assign context_read_address = {bmu_vit_job.channel, bmu_vit_cycle};

  pg_ram_1r1w #(
      .WIDTH($bits(stored_row_t)),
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

  // stage tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s <= '0;
    end else begin
      tag_s <= {tag_s[BEST_STAGE-1:1], tag_s0};
    end
  end

  // context banks, one per job in flight through the ACS
  // the ACS of a job reads its operands while the rows of later jobs arrive,
  // and a fresh context is loaded as zero
  context_row_t [BANKS-1:0][QUARTERS-1:0] bank;
  context_row_t read_row_s1;
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_s1;
  // verilator lint_on UNUSEDSIGNAL

  assign entry_s1 = job_table[tag_s[1].slot];

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      read_row_s1[k] = $bits(state_context_t)'(context_read_data[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s[1].valid) begin
      bank[tag_s[1].slot[BANK_W-1:0]][tag_s[1].cycle] <= entry_s1.fresh_context ? '0 : read_row_s1;
    end
  end

  // branches of the ending states
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_s4;
  // verilator lint_on UNUSEDSIGNAL
  branch_t [ENDS-1:0][BRANCHES-1:0] branches_s4;
  start_states_t start_state_s4;
  trellis_group_t group_s5;

  assign entry_s4 = job_table[tag_s[4].slot];

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      branches_s4[k] = regs_profiles[entry_s4.profile].table_entries[{tag_s[4].cycle, END_W'(k)}];
      for (int j = 0; j < BRANCHES; j++) begin
        start_state_s4[k][j] = TRELLIS_STATE_W'(branches_s4[k][j].start_state);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s[4].valid) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          group_s5.symbol[k][j] <= branches_s4[k][j].symbol;
        end
        group_s5.end_enable[k] <= NUM_STATES_W'({tag_s[4].cycle, END_W'(k)}) < entry_s4.num_states;
      end
      group_s5.branch_enable <= branch_enables(entry_s4.bits_per_symbol);
    end
  end

  // branch metrics and reference candidates for the ACS, and the start states
  // a stage ahead of it
  start_states_t start_state_before_acs;
  trellis_group_t group_acs;
  logic [ENDS-1:0][BRANCHES-1:0][BM_W-1:0] metrics_acs;
  logic [ENDS-1:0][BRANCHES-1:0][REF_W-1:0] candidate_acs;

  if (COHERENT) begin : g_coherent
    // metrics wait for the last context row
    logic [ACS_STAGE:1][METRICS-1:0][BM_W-1:0] metrics_s;

    always_ff @(posedge clk) begin
      if (tag_s0.valid) begin
        metrics_s[1] <= bmu_vit_metrics;
      end
      for (int stage = 2; stage <= ACS_STAGE; stage++) begin
        if (tag_s[stage-1].valid) begin
          metrics_s[stage] <= metrics_s[stage-1];
        end
      end
    end

    assign start_state_before_acs = start_state_s4;
    assign group_acs = group_s5;
    assign metrics_acs = metrics_s[ACS_STAGE];
    assign candidate_acs = '0;
  end else begin : g_noncoherent
    logic [5:1][METRICS-1:0][REF_W-1:0] correlations_s;
    start_states_t [ACS_STAGE-1:5] start_state_s;
    trellis_group_t [ACS_STAGE:6] group_s;
    logic [TRELLIS_STATES-1:0][REF_W-1:0] old_reference_s5;
    // verilator lint_off UNUSEDSIGNAL
    job_entry_t entry_s5;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      if (tag_s0.valid) begin
        correlations_s[1] <= bmu_vit_correlations;
      end
      for (int stage = 2; stage <= 5; stage++) begin
        if (tag_s[stage-1].valid) begin
          correlations_s[stage] <= correlations_s[stage-1];
        end
      end
      if (tag_s[4].valid) begin
        start_state_s[5] <= start_state_s4;
      end
      for (int stage = 6; stage < ACS_STAGE; stage++) begin
        if (tag_s[stage-1].valid) begin
          start_state_s[stage] <= start_state_s[stage-1];
        end
      end
      if (tag_s[5].valid) begin
        group_s[6] <= group_s5;
      end
      for (int stage = 7; stage <= ACS_STAGE; stage++) begin
        if (tag_s[stage-1].valid) begin
          group_s[stage] <= group_s[stage-1];
        end
      end
    end

    assign entry_s5 = job_table[tag_s[5].slot];

    always_comb begin
      for (int e = 0; e < TRELLIS_STATES; e++) begin
        old_reference_s5[e] = bank[tag_s[5].slot[BANK_W-1:0]][e/ENDS][e%ENDS].state_reference;
      end
    end

    pg_vit_reference #(
        .TRELLIS_STATES(TRELLIS_STATES),
        .ENDS          (ENDS)
    ) u_reference (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .select_valid_s1       (tag_s[5].valid),
        .old_reference_s1      (old_reference_s5),
        .start_state_s1        (start_state_s[5]),
        .correlation_s1        (correlations_s[5]),
        .bm_shift_s1           (entry_s5.bm_shift),
        .branch_metric_s6      (metrics_acs),
        .candidate_reference_s6(candidate_acs)
    );

    assign start_state_before_acs = start_state_s[ACS_STAGE-1];
    assign group_acs = group_s[ACS_STAGE];
  end

  // add, compare, select
  logic [TRELLIS_STATES-1:0][PM_W-1:0] old_metric_acs;
  logic [TRELLIS_STATES-1:0][SURV_W-1:0] old_survivor_acs;
  logic [ENDS-1:0][BRANCHES-1:0][BRANCH_PAYLOAD_W-1:0] branch_payload_acs;
  logic [TRELLIS_STATES-1:0][STATE_PAYLOAD_W-1:0] state_payload_acs;
  logic [ENDS-1:0][BRANCH_PAYLOAD_W-1:0] branch_payload_write;
  logic [ENDS-1:0][STATE_PAYLOAD_W-1:0] state_payload_write;
  logic acs_valid_write;
  logic [ENDS-1:0][PM_W-1:0] new_metric_write;
  logic [ENDS-1:0][SURV_W-1:0] new_survivor_write;
  logic [ENDS-1:0][BRANCH_W-1:0] winner_write;
  logic [ENDS-1:0][TRELLIS_STATE_W-1:0] winner_start_write;
  reference_t [ENDS-1:0] new_reference_write;
  reference_t [ENDS-1:0][1:0] start_references_write;

  // survivors are selected a cycle after the metrics, from the same bank
  always_comb begin
    for (int e = 0; e < TRELLIS_STATES; e++) begin
      old_metric_acs[e] = bank[tag_s[ACS_STAGE].slot[BANK_W-1:0]][e/ENDS][e%ENDS].metric;
      old_survivor_acs[e] = bank[tag_s[ACS_STAGE+1].slot[BANK_W-1:0]][e/ENDS][e%ENDS].survivor;
      state_payload_acs[e] = STATE_PAYLOAD_W'({
        bank[tag_s[ACS_STAGE+1].slot[BANK_W-1:0]][e/ENDS][e%ENDS].state_reference,
        bank[tag_s[ACS_STAGE+1].slot[BANK_W-1:0]][e/ENDS][e%ENDS].start_reference
      });
    end
  end

  // the coherent build carries no references through the ACS
  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      for (int j = 0; j < BRANCHES; j++) begin
        branch_payload_acs[k][j] = BRANCH_PAYLOAD_W'(candidate_acs[k][j]);
      end
      new_reference_write[k] = REF_W'(branch_payload_write[k]);
      start_references_write[k] = (2 * REF_W)'(state_payload_write[k]);
    end
  end

  pg_vit_acs #(
      .STATES          (TRELLIS_STATES),
      .ENDS            (ENDS),
      .BRANCHES        (BRANCHES),
      .METRIC_W        (PM_W),
      .BM_W            (BM_W),
      .SURVIVOR_W      (SURV_W),
      .SYMBOL_W        (SYMBOL_W),
      .BRANCH_PAYLOAD_W(BRANCH_PAYLOAD_W),
      .STATE_PAYLOAD_W (STATE_PAYLOAD_W)
  ) u_acs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start_load_s0        (tag_s[ACS_STAGE-1].valid),
      .start_state_s0       (start_state_before_acs),
      .acs_valid_s1         (tag_s[ACS_STAGE].valid),
      .old_metric_s1        (old_metric_acs),
      .symbol_s1            (group_acs.symbol),
      .branch_metric_s1     (metrics_acs),
      .branch_enable_s1     (group_acs.branch_enable),
      .end_enable_s1        (group_acs.end_enable),
      .branch_payload_s1    (branch_payload_acs),
      .old_survivor_s2      (old_survivor_acs),
      .old_state_payload_s2 (state_payload_acs),
      .acs_valid_s3         (acs_valid_write),
      .new_metric_s3        (new_metric_write),
      .new_survivor_s3      (new_survivor_write),
      .winner_s3            (winner_write),
      .winner_start_s3      (winner_start_write),
      .new_branch_payload_s3(branch_payload_write),
      .new_state_payload_s3 (state_payload_write)
  );

  // write back
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_write;
  context_row_t write_row;
  // verilator lint_on UNUSEDSIGNAL
  logic [ENDS-1:0] end_enable_write;

  assign entry_write = job_table[tag_s[WRITE_STAGE].slot];
  assign context_write_enable = tag_s[WRITE_STAGE].valid && entry_write.write_context;
  assign context_write_address = {entry_write.job.channel, tag_s[WRITE_STAGE].cycle};

  // the new start reference is the old reference of the winning start state
  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      write_row[k].state_reference = new_reference_write[k];
      write_row[k].start_reference = start_references_write[k][1];
      write_row[k].metric = new_metric_write[k];
      write_row[k].survivor = new_survivor_write[k];
      context_write_data[k] = STATE_CONTEXT_W'(write_row[k]);
      end_enable_write[k] = NUM_STATES_W'({tag_s[WRITE_STAGE].cycle, END_W'(k)})
          < entry_write.num_states;
    end
  end

  always_ff @(posedge clk) begin
    if (context_write_enable) begin
      for (int k = 0; k < ENDS; k++) begin
        predecessor_table[entry_write.job.channel][{
          tag_s[WRITE_STAGE].cycle, END_W'(k)
        }] <= winner_write[k];
      end
    end
  end

  // best state
  best_payload_t [ENDS-1:0] payload_write;
  logic [ENDS-1:0][PAYLOAD_W-1:0] group_payload_write;
  logic [BEST_GROUP-1:0] best_enable_write;
  logic [BEST_GROUP-1:0][PM_W-1:0] best_metric_write;
  logic [BEST_GROUP-1:0][PAYLOAD_W-1:0] best_payload_write;
  logic best_valid;
  logic [SLOT_W-1:0] best_slot;
  logic [PAYLOAD_W-1:0] best_group_payload;
  best_payload_t best_payload;

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      payload_write[k].start_reference = start_references_write[k][0];
      payload_write[k].decision = new_survivor_write[k][SURV_W-1-:SYMBOL_W];
      payload_write[k].symbol = new_survivor_write[k][2*SYMBOL_W-1-:SYMBOL_W];
      payload_write[k].start_state = winner_start_write[k];
      group_payload_write[k] = PAYLOAD_W'(payload_write[k]);
    end
  end

  // a reduced trellis leaves the upper ends of the group disabled
  assign best_enable_write  = BEST_GROUP'(end_enable_write);
  assign best_metric_write  = $bits(best_metric_write)'(new_metric_write);
  assign best_payload_write = $bits(best_payload_write)'(group_payload_write);

  pg_vit_best #(
      .METRIC_W (PM_W),
      .PAYLOAD_W(PAYLOAD_W),
      .TAG_W    (SLOT_W),
      .CYCLE_W  (CYCLE_W)
  ) u_best (
      .clk             (clk),
      .rst_n           (rst_n),
      .group_valid_s1  (acs_valid_write),
      .group_cycle_s1  (tag_s[WRITE_STAGE].cycle),
      .group_tag_s1    (tag_s[WRITE_STAGE].slot),
      .group_enable_s1 (best_enable_write),
      .group_metric_s1 (best_metric_write),
      .group_payload_s1(best_payload_write),
      .best_valid_s4   (best_valid),
      .best_tag_s4     (best_slot),
      .best_payload_s4 (best_group_payload)
  );

  assign best_payload = $bits(best_payload_t)'(best_group_payload);

  // depth-one branch and decision
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t entry_best;
  // verilator lint_on UNUSEDSIGNAL
  logic [BRANCH_W-1:0] depth_one_predecessor;
  logic [PULSES-1:0][ANGLE_W-1:0] depth_one_angle;
  logic [ANGLE_W-1:0] depth_one_tilt;
  logic [ANGLE_W-1:0] depth_one_symbol_low;

  assign entry_best = job_table[best_slot];
  assign depth_one_predecessor = entry_best.predecessor[best_payload.start_state];
  assign depth_one_angle = regs_profiles[entry_best.profile]
      .table_entries[best_payload.start_state][depth_one_predecessor].angle;
  assign depth_one_symbol_low = entry_best.job.index[ANGLE_W-1:0] - ANGLE_W'(DEPTH_ONE_JOB);
  assign depth_one_tilt = tilt_of_symbol(depth_one_symbol_low, entry_best.tilt_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_det_valid <= 1'b0;
      vit_egress_valid <= 1'b0;
    end else begin
      vit_det_valid <= best_valid;
      vit_egress_valid <= best_valid && entry_best.send_decision;
    end
  end

  always_ff @(posedge clk) begin
    if (best_valid) begin
      vit_det_job <= entry_best.job;
      vit_det_branch.start_ref_i <= best_payload.start_reference.i;
      vit_det_branch.start_ref_q <= best_payload.start_reference.q;
      for (int p = 0; p < PULSES; p++) begin
        vit_det_branch.angle[p] <= depth_one_angle[p] + depth_one_tilt;
      end
      vit_det_branch.symbol <= best_payload.symbol;
      vit_det_branch.end_state <= STATE_W'(best_payload.start_state);
      vit_det_branch.predecessor <= depth_one_predecessor;
      vit_egress_decision.channel <= entry_best.job.channel;
      vit_egress_decision.symbol_number <= entry_best.job.index - job_index_t'(FIRST_DECISION_JOB);
      vit_egress_decision.value <= best_payload.decision;
      vit_egress_decision.bits_per_symbol <= entry_best.bits_per_symbol;
    end
  end

endmodule
