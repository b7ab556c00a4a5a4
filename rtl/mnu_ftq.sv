// Fetch target queues

module mnu_ftq
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type result_t = pred_result_t,
  parameter type retire_req_t = retire_t,
  parameter type retire_resp_t = retire_info_t,
  parameter type read_req_t = ftq_rd_req_t,
  parameter type read_resp_t = ftq_rd_resp_t
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Squash and checkpoint read
  input  squash_t [Threads-1:0]              squash_i,
  output squash_ckpt_t [Threads-1:0]         squash_ckpt_o,

  // Prediction side
  input  result_t                            result_i,
  input  ras_ptr_t [Threads-1:0]             live_top_i,
  input  ras_rewrite_t                       rewrite_i,
  output logic [Threads-1:0][VaW-1:0]        pred_start_o,
  output logic [Threads-1:0][FtqIdxW-1:0]    pred_index_o,
  output logic [Threads-1:0]                 free_o,
  output logic [Threads-1:0][VaW-1:0]        next_start_o,
  output logic [Threads-1:0]                 next_free_o,
  output logic [Threads-1:0][FtqCountW-1:0]  entries_o,
  output logic [Threads-1:0][FtqParcelW-1:0] parcels_o,

  // Fetch side
  output fetch_offer_t [Threads-1:0]         offer_o,
  output logic [Threads-1:0]                 restart_open_o,
  input  logic [Threads-1:0][1:0]            issue_i,
  input  fetch_stall_t [FetchPorts-1:0]      stall_i,
  input  fetch_stall_t [Threads-1:0]         lost_i,
  input  fetch_req_t [FetchPorts-1:0]        pick_i,
  input  logic [Threads-1:0]                 lost_port_i,
  input  ftq_extend_t [FetchPorts-1:0]       extend_i,
  input  read_req_t [FtqRdPorts-1:0]         rd_req_i,
  output read_resp_t [FtqRdPorts-1:0]        rd_resp_o,

  // Retirement
  input  retire_req_t                        retire_i,
  output retire_resp_t                       retire_info_o
);

  localparam int unsigned NumThreads = Cfg.threads;
  localparam int unsigned Depth = Cfg.ftq_depth;

  // Check the build
  // The proofs build two threads of four entries. Indexes wrap at the depth, so that works
  // here, but the rest of the block counts entries modulo 16.
  if (NumThreads != 2 && NumThreads != Threads) begin : g_threads_check
    $error("mnu_ftq: Cfg.threads must be 2 or mnu_pkg::Threads");
  end
  if (Depth != 4 && Depth != FtqDepth) begin : g_depth_check
    $error("mnu_ftq: Cfg.ftq_depth must be 4 or mnu_pkg::FtqDepth");
  end

  // Queue of each thread
  logic [NumThreads-1:0][Depth-1:0] view_valid;
  logic [NumThreads-1:0][Depth-1:0] view_known;
  logic [NumThreads-1:0][Depth-1:0][VaW-1:0] view_start;
  logic [NumThreads-1:0][Depth-1:0] view_moved;
  logic [NumThreads-1:0][Depth-1:0][LenW-1:0] view_length;
  logic [NumThreads-1:0][Depth-1:0][VaW-1:0] view_target;
  end_type_e [NumThreads-1:0][Depth-1:0] view_end_type;
  retire_resp_t [NumThreads-1:0] thread_retired;
  logic [NumThreads-1:0] thread_retired_moved;

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    mnu_ftq_thread #(
      .Cfg          (Cfg),
      .Thread       (TidW'(t)),
      .result_t     (result_t),
      .retire_req_t (retire_req_t),
      .retire_resp_t(retire_resp_t)
    ) u_thread (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .squash_i       (squash_i[t]),
      .squash_ckpt_o  (squash_ckpt_o[t]),
      .result_i       (result_i),
      .live_top_i     (live_top_i[t]),
      .rewrite_i      (rewrite_i),
      .pred_start_o   (pred_start_o[t]),
      .pred_index_o   (pred_index_o[t]),
      .free_o         (free_o[t]),
      .next_start_o   (next_start_o[t]),
      .next_free_o    (next_free_o[t]),
      .entries_o      (entries_o[t]),
      .parcels_o      (parcels_o[t]),
      .offer_o        (offer_o[t]),
      .restart_open_o (restart_open_o[t]),
      .issue_i        (issue_i[t]),
      .stall_i        (stall_i),
      .lost_i         (lost_i[t]),
      .pick_i         (pick_i),
      .lost_port_i    (lost_port_i[t]),
      .extend_i       (extend_i),
      .view_valid_o   (view_valid[t]),
      .view_known_o   (view_known[t]),
      .view_start_o   (view_start[t]),
      .view_moved_o   (view_moved[t]),
      .view_length_o  (view_length[t]),
      .view_target_o  (view_target[t]),
      .view_end_type_o(view_end_type[t]),
      .retire_i       (retire_i),
      .retire_info_i  (retire_info_o),
      .retired_o      (thread_retired[t]),
      .retired_moved_o(thread_retired_moved[t])
    );
  end

  // Move every entry's start ahead of the read select
  // The add then sits on the register side, and the port's request only steers a select.
  logic [NumThreads-1:0][Depth-1:0][VaW-1:0] read_start;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      for (int e = 0; e < Depth; e++) begin
        read_start[t][e] = view_start[t][e] + VaW'({view_moved[t][e], 1'b0});
      end
    end
  end

  // Read entries for the aligner
  always_comb begin
    for (int p = 0; p < FtqRdPorts; p++) begin
      rd_resp_o[p] = '0;
      rd_resp_o[p].valid = view_valid[rd_req_i[p].thread][rd_req_i[p].index];
      rd_resp_o[p].length_known = view_known[rd_req_i[p].thread][rd_req_i[p].index];
      rd_resp_o[p].start = read_start[rd_req_i[p].thread][rd_req_i[p].index];
      rd_resp_o[p].length = view_length[rd_req_i[p].thread][rd_req_i[p].index];
      rd_resp_o[p].target = view_target[rd_req_i[p].thread][rd_req_i[p].index];
      rd_resp_o[p].end_type = view_end_type[rd_req_i[p].thread][rd_req_i[p].index];
    end
  end

  // Register the retired entry
  // retire_info_o is registered, one cycle after retire_i. The entry is freed
  // at the retire_i edge, and a new prediction cannot reach it before the rewrite
  // of its call node, which arrives with retire_info_o.
  logic retire_valid_q;
  logic retire_moved_q;
  retire_resp_t retire_data_q;
  retire_resp_t retire_data_d;

  always_comb begin
    retire_data_d = thread_retired[retire_i.thread];
    retire_data_d.thread = retire_i.thread;
    retire_data_d.index = retire_i.ftq_index;
    retire_data_d.length = retire_i.length;
    retire_data_d.target = retire_i.target;
    retire_data_d.end_type = retire_i.end_type;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= retire_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_i.valid) begin
      retire_data_q <= retire_data_d;
      retire_moved_q <= thread_retired_moved[retire_i.thread];
    end
  end

  // Move the start after the register, off the path from the retirement port
  always_comb begin
    retire_info_o = retire_data_q;
    retire_info_o.valid = retire_valid_q;
    retire_info_o.start = retire_data_q.start + VaW'({retire_moved_q, 1'b0});
  end

endmodule
