module pg_admission
  import pg_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    input logic            [CHANNELS-1:0] admission_request,
    input logic            [CHANNELS-1:0] admission_flushed,
    input chan_cfg_t       [CHANNELS-1:0] shadow_cfg,
    input chan_cfg_t       [CHANNELS-1:0] active_cfg,
    input profile_header_t [PROFILES-1:0] profile_header,

    output logic           [CHANNELS-1:0] admission_result_valid,
    output logic                          admission_accept,
    output refuse_reason_e                admission_reason,
    output logic                          admission_new_context,
    output logic                          admission_flush_needed,
    output chan_cfg_t                     admission_cfg,
    output logic           [CHANNELS-1:0] admission_busy,

    output logic [APB_DATA_W-1:0] load_symbol,
    output logic [APB_DATA_W-1:0] load_input
);

  localparam int unsigned RATE_PRODUCT_W = SYMRATE_W + SPS_W;
  localparam int unsigned INPUT_RATE_W = RATE_PRODUCT_W - SPS_FRAC_W;
  localparam int unsigned TOTAL_W = 24;
  localparam int unsigned CONTEXT_W = PROFILE_W + 3 * PULSES + 2 * PULSE_W + SYMRATE_W + SPS_W;

  if (CHANNELS < 1 || CHANNELS > 2 ** CHANNEL_W) begin : g_channel_count_check
    $error("pg_admission: CHANNELS %0d does not fit the channel index", CHANNELS);
  end

  // fields whose change starts a new context
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CONTEXT_W-1:0] context_fields(input chan_cfg_t cfg);
    return {
      cfg.profile,
      cfg.detect_mask,
      cfg.ted_mask,
      cfg.ped_mask,
      cfg.fdd_pulse,
      cfg.monitor_pulse,
      cfg.symrate_ksps,
      cfg.sps
    };
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  typedef enum logic [2:0] {
    ADMISSION_IDLE   = 3'd0,
    ADMISSION_FETCH  = 3'd1,
    ADMISSION_CHECK  = 3'd2,
    ADMISSION_SUM    = 3'd3,
    ADMISSION_DECIDE = 3'd4,
    ADMISSION_RESULT = 3'd5
  } admission_state_e;

  admission_state_e state;
  logic [CHANNEL_W-1:0] channel;
  logic [CHANNELS-1:0] channel_onehot;

  // lowest requesting channel first
  logic [CHANNEL_W-1:0] request_first;
  logic [CHANNELS-1:0] request_first_onehot;

  always_comb begin
    request_first        = '0;
    request_first_onehot = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (admission_request[c]) begin
        request_first        = CHANNEL_W'(c);
        request_first_onehot = CHANNELS'(1) << c;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ADMISSION_IDLE;
    end else begin
      case (state)
        ADMISSION_IDLE:   state <= (|admission_request) ? ADMISSION_FETCH : ADMISSION_IDLE;
        ADMISSION_FETCH:  state <= ADMISSION_CHECK;
        ADMISSION_CHECK:  state <= ADMISSION_SUM;
        ADMISSION_SUM:    state <= ADMISSION_DECIDE;
        ADMISSION_DECIDE: state <= ADMISSION_RESULT;
        default:          state <= ADMISSION_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel        <= '0;
      channel_onehot <= '0;
    end else if (state == ADMISSION_IDLE) begin
      channel        <= request_first;
      channel_onehot <= request_first_onehot;
    end
  end

  // fetch: snapshot of the shadow and the old active state
  // the snapshot is what gets applied, so the register file holds a shadow
  // write of the channel with wait states until the result
  logic old_enable;
  logic [SYMRATE_W-1:0] old_symrate;
  logic [CONTEXT_W-1:0] old_context;
  logic [INPUT_RATE_W-1:0] old_input_rate;
  logic old_flushed;
  logic [CHANNELS-1:0][INPUT_RATE_W-1:0] input_rate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_cfg  <= '0;
      old_enable     <= 1'b0;
      old_symrate    <= '0;
      old_context    <= '0;
      old_input_rate <= '0;
      old_flushed    <= 1'b0;
    end else if (state == ADMISSION_FETCH) begin
      admission_cfg  <= shadow_cfg[channel];
      old_enable     <= active_cfg[channel].enable;
      old_symrate    <= active_cfg[channel].symrate_ksps;
      old_context    <= context_fields(active_cfg[channel]);
      old_input_rate <= input_rate[channel];
      old_flushed    <= admission_flushed[channel];
    end
  end

  // check: product, range checks and totals without the channel
  logic [TOTAL_W-1:0] symbol_total;
  logic [TOTAL_W-1:0] input_total;
  // verilator lint_off UNUSEDSIGNAL
  logic [RATE_PRODUCT_W-1:0] rate_product;
  // verilator lint_on UNUSEDSIGNAL
  logic [TOTAL_W-1:0] symbol_base;
  logic [TOTAL_W-1:0] input_base;
  logic symrate_bad;
  logic sps_bad;
  logic early_late_bad;
  logic reseed_bad;
  logic window_bad;
  logic header_bad;
  logic [1:0] header_bits_per_symbol;
  logic [4:0] header_states;
  logic new_context;
  logic flush_needed;
  logic context_differs;
  logic [PULSES-1:0] early_late_pulses;

  assign context_differs = context_fields(admission_cfg) != old_context;
  assign header_bits_per_symbol = profile_header[admission_cfg.profile].bits_per_symbol;
  assign header_states = profile_header[admission_cfg.profile].num_states;
  assign early_late_pulses = admission_cfg.ted_mask
      | (PULSES'(1) << admission_cfg.fdd_pulse)
      | (PULSES'(1) << admission_cfg.monitor_pulse);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_product   <= '0;
      symrate_bad    <= 1'b0;
      sps_bad        <= 1'b0;
      early_late_bad <= 1'b0;
      reseed_bad     <= 1'b0;
      window_bad     <= 1'b0;
      header_bad     <= 1'b0;
      symbol_base    <= '0;
      input_base     <= '0;
      new_context    <= 1'b0;
      flush_needed   <= 1'b0;
    end else if (state == ADMISSION_CHECK) begin
      rate_product <= admission_cfg.symrate_ksps * admission_cfg.sps;
      symrate_bad    <= (admission_cfg.symrate_ksps < SYMRATE_W'(SYMRATE_MIN_KSPS))
          || (admission_cfg.symrate_ksps > SYMRATE_W'(SYMRATE_MAX_KSPS));
      sps_bad <= (admission_cfg.sps < SPS_W'(SPS_MIN)) || (admission_cfg.sps > SPS_W'(SPS_MAX));
      early_late_bad <= &early_late_pulses;
      reseed_bad <= 32'(admission_cfg.reseed_jump) > (32'(admission_cfg.sps) << 3);
      window_bad <= admission_cfg.lock_window < 16'(MIN_LOCK_WINDOW);
      header_bad <= (header_bits_per_symbol[0] == header_bits_per_symbol[1])
          || (header_states == '0) || (header_states > 5'(STATES));
      symbol_base <= symbol_total - (old_enable ? TOTAL_W'(old_symrate) : '0);
      input_base <= input_total - (old_enable ? TOTAL_W'(old_input_rate) : '0);
      new_context <= admission_cfg.enable && (!old_enable || context_differs);
      flush_needed <= old_enable && (!admission_cfg.enable || context_differs) && !old_flushed;
    end
  end

  // sum: totals with the new configuration
  logic [INPUT_RATE_W-1:0] new_input_rate;
  logic [TOTAL_W-1:0] symbol_next;
  logic [TOTAL_W-1:0] input_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_input_rate <= '0;
      symbol_next    <= '0;
      input_next     <= '0;
    end else if (state == ADMISSION_SUM) begin
      new_input_rate <= rate_product[RATE_PRODUCT_W-1:SPS_FRAC_W];
      symbol_next    <= symbol_base
          + (admission_cfg.enable ? TOTAL_W'(admission_cfg.symrate_ksps) : '0);
      input_next     <= input_base
          + (admission_cfg.enable ? TOTAL_W'(rate_product[RATE_PRODUCT_W-1:SPS_FRAC_W]) : '0);
    end
  end

  // decide: range checks apply only to an enabled configuration and come
  // ahead of the load checks; a commit that passes them and disables the
  // channel or starts a new context on an enabled channel is sent back once
  // to flush the partial output word, so a refused commit never flushes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_accept       <= 1'b0;
      admission_reason       <= REFUSE_NONE;
      admission_new_context  <= 1'b0;
      admission_flush_needed <= 1'b0;
    end else if (state == ADMISSION_DECIDE) begin
      admission_new_context  <= new_context;
      admission_flush_needed <= 1'b0;
      admission_accept       <= 1'b0;
      if (admission_cfg.enable && symrate_bad) begin
        admission_reason <= REFUSE_SYMRATE_RANGE;
      end else if (admission_cfg.enable && sps_bad) begin
        admission_reason <= REFUSE_SPS_RANGE;
      end else if (admission_cfg.enable && early_late_bad) begin
        admission_reason <= REFUSE_EARLY_LATE;
      end else if (admission_cfg.enable && reseed_bad) begin
        admission_reason <= REFUSE_RESEED_JUMP;
      end else if (admission_cfg.enable && window_bad) begin
        admission_reason <= REFUSE_LOCK_WINDOW;
      end else if (admission_cfg.enable && header_bad) begin
        admission_reason <= REFUSE_PROFILE_HEADER;
      end else if (symbol_next > TOTAL_W'(TOTAL_SYMBOL_LIMIT_KSPS)) begin
        admission_reason <= REFUSE_SYMBOL_LOAD;
      end else if (input_next > TOTAL_W'(TOTAL_INPUT_LIMIT_KSPS)) begin
        admission_reason <= REFUSE_INPUT_LOAD;
      end else if (flush_needed) begin
        admission_reason       <= REFUSE_NONE;
        admission_flush_needed <= 1'b1;
      end else begin
        admission_reason <= REFUSE_NONE;
        admission_accept <= 1'b1;
      end
    end
  end

  assign admission_result_valid = (state == ADMISSION_RESULT) ? channel_onehot : '0;
  assign admission_busy = (state != ADMISSION_IDLE) ? channel_onehot : '0;

  // running totals over enabled channels
  logic result_accept;

  assign result_accept = (state == ADMISSION_RESULT) && admission_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_total <= '0;
      input_total  <= '0;
    end else if (result_accept) begin
      symbol_total <= symbol_next;
      input_total  <= input_next;
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_input_rate
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        input_rate[c] <= '0;
      end else if (result_accept && channel_onehot[c]) begin
        input_rate[c] <= new_input_rate;
      end
    end
  end

  assign load_symbol = APB_DATA_W'(symbol_total);
  assign load_input  = APB_DATA_W'(input_total);

endmodule
