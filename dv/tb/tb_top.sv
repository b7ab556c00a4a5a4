// Top-level testbench wrapper

// Observation nets inside mnu_top, overridable with +define+
`ifndef MNU_OBS_PRED_ELIGIBLE
`define MNU_OBS_PRED_ELIGIBLE u_dut.obs_pred_eligible
`endif
`ifndef MNU_OBS_PRED_REQ
`define MNU_OBS_PRED_REQ u_dut.pred_req
`endif
`ifndef MNU_OBS_PRED_RESULT
`define MNU_OBS_PRED_RESULT u_dut.pred_result
`endif
`ifndef MNU_OBS_LIVE_TOP
`define MNU_OBS_LIVE_TOP u_dut.live_top
`endif
`ifndef MNU_OBS_RESTORE
`define MNU_OBS_RESTORE u_dut.obs_restore
`endif
`ifndef MNU_OBS_SQUASH
`define MNU_OBS_SQUASH u_dut.squash
`endif
`ifndef MNU_OBS_FETCHABLE
`define MNU_OBS_FETCHABLE u_dut.obs_fetchable
`endif
`ifndef MNU_OBS_FETCH_REQ
`define MNU_OBS_FETCH_REQ u_dut.fetch_req
`endif

// Inputs of the selection policies
`ifndef MNU_OBS_ICOUNT
`define MNU_OBS_ICOUNT u_dut.icount
`endif
`ifndef MNU_OBS_TRAIN_REQ
`define MNU_OBS_TRAIN_REQ u_dut.train_req
`endif
`ifndef MNU_OBS_FETCH_OFFER
`define MNU_OBS_FETCH_OFFER u_dut.fetch_offer
`endif
`ifndef MNU_OBS_FETCH_ISSUE
`define MNU_OBS_FETCH_ISSUE u_dut.fetch_issue
`endif
`ifndef MNU_OBS_ALIGN_FREE
`define MNU_OBS_ALIGN_FREE u_dut.align_free
`endif
`ifndef MNU_OBS_FAULT_STOP
`define MNU_OBS_FAULT_STOP u_dut.fault_stop
`endif
`ifndef MNU_OBS_FILL_WAIT
`define MNU_OBS_FILL_WAIT u_dut.fill_wait
`endif
`ifndef MNU_OBS_WALK_WAIT
`define MNU_OBS_WALK_WAIT u_dut.walk_wait
`endif
`ifndef MNU_OBS_FILL_REQ
`define MNU_OBS_FILL_REQ u_dut.fill_req
`endif
`ifndef MNU_OBS_FILL_GRANT
`define MNU_OBS_FILL_GRANT u_dut.fill_grant
`endif
`ifndef MNU_OBS_FETCH_STALL
`define MNU_OBS_FETCH_STALL u_dut.fetch_stall
`endif
`ifndef MNU_OBS_FTQ_EXTEND
`define MNU_OBS_FTQ_EXTEND u_dut.ftq_extend
`endif

