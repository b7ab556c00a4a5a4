// Checker binding for the FTQ, one checker per thread of the default build

bind mnu_ftq fv_ftq_ptr_check #(
  .Depth(Depth)
) u_ptr_check_0 (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .retire_ptr_i  (g_thread[0].retire_ptr_q),
  .alloc_ptr_i   (g_thread[0].alloc_ptr_q),
  .fetch_ptr_i   (g_thread[0].fetch_ptr_q),
  .open_i        (g_thread[0].open_q),
  .wait_i        (g_thread[0].wait_q),
  .release_i     (g_thread[0].release_q),
  .valid_i       (g_thread[0].valid_q),
  .known_i       (g_thread[0].known_q),
  .write_i       (g_thread[0].write_now),
  .write_index_i (result_i.index[IdxW-1:0]),
  .retire_i      (g_thread[0].retire_now),
  .retire_index_i(retire_i.ftq_index[IdxW-1:0])
);

bind mnu_ftq fv_ftq_ptr_check #(
  .Depth(Depth)
) u_ptr_check_1 (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .retire_ptr_i  (g_thread[1].retire_ptr_q),
  .alloc_ptr_i   (g_thread[1].alloc_ptr_q),
  .fetch_ptr_i   (g_thread[1].fetch_ptr_q),
  .open_i        (g_thread[1].open_q),
  .wait_i        (g_thread[1].wait_q),
  .release_i     (g_thread[1].release_q),
  .valid_i       (g_thread[1].valid_q),
  .known_i       (g_thread[1].known_q),
  .write_i       (g_thread[1].write_now),
  .write_index_i (result_i.index[IdxW-1:0]),
  .retire_i      (g_thread[1].retire_now),
  .retire_index_i(retire_i.ftq_index[IdxW-1:0])
);

bind mnu_ftq fv_ftq_ptr_check #(
  .Depth(Depth)
) u_ptr_check_2 (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .retire_ptr_i  (g_thread[2].retire_ptr_q),
  .alloc_ptr_i   (g_thread[2].alloc_ptr_q),
  .fetch_ptr_i   (g_thread[2].fetch_ptr_q),
  .open_i        (g_thread[2].open_q),
  .wait_i        (g_thread[2].wait_q),
  .release_i     (g_thread[2].release_q),
  .valid_i       (g_thread[2].valid_q),
  .known_i       (g_thread[2].known_q),
  .write_i       (g_thread[2].write_now),
  .write_index_i (result_i.index[IdxW-1:0]),
  .retire_i      (g_thread[2].retire_now),
  .retire_index_i(retire_i.ftq_index[IdxW-1:0])
);

bind mnu_ftq fv_ftq_ptr_check #(
  .Depth(Depth)
) u_ptr_check_3 (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .retire_ptr_i  (g_thread[3].retire_ptr_q),
  .alloc_ptr_i   (g_thread[3].alloc_ptr_q),
  .fetch_ptr_i   (g_thread[3].fetch_ptr_q),
  .open_i        (g_thread[3].open_q),
  .wait_i        (g_thread[3].wait_q),
  .release_i     (g_thread[3].release_q),
  .valid_i       (g_thread[3].valid_q),
  .known_i       (g_thread[3].known_q),
  .write_i       (g_thread[3].write_now),
  .write_index_i (result_i.index[IdxW-1:0]),
  .retire_i      (g_thread[3].retire_now),
  .retire_index_i(retire_i.ftq_index[IdxW-1:0])
);
