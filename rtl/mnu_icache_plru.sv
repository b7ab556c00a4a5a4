// Instruction cache tree pseudo-LRU state

module mnu_icache_plru
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  localparam int unsigned Sets = Cfg.cache_sets,
  localparam int unsigned SetW = $clog2(Cfg.cache_sets),
  localparam int unsigned WayW = $clog2(Cfg.cache_ways),
  localparam int unsigned TreeW = Cfg.cache_ways - 1
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic [FetchPorts-1:0]             touch_valid_i,
  input  logic [FetchPorts-1:0][SetW-1:0]   touch_set_i,
  input  logic [FetchPorts-1:0][WayW-1:0]   touch_way_i,
  input  logic [FetchPorts-1:0][SetW-1:0]   read_set_i,
  output logic [FetchPorts-1:0][TreeW-1:0]  tree_o
);

  // Point every node on the way's path away from it
  function automatic logic [TreeW-1:0] touch(logic [TreeW-1:0] tree, logic [WayW-1:0] way);
    logic [TreeW-1:0] result;
    int unsigned node;
    result = tree;
    node = 0;
    for (int level = 0; level < WayW; level++) begin
      logic right;
      right = way[WayW-1-level];
      result[node] = !right;
      node = 2 * node + 1 + 32'(right);
    end
    return result;
  endfunction

  // Touches are registered as they arrive and applied to the trees one cycle later, so the F1
  // hit and victim choice end at these flops instead of every set's tree. The trees read and
  // stored are those with last cycle's touches applied.
  logic [FetchPorts-1:0] touch_valid_q;
  logic [FetchPorts-1:0][SetW-1:0] touch_set_q;
  logic [FetchPorts-1:0][WayW-1:0] touch_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_q <= '0;
      touch_set_q <= '0;
      touch_way_q <= '0;
    end else begin
      touch_valid_q <= touch_valid_i;
      touch_set_q <= touch_set_i;
      touch_way_q <= touch_way_i;
    end
  end

  logic [Sets-1:0][TreeW-1:0] tree_q;
  logic [Sets-1:0][TreeW-1:0] tree_d;

  // Apply port 0, then port 1
  always_comb begin
    tree_d = tree_q;
    for (int p = 0; p < FetchPorts; p++) begin
      if (touch_valid_q[p]) begin
        tree_d[touch_set_q[p]] = touch(tree_d[touch_set_q[p]], touch_way_q[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_q <= '0;
    end else begin
      tree_q <= tree_d;
    end
  end

  // Read each port's tree from the registers and apply last cycle's touches after the read. A
  // compare of the registered sets replaces the decode of the touched sets in front of the read.
  for (genvar p = 0; p < FetchPorts; p++) begin : g_read
    always_comb begin
      tree_o[p] = tree_q[read_set_i[p]];
      for (int t = 0; t < FetchPorts; t++) begin
        if (touch_valid_q[t] && touch_set_q[t] == read_set_i[p]) begin
          tree_o[p] = touch(tree_o[p], touch_way_q[t]);
        end
      end
    end
  end

endmodule
