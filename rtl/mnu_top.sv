// Minuet-IFU top level

module mnu_top
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Back-end slot port
  output be_slot_t [Lanes-1:0]                be_slot_o,
  input  logic [Threads-1:0]                  be_ready_i,
  input  logic [Threads-1:0][IcountW-1:0]     be_icount_i,

  // Redirects and retirements
  input  redirect_t                           redirect_i,
  input  retire_t                             retire_i,

  // Translation sideband
  input  priv_e [Threads-1:0]                 priv_i,
  input  logic [Threads-1:0][SatpW-1:0]       satp_i,

  // AXI4 read master to the L2
  output logic                                axi_arvalid_o,
  input  logic                                axi_arready_i,
  output logic [AxiIdW-1:0]                   axi_arid_o,
  output logic [PaW-1:0]                      axi_araddr_o,
  output logic [7:0]                          axi_arlen_o,
  output logic [2:0]                          axi_arsize_o,
  output logic [1:0]                          axi_arburst_o,
  output logic [2:0]                          axi_arprot_o,
  input  logic                                axi_rvalid_i,
  output logic                                axi_rready_o,
  input  logic [AxiIdW-1:0]                   axi_rid_i,
  input  logic [AxiDataW-1:0]                 axi_rdata_i,
  input  logic [1:0]                          axi_rresp_i,
  input  logic                                axi_rlast_i,

  // L2 TLB port
  output logic                                ptw_req_valid_o,
  input  logic                                ptw_req_ready_i,
  output ptw_req_t                            ptw_req_o,
  input  logic                                ptw_resp_valid_i,
  input  ptw_resp_t                           ptw_resp_i,

  // Register port
  input  logic                                reg_valid_i,
  input  logic                                reg_write_i,
  input  logic [RegAddrW-1:0]                 reg_addr_i,
  input  logic [RegDataW-1:0]                 reg_wdata_i,
  output logic                                reg_ready_o,
  output logic                                reg_rvalid_o,
  output logic [RegDataW-1:0]                 reg_rdata_o
);

  // Check the build
  // Port widths come from the package, so the block is built only in its default configuration.
  if (Cfg != MnuDefaultCfg) begin : g_cfg_check
    $error("mnu_top: Cfg must equal mnu_pkg::MnuDefaultCfg");
  end

  // Thread control outputs
  squash_t [Threads-1:0] squash;
  logic fence_i;
  sfence_t sfence;
  logic [Threads-1:0] running;
  logic [Threads-1:0] enabled;
  logic [Threads-1:0] enabled_next;
  logic [Threads-1:0] squash_next;
  logic [Threads-1:0] restart_pred;
  logic [Threads-1:0] restart_fetch;
  logic [Threads-1:0][Threads-1:0] restart_older;
  logic [Threads-1:0][IcountSumW-1:0] icount;
  logic [Threads-1:0][WaitW-1:0] wait_count;
  logic [Threads-1:0][Threads-1:0] fetch_above;
  logic [Threads-1:0][Threads-1:0] fetch_plain_above;
  logic [Threads-1:0] wait_aged;
  logic [Threads-1:0] wait_urgent;
  pred_policy_e pred_policy;
  fetch_policy_e fetch_policy;

  // Prediction side
  logic [Threads-1:0] restart_pred_grant;
  logic [Threads-1:0] inflight;
  logic [Threads-1:0] in_p2;
  pred_req_t pred_req;
  pred_result_t pred_result;
  train_req_t train_req;
  logic train_grant;
  train_read_t train_read;
  logic [15:0] train_drops;
  logic [Threads-1:0][HistW-1:0] pred_history;
  logic [Threads-1:0][HistW-1:0] next_history;
  ras_ptr_t [Threads-1:0] live_top;
  logic [Threads-1:0] ras_top_valid;
  logic [Threads-1:0][VaW-1:0] ras_top_addr;
  ras_rewrite_t ras_rewrite;

  // FTQ
  squash_ckpt_t [Threads-1:0] squash_ckpt;
  logic [Threads-1:0][VaW-1:0] pred_start;
  logic [Threads-1:0][FtqIdxW-1:0] pred_index;
  logic [Threads-1:0] ftq_free;
  logic [Threads-1:0][VaW-1:0] next_start;
  logic [Threads-1:0] ftq_next_free;
  logic [Threads-1:0][FtqCountW-1:0] ftq_entries;
  logic [Threads-1:0][FtqParcelW-1:0] ftq_parcels;
  fetch_offer_t [Threads-1:0] fetch_offer;
  logic [Threads-1:0] restart_open;
  logic [Threads-1:0][1:0] fetch_issue;
  logic [Threads-1:0][1:0] fetch_advance;
  fetch_stall_t [Threads-1:0] fetch_lost;
  fetch_req_t [FetchPorts-1:0] fetch_pick;
  logic [Threads-1:0] fetch_lost_port;
  retire_info_t retire_info;
  ftq_rd_req_t [FtqRdPorts-1:0] ftq_rd_req;
  ftq_rd_resp_t [FtqRdPorts-1:0] ftq_rd_resp;
  ftq_extend_t [FetchPorts-1:0] ftq_extend;

  // Fetch side
  logic [Threads-1:0] restart_fetch_grant;
  fetch_req_t [FetchPorts-1:0] fetch_req;
  logic [Threads-1:0][EpochW-1:0] fetch_epoch;
  logic [Threads-1:0] fetch_waiting;
  logic [Threads-1:0] fault_stop;
  fill_slot_t fill_req;
  logic fill_grant;
  itlb_resp_t [FetchPorts-1:0] itlb_resp;
  logic [Threads-1:0] walk_wait;
  logic [Threads-1:0] fill_wait;
  fetch_resp_t [FetchPorts-1:0] fetch_resp;
  fetch_stall_t [FetchPorts-1:0] fetch_stall;
  logic [Threads-1:0][AlignFreeW-1:0] align_free;
  logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot;
  align_group_t [Threads-1:0] align_group;
  logic [Threads-1:0][TakeW-1:0] align_take;
  logic [Threads-1:0][HeldW-1:0] align_held;
  logic [Threads-1:0][HeldW-1:0] deliver_held;
  be_slot_t [Threads-1:0][Lanes-1:0] pd_slot;
  logic [Threads-1:0][TakeW-1:0] pd_take;
  pd_redirect_t [Threads-1:0] pd_redirect;

  // Observation points for the testbench monitor
  logic [Threads-1:0] obs_pred_eligible;
  logic [Threads-1:0] obs_fetchable;
  ckpt_t [Threads-1:0] obs_restore;

  mnu_thread_ctl #(
    .Cfg(Cfg)
  ) u_thread_ctl (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .redirect_i           (redirect_i),
    .pd_redirect_i        (pd_redirect),
    .reg_valid_i          (reg_valid_i),
    .reg_write_i          (reg_write_i),
    .reg_addr_i           (reg_addr_i),
    .reg_wdata_i          (reg_wdata_i),
    .reg_ready_o          (reg_ready_o),
    .reg_rvalid_o         (reg_rvalid_o),
    .reg_rdata_o          (reg_rdata_o),
    .be_icount_i          (be_icount_i),
    .align_held_i         (align_held),
    .deliver_held_i       (deliver_held),
    .fetch_waiting_i      (fetch_waiting),
    .fetch_issue_i        (fetch_issue),
    .fault_stop_i         (fault_stop),
    .fill_wait_i          (fill_wait),
    .walk_wait_i          (walk_wait),
    .train_drops_i        (train_drops),
    .restart_pred_grant_i (restart_pred_grant),
    .restart_fetch_grant_i(restart_fetch_grant),
    .squash_o             (squash),
    .fence_i_o            (fence_i),
    .sfence_o             (sfence),
    .running_o            (running),
    .enabled_o            (enabled),
    .enabled_next_o       (enabled_next),
    .squash_next_o        (squash_next),
    .restart_pred_o       (restart_pred),
    .restart_fetch_o      (restart_fetch),
    .restart_older_o      (restart_older),
    .icount_o             (icount),
    .wait_count_o         (wait_count),
    .wait_aged_o          (wait_aged),
    .wait_urgent_o        (wait_urgent),
    .fetch_above_o        (fetch_above),
    .fetch_plain_above_o  (fetch_plain_above),
    .pred_policy_o        (pred_policy),
    .fetch_policy_o       (fetch_policy)
  );

  mnu_pred_sel #(
    .Cfg(Cfg)
  ) u_pred_sel (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .policy_i             (pred_policy),
    .running_i            (running),
    .enabled_next_i       (enabled_next),
    .squash_next_i        (squash_next),
    .in_p2_i              (in_p2),
    .inflight_i           (inflight),
    .ftq_free_i           (ftq_free),
    .ftq_next_free_i      (ftq_next_free),
    .ftq_entries_i        (ftq_entries),
    .ftq_parcels_i        (ftq_parcels),
    .icount_i             (icount),
    .squash_i             (squash),
    .restart_pred_i       (restart_pred),
    .restart_older_i      (restart_older),
    .pred_start_i         (pred_start),
    .pred_index_i         (pred_index),
    .pred_history_i       (pred_history),
    .next_start_i         (next_start),
    .next_history_i       (next_history),
    .train_req_i          (train_req),
    .train_grant_o        (train_grant),
    .restart_pred_grant_o (restart_pred_grant),
    .pred_req_o           (pred_req),
    .obs_eligible_o       (obs_pred_eligible)
  );

  mnu_stream_pred #(
    .Cfg(Cfg)
  ) u_stream_pred (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (pred_req),
    .squash_i       (squash),
    .ras_top_valid_i(ras_top_valid),
    .ras_top_addr_i (ras_top_addr),
    .inflight_o     (inflight),
    .in_p2_o        (in_p2),
    .result_o       (pred_result),
    .train_read_o   (train_read)
  );

  mnu_path_ras #(
    .Cfg(Cfg)
  ) u_path_ras (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .squash_i       (squash),
    .squash_ckpt_i  (squash_ckpt),
    .result_i       (pred_result),
    .retire_i       (retire_info),
    .pred_history_o (pred_history),
    .next_history_o (next_history),
    .live_top_o     (live_top),
    .ras_top_valid_o(ras_top_valid),
    .ras_top_addr_o (ras_top_addr),
    .rewrite_o      (ras_rewrite),
    .obs_restore_o  (obs_restore)
  );

  mnu_pred_train #(
    .Cfg(Cfg)
  ) u_pred_train (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .retire_i    (retire_info),
    .train_req_o (train_req),
    .train_grant_i(train_grant),
    .train_read_i(train_read),
    .drops_o     (train_drops)
  );

  mnu_ftq #(
    .Cfg(Cfg)
  ) u_ftq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .squash_i     (squash),
    .squash_ckpt_o(squash_ckpt),
    .result_i     (pred_result),
    .live_top_i   (live_top),
    .rewrite_i    (ras_rewrite),
    .pred_start_o (pred_start),
    .pred_index_o (pred_index),
    .free_o       (ftq_free),
    .next_start_o (next_start),
    .next_free_o  (ftq_next_free),
    .entries_o    (ftq_entries),
    .parcels_o    (ftq_parcels),
    .offer_o      (fetch_offer),
    .restart_open_o(restart_open),
    .issue_i      (fetch_advance),
    .stall_i      (fetch_stall),
    .lost_i       (fetch_lost),
    .pick_i       (fetch_pick),
    .lost_port_i  (fetch_lost_port),
    .extend_i     (ftq_extend),
    .rd_req_i     (ftq_rd_req),
    .rd_resp_o    (ftq_rd_resp),
    .retire_i     (retire_i),
    .retire_info_o(retire_info)
  );

  mnu_fetch_sel #(
    .Cfg(Cfg)
  ) u_fetch_sel (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .policy_i             (fetch_policy),
    .running_i            (running),
    .enabled_i            (enabled),
    .enabled_next_i       (enabled_next),
    .be_ready_i           (be_ready_i),
    .icount_i             (icount),
    .wait_count_i         (wait_count),
    .fetch_above_i        (fetch_above),
    .fetch_plain_above_i  (fetch_plain_above),
    .wait_aged_i          (wait_aged),
    .wait_urgent_i        (wait_urgent),
    .restart_fetch_i      (restart_fetch),
    .restart_older_i      (restart_older),
    .restart_fetch_grant_o(restart_fetch_grant),
    .offer_i              (fetch_offer),
    .restart_open_i       (restart_open),
    .advance_o            (fetch_advance),
    .lost_o               (fetch_lost),
    .pick_o               (fetch_pick),
    .lost_port_o          (fetch_lost_port),
    .issue_o              (fetch_issue),
    .squash_i             (squash),
    .squash_next_i        (squash_next),
    .stall_i              (fetch_stall),
    .fill_wait_i          (fill_wait),
    .walk_wait_i          (walk_wait),
    .align_free_i         (align_free),
    .align_free_hot_i     (align_free_hot),
    .fill_req_i           (fill_req),
    .fill_grant_o         (fill_grant),
    .req_o                (fetch_req),
    .epoch_o              (fetch_epoch),
    .fetch_waiting_o      (fetch_waiting),
    .fault_stop_o         (fault_stop),
    .obs_fetchable_o      (obs_fetchable)
  );

  mnu_itlb #(
    .Cfg(Cfg)
  ) u_itlb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_i           (fetch_req),
    .epoch_i         (fetch_epoch),
    .priv_i          (priv_i),
    .satp_i          (satp_i),
    .resp_o          (itlb_resp),
    .stall_i         (fetch_stall),
    .squash_i        (squash),
    .sfence_i        (sfence),
    .ptw_req_valid_o (ptw_req_valid_o),
    .ptw_req_ready_i (ptw_req_ready_i),
    .ptw_req_o       (ptw_req_o),
    .ptw_resp_valid_i(ptw_resp_valid_i),
    .ptw_resp_i      (ptw_resp_i),
    .walk_wait_o     (walk_wait)
  );

  mnu_icache #(
    .Cfg(Cfg)
  ) u_icache (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (fetch_req),
    .epoch_i       (fetch_epoch),
    .squash_i      (squash),
    .itlb_i        (itlb_resp),
    .fill_req_o    (fill_req),
    .fill_grant_i  (fill_grant),
    .fence_i_i     (fence_i),
    .resp_o        (fetch_resp),
    .stall_o       (fetch_stall),
    .fill_wait_o   (fill_wait),
    .axi_arvalid_o (axi_arvalid_o),
    .axi_arready_i (axi_arready_i),
    .axi_arid_o    (axi_arid_o),
    .axi_araddr_o  (axi_araddr_o),
    .axi_arlen_o   (axi_arlen_o),
    .axi_arsize_o  (axi_arsize_o),
    .axi_arburst_o (axi_arburst_o),
    .axi_arprot_o  (axi_arprot_o),
    .axi_rvalid_i  (axi_rvalid_i),
    .axi_rready_o  (axi_rready_o),
    .axi_rid_i     (axi_rid_i),
    .axi_rdata_i   (axi_rdata_i),
    .axi_rresp_i   (axi_rresp_i),
    .axi_rlast_i   (axi_rlast_i)
  );

  mnu_align #(
    .Cfg(Cfg)
  ) u_align (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .resp_i    (fetch_resp),
    .epoch_i   (fetch_epoch),
    .squash_i  (squash),
    .result_i  (pred_result),
    .rd_req_o  (ftq_rd_req),
    .rd_resp_i (ftq_rd_resp),
    .free_o    (align_free),
    .free_hot_o(align_free_hot),
    .extend_o  (ftq_extend),
    .group_o   (align_group),
    .take_i    (align_take),
    .held_o    (align_held),
    .pd_redirect_o(pd_redirect)
  );

  // Accept each thread's prefix ahead of the thread choice
  for (genvar t = 0; t < Threads; t++) begin : g_predecode
    mnu_pd_check #(
      .Cfg(Cfg)
    ) u_pd_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .group_i   (align_group[t]),
      .slot_o    (pd_slot[t]),
      .take_o    (pd_take[t])
    );
  end

  mnu_deliver #(
    .Cfg(Cfg)
  ) u_deliver (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .group_i        (align_group),
    .take_o         (align_take),
    .pd_slot_i      (pd_slot),
    .pd_take_i      (pd_take),
    .squash_i       (squash),
    .be_ready_i     (be_ready_i),
    .wait_aged_i    (wait_aged),
    .be_slot_o      (be_slot_o),
    .held_o         (deliver_held)
  );

endmodule
