// Cover points of predecode

module cover_predecode
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  logic held;
  logic longest_rvc_end;

  always_comb begin
    held = 1'b0;
    longest_rvc_end = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      held |= mnu_pd_check.lane_valid[l] && mnu_pd_check.hold_here[l];

      // Compressed transfer in the last parcel of a 128-parcel entry
      longest_rvc_end |= mnu_pd_check.lane_valid[l] && mnu_pd_check.inst[l].length_known
          && mnu_pd_check.inst[l].entry_last && (mnu_pd_check.inst[l].decoded.kind != END_FALL)
          && mnu_pd_check.inst[l].raw[1:0] != 2'b11
          && mnu_pd_check.inst[l].offset == LenW'(MaxStreamParcels - 1);
    end
  end

  cover_S1_transfer_held_length_unknown: cover property (@(posedge clk_i) disable iff (!rst_ni) held);
  cover_max_stream_compressed_branch: cover property (@(posedge clk_i) disable iff (!rst_ni) longest_rvc_end);

endmodule

bind mnu_pd_check cover_predecode u_cover_predecode (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
