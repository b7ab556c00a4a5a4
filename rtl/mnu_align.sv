// Instruction aligner

module mnu_align
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Fetched windows
  input  fetch_resp_t [FetchPorts-1:0]        resp_i,
  input  logic [Threads-1:0][EpochW-1:0]      epoch_i,
  input  squash_t [Threads-1:0]               squash_i,
  input  pred_result_t                        result_i,

  // FTQ entry reads and extensions
  output ftq_rd_req_t [FtqRdPorts-1:0]        rd_req_o,
  input  ftq_rd_resp_t [FtqRdPorts-1:0]       rd_resp_i,
  output ftq_extend_t [FetchPorts-1:0]        extend_o,

  // Credits and instruction groups
  output logic [Threads-1:0][AlignFreeW-1:0]  free_o,
  output logic [Threads-1:0][AlignFreeHotW-1:0] free_hot_o,
  output align_group_t [Threads-1:0]          group_o,
  input  logic [Threads-1:0][TakeW-1:0]       take_i,
  output logic [Threads-1:0][HeldW-1:0]       held_o,

  // Predecode redirects of F3
  output pd_redirect_t [Threads-1:0]          pd_redirect_o
);

  if ((Cfg.threads != Threads) || (Cfg.fetch_ports != FetchPorts) || (Cfg.lanes != Lanes))
  begin : g_cfg_check
    $error("mnu_align: Cfg does not match the package build");
  end

  logic [Threads-1:0][FetchPorts-1:0] live;
  logic [FetchPorts-1:0][WindowParcels-1:0][15:0] data;
  logic [Threads-1:0] squash_valid;
  logic [Threads-1:0] rd_want;
  logic [Threads-1:0][FtqIdxW-1:0] rd_index;
  logic [Threads-1:0] rd_grant;
  ftq_rd_resp_t [Threads-1:0] rd_resp;
  logic [Threads-1:0] extend_want;
  logic [Threads-1:0][FtqIdxW-1:0] extend_index;
  logic [Threads-1:0] extend_grant;

  // Decode each arriving window in F2
  // The last position is decoded without its upper half, which the seam decoder of the thread adds.
  pd_record_t [FetchPorts-1:0][WindowParcels-1:0] record;

  for (genvar p = 0; p < FetchPorts; p++) begin : g_mark
    for (genvar j = 0; j < WindowParcels; j++) begin : g_position
      logic [15:0] upper;

      if (j + 1 < WindowParcels) begin : g_inner
        assign upper = data[p][j+1];
      end else begin : g_last
        assign upper = '0;
      end

      mnu_predecode u_predecode (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .parcels_i({upper, data[p][j]}),
        .pc_i     ({resp_i[p].req.window[TargetLowW-1:5], 4'(j), 1'b0}),
        .record_o (record[p][j])
      );
    end
  end

  // Slice per thread
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    fetch_resp_t [FetchPorts-1:0] thread_resp;

    assign squash_valid[t] = squash_i[t].valid;

    // Keep the windows of the thread that were live in F1
    always_comb begin
      for (int p = 0; p < FetchPorts; p++) begin
        thread_resp[p] = resp_i[p];
        thread_resp[p].req.valid = live[t][p];
      end
    end

    mnu_align_thread #(
      .Cfg(Cfg)
    ) u_thread (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .thread_i      (TidW'(t)),
      .resp_i        (thread_resp),
      .record_i      (record),
      .squash_i      (squash_i[t]),
      .result_i      (result_i),
      .rd_want_o     (rd_want[t]),
      .rd_index_o    (rd_index[t]),
      .rd_grant_i    (rd_grant[t]),
      .rd_resp_i     (rd_resp[t]),
      .extend_want_o (extend_want[t]),
      .extend_index_o(extend_index[t]),
      .extend_grant_i(extend_grant[t]),
      .free_o        (free_o[t]),
      .group_o       (group_o[t]),
      .take_i        (take_i[t]),
      .held_o        (held_o[t]),
      .pd_redirect_o (pd_redirect_o[t])
    );
  end

  // Epoch check, port grants and free counts
  mnu_align_share u_share (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .resp_i        (resp_i),
    .epoch_i       (epoch_i),
    .squash_valid_i(squash_valid),
    .live_o        (live),
    .data_o        (data),
    .rd_want_i     (rd_want),
    .rd_index_i    (rd_index),
    .rd_grant_o    (rd_grant),
    .rd_resp_o     (rd_resp),
    .rd_req_o      (rd_req_o),
    .rd_resp_i     (rd_resp_i),
    .extend_want_i (extend_want),
    .extend_index_i(extend_index),
    .extend_grant_o(extend_grant),
    .extend_o      (extend_o),
    .free_i        (free_o),
    .free_hot_o    (free_hot_o)
  );

endmodule
