// Instruction cache unit test, reduced build

module tb_icache_small;

  // Four MSHRs and two ways, the smallest cache of the formal line proof
  tb_icache #(
    .MshrCount(4),
    .WayCount(2)
  ) u_test ();

endmodule
