// Urgent pick and issue check

module fv_urgent_pick_check
  import mnu_pkg::*;
(
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic [Threads-1:0]                 fetchable_i,
  input logic [Threads-1:0]                 wait_urgent_i,
  input logic [Threads-1:0]                 wait_aged_i,
  input logic [Threads-1:0]                 restart_fetch_i,
  input logic [Threads-1:0][WaitW-1:0]      wait_count_i,
  input logic [Threads-1:0][Threads-1:0]    restart_older_i,
  input logic [Threads-1:0][IcountSumW-1:0] icount_i,
  input fetch_policy_e                      policy_i,
  input logic [Threads-1:0][Threads-1:0]    fetch_above_i,
  input logic [Threads-1:0][Threads-1:0]    fetch_plain_above_i,
  input logic [Threads-1:0]                 squashed_i,
  input logic [Threads-1:0][BankW-1:0]      bank_i,
  input fetch_req_t [FetchPorts-1:0]        pick_i,
  input fetch_req_t [FetchPorts-1:0]        pick_q_i,
  input logic [FetchPorts-1:0]              protect_q_i,
  input logic [FetchPorts-1:0]              lead_q_i,
  input logic [FetchPorts-1:0]              urgent_q_i,
  input logic [Threads-1:0]                 insistent_q_i,
  input logic [Threads-1:0]                 waiting_i,
  input logic [Threads-1:0]                 drop_i,
  input logic [Threads-1:0]                 cancel_i,
  input logic [Threads-1:0]                 backend_i,
  input logic [Threads-1:0]                 bus_claim_i,
  input logic [Threads-1:0]                 expect_taken_i,
  input logic [Threads-1:0]                 restart_taken_i,
  input fetch_req_t [FetchPorts-1:0]        req_i
);

  logic [Threads-1:0] urgent;
  logic [Threads-1:0] pick_live;
  logic [Threads-1:0] picked;
  logic [Threads-1:0] issued;
  logic urgent_first;
  logic urgent_second;
  logic [FetchPorts-1:0] protected_live;
  logic backend_taken;
  logic [Threads-1:0] urgent_lost;
  logic [Threads-1:0] urgent_lost_q;
  logic [Threads-1:0] waiting_q;
  logic [Threads-1:0] may_yield;
  logic [Threads-1:0] yielded;
  logic [Threads-1:0] yielded_q;

  // Find each thread in the new pick and on the ports
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      picked[t] = 1'b0;
      issued[t] = 1'b0;
      for (int p = 0; p < FetchPorts; p++) begin
        if (pick_i[p].valid && pick_i[p].thread == TidW'(t)) begin
          picked[t] = 1'b1;
        end
        if (req_i[p].valid && req_i[p].thread == TidW'(t)) begin
          issued[t] = 1'b1;
        end
      end
    end
  end

  // Find threads whose registered pick is not dropped
  always_comb begin
    pick_live = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      if (pick_q_i[p].valid && !drop_i[pick_q_i[p].thread]) begin
        pick_live[pick_q_i[p].thread] = 1'b1;
      end
    end
  end

  // Classify the slots of the new pick
  // A squashed thread, and one whose registered pick is not dropped, picks as if its wait
  // were over, because the squash or the issue ends it.
  assign urgent = wait_urgent_i & ~squashed_i & ~pick_live;
  assign urgent_first = pick_i[0].valid && urgent[pick_i[0].thread];
  assign urgent_second = pick_i[1].valid && pick_i[1].thread != pick_i[0].thread
      && urgent[pick_i[1].thread];

  // Find urgent threads that may yield to a back-end restart whose bus claim lost in their bank
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      may_yield[t] = 1'b0;
      for (int r = 0; r < Threads; r++) begin
        if (r != t && squashed_i[r] && backend_i[r] && bus_claim_i[r] && restart_fetch_i[r]
            && !expect_taken_i[r] && bank_i[r] == bank_i[t]) begin
          may_yield[t] = 1'b1;
        end
      end
      may_yield[t] = may_yield[t] && !insistent_q_i[t] && !restart_fetch_i[t];
      yielded[t] = fetchable_i[t] && urgent[t] && may_yield[t] && !picked[t];
    end
  end

  // Find registered protected picks whose thread is neither dropped nor cancelled
  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      protected_live[p] = pick_q_i[p].valid && protect_q_i[p] && !drop_i[pick_q_i[p].thread]
          && !cancel_i[pick_q_i[p].thread];
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    // Pick a fetchable urgent thread unless other urgent threads hold both slots or its bank,
    // or it yields
    a_urgent_picked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(fetchable_i[t] && urgent[t]) || picked[t] || may_yield[t]
        || (urgent_first && (window_bank(pick_i[0].window) == bank_i[t] || urgent_second)))
    else $error("urgent thread %0d left out of the pick", t);
  end

  // Find a back-end restart taken from the bus and urgent picks that lost
  always_comb begin
    backend_taken = |(backend_i & restart_taken_i);
    urgent_lost = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      if (protected_live[p] && urgent_q_i[p] && !issued[pick_q_i[p].thread]) begin
        urgent_lost[pick_q_i[p].thread] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_lost_q <= '0;
      waiting_q <= '0;
      yielded_q <= '0;
    end else begin
      urgent_lost_q <= urgent_lost;
      waiting_q <= waiting_i;
      yielded_q <= yielded;
    end
  end

  for (genvar p = 0; p < FetchPorts; p++) begin : g_port
    // Issue a lead pick unless its thread is squashed, killed or cancelled
    a_lead_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(protected_live[p] && lead_q_i[p]) || issued[pick_q_i[p].thread])
    else $error("lead pick on port %0d of thread %0d not issued", p, pick_q_i[p].thread);

    // Lose another protected pick only to a back-end restart on the bus
    a_protected_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !protected_live[p] || issued[pick_q_i[p].thread] || backend_taken)
    else $error("protected pick on port %0d of thread %0d lost to no back-end restart", p,
                pick_q_i[p].thread);
  end

  // Rank threads as thread control registers the order
  function automatic logic [1:0] fetch_class(int t, logic urgency);
    return urgency && wait_urgent_i[t] ? 2'd3 : restart_fetch_i[t] ? 2'd2 : wait_aged_i[t] ? 2'd1
                                                                                          : 2'd0;
  endfunction

  logic [1:0][Threads-1:0][Threads-1:0] above;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int t = 0; t < Threads; t++) begin
        for (int u = 0; u < Threads; u++) begin
          if (t == u) begin
            above[o][t][u] = 1'b0;
          end else if (fetch_class(t, o == 0) != fetch_class(u, o == 0)) begin
            above[o][t][u] = fetch_class(t, o == 0) > fetch_class(u, o == 0);
          end else if (fetch_class(t, o == 0) == 2'd2) begin
            above[o][t][u] = restart_older_i[t][u];
          end else if (fetch_class(t, o == 0) != 2'd0) begin
            above[o][t][u] = wait_count_i[t] > wait_count_i[u];
          end else begin
            above[o][t][u] = policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];
          end
        end
      end
    end
  end

  // Take the registered fetch orders, with and without urgency, from the classes and counts
  a_fetch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_above_i == above[0] && fetch_plain_above_i == above[1])
  else $error("fetch order does not match the classes and counts");

  for (genvar t = 0; t < Threads; t++) begin : g_insistent
    // Keep a thread insistent for the rest of its wait once an urgent pick is lost or it yields
    // The wait count restarts from 0 after every cycle in which the thread does not wait.
    a_urgent_lost_insists :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(urgent_lost_q[t] || yielded_q[t]) || insistent_q_i[t] || !waiting_q[t])
    else $error("thread %0d lost an urgent pick or yielded and is not insistent", t);

    a_insistent_waits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !insistent_q_i[t] || waiting_q[t])
    else $error("thread %0d insistent after a cycle without a wait", t);
  end

endmodule
