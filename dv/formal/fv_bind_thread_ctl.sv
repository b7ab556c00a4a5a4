// Checker binding for thread control

bind mnu_thread_ctl fv_wait_class_check u_wait_class_check (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .waiting_i      (fetch_waiting_i),
  .wait_count_i   (wait_q),
  .wait_aged_i    (aged_q),
  .wait_urgent_i  (urgent_q),
  .aging_limit_i  (aging_limit_q),
  .restart_older_i(restart_older_o)
);
