module pg_profile_store
  import pg_pkg::*;
#(
    parameter int unsigned PROFILE_COUNT = PROFILES
) (
    input logic clk,

    input logic                  profile_write_valid,
    input logic [ PROFILE_W-1:0] profile_index,
    input logic [           6:0] profile_word,
    input logic [APB_DATA_W-1:0] profile_write_data,

    output profile_t [PROFILE_COUNT-1:0] regs_profiles
);

  localparam int unsigned TAP_WORD_FIRST = 1;
  localparam int unsigned TAP_WORDS_PER_PULSE = TAPS / 2;
  localparam int unsigned TABLE_WORD_FIRST = 64;

  localparam int unsigned INDEX_COUNT = 2 ** PROFILE_W;

  if (PROFILE_COUNT < 1 || PROFILE_COUNT > INDEX_COUNT) begin : g_profile_count_check
    $error("pg_profile_store: PROFILE_COUNT %0d does not fit the profile index", PROFILE_COUNT);
  end

  // profiles are storage like a memory: not reset, written before use,
  // and an index past the last profile selects nothing
  for (genvar p = 0; p < PROFILE_COUNT; p++) begin : g_profile
    logic profile_selected;

    assign profile_selected = profile_write_valid && (profile_index == PROFILE_W'(p));

    // header
    always_ff @(posedge clk) begin
      if (profile_selected && (profile_word == 7'd0)) begin
        regs_profiles[p].header.bits_per_symbol  <= profile_write_data[1:0];
        regs_profiles[p].header.num_states       <= profile_write_data[6:2];
        regs_profiles[p].header.tilt_step        <= profile_write_data[11:8];
        regs_profiles[p].header.coherence_weight <= profile_write_data[16:12];
      end
    end

    // taps, two per word
    for (genvar pulse = 0; pulse < PULSES; pulse++) begin : g_pulse
      for (genvar pair = 0; pair < TAP_WORDS_PER_PULSE; pair++) begin : g_pair
        localparam int unsigned WORD = TAP_WORD_FIRST + TAP_WORDS_PER_PULSE * pulse + pair;

        always_ff @(posedge clk) begin
          if (profile_selected && (profile_word == 7'(WORD))) begin
            regs_profiles[p].taps[pulse][2*pair]   <= profile_write_data[15:0];
            regs_profiles[p].taps[pulse][2*pair+1] <= profile_write_data[31:16];
          end
        end
      end
    end

    // branch table
    for (genvar e = 0; e < STATES; e++) begin : g_state
      for (genvar j = 0; j < BRANCHES; j++) begin : g_branch
        localparam int unsigned WORD = TABLE_WORD_FIRST + BRANCHES * e + j;

        always_ff @(posedge clk) begin
          if (profile_selected && (profile_word == 7'(WORD))) begin
            regs_profiles[p].table_entries[e][j].start_state <= profile_write_data[3:0];
            regs_profiles[p].table_entries[e][j].symbol      <= profile_write_data[5:4];
            for (int a = 0; a < PULSES; a++) begin
              regs_profiles[p].table_entries[e][j].angle[a] <= profile_write_data[8+4*a+:4];
            end
          end
        end
      end
    end
  end

endmodule
