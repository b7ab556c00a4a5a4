// FTQ proof harness

module fv_ftq
  import mnu_pkg::*;
#(
  parameter int unsigned QueueDepth = 4,
  parameter int unsigned ActiveThreads = 2
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Redirects, constrained below
  input  squash_t [Threads-1:0]              squash_i,

  // Predictor choices
  input  logic                               predict_i,
  input  logic [TidW-1:0]                    predict_thread_i,
  input  pred_result_t                       result_data_i,
  input  ras_ptr_t [Threads-1:0]             live_top_i,
  input  ras_rewrite_t                       rewrite_i,

  // Fetch choices
  input  logic [Threads-1:0][1:0]            issue_i,
  input  logic [Threads-1:0][1:0]            stall_pick_i,
  input  stall_kind_e [Threads-1:0]          stall_kind_i,
  input  logic [Threads-1:0]                 lost_pick_i,
  input  ftq_extend_t [FetchPorts-1:0]       extend_i,
  input  ftq_rd_req_t [FtqRdPorts-1:0]       rd_req_i,

  // Back-end retirement
  input  retire_t                            retire_i
);

  localparam int unsigned IdxW = $clog2(QueueDepth);
  localparam int unsigned PtrW = IdxW + 1;

  // Shrink the queue and the thread count
  function automatic mnu_cfg_t small_cfg();
    mnu_cfg_t cfg;
    cfg = MnuDefaultCfg;
    cfg.threads = ActiveThreads;
    cfg.ftq_depth = QueueDepth;
    return cfg;
  endfunction

  localparam mnu_cfg_t Cfg = small_cfg();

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

  // FTQ ports
  squash_ckpt_t [Threads-1:0] squash_ckpt;
  pred_result_t result;
  logic [Threads-1:0][VaW-1:0] pred_start;
  logic [Threads-1:0][FtqIdxW-1:0] pred_index;
  logic [Threads-1:0] free;
  logic [Threads-1:0][FtqCountW-1:0] entries;
  logic [Threads-1:0][FtqParcelW-1:0] parcels;
  fetch_offer_t [Threads-1:0] offer;
  fetch_stall_t [FetchPorts-1:0] stall;
  ftq_rd_resp_t [FtqRdPorts-1:0] rd_resp;
  retire_info_t retire_info;

  // FTQ state seen by the environment
  logic [Threads-1:0][PtrW-1:0] retire_ptr;
  logic [Threads-1:0][PtrW-1:0] fetch_ptr;
  logic [Threads-1:0][PtrW-1:0] fetch_dist;
  logic [Threads-1:0][IdxW-1:0] retire_idx;
  logic [Threads-1:0][IdxW-1:0] youngest_idx;
  logic [Threads-1:0][QueueDepth-1:0] live;
  logic [Threads-1:0][QueueDepth-1:0] known;
  logic [Threads-1:0][QueueDepth-1:0] moved;
  logic [Threads-1:0][QueueDepth-1:0][LenW-1:0] length;

  for (genvar t = 0; t < Threads; t++) begin : g_view
    if (t < ActiveThreads) begin : g_active
      assign retire_ptr[t] = u_ftq.g_thread[t].u_thread.retire_ptr_q;
      assign fetch_ptr[t] = u_ftq.g_thread[t].u_thread.u_fetch.fetch_ptr_q;
      assign youngest_idx[t] = u_ftq.g_thread[t].u_thread.youngest_idx;
      assign live[t] = u_ftq.g_thread[t].u_thread.valid_q;
      assign known[t] = u_ftq.g_thread[t].u_thread.known_q;
      for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
        assign moved[t][e] = u_ftq.g_thread[t].u_thread.entry_q[e].moved;
        assign length[t][e] = u_ftq.g_thread[t].u_thread.entry_q[e].length;
      end
    end else begin : g_idle
      assign retire_ptr[t] = '0;
      assign fetch_ptr[t] = '0;
      assign youngest_idx[t] = '0;
      assign live[t] = '0;
      assign known[t] = '0;
      assign moved[t] = '0;
      assign length[t] = '0;
    end
    assign fetch_dist[t] = fetch_ptr[t] - retire_ptr[t];
    assign retire_idx[t] = retire_ptr[t][IdxW-1:0];
  end

  // ---------------------------------------------------------------------
  // Redirects
  // ---------------------------------------------------------------------

  // A redirect names a live entry that has been fetched, never one past the
  // fetch pointer. Thread start and stop carry index 0.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      if (t >= ActiveThreads) begin
        assume (!squash_i[t].valid);
      end else if (squash_i[t].valid) begin
        if (squash_i[t].stop) begin
          assume (squash_i[t].flush);
        end
        if (squash_i[t].flush) begin
          assume (squash_i[t].index == '0);
        end else begin
          assume (squash_i[t].index < FtqIdxW'(QueueDepth));
          assume (live[t][squash_i[t].index[IdxW-1:0]]);
          assume (PtrW'(IdxW'(squash_i[t].index[IdxW-1:0] - retire_idx[t])) <= fetch_dist[t]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Predictor: one slot per cycle, one prediction per thread in P2 and P3
  // ---------------------------------------------------------------------

  logic p1_valid;
  logic p2_valid_q;
  logic p3_valid_q;
  logic [TidW-1:0] p2_thread_q;
  logic [TidW-1:0] p3_thread_q;
  logic [FtqIdxW-1:0] p2_index_q;
  logic [FtqIdxW-1:0] p3_index_q;
  logic [Threads-1:0] inflight;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      inflight[t] = !squash_i[t].valid
          && ((p2_valid_q && p2_thread_q == TidW'(t)) || (p3_valid_q && p3_thread_q == TidW'(t)));
    end
  end

  assign p1_valid = predict_i && predict_thread_i < TidW'(ActiveThreads)
      && free[predict_thread_i] && !inflight[predict_thread_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p2_thread_q <= '0;
      p3_thread_q <= '0;
      p2_index_q <= '0;
      p3_index_q <= '0;
    end else begin
      p2_valid_q <= p1_valid;
      p2_thread_q <= predict_thread_i;
      p2_index_q <= pred_index[predict_thread_i];
      p3_valid_q <= p2_valid_q && !squash_i[p2_thread_q].valid;
      p3_thread_q <= p2_thread_q;
      p3_index_q <= p2_index_q;
    end
  end

  // Drive P3 with a free payload of legal length
  always_comb begin
    result = result_data_i;
    result.valid = p3_valid_q && !squash_i[p3_thread_q].valid;
    result.thread = p3_thread_q;
    result.index = p3_index_q;
  end

  always_comb begin
    if (result.valid) begin
      assume (result.length != '0 && result.length <= LenW'(MaxStreamParcels));
    end
  end

  // ---------------------------------------------------------------------
  // Fetch: issue from the offer, stall a window one cycle later
  // ---------------------------------------------------------------------

  logic [Threads-1:0][1:0] issue;
  logic [Threads-1:0][1:0] f1_valid_q;
  fetch_req_t [Threads-1:0][1:0] f1_req_q;
  logic [Threads-1:0] stall_now;
  fetch_stall_t [Threads-1:0] lost;
  fetch_req_t [FetchPorts-1:0] pick;
  logic [Threads-1:0] lost_port;
  logic [2:0] issue_total;

  // Stall one live window of the thread, the second only behind a hit first
  always_comb begin
    stall = '0;
    stall_now = '0;
    for (int t = 0; t < ActiveThreads && t < FetchPorts; t++) begin
      if (!squash_i[t].valid && stall_pick_i[t] == 2'd1 && f1_valid_q[t][0]) begin
        stall_now[t] = 1'b1;
        stall[t].valid = 1'b1;
        stall[t].thread = TidW'(t);
        stall[t].index = f1_req_q[t][0].index;
        stall[t].window = f1_req_q[t][0].window;
        stall[t].kind = f1_req_q[t][0].speculative ? STALL_DROP : stall_kind_i[t];
      end else if (!squash_i[t].valid && stall_pick_i[t] == 2'd2 && f1_valid_q[t][1]) begin
        stall_now[t] = 1'b1;
        stall[t].valid = 1'b1;
        stall[t].thread = TidW'(t);
        stall[t].index = f1_req_q[t][1].index;
        stall[t].window = f1_req_q[t][1].window;
        stall[t].kind = f1_req_q[t][1].speculative ? STALL_DROP : stall_kind_i[t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      assume (stall_kind_i[t] != STALL_DROP);
    end
  end

  // Lose the older window of the last cycle's pick to a restart on the bus
  // Each active thread's older window stands on its own port of the pick.
  always_comb begin
    lost = '0;
    pick = '0;
    lost_port = '0;
    for (int t = 0; t < ActiveThreads && t < FetchPorts; t++) begin
      pick[t] = f1_req_q[t][0];
      lost_port[t] = 1'(t);
      if (!squash_i[t].valid && lost_pick_i[t] && f1_valid_q[t][0]) begin
        lost[t].valid = 1'b1;
        lost[t].kind = STALL_MISS;
        lost[t].thread = TidW'(t);
        lost[t].index = f1_req_q[t][0].index;
        lost[t].window = f1_req_q[t][0].window;
      end
    end
  end

  // Issue only offered windows, nothing in the cycle the thread stalls, two at most
  always_comb begin
    issue_total = '0;
    for (int t = 0; t < Threads; t++) begin
      issue[t] = issue_i[t];
      if (t >= ActiveThreads || stall_now[t] || lost[t].valid) begin
        assume (issue_i[t] == 2'd0);
      end
      assume (issue_i[t] != 2'd3);
      if (issue_i[t] != 2'd0) begin
        assume (offer[t].first.valid);
      end
      if (issue_i[t] == 2'd2) begin
        assume (offer[t].second.valid);
      end
      issue_total = issue_total + 3'(issue_i[t]);
    end
    assume (issue_total <= 3'd2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= '0;
      f1_req_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        f1_valid_q[t][0] <= issue[t] != 2'd0;
        f1_valid_q[t][1] <= issue[t] == 2'd2;
        f1_req_q[t][0] <= offer[t].first;
        f1_req_q[t][1] <= offer[t].second;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Extensions from the aligner, under the queue's own rules
  // ---------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      if (extend_i[p].valid) begin
        automatic int unsigned t = int'(extend_i[p].thread);
        automatic logic [IdxW-1:0] index = extend_i[p].index[IdxW-1:0];
        automatic logic [IdxW-1:0] next = index + 1'b1;
        assume (t < ActiveThreads);
        assume (!squash_i[t].valid);
        assume (extend_i[p].index < FtqIdxW'(QueueDepth));
        assume (live[t][index] && known[t][index]);
        assume (PtrW'(IdxW'(index - retire_idx[t])) < fetch_dist[t]);
        assume (index != youngest_idx[t]);
        assume (known[t][next] && !moved[t][next] && length[t][next] > LenW'(1));
        assume (length[t][index] < LenW'(MaxStreamParcels));
      end
    end
    if (extend_i[0].valid && extend_i[1].valid && extend_i[0].thread == extend_i[1].thread) begin
      assume (extend_i[0].index != extend_i[1].index);
    end
  end

  // ---------------------------------------------------------------------
  // Retirement of the oldest entry, delivered and with its length known
  // ---------------------------------------------------------------------

  logic [Threads-1:0][IdxW-1:0] backend_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backend_idx_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        if (squash_i[t].valid && squash_i[t].flush) begin
          backend_idx_q[t] <= '0;
        end else if (retire_i.valid && retire_i.thread == TidW'(t)) begin
          backend_idx_q[t] <= backend_idx_q[t] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (retire_i.valid) begin
      automatic int unsigned t = int'(retire_i.thread);
      automatic logic closing = squash_i[t].valid && !squash_i[t].flush
          && squash_i[t].index[IdxW-1:0] == retire_idx[t];
      assume (t < ActiveThreads);
      assume (retire_i.ftq_index == FtqIdxW'(backend_idx_q[t]));
      assume (live[t][retire_idx[t]]);
      assume ((known[t][retire_idx[t]] && fetch_dist[t] != '0) || closing);
      // A window of the entry still in F1 has not reached the back end
      for (int k = 0; k < 2; k++) begin
        assume (!(f1_valid_q[t][k] && f1_req_q[t][k].index[IdxW-1:0] == retire_idx[t]) || closing);
      end
    end
  end

  mnu_ftq #(
    .Cfg(Cfg)
  ) u_ftq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .squash_i     (squash_i),
    .squash_ckpt_o(squash_ckpt),
    .result_i     (result),
    .live_top_i   (live_top_i),
    .rewrite_i    (rewrite_i),
    .pred_start_o (pred_start),
    .pred_index_o (pred_index),
    .free_o       (free),
    .entries_o    (entries),
    .parcels_o    (parcels),
    .offer_o      (offer),
    .issue_i      (issue),
    .stall_i      (stall),
    .lost_i       (lost),
    .pick_i       (pick),
    .lost_port_i  (lost_port),
    .extend_i     (extend_i),
    .rd_req_i     (rd_req_i),
    .rd_resp_o    (rd_resp),
    .retire_i     (retire_i),
    .retire_info_o(retire_info)
  );

  // Check every active thread
  for (genvar t = 0; t < ActiveThreads; t++) begin : g_check
    fv_ftq_ptr_check #(
      .Depth(QueueDepth)
    ) u_ptr_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .retire_ptr_i  (u_ftq.g_thread[t].u_thread.retire_ptr_q),
      .alloc_ptr_i   (u_ftq.g_thread[t].u_thread.alloc_ptr_q),
      .fetch_ptr_i   (u_ftq.g_thread[t].u_thread.u_fetch.fetch_ptr_q),
      .open_i        (u_ftq.g_thread[t].u_thread.open_q),
      .wait_i        (u_ftq.g_thread[t].u_thread.wait_q),
      .release_i     (u_ftq.g_thread[t].u_thread.release_q),
      .valid_i       (u_ftq.g_thread[t].u_thread.valid_q),
      .known_i       (u_ftq.g_thread[t].u_thread.known_q),
      .write_i       (u_ftq.g_thread[t].u_thread.write_now),
      .write_index_i (result.index[IdxW-1:0]),
      .retire_i      (u_ftq.g_thread[t].u_thread.retire_now),
      .retire_index_i(retire_i.ftq_index[IdxW-1:0])
    );
  end

  // Keep the back end's count of retirements in step with the queue
  for (genvar t = 0; t < ActiveThreads; t++) begin : g_backend
    a_backend_in_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) backend_idx_q[t] == retire_idx[t]);
  end

  // Reach a full queue, a wrap of the retire pointer and a held restart
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      entries[0] == FtqCountW'(QueueDepth));

  c_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      retire_ptr[0] == PtrW'(QueueDepth + 1) && entries[0] != '0);

  c_wait_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_ftq.g_thread[0].u_thread.wait_q);

  c_stall_rewind :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stall[0].valid && stall[0].kind == STALL_DROP);

  c_extend :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      extend_i[0].valid && extend_i[1].valid);

endmodule
