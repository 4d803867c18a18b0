module tb_viterbi
  import pg_pkg::*;
#(
    parameter bit COHERENT = 1'b1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                cfg_write,
    input  logic [  CHANNEL_W-1:0]              cfg_channel,
    input  logic [  PROFILE_W-1:0]              cfg_profile,
    input  logic [     PULSES-1:0]              cfg_detect_mask,
    input  logic [ BM_SHIFT_W-1:0]              cfg_bm_shift,
    input  logic                                profile_write,
    input  logic [  PROFILE_W-1:0]              profile_index,
    input  logic [            7:0]              profile_word,
    input  logic [           31:0]              profile_data,
    input  logic                                mf_valid,
    input  logic [  CHANNEL_W-1:0]              mf_channel,
    input  logic [JOB_INDEX_W-1:0]              mf_index,
    input  logic [     PULSES-1:0][   MF_W-1:0] mf_ontime_i,
    input  logic [     PULSES-1:0][   MF_W-1:0] mf_ontime_q,
    input  logic [           31:0]              mf_filler,
    output logic                                bmu_valid,
    output logic                                det_valid,
    output logic [  CHANNEL_W-1:0]              det_channel,
    output logic [JOB_INDEX_W-1:0]              det_index,
    output logic [     PULSES-1:0][ANGLE_W-1:0] det_angle,
    output logic [   SYMBOL_W-1:0]              det_symbol,
    output logic [    STATE_W-1:0]              det_end_state,
    output logic [   BRANCH_W-1:0]              det_predecessor,
    output logic [        Q_W-1:0]              det_start_ref_i,
    output logic [        Q_W-1:0]              det_start_ref_q,
    output logic                                egress_valid,
    output logic [  CHANNEL_W-1:0]              egress_channel,
    output logic [JOB_INDEX_W-1:0]              egress_symbol_number,
    output logic [   SYMBOL_W-1:0]              egress_value,
    output logic [            1:0]              egress_bits_per_symbol
);

  localparam int unsigned TABLE_WORD = 64;

  chan_cfg_t [NUM_CHANNELS-1:0] active_cfg;
  profile_t [PROFILES-1:0] profiles;

  // register file stand-in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_cfg <= '0;
      profiles   <= '0;
    end else begin
      if (cfg_write) begin
        active_cfg[cfg_channel].enable <= 1'b1;
        active_cfg[cfg_channel].profile <= cfg_profile;
        active_cfg[cfg_channel].detect_mask <= cfg_detect_mask;
        active_cfg[cfg_channel].bm_shift <= cfg_bm_shift;
        active_cfg[cfg_channel].ted_mask <= ~cfg_detect_mask;
        active_cfg[cfg_channel].sps <= 16'h4000;
      end
      if (profile_write) begin
        if (profile_word == '0) begin
          profiles[profile_index].header.bits_per_symbol <= profile_data[1:0];
          profiles[profile_index].header.num_states <= profile_data[6:2];
          profiles[profile_index].header.tilt_step <= profile_data[11:8];
        end else if (profile_word >= 8'(TABLE_WORD)) begin
          profiles[profile_index].table_entries[profile_word[5:2]][profile_word[1:0]] <= {
            profile_data[23:8], profile_data[5:4], profile_data[3:0]
          };
        end
      end
    end
  end

  // fields the units must ignore carry filler
  job_t mf_job;
  mf_outputs_t mf_fresh;

  always_comb begin
    mf_job.channel = mf_channel;
    mf_job.index = mf_index;
    mf_job.age = (mf_index < 32'd63) ? JOB_AGE_W'(mf_index) : JOB_AGE_W'(63);
    for (int p = 0; p < PULSES; p++) begin
      mf_fresh.ontime[p].i = mf_ontime_i[p];
      mf_fresh.ontime[p].q = mf_ontime_q[p];
      mf_fresh.early[p].i  = MF_W'(mf_filler + 32'(p));
      mf_fresh.early[p].q  = MF_W'(mf_filler >> p);
      mf_fresh.late[p].i   = MF_W'(~mf_filler);
      mf_fresh.late[p].q   = MF_W'(mf_filler ^ 32'(p));
    end
    mf_fresh.mid.i = MF_W'(mf_filler);
    mf_fresh.mid.q = MF_W'(mf_filler << 3);
  end

  logic [1:0] bmu_vit_cycle;
  job_t bmu_vit_job;
  logic [BRANCHES_PER_CYCLE-1:0][BM_W-1:0] bmu_vit_metrics;
  logic [BRANCHES_PER_CYCLE-1:0][2*Q_W-1:0] bmu_vit_correlations;
  job_t vit_det_job;
  depth_one_t vit_det_branch;
  decision_t vit_egress_decision;

  pg_bmu #(
      .COHERENT(COHERENT)
  ) u_bmu (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_active_cfg     (active_cfg),
      .regs_profiles       (profiles),
      .mf_bmu_valid        (mf_valid),
      .mf_bmu_job          (mf_job),
      .mf_bmu_fresh        (mf_fresh),
      .bmu_vit_valid       (bmu_valid),
      .bmu_vit_cycle       (bmu_vit_cycle),
      .bmu_vit_job         (bmu_vit_job),
      .bmu_vit_metrics     (bmu_vit_metrics),
      .bmu_vit_correlations(bmu_vit_correlations)
  );

  pg_viterbi #(
      .COHERENT(COHERENT)
  ) u_viterbi (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_active_cfg     (active_cfg),
      .regs_profiles       (profiles),
      .bmu_vit_valid       (bmu_valid),
      .bmu_vit_cycle       (bmu_vit_cycle),
      .bmu_vit_job         (bmu_vit_job),
      .bmu_vit_metrics     (bmu_vit_metrics),
      .bmu_vit_correlations(bmu_vit_correlations),
      .vit_det_valid       (det_valid),
      .vit_det_job         (vit_det_job),
      .vit_det_branch      (vit_det_branch),
      .vit_egress_valid    (egress_valid),
      .vit_egress_decision (vit_egress_decision)
  );

  assign det_channel = vit_det_job.channel;
  assign det_index = vit_det_job.index;
  assign det_angle = vit_det_branch.angle;
  assign det_symbol = vit_det_branch.symbol;
  assign det_end_state = vit_det_branch.end_state;
  assign det_predecessor = vit_det_branch.predecessor;
  assign det_start_ref_i = vit_det_branch.start_ref_i;
  assign det_start_ref_q = vit_det_branch.start_ref_q;
  assign egress_channel = vit_egress_decision.channel;
  assign egress_symbol_number = vit_egress_decision.symbol_number;
  assign egress_value = vit_egress_decision.value;
  assign egress_bits_per_symbol = vit_egress_decision.bits_per_symbol;

endmodule