module tb_top
  import mnu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Back-end slots, one field per port
  output logic [Lanes-1:0]                   slot_valid_o,
  output logic [Lanes-1:0][InstW-1:0]        slot_instr_o,
  output logic [Lanes-1:0]                   slot_compressed_o,
  output logic [Lanes-1:0][VaW-1:0]          slot_pc_o,
  output logic [Lanes-1:0][TidW-1:0]         slot_thread_o,
  output logic [Lanes-1:0][FtqIdxW-1:0]      slot_ftq_index_o,
  output logic [Lanes-1:0]                   slot_pred_taken_o,
  output logic [Lanes-1:0][1:0]              slot_fault_o,
  output logic [Lanes-1:0]                   slot_fault_upper_o,
  input  logic [Threads-1:0]                 be_ready_i,
  input  logic [Threads-1:0][IcountW-1:0]    be_icount_i,

  // Redirect
  input  logic                               redirect_valid_i,
  input  logic [TidW-1:0]                    redirect_thread_i,
  input  logic [FtqIdxW-1:0]                 redirect_ftq_index_i,
  input  logic [VaW-1:0]                     redirect_target_i,
  input  logic [2:0]                         redirect_cause_i,
  input  logic [2:0]                         redirect_end_type_i,
  input  logic [LenW-1:0]                    redirect_length_i,
  input  logic                               redirect_sfence_addr_valid_i,
  input  logic [VaW-1:0]                     redirect_sfence_addr_i,
  input  logic                               redirect_sfence_asid_valid_i,
  input  logic [AsidW-1:0]                   redirect_sfence_asid_i,

  // Retirement
  input  logic                               retire_valid_i,
  input  logic [TidW-1:0]                    retire_thread_i,
  input  logic [FtqIdxW-1:0]                 retire_ftq_index_i,
  input  logic [LenW-1:0]                    retire_length_i,
  input  logic [VaW-1:0]                     retire_target_i,
  input  logic [2:0]                         retire_end_type_i,

  // Translation sideband
  input  logic [Threads-1:0][1:0]            priv_i,
  input  logic [Threads-1:0][SatpW-1:0]      satp_i,

  // AXI4 read channel
  output logic                               axi_arvalid_o,
  input  logic                               axi_arready_i,
  output logic [AxiIdW-1:0]                  axi_arid_o,
  output logic [PaW-1:0]                     axi_araddr_o,
  output logic [7:0]                         axi_arlen_o,
  output logic [2:0]                         axi_arsize_o,
  output logic [1:0]                         axi_arburst_o,
  output logic [2:0]                         axi_arprot_o,
  input  logic                               axi_rvalid_i,
  output logic                               axi_rready_o,
  input  logic [AxiIdW-1:0]                  axi_rid_i,
  input  logic [AxiDataW-1:0]                axi_rdata_i,
  input  logic [1:0]                         axi_rresp_i,
  input  logic                               axi_rlast_i,

  // L2 TLB
  output logic                               ptw_req_valid_o,
  input  logic                               ptw_req_ready_i,
  output logic [WalkIdW-1:0]                 ptw_req_id_o,
  output logic [TidW-1:0]                    ptw_req_thread_o,
  output logic [VpnW-1:0]                    ptw_req_vpn_o,
  output logic [SatpW-1:0]                   ptw_req_satp_o,
  input  logic                               ptw_resp_valid_i,
  input  logic [WalkIdW-1:0]                 ptw_resp_id_i,
  input  logic [1:0]                         ptw_resp_fault_i,
  input  logic [PpnW-1:0]                    ptw_resp_ppn_i,
  input  logic [1:0]                         ptw_resp_level_i,
  input  logic [7:0]                         ptw_resp_flags_i,

  // Register port
  input  logic                               reg_valid_i,
  input  logic                               reg_write_i,
  input  logic [RegAddrW-1:0]                reg_addr_i,
  input  logic [RegDataW-1:0]                reg_wdata_i,
  output logic                               reg_ready_o,
  output logic                               reg_rvalid_o,
  output logic [RegDataW-1:0]                reg_rdata_o,

  // Observation of the predictor
  output logic [Threads-1:0]                 obs_pred_eligible_o,
  output logic [1:0]                         obs_pred_kind_o,
  output logic                               obs_pred_restart_o,
  output logic [TidW-1:0]                    obs_pred_thread_o,
  output logic [FtqIdxW-1:0]                 obs_pred_index_o,
  output logic [VaW-1:0]                     obs_pred_start_o,
  output logic [HistW-1:0]                   obs_pred_history_o,
  output logic                               obs_pred_train_forced_o,
  output logic [VaW-1:0]                     obs_train_start_o,
  output logic [HistW-1:0]                   obs_train_history_o,
  output logic                               obs_train_l1_write_o,
  output logic                               obs_train_l2_write_o,
  output logic                               obs_result_valid_o,
  output logic                               obs_result_restart_o,
  output logic [TidW-1:0]                    obs_result_thread_o,
  output logic [FtqIdxW-1:0]                 obs_result_index_o,
  output logic [VaW-1:0]                     obs_result_start_o,
  output logic [HistW-1:0]                   obs_result_history_o,
  output logic [LenW-1:0]                    obs_result_length_o,
  output logic [VaW-1:0]                     obs_result_target_o,
  output logic [2:0]                         obs_result_end_type_o,
  output logic [Threads-1:0][RasIdxW:0]      obs_live_top_o,
  output logic [Threads-1:0][HistW-1:0]      obs_restore_history_o,
  output logic [Threads-1:0][RasIdxW:0]      obs_restore_top_o,

  // Observation of squashes and fetch
  output logic [Threads-1:0]                 obs_squash_valid_o,
  output logic [Threads-1:0]                 obs_squash_backend_o,
  output logic [Threads-1:0]                 obs_squash_flush_o,
  output logic [Threads-1:0]                 obs_squash_stop_o,
  output logic [Threads-1:0][FtqIdxW-1:0]    obs_squash_index_o,
  output logic [Threads-1:0][LenW-1:0]       obs_squash_length_o,
  output logic [Threads-1:0][2:0]            obs_squash_end_type_o,
  output logic [Threads-1:0][VaW-1:0]        obs_squash_target_o,
  output logic [Threads-1:0]                 obs_fetchable_o,
  output logic [FetchPorts-1:0]              obs_fetch_valid_o,
  output logic [FetchPorts-1:0][TidW-1:0]    obs_fetch_thread_o,
  output logic [FetchPorts-1:0][FtqIdxW-1:0] obs_fetch_index_o,
  output logic [FetchPorts-1:0][VaW-6:0]     obs_fetch_window_o,
  output logic [FetchPorts-1:0]              obs_fetch_restart_o,
  output logic [FetchPorts-1:0]              obs_fetch_speculative_o,

  // Observation of the selection policies' inputs
  output logic [Threads-1:0][IcountSumW-1:0] obs_icount_o,
  output logic                               obs_train_valid_o,
  output logic                               obs_train_write_o,
  output logic                               obs_train_offer_forced_o,
  output logic [Threads-1:0]                 obs_offer_first_valid_o,
  output logic [Threads-1:0][FtqIdxW-1:0]    obs_offer_first_index_o,
  output logic [Threads-1:0][VaW-6:0]        obs_offer_first_window_o,
  output logic [Threads-1:0]                 obs_offer_second_valid_o,
  output logic [Threads-1:0][FtqIdxW-1:0]    obs_offer_second_index_o,
  output logic [Threads-1:0][VaW-6:0]        obs_offer_second_window_o,
  output logic [Threads-1:0]                 obs_fetch_issued_o,
  output logic [Threads-1:0][2:0]            obs_align_free_o,
  output logic [Threads-1:0]                 obs_fault_stop_o,
  output logic [Threads-1:0]                 obs_fill_wait_o,
  output logic [Threads-1:0]                 obs_walk_wait_o,
  output logic                               obs_fill_req_valid_o,
  output logic [1:0]                         obs_fill_req_bank_o,
  output logic                               obs_fill_grant_o,
  output logic [FetchPorts-1:0]              obs_stall_valid_o,
  output logic [FetchPorts-1:0][TidW-1:0]    obs_stall_thread_o,
  output logic [Threads-1:0][1:0]            obs_fetch_issue_count_o,
  output logic [FetchPorts-1:0]              obs_extend_valid_o,
  output logic [FetchPorts-1:0][TidW-1:0]    obs_extend_thread_o,
  output logic [FetchPorts-1:0][FtqIdxW-1:0] obs_extend_index_o
);

  be_slot_t [Lanes-1:0] be_slot;
  redirect_t redirect;
  retire_t retire;
  priv_e [Threads-1:0] priv;
  ptw_req_t ptw_req;
  ptw_resp_t ptw_resp;

  // Inputs into the package structs
  always_comb begin
    redirect = '0;
    redirect.valid = redirect_valid_i;
    redirect.thread = redirect_thread_i;
    redirect.ftq_index = redirect_ftq_index_i;
    redirect.target = redirect_target_i;
    redirect.cause = cause_e'(redirect_cause_i);
    redirect.end_type = end_type_e'(redirect_end_type_i);
    redirect.length = redirect_length_i;
    redirect.sfence_addr_valid = redirect_sfence_addr_valid_i;
    redirect.sfence_addr = redirect_sfence_addr_i;
    redirect.sfence_asid_valid = redirect_sfence_asid_valid_i;
    redirect.sfence_asid = redirect_sfence_asid_i;
  end

  always_comb begin
    retire = '0;
    retire.valid = retire_valid_i;
    retire.thread = retire_thread_i;
    retire.ftq_index = retire_ftq_index_i;
    retire.length = retire_length_i;
    retire.target = retire_target_i;
    retire.end_type = end_type_e'(retire_end_type_i);
  end

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      priv[thread] = priv_e'(priv_i[thread]);
    end
  end

  always_comb begin
    ptw_resp = '0;
    ptw_resp.id = ptw_resp_id_i;
    ptw_resp.fault = fault_e'(ptw_resp_fault_i);
    ptw_resp.ppn = ptw_resp_ppn_i;
    ptw_resp.level = ptw_resp_level_i;
    ptw_resp.flags = ptw_resp_flags_i;
  end

  mnu_top u_dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .be_slot_o(be_slot),
    .be_ready_i(be_ready_i),
    .be_icount_i(be_icount_i),
    .redirect_i(redirect),
    .retire_i(retire),
    .priv_i(priv),
    .satp_i(satp_i),
    .axi_arvalid_o(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_arid_o(axi_arid_o),
    .axi_araddr_o(axi_araddr_o),
    .axi_arlen_o(axi_arlen_o),
    .axi_arsize_o(axi_arsize_o),
    .axi_arburst_o(axi_arburst_o),
    .axi_arprot_o(axi_arprot_o),
    .axi_rvalid_i(axi_rvalid_i),
    .axi_rready_o(axi_rready_o),
    .axi_rid_i(axi_rid_i),
    .axi_rdata_i(axi_rdata_i),
    .axi_rresp_i(axi_rresp_i),
    .axi_rlast_i(axi_rlast_i),
    .ptw_req_valid_o(ptw_req_valid_o),
    .ptw_req_ready_i(ptw_req_ready_i),
    .ptw_req_o(ptw_req),
    .ptw_resp_valid_i(ptw_resp_valid_i),
    .ptw_resp_i(ptw_resp),
    .reg_valid_i(reg_valid_i),
    .reg_write_i(reg_write_i),
    .reg_addr_i(reg_addr_i),
    .reg_wdata_i(reg_wdata_i),
    .reg_ready_o(reg_ready_o),
    .reg_rvalid_o(reg_rvalid_o),
    .reg_rdata_o(reg_rdata_o)
  );

  // Slots out by field
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      slot_valid_o[lane] = be_slot[lane].valid;
      slot_instr_o[lane] = be_slot[lane].instr;
      slot_compressed_o[lane] = be_slot[lane].compressed;
      slot_pc_o[lane] = be_slot[lane].pc;
      slot_thread_o[lane] = be_slot[lane].thread;
      slot_ftq_index_o[lane] = be_slot[lane].ftq_index;
      slot_pred_taken_o[lane] = be_slot[lane].pred_taken;
      slot_fault_o[lane] = be_slot[lane].fault;
      slot_fault_upper_o[lane] = be_slot[lane].fault_upper;
    end
  end

  assign ptw_req_id_o = ptw_req.id;
  assign ptw_req_thread_o = ptw_req.thread;
  assign ptw_req_vpn_o = ptw_req.vpn;
  assign ptw_req_satp_o = ptw_req.satp;

  // Observation nets read by hierarchical reference
  logic [Threads-1:0] obs_pred_eligible;
  pred_req_t pred_req;
  // The prediction metadata is not observed
  /* verilator lint_off UNUSEDSIGNAL */
  pred_result_t pred_result;
  /* verilator lint_on UNUSEDSIGNAL */
  ras_ptr_t [Threads-1:0] live_top;
  ckpt_t [Threads-1:0] obs_restore;
  squash_t [Threads-1:0] squash;
  logic [Threads-1:0] obs_fetchable;
  fetch_req_t [FetchPorts-1:0] fetch_req;

  assign obs_pred_eligible = `MNU_OBS_PRED_ELIGIBLE;
  assign pred_req = `MNU_OBS_PRED_REQ;
  assign pred_result = `MNU_OBS_PRED_RESULT;
  assign live_top = `MNU_OBS_LIVE_TOP;
  assign obs_restore = `MNU_OBS_RESTORE;
  assign squash = `MNU_OBS_SQUASH;
  assign obs_fetchable = `MNU_OBS_FETCHABLE;
  assign fetch_req = `MNU_OBS_FETCH_REQ;

  assign obs_pred_eligible_o = obs_pred_eligible;
  assign obs_pred_kind_o = pred_req.kind;
  assign obs_pred_restart_o = pred_req.restart;
  assign obs_pred_thread_o = pred_req.thread;
  assign obs_pred_index_o = pred_req.index;
  assign obs_pred_start_o = pred_req.start;
  assign obs_pred_history_o = pred_req.history;
  assign obs_pred_train_forced_o = pred_req.train.forced;
  assign obs_train_start_o = pred_req.train.start;
  assign obs_train_history_o = pred_req.train.history;
  assign obs_train_l1_write_o = pred_req.train.l1_write;
  assign obs_train_l2_write_o = pred_req.train.l2_write;
  assign obs_result_valid_o = pred_result.valid;
  assign obs_result_restart_o = pred_result.restart;
  assign obs_result_thread_o = pred_result.thread;
  assign obs_result_index_o = pred_result.index;
  assign obs_result_start_o = pred_result.start;
  assign obs_result_history_o = pred_result.history;
  assign obs_result_length_o = pred_result.length;
  assign obs_result_target_o = pred_result.target;
  assign obs_result_end_type_o = pred_result.end_type;
  assign obs_fetchable_o = obs_fetchable;

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      obs_live_top_o[thread] = live_top[thread];
      obs_restore_history_o[thread] = obs_restore[thread].history;
      obs_restore_top_o[thread] = obs_restore[thread].top;
      obs_squash_valid_o[thread] = squash[thread].valid;
      obs_squash_backend_o[thread] = squash[thread].backend;
      obs_squash_flush_o[thread] = squash[thread].flush;
      obs_squash_stop_o[thread] = squash[thread].stop;
      obs_squash_index_o[thread] = squash[thread].index;
      obs_squash_length_o[thread] = squash[thread].length;
      obs_squash_end_type_o[thread] = squash[thread].end_type;
      obs_squash_target_o[thread] = squash[thread].target;
    end
    for (int port = 0; port < FetchPorts; port++) begin
      obs_fetch_valid_o[port] = fetch_req[port].valid;
      obs_fetch_thread_o[port] = fetch_req[port].thread;
      obs_fetch_index_o[port] = fetch_req[port].index;
      obs_fetch_window_o[port] = fetch_req[port].window;
      obs_fetch_restart_o[port] = fetch_req[port].restart;
      obs_fetch_speculative_o[port] = fetch_req[port].speculative;
    end
  end

  // Selection policy inputs read by hierarchical reference
  /* verilator lint_off UNUSEDSIGNAL */
  train_req_t train_req;
  fetch_offer_t [Threads-1:0] fetch_offer;
  /* verilator lint_on UNUSEDSIGNAL */
  fill_slot_t fill_req;

  assign train_req = `MNU_OBS_TRAIN_REQ;
  assign fetch_offer = `MNU_OBS_FETCH_OFFER;
  assign fill_req = `MNU_OBS_FILL_REQ;

  assign obs_train_valid_o = train_req.valid;
  assign obs_train_write_o = train_req.write;
  assign obs_train_offer_forced_o = train_req.forced;
  assign obs_fault_stop_o = `MNU_OBS_FAULT_STOP;
  assign obs_fill_wait_o = `MNU_OBS_FILL_WAIT;
  assign obs_walk_wait_o = `MNU_OBS_WALK_WAIT;
  assign obs_fill_req_valid_o = fill_req.valid;
  assign obs_fill_req_bank_o = 2'(fill_req.bank);
  assign obs_fill_grant_o = `MNU_OBS_FILL_GRANT;

  // F1 stalls
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_stall_t [FetchPorts-1:0] fetch_stall;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_stall = `MNU_OBS_FETCH_STALL;

  always_comb begin
    for (int port = 0; port < FetchPorts; port++) begin
      obs_stall_valid_o[port] = fetch_stall[port].valid;
      obs_stall_thread_o[port] = fetch_stall[port].thread;
    end
  end

  // Unpack the FTQ extensions
  ftq_extend_t [FetchPorts-1:0] ftq_extend;

  assign ftq_extend = `MNU_OBS_FTQ_EXTEND;

  always_comb begin
    for (int port = 0; port < FetchPorts; port++) begin
      obs_extend_valid_o[port] = ftq_extend[port].valid;
      obs_extend_thread_o[port] = ftq_extend[port].thread;
      obs_extend_index_o[port] = ftq_extend[port].index;
    end
  end

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      obs_icount_o[thread] = IcountSumW'(`MNU_OBS_ICOUNT[thread]);
      obs_offer_first_valid_o[thread] = fetch_offer[thread].first.valid;
      obs_offer_first_index_o[thread] = fetch_offer[thread].first.index;
      obs_offer_first_window_o[thread] = fetch_offer[thread].first.window;
      obs_offer_second_valid_o[thread] = fetch_offer[thread].second.valid;
      obs_offer_second_index_o[thread] = fetch_offer[thread].second.index;
      obs_offer_second_window_o[thread] = fetch_offer[thread].second.window;
      obs_fetch_issued_o[thread] = |`MNU_OBS_FETCH_ISSUE[thread];
      obs_fetch_issue_count_o[thread] = 2'(`MNU_OBS_FETCH_ISSUE[thread]);
      obs_align_free_o[thread] = 3'(`MNU_OBS_ALIGN_FREE[thread]);
    end
  end

endmodule
