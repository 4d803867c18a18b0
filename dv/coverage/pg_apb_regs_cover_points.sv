module pg_apb_regs_cover_points
  import pg_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic           [NUM_CHANNELS-1:0] admission_result_valid,
    input logic                              admission_accept,
    input logic                              admission_flush_needed,
    input refuse_reason_e                    admission_reason
);

  // same names and conditions as the commit points of pg_cover_points
  logic commit_refused;

  assign commit_refused = |admission_result_valid && !admission_flush_needed && !admission_accept;

  cover_refused_symbol_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_refused && (admission_reason == REFUSE_SYMBOL_LOAD));

  cover_refused_input_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_refused && (admission_reason == REFUSE_INPUT_LOAD));

  cover_refused_symrate_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_refused && (admission_reason == REFUSE_SYMRATE_RANGE));

  cover_refused_sps_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_refused && (admission_reason == REFUSE_SPS_RANGE));

  cover_refused_early_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_refused && (admission_reason == REFUSE_EARLY_LATE));

  cover_refused_reseed_jump :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_refused && (admission_reason == REFUSE_RESEED_JUMP));

  cover_refused_lock_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_refused && (admission_reason == REFUSE_LOCK_WINDOW));

endmodule

bind pg_apb_regs pg_apb_regs_cover_points u_apb_regs_cover_points (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .admission_result_valid(admission_result_valid),
    .admission_accept      (admission_accept),
    .admission_flush_needed(admission_flush_needed),
    .admission_reason      (admission_reason)
);
