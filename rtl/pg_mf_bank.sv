module pg_mf_bank
  import pg_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  chan_cfg_t   [  NUM_CHANNELS-1:0] regs_active_cfg,
    input  profile_t    [      PROFILES-1:0] regs_profiles,
    input  logic                             front_mf_valid,
    input  job_t                             front_mf_job,
    input  sample_t     [FARROW_OUTPUTS-1:0] front_mf_samples,
    output logic                             mf_bmu_valid,
    output job_t                             mf_bmu_job,
    output mf_outputs_t                      mf_bmu_fresh,
    output mf_outputs_t                      mf_bmu_prev
);

  localparam int unsigned PIPE_DEPTH = 16;
  localparam int unsigned LINE_BANKS = 4;
  localparam int unsigned LINE_ROWS = 64;
  localparam int unsigned LINE_ROW_W = $clog2(LINE_ROWS);
  localparam int unsigned BANK_W = $clog2(LINE_BANKS);
  localparam int unsigned PAIR_SAMPLES = 2;
  localparam int unsigned PAIR_W = PAIR_SAMPLES * $bits(sample_t);
  localparam int unsigned LINE_PAIRS = MF_LINE_SAMPLES / PAIR_SAMPLES;
  localparam int unsigned PAIR_INDEX_W = $clog2(LINE_PAIRS);
  localparam int unsigned WINDOW_SAMPLES = TAPS + 3;
  localparam int unsigned WINDOW_READ_PAIRS = 11;
  localparam int unsigned WINDOW_LOW_SAMPLES = 7;
  localparam int unsigned WINDOW_MID_SAMPLES = 8;
  localparam int unsigned WINDOW_HIGH_SAMPLES = 6;
  localparam int unsigned LANES = 3;
  localparam int unsigned PASSES = 4;
  localparam int unsigned LAST_PASS = PASSES - 1;
  localparam int unsigned KIND_W = 2;

  // the kind code is the sample offset plus one, so it also selects the window shift
  typedef enum logic [KIND_W-1:0] {
    KIND_EARLY  = 2'd0,
    KIND_ONTIME = 2'd1,
    KIND_LATE   = 2'd2,
    KIND_MID    = 2'd3
  } output_kind_e;

  typedef struct packed {
    output_kind_e kind;
    logic [PULSE_W-1:0] pulse;
  } output_tag_t;

  typedef struct packed {
    logic [LANES-1:0] lane_valid;
    output_tag_t [LANES-1:0] lane_tag;
  } pass_entry_t;

  typedef struct packed {
    job_t job;
    logic fresh;
    logic prev;
  } job_info_t;

  typedef struct packed {
    logic [PROFILE_W-1:0] profile;
    logic [PULSES-1:0] detect_mask;
    logic [PULSES-1:0] ted_mask;
    logic [PULSES-1:0] ped_mask;
    logic [PULSE_W-1:0] fdd_pulse;
    logic [PULSE_W-1:0] monitor_pulse;
    logic fresh;
  } job_cfg_t;

  typedef logic [PULSES-1:0][TAPS-1:0][TAP_W-1:0] pulse_taps_t;

  // job valid by cycle after front_mf_valid
  logic [PIPE_DEPTH:1] pipe_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[PIPE_DEPTH-1:1], front_mf_valid};
    end
  end

  // input register
  job_t in_job_s1;
  sample_t [FARROW_OUTPUTS-1:0] in_samples_s1;
  logic in_fresh_s1;
  logic in_prev_s1;
  logic in_first_symbol_s1;

  always_ff @(posedge clk) begin
    if (front_mf_valid) begin
      in_job_s1     <= front_mf_job;
      in_samples_s1 <= front_mf_samples;
    end
  end

  assign in_fresh_s1        = (in_job_s1.age >= JOB_AGE_W'(FIRST_MF_JOB));
  assign in_prev_s1         = (in_job_s1.age > JOB_AGE_W'(FIRST_MF_JOB));
  assign in_first_symbol_s1 = (in_job_s1.age == JOB_AGE_W'(FIRST_MF_JOB));

  // filter line banks
  logic [LINE_BANKS-1:0] line_write_enable;
  logic [LINE_BANKS-1:0][LINE_ROW_W-1:0] line_write_address;
  logic [LINE_BANKS-1:0][PAIR_W-1:0] line_write_data;
  logic [LINE_BANKS-1:0] line_read_enable;
  logic [LINE_BANKS-1:0][LINE_ROW_W-1:0] line_read_address;
  logic [LINE_BANKS-1:0][PAIR_W-1:0] line_read_data;

  for (genvar bank = 0; bank < LINE_BANKS; bank++) begin : g_line_bank
    pg_ram_1r1w #(
        .WIDTH(PAIR_W),
        .DEPTH(LINE_ROWS)
    ) u_line_ram (
        .clk          (clk),
        .read_enable  (line_read_enable[bank]),
        .read_address (line_read_address[bank]),
        .read_data    (line_read_data[bank]),
        .write_enable (line_write_enable[bank]),
        .write_address(line_write_address[bank]),
        .write_data   (line_write_data[bank])
    );
  end

  // pair writes of samples 4n .. 4n+3, pairs 2n and 2n+1
  logic [PAIR_INDEX_W-1:0] write_pair_s1;

  assign write_pair_s1 = {in_job_s1.index[PAIR_INDEX_W-2:0], 1'b0};

  always_comb begin
    for (int bank = 0; bank < LINE_BANKS; bank++) begin
      line_write_enable[bank] = pipe_valid[1] && (bank[BANK_W-1:1] == write_pair_s1[BANK_W-1:1]);
      line_write_address[bank] = {in_job_s1.channel, write_pair_s1[PAIR_INDEX_W-1:BANK_W]};
      line_write_data[bank] = {in_samples_s1[2*bank[0]+1], in_samples_s1[2*bank[0]]};
    end
  end

  // window pairs 2n-11 .. 2n-1, four consecutive pairs per cycle over cycles 1 to 3
  logic read_active_s1;
  logic [1:0] read_cycle_s1;
  logic [PAIR_INDEX_W-1:0] read_base_pair_s1;
  logic [LINE_BANKS-1:0][PAIR_INDEX_W-1:0] read_offset_s1;
  logic [LINE_BANKS-1:0][PAIR_INDEX_W-1:0] read_pair_s1;

  assign read_active_s1    = (|pipe_valid[3:1]) && in_fresh_s1;
  assign read_cycle_s1     = pipe_valid[3] ? 2'd2 : (pipe_valid[2] ? 2'd1 : 2'd0);
  assign read_base_pair_s1 = write_pair_s1 - PAIR_INDEX_W'(WINDOW_READ_PAIRS);

  always_comb begin
    for (int bank = 0; bank < LINE_BANKS; bank++) begin
      read_offset_s1[bank] = {read_cycle_s1, bank[BANK_W-1:0] - read_base_pair_s1[BANK_W-1:0]};
      read_pair_s1[bank] = read_base_pair_s1 + read_offset_s1[bank];
      line_read_enable[bank] = read_active_s1
          && (read_offset_s1[bank] < PAIR_INDEX_W'(WINDOW_READ_PAIRS));
      line_read_address[bank] = {in_job_s1.channel, read_pair_s1[bank][PAIR_INDEX_W-1:BANK_W]};
    end
  end

  // rotate banks into window order, low sample of each pair first
  sample_t [LINE_BANKS*PAIR_SAMPLES-1:0] read_samples;

  always_comb begin
    for (int lane = 0; lane < LINE_BANKS; lane++) begin
      read_samples[PAIR_SAMPLES*lane+:PAIR_SAMPLES] =
          line_read_data[read_base_pair_s1[BANK_W-1:0]+BANK_W'(lane)];
    end
  end

  // window z[4n-21] .. z[4n+1], with z[-1] of job 5 read as zero
  sample_t [WINDOW_LOW_SAMPLES-1:0] window_low_s3;
  sample_t [WINDOW_MID_SAMPLES-1:0] window_mid_s4;
  sample_t [WINDOW_SAMPLES-1:0] window_s5;

  always_ff @(posedge clk) begin
    if (pipe_valid[2] && in_fresh_s1) begin
      window_low_s3 <= {
        read_samples[WINDOW_LOW_SAMPLES:2], in_first_symbol_s1 ? '0 : read_samples[1]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid[3] && in_fresh_s1) begin
      window_mid_s4 <= read_samples;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid[4] && in_fresh_s1) begin
      window_s5 <= {
        in_samples_s1[1:0], read_samples[WINDOW_HIGH_SAMPLES-1:0], window_mid_s4, window_low_s3
      };
    end
  end

  // job configuration
  job_cfg_t cfg_s2;

  always_ff @(posedge clk) begin
    if (pipe_valid[1]) begin
      cfg_s2.profile       <= regs_active_cfg[in_job_s1.channel].profile;
      cfg_s2.detect_mask   <= regs_active_cfg[in_job_s1.channel].detect_mask;
      cfg_s2.ted_mask      <= regs_active_cfg[in_job_s1.channel].ted_mask;
      cfg_s2.ped_mask      <= regs_active_cfg[in_job_s1.channel].ped_mask;
      cfg_s2.fdd_pulse     <= regs_active_cfg[in_job_s1.channel].fdd_pulse;
      cfg_s2.monitor_pulse <= regs_active_cfg[in_job_s1.channel].monitor_pulse;
      cfg_s2.fresh         <= in_fresh_s1;
    end
  end

  // pass schedule
  logic [PULSES-1:0] fdd_onehot_s2;
  logic [PULSES-1:0] monitor_onehot_s2;
  logic [PULSES-1:0] ontime_mask_s2;
  logic [PULSES-1:0] early_late_mask_s2;
  logic [1:0] early_late_count_s2;
  logic [MAX_EARLY_LATE_PULSES-1:0][PULSE_W-1:0] early_late_pulse_s2;
  pass_entry_t [PASSES-1:0] schedule_s2;
  pass_entry_t [PASSES-1:0] schedule_s4;

  assign fdd_onehot_s2 = PULSES'(1) << cfg_s2.fdd_pulse;
  assign monitor_onehot_s2 = PULSES'(1) << cfg_s2.monitor_pulse;
  assign ontime_mask_s2 = cfg_s2.detect_mask | cfg_s2.ped_mask | fdd_onehot_s2 | monitor_onehot_s2;
  assign early_late_mask_s2 = cfg_s2.ted_mask | fdd_onehot_s2 | monitor_onehot_s2;

  always_comb begin
    early_late_count_s2 = '0;
    early_late_pulse_s2 = '0;
    for (int pulse = 0; pulse < PULSES; pulse++) begin
      if (early_late_mask_s2[pulse] && (early_late_count_s2 < 2'(MAX_EARLY_LATE_PULSES))) begin
        early_late_pulse_s2[early_late_count_s2] = PULSE_W'(pulse);
        early_late_count_s2 = early_late_count_s2 + 2'd1;
      end
    end
  end

  // lane 0 computes on-time outputs, lanes 1 and 2 early and late, and lane 1 the mid output last
  always_comb begin
    for (int pass = 0; pass < PASSES; pass++) begin
      schedule_s2[pass].lane_valid[0]     = cfg_s2.fresh && ontime_mask_s2[pass];
      schedule_s2[pass].lane_tag[0].kind  = KIND_ONTIME;
      schedule_s2[pass].lane_tag[0].pulse = PULSE_W'(pass);
      if (pass == LAST_PASS) begin
        schedule_s2[pass].lane_valid[1]     = cfg_s2.fresh;
        schedule_s2[pass].lane_tag[1].kind  = KIND_MID;
        schedule_s2[pass].lane_tag[1].pulse = cfg_s2.fdd_pulse;
        schedule_s2[pass].lane_valid[2]     = 1'b0;
        schedule_s2[pass].lane_tag[2].kind  = KIND_LATE;
        schedule_s2[pass].lane_tag[2].pulse = '0;
      end else begin
        schedule_s2[pass].lane_valid[1]     = cfg_s2.fresh && (2'(pass) < early_late_count_s2);
        schedule_s2[pass].lane_tag[1].kind  = KIND_EARLY;
        schedule_s2[pass].lane_tag[1].pulse = early_late_pulse_s2[pass];
        schedule_s2[pass].lane_valid[2]     = cfg_s2.fresh && (2'(pass) < early_late_count_s2);
        schedule_s2[pass].lane_tag[2].kind  = KIND_LATE;
        schedule_s2[pass].lane_tag[2].pulse = early_late_pulse_s2[pass];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid[3]) begin
      schedule_s4 <= schedule_s2;
    end
  end

  // taps of the job's profile, held over the four passes
  pulse_taps_t taps_s5;

  always_ff @(posedge clk) begin
    if (pipe_valid[4] && cfg_s2.fresh) begin
      taps_s5 <= regs_profiles[cfg_s2.profile].taps;
    end
  end

  // passes in cycles 5 to 8
  logic [1:0] pass_index_s4;
  pass_entry_t pass_entry_s5;
  logic pass_valid_s5;
  logic pass_last_s5;

  always_comb begin
    pass_index_s4 = '0;
    for (int pass = 0; pass < PASSES; pass++) begin
      if (pipe_valid[4+pass]) begin
        pass_index_s4 = 2'(pass);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|pipe_valid[7:4]) begin
      pass_entry_s5 <= schedule_s4[pass_index_s4];
    end
  end

  assign pass_valid_s5 = |pipe_valid[8:5];
  assign pass_last_s5  = pipe_valid[8];

  // lane operands
  logic [LANES-1:0] bank_lane_valid;
  output_tag_t [LANES-1:0] bank_lane_tag;
  sample_t [LANES-1:0][TAPS-1:0] bank_lane_samples;
  logic [LANES-1:0][TAPS-1:0][TAP_W-1:0] bank_lane_taps;
  logic [LANES-1:0] lane_bank_valid;
  output_tag_t [LANES-1:0] lane_bank_tag;
  mf_value_t [LANES-1:0] lane_bank_result;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      bank_lane_valid[lane] = pass_valid_s5 && pass_entry_s5.lane_valid[lane];
      bank_lane_tag[lane]   = pass_entry_s5.lane_tag[lane];
      bank_lane_taps[lane]  = taps_s5[pass_entry_s5.lane_tag[lane].pulse];
    end
    for (int t = 0; t < TAPS; t++) begin
      bank_lane_samples[0][t] = window_s5[t+1];
      bank_lane_samples[1][t] = pass_last_s5 ? window_s5[t+3] : window_s5[t];
      bank_lane_samples[2][t] = window_s5[t+2];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pg_mf_lane #(
        .TAG_W($bits(output_tag_t))
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .bank_lane_valid  (bank_lane_valid[lane]),
        .bank_lane_tag    (bank_lane_tag[lane]),
        .bank_lane_samples(bank_lane_samples[lane]),
        .bank_lane_taps   (bank_lane_taps[lane]),
        .lane_bank_valid  (lane_bank_valid[lane]),
        .lane_bank_tag    (lane_bank_tag[lane]),
        .lane_bank_result (lane_bank_result[lane])
    );
  end

  // collect the four passes in cycles 13 to 16, clearing outputs that are not computed
  logic collect_valid_s13;
  logic collect_first_s13;

  assign collect_valid_s13 = |pipe_valid[16:13];
  assign collect_first_s13 = pipe_valid[13];

  always_ff @(posedge clk) begin
    if (collect_valid_s13) begin
      if (collect_first_s13) begin
        mf_bmu_fresh <= '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_bank_valid[lane]) begin
          unique case (lane_bank_tag[lane].kind)
            KIND_EARLY:  mf_bmu_fresh.early[lane_bank_tag[lane].pulse] <= lane_bank_result[lane];
            KIND_ONTIME: mf_bmu_fresh.ontime[lane_bank_tag[lane].pulse] <= lane_bank_result[lane];
            KIND_LATE:   mf_bmu_fresh.late[lane_bank_tag[lane].pulse] <= lane_bank_result[lane];
            KIND_MID:    mf_bmu_fresh.mid <= lane_bank_result[lane];
          endcase
        end
      end
    end
  end

  // job descriptor, one register per slot
  job_info_t job_s5;
  job_info_t job_s9;
  job_info_t job_s13;
  logic out_fresh_s17;

  always_ff @(posedge clk) begin
    if (pipe_valid[4]) begin
      job_s5 <= '{job: in_job_s1, fresh: in_fresh_s1, prev: in_prev_s1};
    end
    if (pipe_valid[8]) begin
      job_s9 <= job_s5;
    end
    if (pipe_valid[12]) begin
      job_s13 <= job_s9;
    end
  end

  // previous-symbol outputs, one row per channel, read the cycle before the output
  mf_outputs_t prev_read_data;

  pg_ram_1r1w #(
      .WIDTH($bits(mf_outputs_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_prev_outputs (
      .clk          (clk),
      .read_enable  (pipe_valid[PIPE_DEPTH-1]),
      .read_address (job_s13.job.channel),
      .read_data    (prev_read_data),
      .write_enable (mf_bmu_valid && out_fresh_s17),
      .write_address(mf_bmu_job.channel),
      .write_data   (mf_bmu_fresh)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_bmu_valid <= 1'b0;
    end else begin
      mf_bmu_valid <= pipe_valid[PIPE_DEPTH];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid[PIPE_DEPTH]) begin
      mf_bmu_job    <= job_s13.job;
      mf_bmu_prev   <= job_s13.prev ? prev_read_data : '0;
      out_fresh_s17 <= job_s13.fresh;
    end
  end

endmodule
