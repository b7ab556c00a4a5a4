// Cover points of the stream predictor

module cover_stream_pred
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  cover_R14_prediction_unwritten_rows: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_stream_pred.kind_p2_q == SLOT_PREDICT && !mnu_stream_pred.l1_row_valid_p2
      && !mnu_stream_pred.l2_row_valid_p2);

endmodule

bind mnu_stream_pred cover_stream_pred u_cover_stream_pred (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
