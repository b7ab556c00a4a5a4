// Checker binding for fetch selection

bind mnu_fetch_sel fv_urgent_pick_check u_urgent_pick_check (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .fetchable_i    (fetchable),
  .wait_urgent_i  (wait_urgent_i),
  .wait_aged_i    (wait_aged_i),
  .restart_fetch_i(restart_fetch_i),
  .wait_count_i   (wait_count_i),
  .restart_older_i(restart_older_i),
  .icount_i       (icount_i),
  .policy_i       (policy_i),
  .fetch_above_i  (fetch_above_i),
  .squashed_i     (squashed),
  .bank_i         (first_bank),
  .pick_i         (pick_d),
  .pick_q_i       (pick_q),
  .protect_q_i    (pick_protect_q),
  .lead_q_i       (pick_lead_q),
  .urgent_q_i     (pick_urgent_q),
  .insistent_q_i  (insistent_q),
  .waiting_i      (fetch_waiting_o),
  .drop_i         (drop),
  .cancel_i       (squash_next_i),
  .backend_i      (restart_backend),
  .restart_taken_i(restart_taken),
  .req_i          (req_o)
);
