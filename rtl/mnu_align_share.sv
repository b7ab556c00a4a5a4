// Aligner shared logic

module mnu_align_share
  import mnu_pkg::*;
(
  input  logic                                          clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                          rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Fetched windows
  // The epoch check reads the thread, epoch and valid bit of each request only.
  // verilator lint_off UNUSEDSIGNAL
  input  fetch_resp_t [FetchPorts-1:0]                  resp_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Threads-1:0][EpochW-1:0]                epoch_i,
  input  logic [Threads-1:0]                            squash_valid_i,
  output logic [Threads-1:0][FetchPorts-1:0]            live_o,
  output logic [FetchPorts-1:0][WindowParcels-1:0][15:0] data_o,

  // FTQ entry reads
  input  logic [Threads-1:0]                            rd_want_i,
  input  logic [Threads-1:0][FtqIdxW-1:0]               rd_index_i,
  output logic [Threads-1:0]                            rd_grant_o,
  output ftq_rd_resp_t [Threads-1:0]                    rd_resp_o,
  output ftq_rd_req_t [FtqRdPorts-1:0]                  rd_req_o,
  input  ftq_rd_resp_t [FtqRdPorts-1:0]                 rd_resp_i,

  // Entry extensions
  input  logic [Threads-1:0]                            extend_want_i,
  input  logic [Threads-1:0][FtqIdxW-1:0]               extend_index_i,
  output logic [Threads-1:0]                            extend_grant_o,
  output ftq_extend_t [FetchPorts-1:0]                  extend_o,

  // Free counts
  input  logic [Threads-1:0][AlignFreeW-1:0]            free_i,
  output logic [Threads-1:0][AlignFreeHotW-1:0]         free_hot_o
);

  localparam int unsigned RdPortW = (FtqRdPorts > 1) ? $clog2(FtqRdPorts) : 1;
  localparam int unsigned ExtPortW = (FetchPorts > 1) ? $clog2(FetchPorts) : 1;

  logic [TidW-1:0] turn_q;
  logic [Threads-1:0][EpochW-1:0] f1_epoch_q;
  logic [Threads-1:0] squashed_q;
  logic [Threads-1:0][RdPortW-1:0] rd_port;
  logic [Threads-1:0] extend_want_q;
  logic [Threads-1:0][ExtPortW-1:0] extend_port;
  ftq_extend_t [FetchPorts-1:0] extend_d;
  ftq_extend_t [FetchPorts-1:0] extend_q;

  // Clear the data of faulting windows
  // A faulting window's data is undefined, so it is decoded as zeros (no 32-bit parcels).
  for (genvar p = 0; p < FetchPorts; p++) begin : g_data
    assign data_o[p] = (resp_i[p].fault != FAULT_NONE) ? '0 : resp_i[p].data;
  end

  // Pass windows of each thread that were live in F1
  // A stall bumps the epoch at the end of its F1 cycle, after the cache has already killed
  // the younger windows. The window beside it (older, or a fault window) reaches F2 with the
  // old epoch and must be kept, so the check uses the epoch of the F1 cycle.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int p = 0; p < FetchPorts; p++) begin
        live_o[t][p] = resp_i[p].req.valid && (resp_i[p].req.thread == TidW'(t))
            && (resp_i[p].req.epoch == f1_epoch_q[t]) && !squashed_q[t];
      end
    end
  end

  // Decode the registered free count for fetch selection
  for (genvar t = 0; t < Threads; t++) begin : g_free_hot
    assign free_hot_o[t] = AlignFreeHotW'(1) << free_i[t];
  end

  // Grant the read ports in turn
  always_comb begin
    int unsigned used;
    rd_req_o = '0;
    rd_grant_o = '0;
    rd_port = '0;
    used = 0;
    for (int step = 0; step < Threads; step++) begin
      logic [TidW-1:0] t;
      t = turn_q + TidW'(step);
      if (rd_want_i[t] && (used < FtqRdPorts)) begin
        rd_req_o[used].thread = t;
        rd_req_o[used].index = rd_index_i[t];
        rd_grant_o[t] = 1'b1;
        rd_port[t] = RdPortW'(used);
        used++;
      end
    end
  end

  // Route the read data back
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      rd_resp_o[t] = rd_resp_i[rd_port[t]];
    end
  end

  // Grant the extension ports in turn
  // Grants go to last cycle's requests, so no thread's cut waits for another thread's. A thread
  // held at its straddling instruction asks again in the next cycle and uses the grant then.
  always_comb begin
    int unsigned used;
    extend_grant_o = '0;
    extend_port = '0;
    used = 0;
    for (int step = 0; step < Threads; step++) begin
      logic [TidW-1:0] t;
      t = turn_q + TidW'(step);
      if (extend_want_q[t] && !squash_valid_i[t] && (used < FetchPorts)) begin
        extend_grant_o[t] = 1'b1;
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
      if (extend_grant_o[t] && extend_want_i[t]) begin
        extend_d[extend_port[t]].valid = 1'b1;
        extend_d[extend_port[t]].thread = TidW'(t);
        extend_d[extend_port[t]].index = extend_index_i[t];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      extend_o[p] = extend_q[p];
      extend_o[p].valid = extend_q[p].valid && !squash_valid_i[extend_q[p].thread];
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
      extend_want_q <= extend_want_i & ~extend_grant_o;
      extend_q <= extend_d;
      f1_epoch_q <= epoch_i;
      squashed_q <= squash_valid_i;
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < FetchPorts; p++) begin : g_port_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        extend_o[p].valid |-> !squash_valid_i[extend_o[p].thread])
    else $error("mnu_align_share: extension of a squashed thread");
  end
  if (FetchPorts > 1) begin : g_pair_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        extend_o[0].valid && extend_o[1].valid |-> (extend_o[0].thread != extend_o[1].thread))
    else $error("mnu_align_share: two extensions of one thread");
  end
`endif

endmodule
