// Cover points of the FTQ

module cover_ftq
  import mnu_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic [Threads-1:0]  full_i,
  input logic [Threads-1:0]  on_youngest_i
);

  cover_R5_redirect_on_youngest_of_full_queue: cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(full_i & on_youngest_i));
  cover_S3_empty_trap_entry_retired: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_ftq.retire_i.valid && mnu_ftq.retire_i.length == '0);
  cover_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) |full_i);

endmodule

bind mnu_ftq cover_ftq u_cover_ftq (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .full_i       ({g_thread[3].u_thread.full,
                  g_thread[2].u_thread.full,
                  g_thread[1].u_thread.full,
                  g_thread[0].u_thread.full}),
  .on_youngest_i({squash_i[3].valid && !squash_i[3].flush
                    && squash_i[3].index == g_thread[3].u_thread.youngest_idx,
                  squash_i[2].valid && !squash_i[2].flush
                    && squash_i[2].index == g_thread[2].u_thread.youngest_idx,
                  squash_i[1].valid && !squash_i[1].flush
                    && squash_i[1].index == g_thread[1].u_thread.youngest_idx,
                  squash_i[0].valid && !squash_i[0].flush
                    && squash_i[0].index == g_thread[0].u_thread.youngest_idx})
);
