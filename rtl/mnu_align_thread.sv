// Aligner slice of one thread

module mnu_align_thread
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  // The thread number is a port tied at the instance, so that one layout serves every slice
  input  logic [TidW-1:0]                               thread_i,

  // Windows of this thread that were live in F1
  input  fetch_resp_t [FetchPorts-1:0]                  resp_i,
  input  pd_record_t [FetchPorts-1:0][WindowParcels-1:0] record_i,
  input  squash_t                                       squash_i,

  // P3 prediction, for the length of a restart entry
  input  pred_result_t                                  result_i,

  // FTQ entry read
  output logic                                          rd_want_o,
  output logic [FtqIdxW-1:0]                            rd_index_o,
  input  logic                                          rd_grant_i,
  input  ftq_rd_resp_t                                  rd_resp_i,

  // Entry extension
  output logic                                          extend_want_o,
  output logic [FtqIdxW-1:0]                            extend_index_o,
  input  logic                                          extend_grant_i,

  // Credits and instructions
  output logic [AlignFreeW-1:0]                         free_o,
  output align_group_t                                  group_o,
  input  logic [TakeW-1:0]                              take_i,
  output logic [HeldW-1:0]                              held_o,

  // Predecode redirect
  output pd_redirect_t                                  pd_redirect_o
);

  localparam int unsigned Windows = Cfg.align_windows;
  localparam int unsigned SlotW = $clog2(Windows);
  localparam int unsigned ViewParcels = 2 * WindowParcels;
  localparam int unsigned IqCountW = $clog2(2 * Lanes + 1);

  if (((1 << SlotW) != Windows) || (Windows >= (1 << AlignFreeW)) || (Windows < 2))
  begin : g_windows_check
    $error(
        "mnu_align_thread: align_windows must be a power of two from 2 to %0d",
        (1 << AlignFreeW) - 1
    );
  end

  // Window buffer to cut
  logic [1:0][VaW-1:5] view_window;
  logic v1_valid;
  fault_e v1_fault;
  logic leftover;
  logic v0_own;
  logic v1_own;
  logic [ViewParcels-1:0][15:0] parcel;
  logic [ViewParcels-1:0][15:0] upper_parcel;
  logic [ViewParcels-1:0] lower_ok;
  logic [ViewParcels-1:0] upper_ok;
  logic [ViewParcels-1:0] is32;
  fault_e [ViewParcels-1:0] fault_lower;
  fault_e [ViewParcels-1:0] fault_upper;
  end_type_e [ViewParcels-1:0] kind;
  logic [ViewParcels-1:0][TargetLowW-1:1] target_low;
  logic [ViewParcels-1:0][1:0] target_step;
  logic cur_present;
  logic next_present;

  // Cut to window buffer
  logic active;
  logic halt;
  logic [FtqIdxW-1:0] cur_index;
  logic [FtqIdxW-1:0] next_index;
  logic advance;
  logic [1:0] pop;

  // Cut and instruction queue
  // The coverage model reads the queue count here.
  // verilator lint_off UNUSEDSIGNAL
  logic [IqCountW-1:0] iq_count;
  // verilator lint_on UNUSEDSIGNAL
  logic iq_some;
  logic [IqCountW-1:0] iq_free;
  logic [4:0] iq_front_pos;
  logic [ViewParcels+1:0] iq_front_hot;
  logic [LenW-1:0] iq_front_offset;
  logic [Lanes-1:0][4:0] lane_pos;
  logic [Lanes-1:0] lane_fill;
  align_inst_t [Lanes-1:0] lane_queued;
  logic [TakeW-1:0] written;
  logic [Lanes:0] written_hot;
  logic recut;
  logic overdue;
  logic [LenW-1:0] entry_length;
  logic [TakeW-1:0] pd_keep;

  mnu_align_window #(
    .Cfg(Cfg)
  ) u_window (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .thread_i      (thread_i),
    .resp_i        (resp_i),
    .record_i      (record_i),
    .squash_i      (squash_i.valid),
    .active_i      (active),
    .halt_i        (halt),
    .cur_index_i   (cur_index),
    .next_index_i  (next_index),
    .advance_i     (advance),
    .pop_i         (pop),
    .cur_present_o (cur_present),
    .next_present_o(next_present),
    .free_o        (free_o),
    .view_window_o (view_window),
    .v1_valid_o    (v1_valid),
    .v1_fault_o    (v1_fault),
    .leftover_o    (leftover),
    .v0_own_o      (v0_own),
    .v1_own_o      (v1_own),
    .parcel_o      (parcel),
    .upper_parcel_o(upper_parcel),
    .lower_ok_o    (lower_ok),
    .upper_ok_o    (upper_ok),
    .is32_o        (is32),
    .fault_lower_o (fault_lower),
    .fault_upper_o (fault_upper),
    .kind_o        (kind),
    .target_low_o  (target_low),
    .target_step_o (target_step)
  );

  mnu_align_cut u_cut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .thread_i      (thread_i),
    .squash_i      (squash_i),
    .result_i      (result_i),
    .view_window_i (view_window),
    .v1_valid_i    (v1_valid),
    .v1_fault_i    (v1_fault),
    .leftover_i    (leftover),
    .v0_own_i      (v0_own),
    .v1_own_i      (v1_own),
    .parcel_i      (parcel),
    .upper_parcel_i(upper_parcel),
    .lower_ok_i    (lower_ok),
    .upper_ok_i    (upper_ok),
    .is32_i        (is32),
    .fault_lower_i (fault_lower),
    .fault_upper_i (fault_upper),
    .kind_i        (kind),
    .target_low_i  (target_low),
    .target_step_i (target_step),
    .cur_present_i (cur_present),
    .next_present_i(next_present),
    .active_o      (active),
    .halt_o        (halt),
    .cur_index_o   (cur_index),
    .next_index_o  (next_index),
    .advance_o     (advance),
    .pop_o         (pop),
    .iq_some_i     (iq_some),
    .iq_free_i     (iq_free),
    .iq_front_pos_i   (iq_front_pos),
    .iq_front_hot_i   (iq_front_hot),
    .iq_front_offset_i(iq_front_offset),
    .lane_pos_o    (lane_pos),
    .lane_fill_o   (lane_fill),
    .lane_queued_o (lane_queued),
    .written_o     (written),
    .written_hot_o (written_hot),
    .recut_o       (recut),
    .overdue_o     (overdue),
    .entry_length_o(entry_length),
    .pd_keep_o     (pd_keep),
    .pd_redirect_o (pd_redirect_o),
    .rd_want_o     (rd_want_o),
    .rd_index_o    (rd_index_o),
    .rd_grant_i    (rd_grant_i),
    .rd_resp_i     (rd_resp_i),
    .extend_want_o (extend_want_o),
    .extend_index_o(extend_index_o),
    .extend_grant_i(extend_grant_i)
  );

  mnu_align_queue u_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .thread_i      (thread_i),
    .squash_i      (squash_i.valid),
    .keep_i        (!squash_i.backend),
    .write_i       (lane_fill),
    .inst_i        (lane_queued),
    .pos_i         (lane_pos),
    .written_i     (written),
    .written_hot_i (written_hot),
    .recut_i       (recut),
    .overdue_i     (overdue),
    .entry_length_i(entry_length),
    .count_o       (iq_count),
    .some_o        (iq_some),
    .free_o        (iq_free),
    .front_pos_o   (iq_front_pos),
    .front_hot_o   (iq_front_hot),
    .front_offset_o(iq_front_offset),
    .raise_i       (pd_redirect_o.valid),
    .raise_keep_i  (pd_keep),
    .group_o       (group_o),
    .take_i        (take_i),
    .held_o        (held_o)
  );

endmodule
