// Urgent pick and issue check

module fv_urgent_pick_check
  import mnu_pkg::*;
(
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic [Threads-1:0]                 fetchable_i,
  input logic [Threads-1:0]                 wait_urgent_i,
  input logic [Threads-1:0]                 squashed_i,
  input logic [Threads-1:0][BankW-1:0]      bank_i,
  input fetch_req_t [FetchPorts-1:0]        pick_i,
  input fetch_req_t [FetchPorts-1:0]        pick_q_i,
  input logic [FetchPorts-1:0]              protect_q_i,
  input logic [Threads-1:0]                 drop_i,
  input logic [Threads-1:0]                 cancel_i,
  input fetch_req_t [FetchPorts-1:0]        req_i
);

  logic [Threads-1:0] urgent;
  logic [Threads-1:0] pick_live;
  logic [Threads-1:0] picked;
  logic [Threads-1:0] issued;
  logic urgent_first;
  logic urgent_second;
  logic [FetchPorts-1:0] protected_live;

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

  // Find registered protected picks whose thread is neither dropped nor cancelled
  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      protected_live[p] = pick_q_i[p].valid && protect_q_i[p] && !drop_i[pick_q_i[p].thread]
          && !cancel_i[pick_q_i[p].thread];
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    // Pick a fetchable urgent thread unless other urgent threads hold both slots or its bank
    a_urgent_picked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(fetchable_i[t] && urgent[t]) || picked[t]
        || (urgent_first && (window_bank(pick_i[0].window) == bank_i[t] || urgent_second)))
    else $error("urgent thread %0d left out of the pick", t);
  end

  for (genvar p = 0; p < FetchPorts; p++) begin : g_port
    // Issue a protected pick unless its thread is squashed, killed or cancelled
    a_protected_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !protected_live[p] || issued[pick_q_i[p].thread])
    else $error("protected pick on port %0d of thread %0d not issued", p, pick_q_i[p].thread);
  end

endmodule
