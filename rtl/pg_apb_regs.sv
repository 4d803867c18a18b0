module pg_apb_regs
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1,
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned PROFILE_COUNT = PROFILES
) (
    input logic clk,
    input logic rst_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    output chan_cfg_t [     CHANNELS-1:0] regs_active_cfg,
    output profile_t  [PROFILE_COUNT-1:0] regs_profiles,
    output logic      [     CHANNELS-1:0] regs_sched_hold,
    output logic      [     CHANNELS-1:0] regs_context_start,
    output logic      [     CHANNELS-1:0] regs_commit_applied,
    output logic      [     CHANNELS-1:0] regs_ingress_accept,
    output logic      [     CHANNELS-1:0] regs_ingress_flush,
    output logic      [     CHANNELS-1:0] regs_egress_flush_request,
    output logic      [     CHANNELS-1:0] regs_egress_discard,
    input  logic      [     CHANNELS-1:0] egress_regs_flush_done,

    input logic          [CHANNELS-1:0][             1:0] sched_regs_in_flight,
    input job_index_t    [CHANNELS-1:0]                   sched_regs_job_index,
    input logic          [CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_regs_level,
    input logic          [CHANNELS-1:0]                   ingress_regs_drop,
    input logic          [CHANNELS-1:0]                   front_regs_slip,
    input logic          [CHANNELS-1:0]                   monitor_regs_lock,
    input logic          [CHANNELS-1:0]                   monitor_regs_loss,
    input logic          [CHANNELS-1:0]                   monitor_regs_false_lock,
    input logic          [CHANNELS-1:0][             1:0] monitor_regs_lock_state,
    input logic          [CHANNELS-1:0]                   monitor_regs_probe_running,
    input probe_result_t                                  monitor_regs_probe
);

  localparam logic [31:0] BLOCK_ID = 32'h5047_4350;
  localparam logic [31:0] BLOCK_BUILD = {16'd0, 8'(CHANNELS), 7'd0, COHERENT};
  localparam int unsigned CHANNEL_INDEXES = 2 ** CHANNEL_W;
  localparam logic [5:0] SHADOW_LAST_WORD = 6'h15;

  if (CHANNELS < 1 || CHANNELS > CHANNEL_INDEXES) begin : g_channel_count_check
    $error("pg_apb_regs: CHANNELS %0d does not fit the channel index", CHANNELS);
  end

  typedef enum logic [3:0] {
    TARGET_NONE         = 4'd0,
    TARGET_ID           = 4'd1,
    TARGET_BUILD        = 4'd2,
    TARGET_IRQ_ENABLE   = 4'd3,
    TARGET_IRQ_CHANNELS = 4'd4,
    TARGET_LOAD_SYMBOL  = 4'd5,
    TARGET_LOAD_INPUT   = 4'd6,
    TARGET_CHANNEL      = 4'd7,
    TARGET_PROFILE      = 4'd8
  } target_e;

  // channel words, byte offset / 4
  localparam logic [5:0] WORD_CTRL = 6'h00;
  localparam logic [5:0] WORD_SYMRATE = 6'h01;
  localparam logic [5:0] WORD_SPS = 6'h02;
  localparam logic [5:0] WORD_FREQ_INIT = 6'h03;
  localparam logic [5:0] WORD_GAIN_TIMING_ACQ = 6'h04;
  localparam logic [5:0] WORD_GAIN_TIMING_TRK = 6'h05;
  localparam logic [5:0] WORD_GAIN_FREQ_ACQ = 6'h06;
  localparam logic [5:0] WORD_GAIN_FREQ_TRK = 6'h07;
  localparam logic [5:0] WORD_GAIN_PHASE_ACQ = 6'h08;
  localparam logic [5:0] WORD_GAIN_PHASE_TRK = 6'h09;
  localparam logic [5:0] WORD_GAIN_PHINT_ACQ = 6'h0A;
  localparam logic [5:0] WORD_GAIN_PHINT_TRK = 6'h0B;
  localparam logic [5:0] WORD_LOCK_WINDOW = 6'h0C;
  localparam logic [5:0] WORD_FREQ_THRESHOLD = 6'h0D;
  localparam logic [5:0] WORD_TIMING_THRESHOLD = 6'h0E;
  localparam logic [5:0] WORD_PHASE_THRESHOLD = 6'h0F;
  localparam logic [5:0] WORD_FALSE_HIGH = 6'h10;
  localparam logic [5:0] WORD_RESEED_JUMP = 6'h11;
  localparam logic [5:0] WORD_PROBE = 6'h12;
  localparam logic [5:0] WORD_FALSE_LOW = 6'h13;
  localparam logic [5:0] WORD_FREQ_SCHEDULE = 6'h14;
  localparam logic [5:0] WORD_REF_FLOOR = 6'h15;
  localparam logic [5:0] WORD_STATUS = 6'h21;
  localparam logic [5:0] WORD_EVENT = 6'h22;
  localparam logic [5:0] WORD_COMMIT_JOB = 6'h23;
  localparam logic [5:0] WORD_DROP_COUNT = 6'h24;
  localparam logic [5:0] WORD_SLIP_COUNT = 6'h25;
  localparam logic [5:0] WORD_LOCK_COUNT = 6'h26;
  localparam logic [5:0] WORD_LOSS_COUNT = 6'h27;
  localparam logic [5:0] WORD_FALSE_COUNT = 6'h28;
  localparam logic [5:0] WORD_JOB_COUNT = 6'h29;
  localparam logic [5:0] WORD_PROBE_SUM_LO = 6'h2A;
  localparam logic [5:0] WORD_PROBE_SUM_HI = 6'h2B;
  localparam logic [5:0] WORD_FIFO_LEVEL = 6'h2C;
  localparam logic [5:0] WORD_ACTIVE_CTRL = 6'h30;
  localparam logic [5:0] WORD_ACTIVE_SYMRATE = 6'h31;
  localparam logic [5:0] WORD_ACTIVE_SPS = 6'h32;

  // profile words
  localparam int unsigned TAP_WORD_FIRST = 1;
  localparam int unsigned TAP_WORDS_PER_PULSE = TAPS / 2;
  localparam int unsigned TABLE_WORD_FIRST = 64;

  function automatic logic [APB_DATA_W-1:0] ctrl_word(input chan_cfg_t cfg);
    logic [APB_DATA_W-1:0] word;
    word        = '0;
    word[0]     = cfg.enable;
    word[2:1]   = cfg.profile;
    word[7:4]   = cfg.detect_mask;
    word[11:8]  = cfg.ted_mask;
    word[15:12] = cfg.ped_mask;
    word[17:16] = cfg.fdd_pulse;
    word[19:18] = cfg.monitor_pulse;
    word[20]    = cfg.phase_second_order;
    word[27:24] = cfg.bm_shift;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] window_word(input chan_cfg_t cfg);
    logic [APB_DATA_W-1:0] word;
    word        = '0;
    word[15:0]  = cfg.lock_window;
    word[17:16] = cfg.reseed_windows;
    word[19:18] = cfg.floor_windows;
    word[23:20] = cfg.refine_windows;
    word[25:24] = cfg.loss_windows;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] schedule_word(input chan_cfg_t cfg);
    logic [APB_DATA_W-1:0] word;
    word        = '0;
    word[2:0]   = cfg.freq_steps;
    word[5:4]   = cfg.freq_step_shift;
    word[9:8]   = cfg.freq_length_shift;
    word[31:16] = cfg.freq_step_length;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] gain_word(input gain_t gain);
    return APB_DATA_W'({gain.shift, gain.mantissa});
  endfunction

  // Register the address decode every cycle. The master holds the address
  // from the setup phase on, so the decode is valid in every access cycle and
  // the read multiplexers and write selects start from flops.
  target_e decode_target;
  logic decode_writable;
  logic decode_valid;
  logic [CHANNEL_W-1:0] decode_channel;
  logic [5:0] decode_channel_word;
  logic [PROFILE_W-1:0] decode_profile;
  logic [6:0] decode_profile_word;

  target_e address_target;
  logic address_writable;
  logic [5:0] address_channel_word;
  logic [7:0] address_profile_word;

  assign address_channel_word = apb_paddr[7:2];
  assign address_profile_word = apb_paddr[9:2];

  always_comb begin
    address_target   = TARGET_NONE;
    address_writable = 1'b0;
    case (apb_paddr[15:12])
      4'h0: begin
        case (apb_paddr[11:2])
          10'h000: address_target = TARGET_ID;
          10'h001: address_target = TARGET_BUILD;
          10'h004: begin
            address_target   = TARGET_IRQ_ENABLE;
            address_writable = 1'b1;
          end
          10'h005: address_target = TARGET_IRQ_CHANNELS;
          10'h006: address_target = TARGET_LOAD_SYMBOL;
          10'h007: address_target = TARGET_LOAD_INPUT;
          default: address_target = TARGET_NONE;
        endcase
      end
      4'h1: begin
        if (address_channel_word <= SHADOW_LAST_WORD) begin
          address_target   = TARGET_CHANNEL;
          address_writable = 1'b1;
        end else if ((address_channel_word == 6'h20) || (address_channel_word == 6'h22)) begin
          address_target   = TARGET_CHANNEL;
          address_writable = 1'b1;
        end else if ((address_channel_word >= 6'h21) && (address_channel_word <= 6'h2C)) begin
          address_target = TARGET_CHANNEL;
        end else if ((address_channel_word >= 6'h30) && (address_channel_word <= 6'h32)) begin
          address_target = TARGET_CHANNEL;
        end
      end
      4'h8: begin
        if ((address_profile_word <= 8'd40)
            || ((address_profile_word >= 8'd64) && (address_profile_word <= 8'd127))) begin
          address_target   = TARGET_PROFILE;
          address_writable = 1'b1;
        end
      end
      default: address_target = TARGET_NONE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid        <= 1'b0;
      decode_target       <= TARGET_NONE;
      decode_writable     <= 1'b0;
      decode_channel      <= '0;
      decode_channel_word <= '0;
      decode_profile      <= '0;
      decode_profile_word <= '0;
    end else begin
      decode_valid        <= apb_psel;
      decode_target       <= address_target;
      decode_writable     <= address_writable;
      decode_channel      <= apb_paddr[11:8];
      decode_channel_word <= address_channel_word;
      decode_profile      <= apb_paddr[11:10];
      decode_profile_word <= address_profile_word[6:0];
    end
  end

  // access: one wait state, PREADY in the second access cycle
  // a shadow write to a channel whose commit is in admission is not taken
  // until the result, so the commit either includes it or completes first
  logic access_taken;
  logic profile_locked_now;
  logic [PROFILES-1:0] profile_locked;
  logic access_error;
  logic write_commit;
  logic [CHANNELS-1:0] admission_busy;
  logic [CHANNEL_INDEXES-1:0] admission_busy_view;
  logic shadow_write_held;

  // a channel index past the last channel is never busy and reads zero
  assign admission_busy_view = CHANNEL_INDEXES'(admission_busy);

  assign shadow_write_held = apb_pwrite && (decode_target == TARGET_CHANNEL)
      && (decode_channel_word <= SHADOW_LAST_WORD) && admission_busy_view[decode_channel];
  assign access_taken = apb_psel && apb_penable && !apb_pready && decode_valid
      && !shadow_write_held;
  assign profile_locked_now = profile_locked[decode_profile];
  assign access_error = (decode_target == TARGET_NONE)
      || (apb_pwrite && !decode_writable)
      || (apb_pwrite && (decode_target == TARGET_PROFILE) && profile_locked_now);
  assign write_commit = access_taken && apb_pwrite && !access_error;

  // global registers
  logic [7:0] irq_enable;
  logic [CHANNELS-1:0] irq_channels;
  logic [CHANNELS-1:0][7:0] channel_event;
  logic [APB_DATA_W-1:0] load_symbol;
  logic [APB_DATA_W-1:0] load_input;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable <= '0;
    end else if (write_commit && (decode_target == TARGET_IRQ_ENABLE)) begin
      irq_enable <= apb_pwdata[7:0];
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_irq
    assign irq_channels[c] = |(channel_event[c] & irq_enable);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |irq_channels;
    end
  end

  // channels
  chan_cfg_t [CHANNELS-1:0] shadow_cfg;
  logic [CHANNELS-1:0] commit_pending;
  logic [CHANNELS-1:0][APB_DATA_W-1:0] channel_read_data;
  logic [CHANNEL_INDEXES-1:0][APB_DATA_W-1:0] channel_read_view;
  logic [CHANNELS-1:0] admission_request;
  logic [CHANNELS-1:0] admission_result_valid;
  logic admission_accept;
  refuse_reason_e admission_reason;
  logic admission_new_context;
  logic admission_flush_needed;
  logic [CHANNELS-1:0] admission_flushed;
  chan_cfg_t admission_cfg;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic channel_write;
    logic probe_empty;
    logic probe_done;
    logic [PROBE_SUM_W-1:0] probe_sum;
    refuse_reason_e refuse_reason;
    logic reset_pending;
    logic reset_done;
    job_index_t commit_job;
    logic [4:0][APB_DATA_W-1:0] counter;
    logic [1:0][APB_DATA_W-1:0] probe_sum_words;

    assign channel_write = write_commit && (decode_target == TARGET_CHANNEL)
        && (decode_channel == CHANNEL_W'(c));

    // a probe of length zero completes at its commit with a zero sum
    assign probe_empty = regs_commit_applied[c] && regs_active_cfg[c].probe_enable
        && (regs_active_cfg[c].probe_length == '0);
    assign probe_done = probe_empty
        || (monitor_regs_probe.done && (monitor_regs_probe.channel == channel_t'(c)));
    assign probe_sum = probe_empty ? '0 : monitor_regs_probe.sum;

    pg_apb_channel u_channel (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .apb_write_valid          (channel_write),
        .apb_word                 (decode_channel_word),
        .apb_write_data           (apb_pwdata),
        .admission_request        (admission_request[c]),
        .admission_result_valid   (admission_result_valid[c]),
        .admission_accept         (admission_accept),
        .admission_reason         (admission_reason),
        .admission_new_context    (admission_new_context),
        .admission_flush_needed   (admission_flush_needed),
        .admission_flushed        (admission_flushed[c]),
        .admission_cfg            (admission_cfg),
        .shadow_cfg               (shadow_cfg[c]),
        .active_cfg               (regs_active_cfg[c]),
        .commit_pending           (commit_pending[c]),
        .regs_sched_hold          (regs_sched_hold[c]),
        .regs_context_start       (regs_context_start[c]),
        .regs_commit_applied      (regs_commit_applied[c]),
        .regs_ingress_accept      (regs_ingress_accept[c]),
        .regs_ingress_flush       (regs_ingress_flush[c]),
        .regs_egress_flush_request(regs_egress_flush_request[c]),
        .regs_egress_discard      (regs_egress_discard[c]),
        .egress_regs_flush_done   (egress_regs_flush_done[c]),
        .sched_regs_in_flight     (sched_regs_in_flight[c]),
        .sched_regs_job_index     (sched_regs_job_index[c]),
        .ingress_regs_drop        (ingress_regs_drop[c]),
        .front_regs_slip          (front_regs_slip[c]),
        .monitor_regs_lock        (monitor_regs_lock[c]),
        .monitor_regs_loss        (monitor_regs_loss[c]),
        .monitor_regs_false_lock  (monitor_regs_false_lock[c]),
        .monitor_regs_probe_done  (probe_done),
        .monitor_regs_probe_sum   (probe_sum),
        .channel_event            (channel_event[c]),
        .refuse_reason            (refuse_reason),
        .reset_pending            (reset_pending),
        .reset_done               (reset_done),
        .commit_job               (commit_job),
        .counter                  (counter),
        .probe_sum_words          (probe_sum_words)
    );

    // read word
    logic [APB_DATA_W-1:0] status_word;
    logic [APB_DATA_W-1:0] read_word;

    assign status_word = APB_DATA_W'({
      refuse_reason,
      1'b0,
      monitor_regs_probe_running[c],
      monitor_regs_lock_state[c],
      reset_done,
      reset_pending,
      commit_pending[c],
      regs_active_cfg[c].enable
    });

    always_comb begin
      case (decode_channel_word)
        WORD_CTRL:             read_word = ctrl_word(shadow_cfg[c]);
        WORD_SYMRATE:          read_word = APB_DATA_W'(shadow_cfg[c].symrate_ksps);
        WORD_SPS:              read_word = APB_DATA_W'(shadow_cfg[c].sps);
        WORD_FREQ_INIT:        read_word = shadow_cfg[c].freq_init;
        WORD_GAIN_TIMING_ACQ:  read_word = gain_word(shadow_cfg[c].gain_timing.acquire);
        WORD_GAIN_TIMING_TRK:  read_word = gain_word(shadow_cfg[c].gain_timing.track);
        WORD_GAIN_FREQ_ACQ:    read_word = gain_word(shadow_cfg[c].gain_freq.acquire);
        WORD_GAIN_FREQ_TRK:    read_word = gain_word(shadow_cfg[c].gain_freq.track);
        WORD_GAIN_PHASE_ACQ:   read_word = gain_word(shadow_cfg[c].gain_phase.acquire);
        WORD_GAIN_PHASE_TRK:   read_word = gain_word(shadow_cfg[c].gain_phase.track);
        WORD_GAIN_PHINT_ACQ:   read_word = gain_word(shadow_cfg[c].gain_phase_int.acquire);
        WORD_GAIN_PHINT_TRK:   read_word = gain_word(shadow_cfg[c].gain_phase_int.track);
        WORD_LOCK_WINDOW:      read_word = window_word(shadow_cfg[c]);
        WORD_FREQ_THRESHOLD:   read_word = shadow_cfg[c].freq_threshold;
        WORD_TIMING_THRESHOLD: read_word = shadow_cfg[c].timing_threshold;
        WORD_PHASE_THRESHOLD:  read_word = shadow_cfg[c].phase_threshold;
        WORD_FALSE_HIGH:       read_word = shadow_cfg[c].false_high;
        WORD_RESEED_JUMP:      read_word = APB_DATA_W'(shadow_cfg[c].reseed_jump);
        WORD_PROBE: begin
          read_word = {
            shadow_cfg[c].probe_length,
            13'd0,
            shadow_cfg[c].probe_select,
            shadow_cfg[c].probe_enable
          };
        end
        WORD_FALSE_LOW:        read_word = shadow_cfg[c].false_low;
        WORD_FREQ_SCHEDULE:    read_word = schedule_word(shadow_cfg[c]);
        WORD_REF_FLOOR:        read_word = shadow_cfg[c].ref_floor;
        WORD_STATUS:           read_word = status_word;
        WORD_EVENT:            read_word = APB_DATA_W'(channel_event[c]);
        WORD_COMMIT_JOB:       read_word = commit_job;
        WORD_DROP_COUNT:       read_word = counter[0];
        WORD_SLIP_COUNT:       read_word = counter[1];
        WORD_LOCK_COUNT:       read_word = counter[2];
        WORD_LOSS_COUNT:       read_word = counter[3];
        WORD_FALSE_COUNT:      read_word = counter[4];
        WORD_JOB_COUNT:        read_word = sched_regs_job_index[c];
        WORD_PROBE_SUM_LO:     read_word = probe_sum_words[0];
        WORD_PROBE_SUM_HI:     read_word = probe_sum_words[1];
        WORD_FIFO_LEVEL:       read_word = APB_DATA_W'(fifo_regs_level[c]);
        WORD_ACTIVE_CTRL:      read_word = ctrl_word(regs_active_cfg[c]);
        WORD_ACTIVE_SYMRATE:   read_word = APB_DATA_W'(regs_active_cfg[c].symrate_ksps);
        WORD_ACTIVE_SPS:       read_word = APB_DATA_W'(regs_active_cfg[c].sps);
        default:               read_word = '0;
      endcase
    end

    assign channel_read_data[c] = read_word;
  end

  assign channel_read_view = (CHANNEL_INDEXES * APB_DATA_W)'(channel_read_data);

  // a profile past the last one has a zero header, which admission refuses
  profile_header_t [PROFILES-1:0] profile_header;

  for (genvar p = 0; p < PROFILE_COUNT; p++) begin : g_profile_header
    assign profile_header[p] = regs_profiles[p].header;
  end

  for (genvar p = PROFILE_COUNT; p < PROFILES; p++) begin : g_absent_header
    assign profile_header[p] = '0;
  end

  pg_admission #(
      .CHANNELS(CHANNELS)
  ) u_admission (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .admission_request     (admission_request),
      .admission_flushed     (admission_flushed),
      .shadow_cfg            (shadow_cfg),
      .active_cfg            (regs_active_cfg),
      .profile_header        (profile_header),
      .admission_result_valid(admission_result_valid),
      .admission_accept      (admission_accept),
      .admission_reason      (admission_reason),
      .admission_new_context (admission_new_context),
      .admission_flush_needed(admission_flush_needed),
      .admission_cfg         (admission_cfg),
      .admission_busy        (admission_busy),
      .load_symbol           (load_symbol),
      .load_input            (load_input)
  );

  // profiles, locked while an enabled active or pending configuration uses them

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_locked <= '0;
    end else begin
      for (int p = 0; p < PROFILES; p++) begin
        profile_locked[p] <= 1'b0;
        for (int c = 0; c < CHANNELS; c++) begin
          if ((regs_active_cfg[c].enable && (regs_active_cfg[c].profile == PROFILE_W'(p)))
              || (commit_pending[c] && shadow_cfg[c].enable
                  && (shadow_cfg[c].profile == PROFILE_W'(p)))) begin
            profile_locked[p] <= 1'b1;
          end
        end
      end
    end
  end

  pg_profile_store #(
      .PROFILE_COUNT(PROFILE_COUNT)
  ) u_profile_store (
      .clk                (clk),
      .profile_write_valid(write_commit && (decode_target == TARGET_PROFILE)),
      .profile_index      (decode_profile),
      .profile_word       (decode_profile_word),
      .profile_write_data (apb_pwdata),
      .regs_profiles      (regs_profiles)
  );

  // profile read words, zero past the last profile
  logic [PROFILES-1:0][127:0][APB_DATA_W-1:0] profile_words;
  logic [APB_DATA_W-1:0] profile_read_data;

  for (genvar p = 0; p < PROFILE_COUNT; p++) begin : g_profile_words
    always_comb begin
      profile_words[p] = '0;
      profile_words[p][0] = APB_DATA_W'({
        regs_profiles[p].header.coherence_weight,
        regs_profiles[p].header.tilt_step,
        1'b0,
        regs_profiles[p].header.num_states,
        regs_profiles[p].header.bits_per_symbol
      });
      for (int pulse = 0; pulse < PULSES; pulse++) begin
        for (int pair = 0; pair < TAP_WORDS_PER_PULSE; pair++) begin
          profile_words[p][TAP_WORD_FIRST+TAP_WORDS_PER_PULSE*pulse+pair] = {
            regs_profiles[p].taps[pulse][2*pair+1], regs_profiles[p].taps[pulse][2*pair]
          };
        end
      end
      for (int e = 0; e < STATES; e++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          profile_words[p][TABLE_WORD_FIRST+BRANCHES*e+j] = APB_DATA_W'({
            regs_profiles[p].table_entries[e][j].angle[3],
            regs_profiles[p].table_entries[e][j].angle[2],
            regs_profiles[p].table_entries[e][j].angle[1],
            regs_profiles[p].table_entries[e][j].angle[0],
            2'b00,
            regs_profiles[p].table_entries[e][j].symbol,
            regs_profiles[p].table_entries[e][j].start_state
          });
        end
      end
    end
  end

  for (genvar p = PROFILE_COUNT; p < PROFILES; p++) begin : g_absent_words
    assign profile_words[p] = '0;
  end

  assign profile_read_data = profile_words[decode_profile][decode_profile_word];

  // read data and completion
  logic [APB_DATA_W-1:0] read_data;

  always_comb begin
    case (decode_target)
      TARGET_ID:           read_data = BLOCK_ID;
      TARGET_BUILD:        read_data = BLOCK_BUILD;
      TARGET_IRQ_ENABLE:   read_data = APB_DATA_W'(irq_enable);
      TARGET_IRQ_CHANNELS: read_data = APB_DATA_W'(irq_channels);
      TARGET_LOAD_SYMBOL:  read_data = load_symbol;
      TARGET_LOAD_INPUT:   read_data = load_input;
      TARGET_CHANNEL:      read_data = channel_read_view[decode_channel];
      TARGET_PROFILE:      read_data = profile_read_data;
      default:             read_data = '0;
    endcase
  end

  logic pready_q;

  assign apb_pready = pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q    <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= '0;
    end else begin
      pready_q    <= access_taken;
      apb_pslverr <= access_taken && access_error;
      if (access_taken) begin
        apb_prdata <= (apb_pwrite || access_error) ? '0 : read_data;
      end
    end
  end

endmodule
