// Checker binding for the stream predictor

bind mnu_stream_pred fv_pred_once_check u_pred_once_check (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .kind_p1_i  (req_i.kind),
  .thread_p1_i(req_i.thread),
  .squash_i   (squash_i),
  .kind_p2_i  (kind_p2_q),
  .thread_p2_i(thread_p2_q),
  .kind_p3_i  (kind_p3_q),
  .thread_p3_i(thread_p3_q)
);
