// Coverage dump for the top-level harness

// The harness runs final blocks at the end of every test, also after a failed
// assertion, so the counts are written from here.
module tb_coverage_dump;
  import "DPI-C" function void tb_coverage_write();

  final tb_coverage_write();
endmodule

bind tb_top tb_coverage_dump u_coverage_dump ();
