// Cover points of the ITLB

// The checks read the ITLB's own entry and walk arrays by upward names.
module cover_itlb
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  localparam int unsigned Entries = MnuDefaultCfg.itlb_entries;
  localparam int unsigned Walks = MnuDefaultCfg.walks;

  logic foreign_walk;
  logic other_asid_walk;
  logic shared_ppn;
  logic [2:0] perm_fault;
  logic [2:0] walk_page_fault;
  logic [2:0] walk_access_fault;

  // Misses beside a walk of the same page that they must not join
  always_comb begin
    foreign_walk = 1'b0;
    other_asid_walk = 1'b0;
    for (int p = 0; p < FetchPorts; p++) begin
      for (int s = 0; s < Walks; s++) begin
        if (mnu_itlb.want_walk[p] && mnu_itlb.walk_valid_q[s]
            && mnu_itlb.walk_q[s].vpn == mnu_itlb.vpn[p]) begin
          foreign_walk |= mnu_itlb.walk_q[s].thread != mnu_itlb.thread[p] || mnu_itlb.stop_now[s];
          other_asid_walk |= mnu_itlb.walk_q[s].thread == mnu_itlb.thread[p]
              && mnu_itlb.walk_q[s].satp != mnu_itlb.satp[p];
        end
      end
    end
  end

  // Hit while another ASID's entry maps the same physical page
  always_comb begin
    shared_ppn = 1'b0;
    for (int p = 0; p < FetchPorts; p++) begin
      for (int e = 0; e < Entries; e++) begin
        if (mnu_itlb.live[p] && mnu_itlb.translate[p] && mnu_itlb.hit[p] && !mnu_itlb.perm_fault[p]
            && mnu_itlb.valid_q[e] && !mnu_itlb.entry_q[e].global_page
            && mnu_itlb.entry_q[e].ppn == mnu_itlb.hit_entry[p].ppn
            && mnu_itlb.entry_q[e].asid != mnu_itlb.hit_entry[p].asid) begin
          shared_ppn = 1'b1;
        end
      end
    end
  end

  // Faults by page size, 512 GB leaves counted as the 1 GB page they are kept as
  // A faulting walk carries the level of the entry that failed, as the testbench's
  // walker reports it.
  always_comb begin
    perm_fault = '0;
    walk_page_fault = '0;
    walk_access_fault = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      if (mnu_itlb.live[p] && mnu_itlb.translate[p] && mnu_itlb.canonical[p] && !mnu_itlb.record_hit[p]
          && mnu_itlb.hit[p] && mnu_itlb.perm_fault[p]) begin
        perm_fault[mnu_itlb.hit_entry[p].level > 2'd2 ? 2'd2 : mnu_itlb.hit_entry[p].level] = 1'b1;
      end
    end
    if (mnu_itlb.ptw_resp_valid_i && mnu_itlb.ptw_resp_i.level <= 2'd2) begin
      walk_page_fault[mnu_itlb.ptw_resp_i.level] = mnu_itlb.ptw_resp_i.fault == FAULT_PAGE;
      walk_access_fault[mnu_itlb.ptw_resp_i.level] = mnu_itlb.ptw_resp_i.fault == FAULT_ACCESS;
    end
  end

  cover_R16_miss_beside_foreign_walk: cover property (@(posedge clk_i) disable iff (!rst_ni) foreign_walk);
  cover_S4_miss_beside_other_asid_walk: cover property (@(posedge clk_i) disable iff (!rst_ni) other_asid_walk);
  cover_two_asids_same_ppn: cover property (@(posedge clk_i) disable iff (!rst_ni) shared_ppn);
  cover_both_walks_busy: cover property (@(posedge clk_i) disable iff (!rst_ni) &mnu_itlb.walk_valid_q);

  // sfence.vma kinds
  cover_sfence_addr: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_itlb.sfence_i.valid && mnu_itlb.sfence_i.addr_valid && !mnu_itlb.sfence_i.asid_valid);
  cover_sfence_asid: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_itlb.sfence_i.valid && !mnu_itlb.sfence_i.addr_valid && mnu_itlb.sfence_i.asid_valid);
  cover_sfence_addr_asid: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_itlb.sfence_i.valid && mnu_itlb.sfence_i.addr_valid && mnu_itlb.sfence_i.asid_valid);
  cover_sfence_all: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_itlb.sfence_i.valid && !mnu_itlb.sfence_i.addr_valid && !mnu_itlb.sfence_i.asid_valid);

  // Page size against fault kind
  cover_walk_page_fault_4k: cover property (@(posedge clk_i) disable iff (!rst_ni) walk_page_fault[0]);
  cover_walk_page_fault_2m: cover property (@(posedge clk_i) disable iff (!rst_ni) walk_page_fault[1]);
  cover_walk_page_fault_1g: cover property (@(posedge clk_i) disable iff (!rst_ni) walk_page_fault[2]);
  cover_walk_access_fault_4k: cover property (@(posedge clk_i) disable iff (!rst_ni) walk_access_fault[0]);
  cover_walk_access_fault_2m: cover property (@(posedge clk_i) disable iff (!rst_ni) walk_access_fault[1]);
  cover_walk_access_fault_1g: cover property (@(posedge clk_i) disable iff (!rst_ni) walk_access_fault[2]);
  cover_perm_fault_4k: cover property (@(posedge clk_i) disable iff (!rst_ni) perm_fault[0]);
  cover_perm_fault_2m: cover property (@(posedge clk_i) disable iff (!rst_ni) perm_fault[1]);
  cover_perm_fault_1g: cover property (@(posedge clk_i) disable iff (!rst_ni) perm_fault[2]);

endmodule

bind mnu_itlb cover_itlb u_cover_itlb (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
