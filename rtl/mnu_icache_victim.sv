// Instruction cache victim choice

module mnu_icache_victim
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  localparam int unsigned Ways = Cfg.cache_ways,
  localparam int unsigned WayW = $clog2(Cfg.cache_ways),
  localparam int unsigned TreeW = Cfg.cache_ways - 1
) (
  input  logic [TreeW-1:0] tree_i,
  input  logic [Ways-1:0]  avail_i,
  output logic             found_o,
  output logic [WayW-1:0]  way_o
);

  // Follow the tree, turning away from a subtree with no free way
  always_comb begin
    int unsigned node;
    logic [WayW-1:0] way;
    node = 0;
    way = '0;
    for (int level = 0; level < WayW; level++) begin
      logic left_free;
      logic right_free;
      logic right;
      left_free = 1'b0;
      right_free = 1'b0;
      for (int w = 0; w < Ways; w++) begin
        if ((w >> (WayW - level)) == (int'(way) >> (WayW - level))) begin
          if (((w >> (WayW - 1 - level)) & 1) == 0) begin
            left_free |= avail_i[w];
          end else begin
            right_free |= avail_i[w];
          end
        end
      end
      right = tree_i[node] ? right_free : !left_free;
      way[WayW-1-level] = right;
      node = 2 * node + 1 + 32'(right);
    end
    found_o = |avail_i;
    way_o = way;
  end

endmodule
