// Cover points of prediction selection

module cover_pred_sel
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  logic predicting;
  logic last_free;
  logic forced_held;

  assign predicting = mnu_pred_sel.pred_req_o.kind == SLOT_PREDICT;
  assign last_free = predicting && !mnu_pred_sel.pick_d.restart
      && mnu_pred_sel.ftq_entries_i[mnu_pred_sel.pred_req_o.thread] == FtqCountW'(FtqDepth - 1);
  assign forced_held = mnu_pred_sel.train_req_i.valid && mnu_pred_sel.train_req_i.forced
      && !mnu_pred_sel.pick_d.restart && !mnu_pred_sel.pick_d.forced;

  cover_R10_prediction_last_free_entry: cover property (@(posedge clk_i) disable iff (!rst_ni) last_free);
  cover_R11_forced_training_held: cover property (@(posedge clk_i) disable iff (!rst_ni) forced_held);

  cover_pred_policy_round_robin: cover property (@(posedge clk_i) disable iff (!rst_ni)
      predicting && mnu_pred_sel.policy_i == PRED_POLICY_ROUND_ROBIN);
  cover_pred_policy_icount: cover property (@(posedge clk_i) disable iff (!rst_ni)
      predicting && mnu_pred_sel.policy_i == PRED_POLICY_ICOUNT);
  cover_pred_policy_ftq_entries: cover property (@(posedge clk_i) disable iff (!rst_ni)
      predicting && mnu_pred_sel.policy_i == PRED_POLICY_FTQ_ENTRIES);
  cover_pred_policy_ftq_insts: cover property (@(posedge clk_i) disable iff (!rst_ni)
      predicting && mnu_pred_sel.policy_i == PRED_POLICY_FTQ_INSTS);

endmodule

bind mnu_pred_sel cover_pred_sel u_cover_pred_sel (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
