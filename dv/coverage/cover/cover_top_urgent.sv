// Cover point of the urgent fetch pick

module cover_top_urgent
  import mnu_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic [Threads-1:0] fetchable_i,
  input logic [Threads-1:0] issued_i,
  input logic [Threads-1:0] squash_i
);

  localparam int unsigned WaitUrgent = 11;
  localparam int unsigned RunW = 5;

  logic [Threads-1:0][RunW-1:0] run_q;
  logic [Threads-1:0] urgent_q;
  logic [Threads-1:0] urgent_pick;

  // Count the fetchable cycles without an issue, a lower bound of the wait count
  // A thread fetchable for the urgent wait and in the pick cycle, with no issue in that cycle, is
  // picked as urgent when its window issues in the next cycle without a squash, because only a bus
  // restart can issue a window that the pick did not choose.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      urgent_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        if (fetchable_i[t] && !issued_i[t]) begin
          run_q[t] <= run_q[t] == '1 ? run_q[t] : run_q[t] + 1'b1;
        end else begin
          run_q[t] <= '0;
        end
        urgent_q[t] <= fetchable_i[t] && !issued_i[t] && run_q[t] >= RunW'(WaitUrgent);
      end
    end
  end

  assign urgent_pick = urgent_q & issued_i & ~squash_i;

  cover_urgent_fetch_pick: cover property (@(posedge clk_i) disable iff (!rst_ni) |urgent_pick);

endmodule

bind mnu_top cover_top_urgent u_cover_top_urgent (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .fetchable_i(obs_fetchable),
  .issued_i   ({|fetch_issue[3], |fetch_issue[2], |fetch_issue[1], |fetch_issue[0]}),
  .squash_i   ({squash[3].valid, squash[2].valid, squash[1].valid, squash[0].valid})
);
