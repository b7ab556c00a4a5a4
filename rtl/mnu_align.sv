// Instruction aligner

module mnu_align
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                                clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                rst_ni,
  // verilator lint_on SYNCASYNCNET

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

  localparam int unsigned RdPortW = (FtqRdPorts > 1) ? $clog2(FtqRdPorts) : 1;
  localparam int unsigned ExtPortW = (FetchPorts > 1) ? $clog2(FetchPorts) : 1;

  logic [TidW-1:0] turn_q;
  logic [Threads-1:0][EpochW-1:0] f1_epoch_q;
  logic [Threads-1:0] squashed_q;
  logic [Threads-1:0] rd_want;
  logic [Threads-1:0][FtqIdxW-1:0] rd_index;
  logic [Threads-1:0] rd_grant;
  logic [Threads-1:0][RdPortW-1:0] rd_port;
  ftq_rd_resp_t [Threads-1:0] rd_resp;
  logic [Threads-1:0] extend_want;
  logic [Threads-1:0] extend_want_q;
  logic [Threads-1:0][FtqIdxW-1:0] extend_index;
  logic [Threads-1:0] extend_grant;
  logic [Threads-1:0][ExtPortW-1:0] extend_port;
  ftq_extend_t [FetchPorts-1:0] extend_d;
  ftq_extend_t [FetchPorts-1:0] extend_q;

  // Mark each arriving window in F2
  // A faulting window's data is undefined, so it is decoded as zeros (no 32-bit parcels). The
  // last position is decoded without its upper half, which the seam decoder of the thread adds.
  pd_record_t [FetchPorts-1:0][WindowParcels-1:0] record;

  for (genvar p = 0; p < FetchPorts; p++) begin : g_mark
    logic [WindowParcels-1:0][15:0] data;

    assign data = (resp_i[p].fault != FAULT_NONE) ? '0 : resp_i[p].data;

    for (genvar j = 0; j < WindowParcels; j++) begin : g_position
      logic [15:0] upper;

      if (j + 1 < WindowParcels) begin : g_inner
        assign upper = data[j+1];
      end else begin : g_last
        assign upper = '0;
      end

      mnu_predecode u_predecode (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .parcels_i({upper, data[j]}),
        .pc_i     ({resp_i[p].req.window[TargetLowW-1:5], 4'(j), 1'b0}),
        .record_o (record[p][j])
      );
    end
  end

  // Slice per thread
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    fetch_resp_t [FetchPorts-1:0] thread_resp;

    // Pass windows of the thread that were live in F1
    // A stall bumps the epoch at the end of its F1 cycle, after the cache has already killed
    // the younger windows. The window beside it (older, or a fault window) reaches F2 with the
    // old epoch and must be kept, so the check uses the epoch of the F1 cycle.
    always_comb begin
      for (int p = 0; p < FetchPorts; p++) begin
        thread_resp[p] = resp_i[p];
        thread_resp[p].req.valid = resp_i[p].req.valid && (resp_i[p].req.thread == TidW'(t))
            && (resp_i[p].req.epoch == f1_epoch_q[t]) && !squashed_q[t];
      end
    end

    mnu_align_thread #(
      .Cfg   (Cfg),
      .Thread(t)
    ) u_thread (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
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

    // Decode the registered free count for fetch selection
    assign free_hot_o[t] = AlignFreeHotW'(1) << free_o[t];
  end

  // Grant the read ports in turn
  always_comb begin
    int unsigned used;
    rd_req_o = '0;
    rd_grant = '0;
    rd_port = '0;
    used = 0;
    for (int step = 0; step < Threads; step++) begin
      logic [TidW-1:0] t;
      t = turn_q + TidW'(step);
      if (rd_want[t] && (used < FtqRdPorts)) begin
        rd_req_o[used].thread = t;
        rd_req_o[used].index = rd_index[t];
        rd_grant[t] = 1'b1;
        rd_port[t] = RdPortW'(used);
        used++;
      end
    end
  end

  // Route the read data back
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      rd_resp[t] = rd_resp_i[rd_port[t]];
    end
  end

  // Grant the extension ports in turn
  // Grants go to last cycle's requests, so no thread's cut waits for another thread's. A thread
  // held at its straddling instruction asks again in the next cycle and uses the grant then.
  always_comb begin
    int unsigned used;
    extend_grant = '0;
    extend_port = '0;
    used = 0;
    for (int step = 0; step < Threads; step++) begin
      logic [TidW-1:0] t;
      t = turn_q + TidW'(step);
      if (extend_want_q[t] && !squash_i[t].valid && (used < FetchPorts)) begin
        extend_grant[t] = 1'b1;
        extend_port[t] = ExtPortW'(used);
        used++;
      end
    end
  end

  // Send the extensions that were cut, one cycle later from flops
  // The aligner has already moved the next entry's start itself and never reads that entry
  // again, so the FTQ may apply the extension late. One of a thread squashed meanwhile is dropped.
  always_comb begin
    extend_d = '0;
    for (int t = 0; t < Threads; t++) begin
      if (extend_grant[t] && extend_want[t]) begin
        extend_d[extend_port[t]].valid = 1'b1;
        extend_d[extend_port[t]].thread = TidW'(t);
        extend_d[extend_port[t]].index = extend_index[t];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      extend_o[p] = extend_q[p];
      extend_o[p].valid = extend_q[p].valid && !squash_i[extend_q[p].thread].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      extend_want_q <= '0;
      extend_q <= '0;
      f1_epoch_q <= '0;
      squashed_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
      extend_want_q <= extend_want & ~extend_grant;
      extend_q <= extend_d;
      f1_epoch_q <= epoch_i;
      for (int t = 0; t < Threads; t++) begin
        squashed_q[t] <= squash_i[t].valid;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < FetchPorts; p++) begin : g_port_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        extend_o[p].valid |-> !squash_i[extend_o[p].thread].valid)
    else $error("mnu_align: extension of a squashed thread");
  end
  if (FetchPorts > 1) begin : g_pair_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        extend_o[0].valid && extend_o[1].valid |-> (extend_o[0].thread != extend_o[1].thread))
    else $error("mnu_align: two extensions of one thread");
  end
`endif

endmodule
