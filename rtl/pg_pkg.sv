package pg_pkg;

  // channels and slots
  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned CHANNEL_W = 4;
  localparam int unsigned SLOT_CYCLES = 4;
  localparam int unsigned SLOT_PHASE_W = 2;
  localparam int unsigned MIN_GRANT_SPACING_SLOTS = 8;
  localparam int unsigned MAX_JOBS_IN_FLIGHT = 3;
  localparam int unsigned LOOP_DELAY_JOBS = 3;

  // job numbering
  localparam int unsigned JOB_INDEX_W = 32;
  localparam int unsigned JOB_AGE_W = 6;
  localparam int unsigned FIRST_MF_JOB = 5;
  localparam int unsigned FIRST_ERROR_JOB = 6;
  localparam int unsigned FIRST_DECISION_JOB = 36;
  localparam int unsigned MONITOR_HOLDOFF_JOBS = 9;
  localparam int unsigned MIN_LOCK_WINDOW = 16;

  // samples and sample FIFO
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned FIFO_SAMPLES = 256;
  localparam int unsigned FIFO_COUNT_W = 9;
  localparam int unsigned WORD_SAMPLES = 8;
  localparam int unsigned FIFO_WORDS = FIFO_SAMPLES / WORD_SAMPLES;
  localparam int unsigned WRITE_QUEUE_WORDS = 16;
  localparam int unsigned JOB_MAX_SAMPLES = 13;
  localparam int unsigned FIFO_READ_SAMPLES = 16;

  // carrier NCO
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned SINE_ADDR_W = 10;
  localparam int unsigned SINE_W = 16;

  // Farrow
  localparam int unsigned POS_FRAC_W = 16;
  localparam int unsigned SPS_W = 16;
  localparam int unsigned SPS_FRAC_W = 12;
  localparam int unsigned SPS_MIN = 'h4000;
  localparam int unsigned SPS_MAX = 'h8000;
  localparam int unsigned TIMING_DELTA_W = 20;
  localparam int unsigned TIMING_CLAMP = 65536;
  localparam int unsigned FARROW_OUTPUTS = 4;

  // matched filters
  localparam int unsigned PULSES = 4;
  localparam int unsigned PULSE_W = 2;
  localparam int unsigned TAPS = 20;
  localparam int unsigned TAP_W = 16;
  localparam int unsigned MF_W = 18;
  localparam int unsigned MF_LINE_SAMPLES = 32;
  localparam int unsigned MAX_EARLY_LATE_PULSES = 3;

  // branch metrics and Viterbi
  localparam int unsigned ANGLE_W = 4;
  localparam int unsigned PROJ_W = 19;
  localparam int unsigned BM_W = 13;
  localparam int unsigned BM_LIMIT = 3276;
  localparam int unsigned BM_SHIFT_W = 4;
  localparam int unsigned PM_W = 16;
  localparam int unsigned STATES = 16;
  localparam int unsigned STATE_W = 4;
  localparam int unsigned BRANCHES = 4;
  localparam int unsigned BRANCH_W = 2;
  localparam int unsigned SYMBOL_W = 2;
  localparam int unsigned SURV_DEPTH = 32;
  localparam int unsigned SURV_W = SURV_DEPTH * SYMBOL_W;
  localparam int unsigned BRANCHES_PER_CYCLE = 16;
  localparam int unsigned Q_W = 16;

  // detectors and loops
  localparam int unsigned ERR_W = 24;
  localparam int unsigned GAIN_MANT_W = 16;
  localparam int unsigned GAIN_SHIFT_W = 5;
  localparam int unsigned MON_Q_W = 20;
  localparam int unsigned COHERENCE_WEIGHT_W = 5;
  localparam int unsigned COHERENCE_WEIGHT_FRAC_W = 3;
  localparam int unsigned LOCK_SUM_W = 40;
  localparam logic [31:0] COHERENCE_THRESHOLD_RESET = 32'h7FFF_FFFF;
  localparam logic [31:0] FALSE_HIGH_RESET = 32'h7FFF_FFFF;
  localparam logic [31:0] FALSE_LOW_RESET = 32'h8000_0000;
  localparam logic [31:0] REF_FLOOR_RESET = 32'h8000_0000;
  localparam int unsigned RESEED_WINDOWS_W = 2;
  localparam int unsigned REFINE_WINDOWS_W = 4;
  localparam int unsigned FLOOR_WINDOWS_W = 2;
  localparam int unsigned LOSS_WINDOWS_W = 2;
  localparam int unsigned PROBE_SUM_W = 48;
  localparam int unsigned PROBE_COUNT_W = 16;

  // frequency gain schedule
  localparam int unsigned SCHEDULE_STEP_W = 3;
  localparam int unsigned SCHEDULE_SHIFT_W = 2;
  localparam int unsigned SCHEDULE_LENGTH_W = 16;

  // profiles
  localparam int unsigned PROFILES = 4;
  localparam int unsigned PROFILE_W = 2;

  // egress
  localparam int unsigned EGRESS_WORD_W = 32;
  localparam int unsigned EGRESS_COUNT_W = 6;
  localparam int unsigned EGRESS_QUEUE_BEATS = 48;
  localparam int unsigned EGRESS_QUEUE_W = 6;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // admission in kilo units
  localparam int unsigned SYMRATE_W = 16;
  localparam int unsigned SYMRATE_MIN_KSPS = 50;
  localparam int unsigned SYMRATE_MAX_KSPS = 10000;
  localparam int unsigned TOTAL_SYMBOL_LIMIT_KSPS = 128000;
  localparam int unsigned TOTAL_INPUT_LIMIT_KSPS = 512000;
  localparam int unsigned CREDIT_W = 28;
  localparam int unsigned CREDIT_FRAC_W = 24;
  localparam int unsigned CREDIT_RATE_CONSTANT = 7606;

  typedef logic [CHANNEL_W-1:0] channel_t;
  typedef logic [JOB_INDEX_W-1:0] job_index_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } sample_t;

  typedef struct packed {
    logic signed [MF_W-1:0] q;
    logic signed [MF_W-1:0] i;
  } mf_value_t;

  typedef enum logic [1:0] {
    LOCK_FREQ_ACQ = 2'd0,
    LOCK_SYNC_ACQ = 2'd1,
    LOCK_TRACK = 2'd2,
    LOCK_FREQ_FINE = 2'd3
  } lock_state_e;

  typedef enum logic [1:0] {
    PROBE_TED = 2'd0,
    PROBE_PED = 2'd1,
    PROBE_FDD = 2'd2,
    PROBE_MONITOR = 2'd3
  } probe_select_e;

  typedef enum logic [3:0] {
    REFUSE_NONE = 4'd0,
    REFUSE_SYMBOL_LOAD = 4'd1,
    REFUSE_INPUT_LOAD = 4'd2,
    REFUSE_SYMRATE_RANGE = 4'd3,
    REFUSE_SPS_RANGE = 4'd4,
    REFUSE_EARLY_LATE = 4'd5,
    REFUSE_RESEED_JUMP = 4'd6,
    REFUSE_LOCK_WINDOW = 4'd7,
    REFUSE_PROFILE_HEADER = 4'd8
  } refuse_reason_e;

  typedef struct packed {
    logic [GAIN_SHIFT_W-1:0] shift;
    logic [GAIN_MANT_W-1:0]  mantissa;
  } gain_t;

  typedef struct packed {
    gain_t acquire;
    gain_t track;
  } gain_pair_t;

  // active configuration of one channel, held by the register file
  typedef struct packed {
    logic enable;
    logic [PROFILE_W-1:0] profile;
    logic [PULSES-1:0] detect_mask;
    logic [PULSES-1:0] ted_mask;
    logic [PULSES-1:0] ped_mask;
    logic [PULSE_W-1:0] fdd_pulse;
    logic [PULSE_W-1:0] monitor_pulse;
    logic phase_second_order;
    logic [BM_SHIFT_W-1:0] bm_shift;
    logic [SYMRATE_W-1:0] symrate_ksps;
    logic [SPS_W-1:0] sps;
    logic [PHASE_W-1:0] freq_init;
    gain_pair_t gain_timing;
    gain_pair_t gain_freq;
    gain_pair_t gain_phase;
    gain_pair_t gain_phase_int;
    logic [15:0] lock_window;
    logic [RESEED_WINDOWS_W-1:0] reseed_windows;
    logic [REFINE_WINDOWS_W-1:0] refine_windows;
    logic [FLOOR_WINDOWS_W-1:0] floor_windows;
    logic [LOSS_WINDOWS_W-1:0] loss_windows;
    logic [ERR_W+7:0] ref_floor;
    logic [ERR_W+7:0] freq_threshold;
    logic [ERR_W+7:0] timing_threshold;
    logic [ERR_W+7:0] phase_threshold;
    logic [ERR_W+7:0] false_high;
    logic [ERR_W+7:0] false_low;
    logic [TIMING_DELTA_W-2:0] reseed_jump;
    logic [SCHEDULE_STEP_W-1:0] freq_steps;
    logic [SCHEDULE_SHIFT_W-1:0] freq_step_shift;
    logic [SCHEDULE_SHIFT_W-1:0] freq_length_shift;
    logic [SCHEDULE_LENGTH_W-1:0] freq_step_length;
    logic probe_enable;
    probe_select_e probe_select;
    logic [PROBE_COUNT_W-1:0] probe_length;
  } chan_cfg_t;

  // job descriptor issued by the scheduler
  typedef struct packed {
    channel_t channel;
    job_index_t index;
    logic [JOB_AGE_W-1:0] age;
  } job_t;

  // one trellis branch of a profile, addressed by ending state and predecessor
  typedef struct packed {
    logic [PULSES-1:0][ANGLE_W-1:0] angle;
    logic [SYMBOL_W-1:0] symbol;
    logic [STATE_W-1:0] start_state;
  } branch_t;

  typedef struct packed {
    logic [COHERENCE_WEIGHT_W-1:0] coherence_weight;
    logic [ANGLE_W-1:0] tilt_step;
    logic [4:0] num_states;
    logic [1:0] bits_per_symbol;
  } profile_header_t;

  typedef struct packed {
    profile_header_t header;
    logic [PULSES-1:0][TAPS-1:0][TAP_W-1:0] taps;
    branch_t [STATES-1:0][BRANCHES-1:0] table_entries;
  } profile_t;

  // filter outputs of one symbol; outputs not computed are zero
  typedef struct packed {
    mf_value_t [PULSES-1:0] ontime;
    mf_value_t [PULSES-1:0] early;
    mf_value_t [PULSES-1:0] late;
    mf_value_t mid;
  } mf_outputs_t;

  // best path at traceback depth one
  typedef struct packed {
    logic signed [Q_W-1:0] start_ref_i;
    logic signed [Q_W-1:0] start_ref_q;
    logic [PULSES-1:0][ANGLE_W-1:0] angle;
    logic [SYMBOL_W-1:0] symbol;
    logic [STATE_W-1:0] end_state;
    logic [BRANCH_W-1:0] predecessor;
  } depth_one_t;

  typedef struct packed {
    logic signed [ERR_W-1:0] ted;
    logic signed [ERR_W-1:0] ped;
    logic signed [ERR_W-1:0] fdd;
    logic signed [ERR_W-1:0] monitor;
    logic signed [ERR_W-1:0] c_ref;
    logic signed [ERR_W-1:0] c_phase;
    logic signed [ERR_W-1:0] vq;
  } errors_t;

  // loop outputs of one job, applied by the front end three jobs later
  typedef struct packed {
    logic signed [TIMING_DELTA_W-1:0] timing_delta;
    logic [PHASE_W-1:0] freq;
    logic [PHASE_W-1:0] phase;
  } loop_apply_t;

  typedef struct packed {
    channel_t channel;
    job_index_t symbol_number;
    logic [SYMBOL_W-1:0] value;
    logic [1:0] bits_per_symbol;
  } decision_t;

  typedef struct packed {
    channel_t channel;
    logic [FIFO_COUNT_W-1:0] count;
  } fifo_read_req_t;

  // per-channel counter events
  typedef struct packed {
    logic [NUM_CHANNELS-1:0] drop;
    logic [NUM_CHANNELS-1:0] slip;
    logic [NUM_CHANNELS-1:0] lock;
    logic [NUM_CHANNELS-1:0] loss;
    logic [NUM_CHANNELS-1:0] false_lock;
  } counter_events_t;

  typedef struct packed {
    logic done;
    channel_t channel;
    logic signed [PROBE_SUM_W-1:0] sum;
  } probe_result_t;

  function automatic logic [ANGLE_W-1:0] tilt_of_symbol(input logic [ANGLE_W-1:0] symbol_low,
                                                        input logic [ANGLE_W-1:0] tilt_step);
    logic [ANGLE_W-1:0] product;
    product = ANGLE_W'(symbol_low * tilt_step);
    return ANGLE_W'(-product);
  endfunction

endpackage
