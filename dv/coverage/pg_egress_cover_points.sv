module pg_egress_cover_points
  import pg_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [EGRESS_QUEUE_W-1:0] egress_sched_free,
    input logic [               5:0] sched_egress_in_flight_total,
    input logic                      egress_flush_push,
    input logic                      egress_flush_found,
    input logic                      egress_flush_space,
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready
);

  // same names and conditions as the egress points of pg_cover_points
  cover_queue_full_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      (egress_sched_free == '0) && m_axis_tvalid && !m_axis_tready);

  cover_queue_reserve_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      (6'(egress_sched_free) <= sched_egress_in_flight_total) && m_axis_tvalid && !m_axis_tready);

  cover_flush_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      egress_flush_push && m_axis_tvalid && !m_axis_tready);

  cover_flush_no_space :
  cover property (@(posedge clk) disable iff (!rst_n) egress_flush_found && !egress_flush_space);

endmodule

bind pg_egress pg_egress_cover_points u_egress_cover_points (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .egress_sched_free           (egress_sched_free),
    .sched_egress_in_flight_total(sched_egress_in_flight_total),
    .egress_flush_push           (flush_push),
    .egress_flush_found          (flush_found),
    .egress_flush_space          (flush_space),
    .m_axis_tvalid               (m_axis_tvalid),
    .m_axis_tready               (m_axis_tready)
);
