// Checker binding for delivery

bind mnu_deliver fv_deliver_hold_check u_hold_check (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .be_slot_i  (be_slot_o),
  .be_ready_i (be_ready_i),
  .squash_i   (squash_i),
  .wait_aged_i(wait_aged_i),
  .group_i    (group_i),
  .take_i     (take_o)
);
