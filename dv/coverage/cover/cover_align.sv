// Cover points of the aligner

module cover_align
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  cover_R7_fall_through_inside_32bit: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mnu_align.extend_o[0].valid || mnu_align.extend_o[1].valid);

endmodule

bind mnu_align cover_align u_cover_align (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
