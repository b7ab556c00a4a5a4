// Unit testbench helpers

package tb_util_pkg;

  // Check counts
  int passed = 0;
  int failed = 0;
  int report_limit = 20;

  function automatic void pass();
    passed++;
  endfunction

  function automatic void fail(string what);
    failed++;
    if (failed <= report_limit) $display("FAIL at %0t: %s", $time, what);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      pass();
    end else begin
      fail(what);
    end
  endfunction

  // Print the closing count that the unit runner reads, then end the run
  // A run without a single passed check fails as well, because it tested nothing.
  task automatic finish_test(string name);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "%s: %0d checks failed", name, failed);
    $finish;
  endtask

  // Offset of the run's seed from seed 1, for testbenches that draw from fixed seeds
  // The unit runner passes the seed as a plusarg too, because the simulator's own seed cannot be
  // read back. Seed 1 and a run without the plusarg keep the stream the testbench always had.
  function automatic longint unsigned seed_offset();
    longint unsigned seed;
    if (!$value$plusargs("unit_seed=%d", seed)) return 0;
    return (seed - 1) * 64'h9E37_79B9_7F4A_7C15;
  endfunction

  // Step a xorshift64 state and return its new value
  // Testbenches keep their own state, so their streams are the same in every simulator.
  function automatic longint unsigned xorshift64(inout longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

endpackage
