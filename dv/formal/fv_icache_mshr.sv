// Miss register proof harness

module fv_icache_mshr
  import mnu_pkg::*;
#(
  parameter int unsigned MshrCount = 4,
  parameter int unsigned CacheSets = 64,
  parameter int unsigned CacheWays = 2
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  fetch_req_t [FetchPorts-1:0]  req_i,
  input  logic [Threads-1:0][EpochW-1:0] epoch_i,
  input  squash_t [Threads-1:0]        squash_i,
  input  itlb_resp_t [FetchPorts-1:0]  itlb_i,
  input  logic                         fill_grant_i,
  input  logic                         fence_i_i,
  input  logic                         axi_arready_i,
  input  logic                         axi_rvalid_i,
  input  logic [AxiIdW-1:0]            axi_rid_i,
  input  logic [AxiDataW-1:0]          axi_rdata_i,
  input  logic [1:0]                   axi_rresp_i,
  input  logic                         axi_rlast_i
);

  // Shrink the miss file and the ways
  function automatic mnu_cfg_t small_cfg();
    mnu_cfg_t cfg;
    cfg = MnuDefaultCfg;
    cfg.mshrs = MshrCount;
    cfg.cache_sets = CacheSets;
    cfg.cache_ways = CacheWays;
    return cfg;
  endfunction

  localparam mnu_cfg_t Cfg = small_cfg();
  localparam int unsigned SetW = $clog2(CacheSets);

  fill_slot_t fill_req;
  fetch_stall_t [FetchPorts-1:0] stall;
  logic started_q = 1'b0;

  // Start every trace in reset
  // The flop's initial value marks the first cycle, which only the proof reads.
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  mnu_icache #(
    .Cfg(Cfg)
  ) u_icache (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .epoch_i      (epoch_i),
    .squash_i     (squash_i),
    .itlb_i       (itlb_i),
    .fill_req_o   (fill_req),
    .fill_grant_i (fill_grant_i),
    .fence_i_i    (fence_i_i),
    .resp_o       (),
    .stall_o      (stall),
    .fill_wait_o  (),
    .axi_arvalid_o(),
    .axi_arready_i(axi_arready_i),
    .axi_arid_o   (),
    .axi_araddr_o (),
    .axi_arlen_o  (),
    .axi_arsize_o (),
    .axi_arburst_o(),
    .axi_arprot_o (),
    .axi_rvalid_i (axi_rvalid_i),
    .axi_rready_o (),
    .axi_rid_i    (axi_rid_i),
    .axi_rdata_i  (axi_rdata_i),
    .axi_rresp_i  (axi_rresp_i),
    .axi_rlast_i  (axi_rlast_i)
  );

  // Reach joins and allocations
  c_two_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_icache.mshr_valid[0] && u_icache.mshr_valid[1]
      && u_icache.mshr_line[0][SetW-1:0] == u_icache.mshr_line[1][SetW-1:0]);

  c_join :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_icache.join_found[0] && stall[0].valid && stall[0].kind == STALL_MISS);

  c_same_line_both_ports :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_icache.alloc[0] && stall[1].valid && stall[1].kind == STALL_MISS
      && u_icache.line[1] == u_icache.line[0]);

  c_refetch_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_icache.mshr_valid[0] && u_icache.mshr_dropped[0] && |u_icache.waiters[0]);

endmodule
