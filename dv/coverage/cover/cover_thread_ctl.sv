// Cover points of thread control

module cover_thread_ctl
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  logic [Threads-1:0] enabled_running_q;
  logic [Threads-1:0] from_predecode_q;
  logic enable_cleared;
  logic second_redirect;
  logic predecode_waits;

  // Note each thread's running enable and the source of its last restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_running_q <= '0;
      from_predecode_q <= '0;
    end else begin
      enabled_running_q <= mnu_thread_ctl.enable_q & mnu_thread_ctl.running_q;
      for (int t = 0; t < Threads; t++) begin
        if ((mnu_thread_ctl.be_take[t] || mnu_thread_ctl.pd_take[t])) begin
          from_predecode_q[t] <= !mnu_thread_ctl.be_take[t];
        end
      end
    end
  end

  always_comb begin
    enable_cleared = |(enabled_running_q & mnu_thread_ctl.running_q & ~mnu_thread_ctl.enable_q);
    second_redirect = |((mnu_thread_ctl.be_take | mnu_thread_ctl.pd_take) & mnu_thread_ctl.pend_pred_q);
    predecode_waits = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        predecode_waits |= u != t && mnu_thread_ctl.pend_fetch_q[t] && from_predecode_q[t]
            && !(mnu_thread_ctl.be_take[t] || mnu_thread_ctl.pd_take[t]) && mnu_thread_ctl.be_take[u] && mnu_thread_ctl.new_restart[u];
      end
    end
  end

  cover_R4_redirect_before_restart_prediction: cover property (@(posedge clk_i) disable iff (!rst_ni)
      second_redirect);
  cover_R9_enable_cleared_running: cover property (@(posedge clk_i) disable iff (!rst_ni) enable_cleared);
  cover_S6_predecode_restart_before_backend: cover property (@(posedge clk_i) disable iff (!rst_ni)
      predecode_waits);

endmodule

bind mnu_thread_ctl cover_thread_ctl u_cover_thread_ctl (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
