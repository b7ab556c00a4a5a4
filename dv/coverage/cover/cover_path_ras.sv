// Cover points of path history and return stacks

module cover_path_ras
  import mnu_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic [Threads-1:0] top_is_node_i
);

  cover_R2_call_retires_at_checkpoint: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_path_ras.rewrite_o.valid && mnu_path_ras.result_i.valid
      && mnu_path_ras.result_i.thread == mnu_path_ras.rewrite_o.thread
      && top_is_node_i[mnu_path_ras.rewrite_o.thread]);

endmodule

bind mnu_path_ras cover_path_ras u_cover_path_ras (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .top_is_node_i({g_thread[3].top_q == {1'b1, RasIdxW'(rewrite_o.node)},
                  g_thread[2].top_q == {1'b1, RasIdxW'(rewrite_o.node)},
                  g_thread[1].top_q == {1'b1, RasIdxW'(rewrite_o.node)},
                  g_thread[0].top_q == {1'b1, RasIdxW'(rewrite_o.node)}})
);
