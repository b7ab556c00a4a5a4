// Cover points of predictor training

module cover_pred_train
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  cover_R18_trap_entry_after_open_stream: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_pred_train.entry_valid_q && mnu_pred_train.open_valid
      && mnu_pred_train.entry_q.end_type == END_TRAP);

endmodule

bind mnu_pred_train cover_pred_train u_cover_pred_train (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
