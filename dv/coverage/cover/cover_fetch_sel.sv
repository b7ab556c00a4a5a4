// Cover points of fetch selection

module cover_fetch_sel
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  localparam logic [2:0] ClassNormal = 3'd0;
  localparam logic [2:0] ClassAged = 3'd2;
  localparam logic [2:0] ClassRestart = 3'd4;
  localparam logic [2:0] ClassUrgent = 3'd5;

  logic fetching;
  logic two_restarts;
  logic urgent_over_restart;
  logic aging_override;
  logic backend_over_urgent;
  logic insistent_granted;
  int unsigned restarts;

  assign fetching = mnu_fetch_sel.req_o[0].valid || mnu_fetch_sel.req_o[1].valid;

  // Find urgent picks lost to a back-end bus restart and insistent picks granted
  always_comb begin
    backend_over_urgent = |mnu_fetch_sel.urgent_lost
        && |(mnu_fetch_sel.restart_taken & mnu_fetch_sel.restart_backend);
    insistent_granted = 1'b0;
    for (int p = 0; p < FetchPorts; p++) begin
      insistent_granted |= mnu_fetch_sel.pick_q[p].valid && mnu_fetch_sel.pick_urgent_q[p]
          && mnu_fetch_sel.pick_lead_q[p] && mnu_fetch_sel.issued[mnu_fetch_sel.pick_q[p].thread] != '0;
    end
  end

  // Compare chosen and passed-over threads
  always_comb begin
    restarts = 0;
    urgent_over_restart = 1'b0;
    aging_override = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      restarts += int'(mnu_fetch_sel.restart_fetch_i[t] && mnu_fetch_sel.fetchable[t]);
      for (int d = 0; d < Threads; d++) begin
        if (d != t && mnu_fetch_sel.chosen[t] && mnu_fetch_sel.cand[d] && !mnu_fetch_sel.chosen[d]) begin
          urgent_over_restart |= mnu_fetch_sel.cand_class[t] == ClassUrgent
              && mnu_fetch_sel.cand_class[d] == ClassRestart;

          // The passed-over thread would have won on the policy alone
          if ((mnu_fetch_sel.cand_class[t] == ClassAged || mnu_fetch_sel.cand_class[t] == ClassUrgent)
              && mnu_fetch_sel.cand_class[d] == ClassNormal) begin
            if (mnu_fetch_sel.policy_i == FETCH_POLICY_ICOUNT) begin
              aging_override |= mnu_fetch_sel.icount_i[d] < mnu_fetch_sel.icount_i[t]
                  || (mnu_fetch_sel.icount_i[d] == mnu_fetch_sel.icount_i[t]
                      && mnu_fetch_sel.distance[d] < mnu_fetch_sel.distance[t]);
            end else begin
              aging_override |= mnu_fetch_sel.distance[d] < mnu_fetch_sel.distance[t];
            end
          end
        end
      end
    end
    two_restarts = restarts >= 2;
  end

  cover_R3_two_restarts_one_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni) two_restarts);
  cover_R8_last_parcel_restart_pair: cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(mnu_fetch_sel.restart_taken & mnu_fetch_sel.bus_pair));
  cover_R8_held_restart_pair: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_fetch_sel.take_second && mnu_fetch_sel.pair[mnu_fetch_sel.thread_a]);
  cover_T2_claim_cancelled: cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(mnu_fetch_sel.restart_valid & mnu_fetch_sel.squash_next_i));
  cover_T3_pick_lost: cover property (@(posedge clk_i) disable iff (!rst_ni) |mnu_fetch_sel.lost);
  cover_T4_two_bus_restarts: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(mnu_fetch_sel.restart_taken) == 2);
  cover_T10_fill_aged: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_fetch_sel.fill_aged && mnu_fetch_sel.fill_grant_o);
  cover_R12_urgent_over_restart: cover property (@(posedge clk_i) disable iff (!rst_ni) urgent_over_restart);
  cover_F1_backend_over_urgent: cover property (@(posedge clk_i) disable iff (!rst_ni) backend_over_urgent);
  cover_F1_insistent_granted: cover property (@(posedge clk_i) disable iff (!rst_ni) insistent_granted);
  cover_S5_two_windows_same_bit5: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_fetch_sel.req_o[0].valid && mnu_fetch_sel.req_o[1].valid
      && mnu_fetch_sel.req_o[0].window[5] == mnu_fetch_sel.req_o[1].window[5]);

  cover_fetch_policy_icount: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fetching && mnu_fetch_sel.policy_i == FETCH_POLICY_ICOUNT);
  cover_fetch_policy_round_robin: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fetching && mnu_fetch_sel.policy_i == FETCH_POLICY_ROUND_ROBIN);
  cover_aging_override: cover property (@(posedge clk_i) disable iff (!rst_ni) aging_override);

endmodule

bind mnu_fetch_sel cover_fetch_sel u_cover_fetch_sel (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
