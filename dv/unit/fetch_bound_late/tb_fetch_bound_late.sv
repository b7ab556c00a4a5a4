// Late restarts of the fetch pick

module tb_fetch_bound_late;

  // Run every case of fetch_bound and judge only its late restarts
  tb_fetch_bound #(.LateChecks(1'b1)) u_test ();

endmodule
