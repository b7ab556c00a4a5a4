// Checker binding for fetch selection

bind mnu_fetch_sel fv_urgent_pick_check u_urgent_pick_check (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .fetchable_i  (fetchable),
  .wait_urgent_i(wait_urgent_i),
  .squashed_i   (squashed),
  .bank_i       (first_bank),
  .pick_i       (pick_d),
  .pick_q_i     (pick_q),
  .protect_q_i  (pick_protect_q),
  .drop_i       (drop),
  .cancel_i     (squash_next_i),
  .req_i        (req_o)
);
