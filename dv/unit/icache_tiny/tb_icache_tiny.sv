// Instruction cache unit test, fewest MSHRs

module tb_icache_tiny;

  // Two MSHRs, the fewest the specification allows, with four ways
  tb_icache #(
    .MshrCount(2),
    .WayCount(4)
  ) u_test ();

endmodule
