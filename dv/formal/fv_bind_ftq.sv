// Checker binding for the FTQ, one checker per thread queue

bind mnu_ftq_thread fv_ftq_ptr_check #(
  .Depth(Depth)
) u_ptr_check (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .retire_ptr_i  (retire_ptr_q),
  .alloc_ptr_i   (alloc_ptr_q),
  .fetch_ptr_i   (u_fetch.fetch_ptr_q),
  .open_i        (open_q),
  .wait_i        (wait_q),
  .release_i     (release_q),
  .valid_i       (valid_q),
  .known_i       (known_q),
  .write_i       (write_now),
  .write_index_i (result_i.index[IdxW-1:0]),
  .retire_i      (retire_now),
  .retire_index_i(retire_i.ftq_index[IdxW-1:0])
);
