// Fetch slot wait proof harness

module fv_fetch_wait
  import mnu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Thread control inputs
  input  redirect_t                          redirect_i,
  input  pd_redirect_t [Threads-1:0]         pd_redirect_i,
  input  logic                               reg_valid_i,
  input  logic                               reg_write_i,
  input  logic [RegAddrW-1:0]                reg_addr_i,
  input  logic [RegDataW-1:0]                reg_wdata_i,
  input  logic [Threads-1:0][IcountW-1:0]    be_icount_i,
  input  logic [Threads-1:0][HeldW-1:0]      align_held_i,
  input  logic [Threads-1:0][HeldW-1:0]      deliver_held_i,
  input  logic [15:0]                        train_drops_i,
  input  logic [Threads-1:0]                 restart_pred_grant_i,

  // Fetch selection inputs
  input  logic [Threads-1:0]                 be_ready_i,
  input  fetch_offer_t [Threads-1:0]         offer_i,
  input  fetch_stall_t [FetchPorts-1:0]      stall_i,
  input  logic [Threads-1:0]                 fill_wait_i,
  input  logic [Threads-1:0]                 walk_wait_i,
  input  logic [Threads-1:0][AlignFreeW-1:0] align_free_i,
  input  fill_slot_t                         fill_req_i
);

  squash_t [Threads-1:0] squash;
  logic [Threads-1:0] running;
  logic [Threads-1:0] enabled;
  logic [Threads-1:0] enabled_next;
  logic [Threads-1:0] squash_next;
  logic [Threads-1:0] restart_open;
  logic [Threads-1:0] restart_fetch;
  logic [Threads-1:0][Threads-1:0] restart_older;
  logic [Threads-1:0][IcountSumW-1:0] icount;
  logic [Threads-1:0][WaitW-1:0] wait_count;
  logic [Threads-1:0][Threads-1:0] fetch_above;
  logic [Threads-1:0][Threads-1:0] fetch_plain_above;
  logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot;
  logic [Threads-1:0] wait_aged;
  logic [Threads-1:0] wait_urgent;
  fetch_policy_e fetch_policy;
  logic [Threads-1:0] restart_fetch_grant;
  logic [Threads-1:0][1:0] fetch_issue;
  logic [Threads-1:0][1:0] fetch_advance;
  fetch_stall_t [Threads-1:0] fetch_lost;
  logic [Threads-1:0] fetch_waiting;
  logic [Threads-1:0] fault_stop;
  logic [Threads-1:0] fetchable;
  fetch_req_t [FetchPorts-1:0] fetch_req;
  logic started_q = 1'b0;
  fetch_req_t [FetchPorts-1:0] f1_req_q;
  logic [Threads-1:0] fetched_q;

  // Decode the free count as the aligner does
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      align_free_hot[t] = AlignFreeHotW'(1) << align_free_i[t];
    end
  end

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

  // Open a restart entry for every squash but a stop that has a window to offer
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      restart_open[t] = squash[t].valid && !squash[t].stop && offer_i[t].first.valid;
    end
  end

  // Offer each thread's own windows, as the FTQ does
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      assume (offer_i[t].first.thread == TidW'(t));
      assume (offer_i[t].second.thread == TidW'(t));
    end
  end

  // Stall only a window issued on the same port in the cycle before, as the cache does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_req_q <= '0;
    end else begin
      f1_req_q <= fetch_req;
    end
  end

  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      if (stall_i[p].valid) begin
        assume (f1_req_q[p].valid && f1_req_q[p].thread == stall_i[p].thread);
      end
    end
  end

  // Raise a fill or walk wait only in the cycle after a stall of the thread, and clear it after
  // a squash, as the cache does. A stall kills the pick made in its cycle, so no pick of the
  // thread is live when the wait starts.
  logic [Threads-1:0] stalled_q;
  logic [Threads-1:0] squashed_q;
  logic [Threads-1:0] fill_wait_q;
  logic [Threads-1:0] walk_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= '0;
      squashed_q <= '0;
      fill_wait_q <= '0;
      walk_wait_q <= '0;
    end else begin
      stalled_q <= '0;
      for (int t = 0; t < Threads; t++) begin
        squashed_q[t] <= squash[t].valid;
      end
      for (int p = 0; p < FetchPorts; p++) begin
        if (stall_i[p].valid) begin
          stalled_q[stall_i[p].thread] <= 1'b1;
        end
      end
      fill_wait_q <= fill_wait_i;
      walk_wait_q <= walk_wait_i;
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      if (fill_wait_i[t] && !fill_wait_q[t]) begin
        assume (stalled_q[t]);
      end
      if (walk_wait_i[t] && !walk_wait_q[t]) begin
        assume (stalled_q[t]);
      end
      if (squashed_q[t]) begin
        assume (!fill_wait_i[t] && !walk_wait_i[t]);
      end
    end
  end

  // Raise a predecode redirect only from a window fetched since the thread's last squash
  // A squash drops every older window of the thread, and windows issued in the squash
  // cycle carry the new epoch. Decode takes at least one cycle after the issue, and each
  // thread's aligner raises the redirects of its own thread only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        if (squash[t].valid) begin
          fetched_q[t] <= fetch_issue[t] != '0;
        end else if (fetch_issue[t] != '0) begin
          fetched_q[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      if (pd_redirect_i[t].valid) begin
        assume (pd_redirect_i[t].thread == TidW'(t) && fetched_q[t]);
      end
    end
  end

  mnu_thread_ctl u_thread_ctl (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .redirect_i           (redirect_i),
    .pd_redirect_i        (pd_redirect_i),
    .reg_valid_i          (reg_valid_i),
    .reg_write_i          (reg_write_i),
    .reg_addr_i           (reg_addr_i),
    .reg_wdata_i          (reg_wdata_i),
    .reg_ready_o          (),
    .reg_rvalid_o         (),
    .reg_rdata_o          (),
    .be_icount_i          (be_icount_i),
    .align_held_i         (align_held_i),
    .deliver_held_i       (deliver_held_i),
    .fetch_waiting_i      (fetch_waiting),
    .fetch_issue_i        (fetch_issue),
    .fault_stop_i         (fault_stop),
    .fill_wait_i          (fill_wait_i),
    .walk_wait_i          (walk_wait_i),
    .train_drops_i        (train_drops_i),
    .restart_pred_grant_i (restart_pred_grant_i),
    .restart_fetch_grant_i(restart_fetch_grant),
    .squash_o             (squash),
    .fence_i_o            (),
    .sfence_o             (),
    .running_o            (running),
    .enabled_o            (enabled),
    .enabled_next_o       (enabled_next),
    .squash_next_o        (squash_next),
    .restart_pred_o       (),
    .restart_fetch_o      (restart_fetch),
    .restart_older_o      (restart_older),
    .icount_o             (icount),
    .wait_count_o         (wait_count),
    .wait_aged_o          (wait_aged),
    .wait_urgent_o        (wait_urgent),
    .fetch_above_o        (fetch_above),
    .fetch_plain_above_o  (fetch_plain_above),
    .pred_policy_o        (),
    .fetch_policy_o       (fetch_policy)
  );

  mnu_fetch_sel u_fetch_sel (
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
    .offer_i              (offer_i),
    .restart_open_i       (restart_open),
    .advance_o            (fetch_advance),
    .lost_o               (fetch_lost),
    .issue_o              (fetch_issue),
    .squash_i             (squash),
    .squash_next_i        (squash_next),
    .stall_i              (stall_i),
    .fill_wait_i          (fill_wait_i),
    .walk_wait_i          (walk_wait_i),
    .align_free_i         (align_free_i),
    .align_free_hot_i     (align_free_hot),
    .fill_req_i           (fill_req_i),
    .fill_grant_o         (),
    .req_o                (fetch_req),
    .epoch_o              (),
    .fetch_waiting_o      (fetch_waiting),
    .fault_stop_o         (fault_stop),
    .obs_fetchable_o      (fetchable)
  );

  fv_fetch_wait_check u_fetch_wait_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fetchable_i     (fetchable),
    .squash_i        (squash),
    .redirect_taken_i(squash_next),
    .req_i           (fetch_req),
    .wait_count_i    (wait_count)
  );

  // Reach the bound itself: a sixteenth waiting cycle in a row
  logic [Threads-1:0] at_bound;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      at_bound[t] = u_fetch_wait_check.waiting[t] && u_fetch_wait_check.waited_q[t] == 5'd15;
    end
  end

  c_wait_at_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |at_bound);

endmodule
