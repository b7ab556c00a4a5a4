// RAM wrapper stub for proofs

// The read data is left undriven, so the proof flow makes it a free value in
// every cycle and the proof holds for any RAM contents.
module mnu_ram_sp #(
  parameter int unsigned Depth = 32,
  parameter int unsigned FieldWidth = 8,
  parameter int unsigned Fields = 1,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  // verilator lint_off UNUSEDSIGNAL
  input  logic                              clk_i,
  input  logic                              req_i,
  input  logic [Fields-1:0]                 we_i,
  input  logic [AddrW-1:0]                  addr_i,
  input  logic [Fields-1:0][FieldWidth-1:0] wdata_i,
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  output logic [Fields-1:0][FieldWidth-1:0] rdata_o
  // verilator lint_on UNDRIVEN
);
endmodule
