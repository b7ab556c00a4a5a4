// Cover points of deliver

module cover_deliver
  import mnu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  logic redirect_with_held;

  // Predecode squash while older slots of its thread wait in the skid buffer
  always_comb begin
    redirect_with_held = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      redirect_with_held |= mnu_deliver.squash_i[t].valid && !mnu_deliver.squash_i[t].backend
          && mnu_deliver.skid_count_q[t] != '0;
    end
  end

  cover_R17_predecode_redirect_held_slots: cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_with_held);

endmodule

bind mnu_deliver cover_deliver u_cover_deliver (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
