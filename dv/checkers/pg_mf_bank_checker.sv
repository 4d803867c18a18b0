module pg_mf_bank_checker
  import pg_pkg::*;
#(
    parameter int unsigned LATENCY = 17,
    parameter int unsigned LINE_BANKS = 4,
    parameter int unsigned LINE_ROW_W = 6,
    parameter int unsigned LANES = 3
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input chan_cfg_t [NUM_CHANNELS-1:0]                 regs_active_cfg,
    input logic                                         front_mf_valid,
    input job_t                                         front_mf_job,
    input logic      [  LINE_BANKS-1:0]                 line_read_enable,
    input logic      [  LINE_BANKS-1:0][LINE_ROW_W-1:0] line_read_address,
    input logic      [  LINE_BANKS-1:0]                 line_write_enable,
    input logic      [  LINE_BANKS-1:0][LINE_ROW_W-1:0] line_write_address,
    input logic      [       LANES-1:0]                 bank_lane_valid,
    input logic      [       LANES-1:0]                 lane_bank_valid,
    input logic                                         mf_bmu_valid,
    input job_t                                         mf_bmu_job
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned COUNT_W = 4;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int unsigned CHANNEL_SPACING = MIN_GRANT_SPACING_SLOTS * SLOT_CYCLES;
  localparam int unsigned WINDOW_PAIRS = 11;
  localparam int unsigned PAIR_INDEX_W = $clog2(MF_LINE_SAMPLES / 2);
  localparam int unsigned PASS_FIRST_CYCLE = 5;
  localparam int unsigned PASS_LAST_CYCLE = 8;
  localparam int unsigned MAX_OUTPUTS = 11;
  localparam int unsigned LANE_LATENCY = 8;

  function automatic logic [COUNT_W-1:0] count_ones(input logic [PULSES-1:0] mask);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int p = 0; p < PULSES; p++) begin
      count = count + COUNT_W'(mask[p]);
    end
    return count;
  endfunction

  // scheduled outputs of the arriving job
  /* verilator lint_off UNUSEDSIGNAL */
  chan_cfg_t arrival_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PULSES-1:0] arrival_ontime_mask;
  logic [PULSES-1:0] arrival_early_late_mask;
  logic [COUNT_W-1:0] arrival_ontime_count;
  logic [COUNT_W-1:0] arrival_early_late_count;
  logic [COUNT_W-1:0] arrival_outputs;

  assign arrival_cfg = regs_active_cfg[front_mf_job.channel];
  assign arrival_ontime_mask = arrival_cfg.detect_mask | arrival_cfg.ped_mask
      | (PULSES'(1) << arrival_cfg.fdd_pulse) | (PULSES'(1) << arrival_cfg.monitor_pulse);
  assign arrival_early_late_mask = arrival_cfg.ted_mask
      | (PULSES'(1) << arrival_cfg.fdd_pulse) | (PULSES'(1) << arrival_cfg.monitor_pulse);
  assign arrival_ontime_count = count_ones(arrival_ontime_mask);
  assign arrival_early_late_count = count_ones(arrival_early_late_mask);
  assign arrival_outputs = arrival_ontime_count
      + COUNT_W'(2) * arrival_early_late_count + COUNT_W'(1);

  // job spacing
  logic [AGE_W-1:0] job_gap;
  logic [NUM_CHANNELS-1:0][AGE_W-1:0] channel_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_gap <= AGE_MAX;
      channel_gap <= {NUM_CHANNELS{AGE_MAX}};
    end else begin
      job_gap <= front_mf_valid ? AGE_W'(1) : ((job_gap == AGE_MAX) ? job_gap : job_gap + 1'b1);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (front_mf_valid && (front_mf_job.channel == channel_t'(c))) begin
          channel_gap[c] <= AGE_W'(1);
        end else if (channel_gap[c] != AGE_MAX) begin
          channel_gap[c] <= channel_gap[c] + 1'b1;
        end
      end
    end
  end

  // jobs by cycle after arrival
  logic [LATENCY:1] delayed_valid;
  job_t delayed_job[LATENCY];
  logic [COUNT_W-1:0] delayed_outputs[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed_valid <= '0;
    end else begin
      delayed_valid <= {delayed_valid[LATENCY-1:1], front_mf_valid};
    end
  end

  always_ff @(posedge clk) begin
    delayed_job[0] <= front_mf_job;
    delayed_outputs[0] <= (front_mf_job.index >= job_index_t'(FIRST_MF_JOB)) ? arrival_outputs : '0;
    for (int k = 1; k < LATENCY; k++) begin
      delayed_job[k] <= delayed_job[k-1];
      delayed_outputs[k] <= delayed_outputs[k-1];
    end
  end

  // lane loads by cycle after loading
  logic [LANE_LATENCY:1][LANES-1:0] delayed_lane_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed_lane_valid <= '0;
    end else begin
      delayed_lane_valid <= {delayed_lane_valid[LANE_LATENCY-1:1], bank_lane_valid};
    end
  end

  // lane loads of one job over its pass cycles
  logic [COUNT_W-1:0] lane_loads;
  logic [COUNT_W-1:0] lane_loads_now;

  assign lane_loads_now = COUNT_W'(bank_lane_valid[0]) + COUNT_W'(bank_lane_valid[1])
      + COUNT_W'(bank_lane_valid[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_loads <= '0;
    end else if (delayed_valid[PASS_FIRST_CYCLE]) begin
      lane_loads <= lane_loads_now;
    end else begin
      lane_loads <= lane_loads + lane_loads_now;
    end
  end

  // expected line accesses
  /* verilator lint_off UNUSEDSIGNAL */
  job_t read_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] read_round;
  logic [PAIR_INDEX_W-1:0] read_base;
  logic [LINE_BANKS-1:0] expected_read_enable;
  logic [LINE_BANKS-1:0][LINE_ROW_W-1:0] expected_read_address;
  logic [LINE_BANKS-1:0] expected_write_enable;
  logic [LINE_BANKS-1:0][LINE_ROW_W-1:0] expected_write_address;

  always_comb begin
    read_job   = delayed_job[0];
    read_round = '0;
    for (int k = 1; k <= 3; k++) begin
      if (delayed_valid[k]) begin
        read_job   = delayed_job[k-1];
        read_round = 2'(k - 1);
      end
    end
  end

  assign read_base = PAIR_INDEX_W'(2 * read_job.index - WINDOW_PAIRS);

  logic [LINE_BANKS-1:0][PAIR_INDEX_W-1:0] read_pair;
  logic [1:0][PAIR_INDEX_W-1:0] write_pair;

  always_comb begin
    for (int k = 0; k < LINE_BANKS; k++) begin
      read_pair[k] = read_base + PAIR_INDEX_W'(4 * int'(read_round) + k);
    end
    for (int k = 0; k < 2; k++) begin
      write_pair[k] = PAIR_INDEX_W'(2 * delayed_job[0].index + k);
    end
  end

  always_comb begin
    expected_read_enable   = '0;
    expected_read_address  = '0;
    expected_write_enable  = '0;
    expected_write_address = '0;
    if ((|delayed_valid[3:1]) && (read_job.index >= job_index_t'(FIRST_MF_JOB))) begin
      for (int k = 0; k < LINE_BANKS; k++) begin
        if (4 * int'(read_round) + k < WINDOW_PAIRS) begin
          expected_read_enable[read_pair[k][1:0]]  = 1'b1;
          expected_read_address[read_pair[k][1:0]] = {read_job.channel, read_pair[k][3:2]};
        end
      end
    end
    if (delayed_valid[1]) begin
      for (int k = 0; k < 2; k++) begin
        expected_write_enable[write_pair[k][1:0]]  = 1'b1;
        expected_write_address[write_pair[k][1:0]] = {delayed_job[0].channel, write_pair[k][3:2]};
      end
    end
  end

  a_one_job_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mf_valid |-> job_gap >= AGE_W'(SLOT_CYCLES));

  a_channel_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mf_valid |-> channel_gap[front_mf_job.channel] >= AGE_W'(CHANNEL_SPACING));

  a_early_late_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mf_valid |-> arrival_early_late_count <= COUNT_W'(MAX_EARLY_LATE_PULSES));

  a_outputs_scheduled :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mf_valid |-> arrival_outputs <= COUNT_W'(MAX_OUTPUTS));

  a_lane_loads_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_valid[PASS_LAST_CYCLE+1] |-> lane_loads == delayed_outputs[PASS_LAST_CYCLE]);

  a_lanes_in_pass_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|bank_lane_valid) |-> |delayed_valid[PASS_LAST_CYCLE:PASS_FIRST_CYCLE]);

  a_lanes_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_bank_valid == delayed_lane_valid[LANE_LATENCY]);

  a_output_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) mf_bmu_valid == delayed_valid[LATENCY]);

  a_output_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_bmu_valid |-> mf_bmu_job == delayed_job[LATENCY-1]);

  for (genvar bank = 0; bank < LINE_BANKS; bank++) begin : g_bank
    a_bank_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_read_enable[bank] == expected_read_enable[bank])
        && (!line_read_enable[bank] || (line_read_address[bank] == expected_read_address[bank])));

    a_bank_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_write_enable[bank] == expected_write_enable[bank])
        && (!line_write_enable[bank]
            || (line_write_address[bank] == expected_write_address[bank])));

    // a read of the row written in the same cycle would return the old pair
    a_bank_read_write_hazard :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(line_read_enable[bank] && line_write_enable[bank]
          && (line_read_address[bank] == line_write_address[bank])));
  end

endmodule

bind pg_mf_bank pg_mf_bank_checker u_mf_bank_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_active_cfg   (regs_active_cfg),
    .front_mf_valid    (front_mf_valid),
    .front_mf_job      (front_mf_job),
    .line_read_enable  (line_read_enable),
    .line_read_address (line_read_address),
    .line_write_enable (line_write_enable),
    .line_write_address(line_write_address),
    .bank_lane_valid   (bank_lane_valid),
    .lane_bank_valid   (lane_bank_valid),
    .mf_bmu_valid      (mf_bmu_valid),
    .mf_bmu_job        (mf_bmu_job)
);
