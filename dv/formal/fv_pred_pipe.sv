// Prediction pipeline proof harness

module fv_pred_pipe
  import mnu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  pred_policy_e                       policy_i,
  input  logic [Threads-1:0]                 running_i,
  input  logic [Threads-1:0]                 enabled_i,
  input  logic [Threads-1:0]                 ftq_free_i,
  input  logic [Threads-1:0]                 ftq_next_free_i,
  input  logic [Threads-1:0]                 squash_next_i,
  input  logic [Threads-1:0][FtqCountW-1:0]  ftq_entries_i,
  input  logic [Threads-1:0][FtqParcelW-1:0] ftq_parcels_i,
  input  logic [Threads-1:0][IcountSumW-1:0] icount_i,
  input  logic [Threads-1:0]                 restart_pred_i,
  input  logic [Threads-1:0][Threads-1:0]    restart_older_i,
  input  logic [Threads-1:0][VaW-1:0]        pred_start_i,
  input  logic [Threads-1:0][FtqIdxW-1:0]    pred_index_i,
  input  logic [Threads-1:0][HistW-1:0]      pred_history_i,
  input  logic [Threads-1:0][VaW-1:0]        next_start_i,
  input  logic [Threads-1:0][HistW-1:0]      next_history_i,
  input  train_req_t                         train_req_i,
  input  squash_t [Threads-1:0]              squash_i,
  input  logic [Threads-1:0]                 ras_top_valid_i,
  input  logic [Threads-1:0][VaW-1:0]        ras_top_addr_i
);

  logic [Threads-1:0] inflight;
  logic [Threads-1:0] in_p2;
  pred_req_t pred_req;
  pred_result_t result;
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

  // Keep the restart order a strict total order, as thread control builds it
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        if (u != t) begin
          assume (restart_older_i[t][u] != restart_older_i[u][t]);
          for (int v = 0; v < Threads; v++) begin
            if (v != t && v != u) begin
              assume (!(restart_older_i[t][u] && restart_older_i[u][v]) || restart_older_i[t][v]);
            end
          end
        end
      end
    end
  end

  // Keep the promises that the registered pick relies on
  // Without a squash, a thread's room is what the look-ahead said, and a pending restart stays
  // pending until its grant.
  logic [Threads-1:0] restart_grant;
  logic [Threads-1:0] next_free_q;
  logic [Threads-1:0] pending_q;

  always_ff @(posedge clk_i) begin
    next_free_q <= ftq_next_free_i;
    pending_q <= restart_pred_i & ~restart_grant;
  end

  always_comb begin
    if (started_q && rst_ni) begin
      for (int t = 0; t < Threads; t++) begin
        if (!squash_i[t].valid) begin
          assume (ftq_free_i[t] == next_free_q[t]);
          assume (!pending_q[t] || restart_pred_i[t]);
        end
      end
    end
  end

  // Connect selection to the predictor
  mnu_pred_sel u_pred_sel (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .policy_i            (policy_i),
    .running_i           (running_i),
    .enabled_next_i      (enabled_i),
    .squash_next_i       (squash_next_i),
    .in_p2_i             (in_p2),
    .inflight_i          (inflight),
    .ftq_free_i          (ftq_free_i),
    .ftq_next_free_i     (ftq_next_free_i),
    .ftq_entries_i       (ftq_entries_i),
    .ftq_parcels_i       (ftq_parcels_i),
    .icount_i            (icount_i),
    .squash_i            (squash_i),
    .restart_pred_i      (restart_pred_i),
    .restart_older_i     (restart_older_i),
    .pred_start_i        (pred_start_i),
    .pred_index_i        (pred_index_i),
    .pred_history_i      (pred_history_i),
    .next_start_i        (next_start_i),
    .next_history_i      (next_history_i),
    .train_req_i         (train_req_i),
    .train_grant_o       (),
    .restart_pred_grant_o(restart_grant),
    .pred_req_o          (pred_req),
    .obs_eligible_o      ()
  );

  mnu_stream_pred u_stream_pred (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (pred_req),
    .squash_i       (squash_i),
    .ras_top_valid_i(ras_top_valid_i),
    .ras_top_addr_i (ras_top_addr_i),
    .inflight_o     (inflight),
    .in_p2_o        (in_p2),
    .result_o       (result),
    .train_read_o   ()
  );


  // Reach the cases the property is about
  // Three threads in P1 to P3 at once, and a restart in P1 while its thread's
  // older prediction in P3 is killed.
  c_three_threads :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req.kind == SLOT_PREDICT && $countones(inflight) == 2);

  c_restart_over_kill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req.kind == SLOT_PREDICT && squash_i[pred_req.thread].valid
      && u_stream_pred.kind_p3_q == SLOT_PREDICT
      && u_stream_pred.thread_p3_q == pred_req.thread);

  c_pick_overridden :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_pred_sel.pick_live && pred_req.restart && pred_req.thread != u_pred_sel.pick_thread_q);

  c_result :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result.valid);

endmodule
