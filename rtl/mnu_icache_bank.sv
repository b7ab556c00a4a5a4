// Instruction cache bank: tags and data of one half line per set group

module mnu_icache_bank
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type req_t = fetch_req_t,
  parameter int unsigned Bank = 0,
  localparam int unsigned Ways = Cfg.cache_ways,
  localparam int unsigned WayW = $clog2(Cfg.cache_ways),
  localparam int unsigned RowW = $clog2(Cfg.cache_sets) - 1
) (
  input  logic                                clk_i,

  // F0 requests
  input  req_t [FetchPorts-1:0]               req_i,

  // Fill write granted to this cycle
  input  logic                                fill_write_i,
  input  logic [BankW-1:0]                    fill_bank_i,
  input  logic [WayW-1:0]                     fill_way_i,
  input  logic [RowW-1:0]                     fill_row_i,
  input  logic [WindowBits-1:0]               fill_data_i,
  input  logic [PpnW-1:0]                     fill_tag_i,

  // F1 read data of all ways
  output logic [Ways-1:0][WindowBits-1:0]     data_o,
  output logic [Ways-1:0][PpnW-1:0]           tag_o
);

  localparam int unsigned Rows = Cfg.cache_sets / 2;
  localparam int unsigned RowLsb = $clog2(LineBytes) + 1;
  localparam int unsigned RowMsb = RowLsb + RowW - 1;

  logic fill_here;
  logic [FetchPorts-1:0] port_here;
  logic ram_req;
  logic [Ways-1:0] ram_we;
  logic [RowW-1:0] ram_addr;
  logic [Ways-1:0][WindowBits-1:0] data_wdata;
  logic [Ways-1:0][PpnW-1:0] tag_wdata;

  assign fill_here = fill_write_i && fill_bank_i == BankW'(Bank);
  for (genvar p = 0; p < FetchPorts; p++) begin : g_port
    assign port_here[p] = req_i[p].valid && window_bank(req_i[p].window) == BankW'(Bank);
  end

  // Give the bank to the fill write, else to the fetch that uses it
  always_comb begin
    ram_req = fill_here || |port_here;
    ram_we = '0;
    ram_addr = '0;
    if (fill_here) begin
      ram_we[fill_way_i] = 1'b1;
      ram_addr = fill_row_i;
    end else begin
      for (int p = FetchPorts - 1; p >= 0; p--) begin
        if (port_here[p]) begin
          ram_addr = req_i[p].window[RowMsb:RowLsb];
        end
      end
    end
  end

  // Offer the fill to every way, the write enable picks one
  for (genvar w = 0; w < Ways; w++) begin : g_wdata
    assign data_wdata[w] = fill_data_i;
    assign tag_wdata[w] = fill_tag_i;
  end

  mnu_ram_sp #(
    .Depth     (Rows),
    .FieldWidth(WindowBits),
    .Fields    (Ways)
  ) u_data (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(data_wdata),
    .rdata_o(data_o)
  );

  mnu_ram_sp #(
    .Depth     (Rows),
    .FieldWidth(PpnW),
    .Fields    (Ways)
  ) u_tag (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(tag_wdata),
    .rdata_o(tag_o)
  );

`ifndef SYNTHESIS
  a_one_user :
  assert property (@(posedge clk_i) $countones({fill_here, port_here}) <= 1);
`endif

endmodule
