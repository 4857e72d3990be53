module qh_coverage_dump;

  import "DPI-C" function void qh_coverage_write();

  // the harness never writes the database itself, so the top writes it on exit
  final qh_coverage_write();

endmodule

bind qh_top qh_coverage_dump u_coverage_dump ();
