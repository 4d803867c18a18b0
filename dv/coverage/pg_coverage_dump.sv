module pg_coverage_dump;

  import "DPI-C" context function void pg_coverage_write();

  // the testbench never writes the database, so the model does it on final()
  final pg_coverage_write();

endmodule

bind pg_cpm_demod pg_coverage_dump u_coverage_dump ();
