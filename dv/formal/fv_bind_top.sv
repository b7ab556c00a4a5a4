// Checker binding for the top level

bind mnu_top fv_fetch_wait_check u_fetch_wait_check (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .fetchable_i     (obs_fetchable),
  .squash_i        (squash),
  .redirect_taken_i(squash_next),
  .req_i           (fetch_req),
  .wait_count_i    (wait_count)
);
