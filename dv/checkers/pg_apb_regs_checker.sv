// verilator lint_off SYNCASYNCNET
module pg_apb_regs_checker
  import pg_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              apb_psel,
    input logic                              apb_penable,
    input logic                              apb_pwrite,
    input logic      [  APB_ADDR_W-1:0]      apb_paddr,
    input logic      [  APB_DATA_W-1:0]      apb_pwdata,
    input logic                              apb_pready,
    input logic                              apb_pslverr,
    input logic                              irq,
    input logic      [NUM_CHANNELS-1:0]      irq_channels,
    input chan_cfg_t [NUM_CHANNELS-1:0]      regs_active_cfg,
    input profile_t  [    PROFILES-1:0]      regs_profiles,
    input logic      [    PROFILES-1:0]      profile_locked,
    input logic      [NUM_CHANNELS-1:0]      regs_sched_hold,
    input logic      [NUM_CHANNELS-1:0]      regs_context_start,
    input logic      [NUM_CHANNELS-1:0]      regs_commit_applied,
    input logic      [NUM_CHANNELS-1:0]      regs_ingress_accept,
    input logic      [NUM_CHANNELS-1:0]      regs_egress_flush_request,
    input logic      [NUM_CHANNELS-1:0]      regs_egress_discard,
    input logic      [NUM_CHANNELS-1:0]      egress_regs_flush_done,
    input logic      [NUM_CHANNELS-1:0][1:0] sched_regs_in_flight,
    input chan_cfg_t [NUM_CHANNELS-1:0]      shadow_cfg,
    input logic      [NUM_CHANNELS-1:0][7:0] channel_event,
    input logic      [NUM_CHANNELS-1:0]      commit_pending
);

  localparam int unsigned ACCESS_CYCLES_MAX = 7;
  localparam logic [5:0] SHADOW_LAST_WORD = 6'h15;

  function automatic logic header_in_range(input profile_header_t header);
    return ((header.bits_per_symbol == 2'd1) || (header.bits_per_symbol == 2'd2))
        && (header.num_states >= 5'd1) && (header.num_states <= 5'(STATES));
  endfunction

  // APB handshake
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> (apb_psel && apb_penable));
  a_pready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);
  a_pready_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && !apb_penable) ##1 (apb_psel && apb_penable) |-> !apb_pready);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);
  a_master_penable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);
  a_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable && !apb_pready)
    |=> ($stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && apb_psel));
  // the registered address decode relies on the setup phase holding the
  // address into the access phase
  a_master_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && !apb_penable) |=> (apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  )));

  // access length, six wait states at most for a shadow write held by
  // admission
  logic [2:0] access_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_cycles <= '0;
    end else if (apb_psel && apb_penable && !apb_pready) begin
      access_cycles <= access_cycles + 1'b1;
    end else begin
      access_cycles <= '0;
    end
  end

  a_access_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable) |-> (access_cycles < 3'(ACCESS_CYCLES_MAX)));

  // reset held over an edge clears PREADY even without a reset edge
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n && reset_seen) begin
      a_pready_reset : assert (!apb_pready);
    end
  end

  // interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|irq_channels));

  // profiles change only by an APB write while unlocked
  for (genvar p = 0; p < PROFILES; p++) begin : g_profile
    a_profile_protect :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
        regs_profiles[p]
    ) |-> ($past(
        apb_psel && apb_pwrite
    ) && !$past(
        profile_locked[p]
    )));
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    // configuration changes only between jobs and under hold
    a_active_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
        regs_active_cfg[c]
    ) |-> ($past(
        sched_regs_in_flight[c]
    ) == '0) && $past(
        regs_sched_hold[c]
    ));
    a_context_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_context_start[c] |-> (sched_regs_in_flight[c] == '0) && regs_sched_hold[c]);
    a_shadow_by_write :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
        shadow_cfg[c]
    ) |-> $past(
        apb_psel && apb_penable && apb_pwrite && (apb_paddr[15:12] == 4'h1)
        && (apb_paddr[11:8] == CHANNEL_W'(c)) && (apb_paddr[7:2] <= SHADOW_LAST_WORD)
    ));
    a_commit_uses_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_commit_applied[c] |-> (regs_active_cfg[c] == $past(
        shadow_cfg[c]
    )));
    logic active_header_ok;

    assign active_header_ok = header_in_range(regs_profiles[regs_active_cfg[c].profile].header);

    a_commit_header_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_commit_applied[c] && regs_active_cfg[c].enable) |-> active_header_ok);
    a_commit_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_commit_applied[c] |-> !commit_pending[c]);
    a_commit_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_commit_applied[c] |=> !regs_commit_applied[c]);
    a_context_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_context_start[c] |=> !regs_context_start[c]);
    a_discard_blocks_ingress :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_egress_discard[c] |-> !regs_ingress_accept[c]);
    a_ingress_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_accept[c] |-> regs_active_cfg[c].enable);
    a_flush_under_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_egress_flush_request[c] |-> regs_sched_hold[c] && (sched_regs_in_flight[c] == '0));
    a_flush_kept_from_discard :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_egress_flush_request[c] |-> !regs_egress_discard[c]);
    // the discard window lies inside the soft reset, whose jobs in flight
    // set no lock, loss or false-lock event
    a_reset_drops_job_events :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_egress_discard[c] |=> ((channel_event[c][4:2] & ~$past(
        channel_event[c][4:2]
    )) == '0));
    a_flush_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_egress_flush_request[c] && !egress_regs_flush_done[c] |=> regs_egress_flush_request[c]);
  end

endmodule

bind pg_apb_regs pg_apb_regs_checker u_apb_regs_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .apb_psel                 (apb_psel),
    .apb_penable              (apb_penable),
    .apb_pwrite               (apb_pwrite),
    .apb_paddr                (apb_paddr),
    .apb_pwdata               (apb_pwdata),
    .apb_pready               (apb_pready),
    .apb_pslverr              (apb_pslverr),
    .irq                      (irq),
    .irq_channels             (irq_channels),
    .regs_active_cfg          (regs_active_cfg),
    .regs_profiles            (regs_profiles),
    .profile_locked           (profile_locked),
    .regs_sched_hold          (regs_sched_hold),
    .regs_context_start       (regs_context_start),
    .regs_commit_applied      (regs_commit_applied),
    .regs_ingress_accept      (regs_ingress_accept),
    .regs_egress_flush_request(regs_egress_flush_request),
    .regs_egress_discard      (regs_egress_discard),
    .egress_regs_flush_done   (egress_regs_flush_done),
    .sched_regs_in_flight     (sched_regs_in_flight),
    .shadow_cfg               (shadow_cfg),
    .channel_event            (channel_event),
    .commit_pending           (commit_pending)
);
