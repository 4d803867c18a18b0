// unit benches write their coverage database the way the top level does
bind pg_egress pg_coverage_dump u_coverage_dump ();
bind tb_apb_regs pg_coverage_snapshot u_coverage_snapshot (.clk(clk));
