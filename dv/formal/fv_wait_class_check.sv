// Wait counter and class check

module fv_wait_class_check
  import mnu_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic [Threads-1:0]           waiting_i,
  input logic [Threads-1:0][WaitW-1:0] wait_count_i,
  input logic [Threads-1:0]           wait_aged_i,
  input logic [Threads-1:0]           wait_urgent_i,
  input logic [3:0]                   aging_limit_i,
  input logic [Threads-1:0][Threads-1:0] restart_older_i
);

  localparam logic [WaitW-1:0] WaitMax = '1;

  logic counted_q;
  logic [Threads-1:0] waiting_q;
  logic [Threads-1:0][WaitW-1:0] count_q;
  logic [Threads-1:0][WaitW-1:0] count_next;

  // Keep the last cycle's flag and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      waiting_q <= '0;
      count_q <= '0;
    end else begin
      counted_q <= 1'b1;
      waiting_q <= waiting_i;
      count_q <= wait_count_i;
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      if (!waiting_q[t]) begin
        count_next[t] = '0;
      end else if (count_q[t] == WaitMax) begin
        count_next[t] = WaitMax;
      end else begin
        count_next[t] = count_q[t] + 1'b1;
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    // Count one per waiting cycle and clear otherwise
    a_wait_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !counted_q || wait_count_i[t] == count_next[t])
    else $error("thread %0d: wait count %0d after %0d", t, wait_count_i[t], count_q[t]);

    a_urgent_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_urgent_i[t] == (wait_count_i[t] >= WaitW'(UrgentWait)))
    else $error("thread %0d: urgent flag does not match count %0d", t, wait_count_i[t]);

    // Keep the restart order transitive, so that no three restarts rank in a cycle
    for (genvar u = 0; u < Threads; u++) begin : g_pair
      for (genvar v = 0; v < Threads; v++) begin : g_third
        if (t != u && u != v && t != v) begin : g_distinct
          a_restart_order :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              !(restart_older_i[t][u] && restart_older_i[u][v]) || restart_older_i[t][v])
          else $error("restart order of %0d, %0d, %0d not transitive", t, u, v);
        end
      end
    end

    a_aged_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_aged_i[t] == (wait_count_i[t] >= WaitW'(aging_limit_i)))
    else $error("thread %0d: aged flag does not match count %0d", t, wait_count_i[t]);
  end

endmodule
