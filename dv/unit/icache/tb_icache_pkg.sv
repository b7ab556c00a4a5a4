// Instruction cache testbench memory model

package tb_icache_pkg;

  import mnu_pkg::*;

  localparam int unsigned LineW = PaW - 6;
  localparam int unsigned BeatAddrW = PaW - 4;

  // Scramble a 64-bit value
  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] x;
    x = value + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // Give one 16-byte beat of memory at a memory version
  function automatic logic [AxiDataW-1:0] beat_data(logic [BeatAddrW-1:0] beat, int unsigned version);
    logic [63:0] seed;
    seed = 64'(beat) ^ (64'(version) << 52);
    return {mix64(seed ^ 64'h1111), mix64(seed ^ 64'h2222)};
  endfunction

  // Give the 32 bytes of a window
  function automatic logic [WindowBits-1:0] window_data(logic [PaW-1:5] window, int unsigned version);
    return {beat_data({window, 1'b1}, version), beat_data({window, 1'b0}, version)};
  endfunction

  // Decide whether a half line answers with an error
  function automatic bit half_error(logic [LineW-1:0] line, bit half, int unsigned percent);
    logic [63:0] hash;
    hash = mix64({line, 13'h0, half} ^ 64'h5eed_0f_e440);
    return (hash % 100) < 64'(percent);
  endfunction

endpackage
