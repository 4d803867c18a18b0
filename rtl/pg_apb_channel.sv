module pg_apb_channel
  import pg_pkg::*;
#(
    localparam int unsigned COUNTERS = 5
) (
    input logic clk,
    input logic rst_n,

    // register access
    input logic                  apb_write_valid,
    input logic [           5:0] apb_word,
    input logic [APB_DATA_W-1:0] apb_write_data,

    // admission
    output logic           admission_request,
    input  logic           admission_result_valid,
    input  logic           admission_accept,
    input  refuse_reason_e admission_reason,
    input  logic           admission_new_context,
    input  logic           admission_flush_needed,
    output logic           admission_flushed,
    input  chan_cfg_t      admission_cfg,

    // configuration
    output chan_cfg_t shadow_cfg,
    output chan_cfg_t active_cfg,
    output logic      commit_pending,

    // unit controls
    output logic regs_sched_hold,
    output logic regs_context_start,
    output logic regs_commit_applied,
    output logic regs_ingress_accept,
    output logic regs_ingress_flush,
    output logic regs_egress_flush_request,
    output logic regs_egress_discard,
    input  logic egress_regs_flush_done,

    // status inputs
    input logic       [            1:0] sched_regs_in_flight,
    input job_index_t                   sched_regs_job_index,
    input logic                         ingress_regs_drop,
    input logic                         front_regs_slip,
    input logic                         monitor_regs_lock,
    input logic                         monitor_regs_loss,
    input logic                         monitor_regs_false_lock,
    input logic                         monitor_regs_probe_done,
    input logic       [PROBE_SUM_W-1:0] monitor_regs_probe_sum,

    // read back, from flops only
    output logic           [         7:0]                 channel_event,
    output refuse_reason_e                                refuse_reason,
    output logic                                          reset_pending,
    output logic                                          reset_done,
    output job_index_t                                    commit_job,
    output logic           [COUNTERS-1:0][APB_DATA_W-1:0] counter,
    output logic           [         1:0][APB_DATA_W-1:0] probe_sum_words
);

  // written words, byte offset / 4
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
  localparam logic [5:0] WORD_CMD = 6'h20;
  localparam logic [5:0] WORD_EVENT = 6'h22;

  localparam int unsigned SETTLE_CYCLES = SLOT_CYCLES;

  typedef enum logic [2:0] {
    CHANNEL_IDLE   = 3'd0,
    CHANNEL_SETTLE = 3'd1,
    CHANNEL_DRAIN  = 3'd2,
    CHANNEL_FLUSH  = 3'd3,
    CHANNEL_ADMIT  = 3'd4
  } channel_state_e;

  function automatic chan_cfg_t cfg_reset_value();
    chan_cfg_t cfg;
    cfg                 = '0;
    cfg.sps             = SPS_W'(SPS_MIN);
    cfg.lock_window     = 16'd64;
    cfg.freq_threshold  = COHERENCE_THRESHOLD_RESET;
    cfg.phase_threshold = COHERENCE_THRESHOLD_RESET;
    cfg.false_high      = FALSE_HIGH_RESET;
    cfg.false_low       = FALSE_LOW_RESET;
    cfg.ref_floor       = REF_FLOOR_RESET;
    return cfg;
  endfunction

  function automatic gain_t gain_of_word(input logic [APB_DATA_W-1:0] word);
    gain_t gain;
    gain.mantissa = word[GAIN_MANT_W-1:0];
    gain.shift    = word[GAIN_MANT_W+:GAIN_SHIFT_W];
    return gain;
  endfunction

  // shadow configuration
  chan_cfg_t shadow_next;

  always_comb begin
    shadow_next = shadow_cfg;
    case (apb_word)
      WORD_CTRL: begin
        shadow_next.enable             = apb_write_data[0];
        shadow_next.profile            = apb_write_data[2:1];
        shadow_next.detect_mask        = apb_write_data[7:4];
        shadow_next.ted_mask           = apb_write_data[11:8];
        shadow_next.ped_mask           = apb_write_data[15:12];
        shadow_next.fdd_pulse          = apb_write_data[17:16];
        shadow_next.monitor_pulse      = apb_write_data[19:18];
        shadow_next.phase_second_order = apb_write_data[20];
        shadow_next.bm_shift           = apb_write_data[27:24];
      end
      WORD_SYMRATE:          shadow_next.symrate_ksps = apb_write_data[SYMRATE_W-1:0];
      WORD_SPS:              shadow_next.sps = apb_write_data[SPS_W-1:0];
      WORD_FREQ_INIT:        shadow_next.freq_init = apb_write_data;
      WORD_GAIN_TIMING_ACQ:  shadow_next.gain_timing.acquire = gain_of_word(apb_write_data);
      WORD_GAIN_TIMING_TRK:  shadow_next.gain_timing.track = gain_of_word(apb_write_data);
      WORD_GAIN_FREQ_ACQ:    shadow_next.gain_freq.acquire = gain_of_word(apb_write_data);
      WORD_GAIN_FREQ_TRK:    shadow_next.gain_freq.track = gain_of_word(apb_write_data);
      WORD_GAIN_PHASE_ACQ:   shadow_next.gain_phase.acquire = gain_of_word(apb_write_data);
      WORD_GAIN_PHASE_TRK:   shadow_next.gain_phase.track = gain_of_word(apb_write_data);
      WORD_GAIN_PHINT_ACQ:   shadow_next.gain_phase_int.acquire = gain_of_word(apb_write_data);
      WORD_GAIN_PHINT_TRK:   shadow_next.gain_phase_int.track = gain_of_word(apb_write_data);
      WORD_LOCK_WINDOW: begin
        shadow_next.lock_window    = apb_write_data[15:0];
        shadow_next.reseed_windows = apb_write_data[17:16];
        shadow_next.floor_windows  = apb_write_data[19:18];
        shadow_next.refine_windows = apb_write_data[23:20];
        shadow_next.loss_windows   = apb_write_data[25:24];
      end
      WORD_FREQ_THRESHOLD:   shadow_next.freq_threshold = apb_write_data;
      WORD_TIMING_THRESHOLD: shadow_next.timing_threshold = apb_write_data;
      WORD_PHASE_THRESHOLD:  shadow_next.phase_threshold = apb_write_data;
      WORD_FALSE_HIGH:       shadow_next.false_high = apb_write_data;
      WORD_RESEED_JUMP:      shadow_next.reseed_jump = apb_write_data[TIMING_DELTA_W-2:0];
      WORD_PROBE: begin
        shadow_next.probe_enable = apb_write_data[0];
        shadow_next.probe_select = probe_select_e'(apb_write_data[2:1]);
        shadow_next.probe_length = apb_write_data[31:16];
      end
      WORD_FALSE_LOW:        shadow_next.false_low = apb_write_data;
      WORD_FREQ_SCHEDULE: begin
        shadow_next.freq_steps        = apb_write_data[2:0];
        shadow_next.freq_step_shift   = apb_write_data[5:4];
        shadow_next.freq_length_shift = apb_write_data[9:8];
        shadow_next.freq_step_length  = apb_write_data[31:16];
      end
      WORD_REF_FLOOR:        shadow_next.ref_floor = apb_write_data;
      default:               ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_cfg <= cfg_reset_value();
    end else if (apb_write_valid && (apb_word <= WORD_REF_FLOOR)) begin
      shadow_cfg <= shadow_next;
    end
  end

  // commands
  logic command_commit;
  logic command_reset;
  logic command_clear;
  logic commit_start;
  logic [7:0] event_clear;

  assign command_commit = apb_write_valid && (apb_word == WORD_CMD) && apb_write_data[0];
  assign command_reset  = apb_write_valid && (apb_word == WORD_CMD) && apb_write_data[1];
  assign command_clear  = apb_write_valid && (apb_word == WORD_CMD) && apb_write_data[2];
  assign event_clear    = (apb_write_valid && (apb_word == WORD_EVENT)) ? apb_write_data[7:0] : '0;

  // a commit written while one is pending has no effect, also in the cycle
  // in which the pending one is applied or refused
  assign commit_start   = command_commit && !commit_pending;

  // commit and soft reset sequencing
  channel_state_e state;
  logic [$clog2(SETTLE_CYCLES+1)-1:0] settle_count;
  logic drain_idle;
  logic reset_complete;
  logic flush_request;
  logic commit_applied;
  logic commit_refused;
  logic commit_started;

  assign drain_idle = (state == CHANNEL_DRAIN) && (sched_regs_in_flight == '0);
  assign reset_complete = drain_idle && reset_pending;
  assign flush_request = (state == CHANNEL_ADMIT) && admission_result_valid
      && admission_flush_needed;
  assign commit_applied = (state == CHANNEL_ADMIT) && admission_result_valid
      && !admission_flush_needed && admission_accept;
  assign commit_refused = (state == CHANNEL_ADMIT) && admission_result_valid
      && !admission_flush_needed && !admission_accept;

  // a commit in admission or flush finishes before a soft reset discards
  // the partial word, so discard waits while this is high
  assign commit_started = (state == CHANNEL_ADMIT) || (state == CHANNEL_FLUSH)
      || (drain_idle && !reset_pending && commit_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= CHANNEL_IDLE;
      settle_count <= '0;
    end else begin
      case (state)
        CHANNEL_IDLE: begin
          settle_count <= '0;
          if (reset_pending || commit_pending) begin
            state <= CHANNEL_SETTLE;
          end
        end
        CHANNEL_SETTLE: begin
          settle_count <= settle_count + 1'b1;
          if (settle_count == ($bits(settle_count))'(SETTLE_CYCLES - 1)) begin
            state <= CHANNEL_DRAIN;
          end
        end
        CHANNEL_DRAIN: begin
          if (drain_idle) begin
            if (reset_pending) begin
              state <= commit_pending ? CHANNEL_DRAIN : CHANNEL_IDLE;
            end else if (commit_pending) begin
              state <= CHANNEL_ADMIT;
            end else begin
              state <= CHANNEL_IDLE;
            end
          end
        end
        CHANNEL_FLUSH: begin
          if (egress_regs_flush_done) begin
            state <= CHANNEL_ADMIT;
          end
        end
        CHANNEL_ADMIT: begin
          if (flush_request) begin
            state <= CHANNEL_FLUSH;
          end else if (admission_result_valid) begin
            state <= CHANNEL_IDLE;
          end
        end
        default: state <= CHANNEL_IDLE;
      endcase
    end
  end

  // partial output word sent for this commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_flushed <= 1'b0;
    end else if ((state == CHANNEL_FLUSH) && egress_regs_flush_done) begin
      admission_flushed <= 1'b1;
    end else if (state == CHANNEL_IDLE) begin
      admission_flushed <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      reset_pending  <= 1'b0;
      reset_done     <= 1'b0;
    end else begin
      commit_pending <= commit_start || (commit_pending && !commit_applied && !commit_refused);
      reset_pending  <= command_reset || (reset_pending && !reset_complete);
      if (command_reset) begin
        reset_done <= 1'b0;
      end else if (reset_complete) begin
        reset_done <= 1'b1;
      end
    end
  end

  // active configuration, written only by an admitted commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_cfg <= cfg_reset_value();
    end else if (commit_applied) begin
      active_cfg <= admission_cfg;
    end
  end

  // unit controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sched_hold           <= 1'b0;
      regs_context_start        <= 1'b0;
      regs_commit_applied       <= 1'b0;
      regs_ingress_accept       <= 1'b0;
      regs_ingress_flush        <= 1'b0;
      regs_egress_flush_request <= 1'b0;
      regs_egress_discard       <= 1'b0;
    end else begin
      regs_sched_hold           <= (state != CHANNEL_IDLE) || reset_pending || commit_pending
          || command_reset || commit_start;
      regs_context_start <= reset_complete || (commit_applied && admission_new_context);
      regs_commit_applied <= commit_applied;
      regs_ingress_flush        <= reset_complete
          || (commit_applied && !active_cfg.enable && admission_cfg.enable);
      regs_egress_flush_request <= (state == CHANNEL_FLUSH) && !egress_regs_flush_done;
      regs_egress_discard <= (command_reset || (reset_pending && !reset_complete))
          && !commit_started;
      regs_ingress_accept       <= (commit_applied ? admission_cfg.enable : active_cfg.enable)
          && !command_reset && !(reset_pending && !reset_complete);
    end
  end

  assign admission_request = (state == CHANNEL_ADMIT);

  // commit record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_reason <= REFUSE_NONE;
      commit_job    <= '0;
    end else if (commit_refused) begin
      refuse_reason <= admission_reason;
    end else if (commit_applied) begin
      commit_job <= admission_new_context ? '0 : sched_regs_job_index;
    end
  end

  // job results, dropped for jobs in flight at a soft reset
  logic job_results_kept;
  logic probe_done_kept;
  logic lock_kept;
  logic loss_kept;
  logic false_lock_kept;
  logic slip_kept;

  assign job_results_kept = !(command_reset || reset_pending);
  assign probe_done_kept = monitor_regs_probe_done && job_results_kept;
  assign lock_kept = monitor_regs_lock && job_results_kept;
  assign loss_kept = monitor_regs_loss && job_results_kept;
  assign false_lock_kept = monitor_regs_false_lock && job_results_kept;
  assign slip_kept = front_regs_slip && job_results_kept;

  // events
  logic [7:0] event_set;

  assign event_set = {
    probe_done_kept,
    reset_complete,
    ingress_regs_drop,
    false_lock_kept,
    loss_kept,
    lock_kept,
    commit_refused,
    commit_applied
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_event <= '0;
    end else begin
      channel_event <= (channel_event & ~event_clear) | event_set;
    end
  end

  // saturating counters: drop, slip, lock, loss, false lock
  logic [COUNTERS-1:0] counter_step;

  assign counter_step = {false_lock_kept, loss_kept, lock_kept, slip_kept, ingress_regs_drop};

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[i] <= '0;
      end else if (command_clear) begin
        counter[i] <= '0;
      end else if (counter_step[i] && (counter[i] != '1)) begin
        counter[i] <= counter[i] + 1'b1;
      end
    end
  end

  // probe result
  logic [PROBE_SUM_W-1:0] probe_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_sum <= '0;
    end else if (reset_complete || (commit_applied && admission_cfg.probe_enable)) begin
      probe_sum <= '0;
    end else if (probe_done_kept) begin
      probe_sum <= monitor_regs_probe_sum;
    end
  end

  // probe sum as two read words
  assign probe_sum_words[0] = probe_sum[31:0];
  assign probe_sum_words[1] = {
    {(64 - PROBE_SUM_W) {probe_sum[PROBE_SUM_W-1]}}, probe_sum[PROBE_SUM_W-1:32]
  };

endmodule
