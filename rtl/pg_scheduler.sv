module pg_scheduler
  import pg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = pg_pkg::NUM_CHANNELS
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  chan_cfg_t  [  NUM_CHANNELS-1:0]                   regs_active_cfg,
    input  logic       [  NUM_CHANNELS-1:0]                   regs_sched_hold,
    input  logic       [  NUM_CHANNELS-1:0]                   regs_context_start,
    input  logic       [  NUM_CHANNELS-1:0][FIFO_COUNT_W-1:0] fifo_sched_level,
    input  logic                                              loop_sched_done_valid,
    input  channel_t                                          loop_sched_done_channel,
    input  logic       [EGRESS_QUEUE_W-1:0]                   egress_sched_free,
    output logic                                              sched_front_job_valid,
    output job_t                                              sched_front_job,
    output logic       [  NUM_CHANNELS-1:0][             1:0] sched_regs_in_flight,
    output job_index_t [  NUM_CHANNELS-1:0]                   sched_regs_job_index,
    output logic       [               5:0]                   sched_egress_in_flight_total
);

  localparam int unsigned SPACING_W = 3;
  localparam logic [SPACING_W-1:0] SPACING_DONE = SPACING_W'(MIN_GRANT_SPACING_SLOTS - 1);
  localparam logic [CREDIT_W-1:0] CREDIT_ONE = CREDIT_W'(1) << CREDIT_FRAC_W;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = CREDIT_W'(4) << CREDIT_FRAC_W;
  localparam int unsigned RATE_CONSTANT_W = $clog2(CREDIT_RATE_CONSTANT + 1);
  localparam int unsigned RATE_PRODUCT_W = SYMRATE_W + RATE_CONSTANT_W;
  localparam int unsigned RATE_W = RATE_PRODUCT_W - 8;

  // slot phase
  // the grant strobe is in phase 0, the granted channel's state updates at
  // its end, eligibility is registered at the end of phase 1 and the pick
  // at the end of phase 2
  logic [SLOT_PHASE_W-1:0] slot_phase;
  logic slot_update_s1;
  logic slot_eligible_s2;
  logic slot_pick_s3;
  logic slot_grant_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else begin
      slot_phase <= slot_phase + 1'b1;
    end
  end

  assign slot_update_s1   = (slot_phase == 2'd0);
  assign slot_eligible_s2 = (slot_phase == 2'd1);
  assign slot_pick_s3     = (slot_phase == 2'd2);
  assign slot_grant_s0    = (slot_phase == 2'd3);

  // credit rate from the active symbol rate
  // The symbol rate is registered at the port and multiplied in the second
  // stage, to keep the adders out of the input budget. The rate only changes
  // at a commit, while the channel has nothing in flight.
  logic [NUM_CHANNELS-1:0][SYMRATE_W-1:0] symrate_r1;
  logic [NUM_CHANNELS-1:0][RATE_W-1:0] credit_rate;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_rate
    logic [RATE_PRODUCT_W-1:0] symrate_wide;
    logic [RATE_PRODUCT_W-1:0] rate_high;
    logic [RATE_PRODUCT_W-1:0] rate_low;
    // verilator lint_off UNUSEDSIGNAL
    logic [RATE_PRODUCT_W-1:0] rate_product;
    // verilator lint_on UNUSEDSIGNAL

    // 7606 = 8192 - 512 - 64 - 8 - 2
    assign symrate_wide = RATE_PRODUCT_W'(symrate_r1[c]);
    assign rate_high = (symrate_wide << 13) - (symrate_wide << 9);
    assign rate_low = (symrate_wide << 6) + (symrate_wide << 3) + (symrate_wide << 1);
    assign rate_product = rate_high - rate_low;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        symrate_r1[c]  <= '0;
        credit_rate[c] <= '0;
      end else begin
        symrate_r1[c]  <= regs_active_cfg[c].symrate_ksps;
        credit_rate[c] <= rate_product[RATE_PRODUCT_W-1:8];
      end
    end
  end

  // grant registers, high only in phase 0
  logic grant_valid;
  logic [NUM_CHANNELS-1:0] grant_onehot;
  logic [NUM_CHANNELS-1:0] granted_s1;
  logic [NUM_CHANNELS-1:0] pick_onehot_s3;
  logic pick_valid_s3;
  logic [NUM_CHANNELS-1:0] eligible_s2;

  assign granted_s1 = grant_onehot & {NUM_CHANNELS{grant_valid}};

  // per-channel state
  logic [NUM_CHANNELS-1:0][CREDIT_W-1:0] credit;
  logic [NUM_CHANNELS-1:0][SPACING_W-1:0] spacing_slots;
  logic [NUM_CHANNELS-1:0][1:0] in_flight;
  job_index_t [NUM_CHANNELS-1:0] job_index;
  logic [NUM_CHANNELS-1:0] job_age_full;
  logic [5:0] in_flight_total;
  logic [NUM_CHANNELS-1:0] done_onehot;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic [CREDIT_W-1:0] credit_spent;
    logic [CREDIT_W-1:0] credit_sum;

    assign done_onehot[c] = loop_sched_done_valid && (loop_sched_done_channel == channel_t'(c));
    assign credit_spent = granted_s1[c] ? credit[c] - CREDIT_ONE : credit[c];
    assign credit_sum = credit_spent + CREDIT_W'(credit_rate[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit[c] <= '0;
      end else if (credit_sum > CREDIT_MAX) begin
        credit[c] <= CREDIT_MAX;
      end else begin
        credit[c] <= credit_sum;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        spacing_slots[c] <= SPACING_DONE;
      end else if (slot_update_s1) begin
        if (granted_s1[c]) begin
          spacing_slots[c] <= '0;
        end else if (spacing_slots[c] != SPACING_DONE) begin
          spacing_slots[c] <= spacing_slots[c] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight[c] <= '0;
      end else if (granted_s1[c] != done_onehot[c]) begin
        if (done_onehot[c]) begin
          in_flight[c] <= in_flight[c] - 1'b1;
        end else begin
          in_flight[c] <= in_flight[c] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_index[c]    <= '0;
        job_age_full[c] <= 1'b0;
      end else if (regs_context_start[c]) begin
        job_index[c]    <= '0;
        job_age_full[c] <= 1'b0;
      end else if (granted_s1[c]) begin
        job_index[c]    <= job_index[c] + 1'b1;
        job_age_full[c] <= job_age_full[c] || (job_index[c] >= job_index_t'((1 << JOB_AGE_W) - 2));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_total <= '0;
    end else if (grant_valid != loop_sched_done_valid) begin
      if (loop_sched_done_valid) begin
        in_flight_total <= in_flight_total - 1'b1;
      end else begin
        in_flight_total <= in_flight_total + 1'b1;
      end
    end
  end

  // eligibility, registered at phase 2
  // hold is sampled only here, so a grant can follow a rising hold by up
  // to one slot and the register file waits that long before it trusts
  // the in-flight counts
  logic [NUM_CHANNELS-1:0] eligible_next;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_eligible
    assign eligible_next[c] = regs_active_cfg[c].enable
        && !regs_sched_hold[c]
        && (fifo_sched_level[c] >= FIFO_COUNT_W'(JOB_MAX_SAMPLES))
        && (credit[c][CREDIT_W-1:CREDIT_FRAC_W] != '0)
        && (spacing_slots[c] == SPACING_DONE)
        && (in_flight[c] < 2'(MAX_JOBS_IN_FLIGHT));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_s2 <= '0;
    end else if (slot_eligible_s2) begin
      eligible_s2 <= eligible_next;
    end
  end

  // round-robin pick, registered at phase 3
  logic [NUM_CHANNELS-1:0] priority_mask;
  logic [NUM_CHANNELS-1:0] pick_onehot;
  logic pick_any;

  pg_scheduler_arbiter #(
      .WIDTH(NUM_CHANNELS)
  ) u_arbiter (
      .request      (eligible_s2),
      .priority_mask(priority_mask),
      .grant_onehot (pick_onehot),
      .grant_any    (pick_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_onehot_s3 <= '0;
      pick_valid_s3  <= 1'b0;
    end else if (slot_pick_s3) begin
      pick_onehot_s3 <= pick_onehot;
      pick_valid_s3  <= pick_any;
    end
  end

  // grant at phase 0, gated by the output reserve
  logic grant_next;
  job_index_t grant_index;
  logic grant_age_full;
  channel_t grant_channel;

  always_comb begin
    grant_index    = '0;
    grant_age_full = 1'b0;
    grant_channel  = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      grant_index    = grant_index | (job_index[c] & {JOB_INDEX_W{pick_onehot_s3[c]}});
      grant_age_full = grant_age_full | (job_age_full[c] & pick_onehot_s3[c]);
      grant_channel  = grant_channel | (channel_t'(c) & {CHANNEL_W{pick_onehot_s3[c]}});
    end
  end

  assign grant_next = pick_valid_s3 && (6'(egress_sched_free) > in_flight_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid  <= 1'b0;
      grant_onehot <= '0;
    end else begin
      grant_valid <= slot_grant_s0 && grant_next;
      if (slot_grant_s0) begin
        grant_onehot <= pick_onehot_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_grant_s0 && grant_next) begin
      sched_front_job.channel <= grant_channel;
      sched_front_job.index <= grant_index;
      sched_front_job.age     <= grant_age_full ? JOB_AGE_W'((1 << JOB_AGE_W) - 1)
                                                : grant_index[JOB_AGE_W-1:0];
    end
  end

  // round-robin pointer, as the mask of channels after the last grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '0;
    end else if (grant_valid) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        priority_mask[c] <= |(grant_onehot & ((NUM_CHANNELS'(1) << c) - 1'b1));
      end
    end
  end

  // output reserve
  // the egress flushes only beyond this count, so it also counts the job
  // whose grant is decided in phase 3 or issued in phase 0, before
  // in_flight_total does
  logic [5:0] reserve_total;

  assign reserve_total = in_flight_total + 6'(grant_valid || (slot_grant_s0 && pick_valid_s3));

  // outputs
  assign sched_front_job_valid = grant_valid;
  assign sched_regs_in_flight = in_flight;
  assign sched_regs_job_index = job_index;
  assign sched_egress_in_flight_total = reserve_total;

endmodule
