// One live prediction per thread

module fv_pred_once_check
  import mnu_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input slot_kind_e            kind_p1_i,
  input logic [TidW-1:0]       thread_p1_i,
  input squash_t [Threads-1:0] squash_i,
  input slot_kind_e            kind_p2_i,
  input logic [TidW-1:0]       thread_p2_i,
  input slot_kind_e            kind_p3_i,
  input logic [TidW-1:0]       thread_p3_i
);

  logic [Threads-1:0] live_p1;
  logic [Threads-1:0] live_p2;
  logic [Threads-1:0] live_p3;
  logic [Threads-1:0][1:0] live_count;

  // Count live predictions per thread
  // A squash kills the thread's P2 and P3 in its own cycle, while a P1 slot of
  // that cycle is the restart and stays live.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      live_p1[t] = kind_p1_i == SLOT_PREDICT && thread_p1_i == TidW'(t);
      live_p2[t] = kind_p2_i == SLOT_PREDICT && thread_p2_i == TidW'(t) && !squash_i[t].valid;
      live_p3[t] = kind_p3_i == SLOT_PREDICT && thread_p3_i == TidW'(t) && !squash_i[t].valid;
      live_count[t] = 2'(live_p1[t]) + 2'(live_p2[t]) + 2'(live_p3[t]);
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    a_one_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_count[t] <= 2'd1)
    else $error("thread %0d has %0d live predictions in P1 to P3", t,
                $sampled(live_count[t]));
  end

endmodule
