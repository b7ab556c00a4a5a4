// Fetch pick review cases

module tb_fetch_review;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  `include "tb_fetch_sel_bench.svh"

  // Drop a stale pick of a thread redirected on the port, in each class it can hold
  task automatic case_stale_pick();
    string names[3] = '{"others", "urgent", "restart"};
    $display("fetch_review: stale picks of a thread redirected on the port");
    for (int variant = 0; variant < 3; variant++) begin
      quiet();
      offer(0, 0, 10 + variant);
      if (variant == 1) wait_count_i[0] = WaitW'(UrgentWait);
      if (variant == 2) restart_fetch_i[0] = 1'b1;
      squash_next_i[0] = 1'b1;
      #1;
      check(pick_port(0) == 0, $sformatf("%s: thread 0 is picked beside its redirect", names[variant]));
      step();

      squash_next_i = '0;
      wait_count_i = '0;
      squash(0, window_in(0, 20 + variant), 2, 1'b1);
      #1;
      check(issue_o[0] == 2'd1 && req_o[0].valid && req_o[0].window == window_in(0, 20 + variant)
            && req_o[0].epoch == epoch_o[0] + 1'b1,
            $sformatf("%s: the bus restart takes its bank in its squash cycle", names[variant]));
      check(!lost_o[0].valid && !issued_window(0, window_in(0, 10 + variant)),
            $sformatf("%s: the stale pick is dropped, not lost", names[variant]));
      check(advance_o[0] == 2'(1 + picked(0)),
            $sformatf("%s: the fetch pointer moves past the bus window and the new pick", names[variant]));
      step();
    end
  endtask

  // Kill a pick made on an assumed outcome that the port redirect changes
  task automatic case_cancel_outcome();
    logic [VaW-1:5] target;
    $display("fetch_review: three bus restarts and a second redirect of the back-end thread");
    quiet();
    offer(3, 1, 30);
    wait_count_i[3] = WaitW'(UrgentWait);
    target = window_in(3, 33);
    squash(0, window_in(0, 31), 3, 1'b1);
    squash(1, window_in(1, 32), 15, 1'b0);
    squash(2, target, 3, 1'b0);
    squash_next_i[0] = 1'b1;
    #1;
    check(u_dut.expect_taken[2] && !u_dut.expect_taken[1],
          "without the cancel, threads 0 and 2 would issue and the pair would wait");
    check(issue_o[0] == 2'd0 && issue_o[1] == 2'd2 && issue_o[2] == 2'd0,
          "with the cancel the pair takes both ports and thread 2 waits");
    check(pick_port(3) == 0 && pick_port(2) == 1
          && u_dut.pick_d[1].window == target + 1'b1,
          "the urgent thread and the window behind thread 2's assumed bus window are picked");
    check(advance_o[2] == 2'd0, "thread 2's fetch pointer stays at its restart window");
    step();

    squash_i = '0;
    squash_next_i = '0;
    squash(0, window_in(1, 34), 3, 1'b1);
    restart_fetch_i[1] = 1'b0;
    offer_i[1] = '0;
    offer_restart(2, target);
    #1;
    check(!issued_window(2, target + 1'b1) && issue_o[2] == 2'd0,
          "the window picked behind thread 2's assumed bus window is killed");
    check(pick_port(2) >= 0 && u_dut.pick_d[pick_port(2)].window == target,
          "thread 2 is picked again from its restart window");
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    offer_i[2] = '0;
    #1;
    check(issued_window(2, target) && restart_fetch_grant_o[2],
          "thread 2's restart window issues and its restart is granted");
    step();
    idle_inputs();
  endtask

  // Issue three restarts of one squash cycle out of their age order
  task automatic case_issue_order();
    $display("fetch_review: three restarts of one squash cycle in banks 0, 0 and 2");
    quiet();
    squash(0, window_in(0, 70), 2, 1'b1);
    squash(1, window_in(0, 71), 2, 1'b0);
    squash(2, window_in(2, 72), 2, 1'b0);
    #1;
    check(issue_o == {2'd0, 2'd1, 2'd0, 2'd1} && req_o[0].thread == 0 && req_o[1].thread == 2,
          "the back-end restart and the younger restart in another bank issue in the squash cycle");
    check(pick_port(1) >= 0 && u_dut.pick_d[pick_port(1)].window == window_in(0, 71),
          "the restart between them is picked from its first window");
    step();

    squash_i = '0;
    restart_fetch_i = 4'b0010;
    offer_i[0] = '0;
    offer_i[2] = '0;
    #1;
    check(issued_window(1, window_in(0, 71)) && restart_fetch_grant_o == 4'b0010,
          "it issues one cycle after the squash cycle");
    step();
    idle_inputs();
  endtask

  // Keep one thread within its room
  task automatic case_room();
    $display("fetch_review: one thread with little room");
    quiet();
    offer(0, 0, 40, 1);
    align_free_i[0] = AlignFreeW'(1);
    #1;
    check(picked(0) == 1, "room 1 takes one window");
    align_free_i[0] = AlignFreeW'(2);
    #1;
    check(picked(0) == 2, "room 2 takes both windows");
    align_free_i[0] = AlignFreeW'(3);
    #1;
    check(picked(0) == 2, "three free buffers take both windows");
    step();
    #1;
    check(picked(0) == 1, "two picked windows leave room 1");
    step();
    #1;
    check(picked(0) == 0, "two windows in F1 and one picked leave no room");
    step();
    idle_inputs();
  endtask

  // Let the port redirect of an insistent thread make a bus restart lose
  // Thread 0 lost an urgent pick and leads with its next one in bank 0. Without the cancel it
  // issues beside the predecode bus restart of thread 2 in bank 2, while the two-window back-end
  // bus restart of thread 1 waits. The back-end redirect of thread 0 on the port removes its
  // claim, thread 1 takes both ports, and thread 2's bus restart loses.
  task automatic case_cancel_insistent();
    $display("fetch_review: port redirect of an insistent thread beside a two-window bus restart");
    quiet();
    offer(0, 0, 90);
    wait_count_i[0] = WaitW'(UrgentWait);
    #1;
    check(pick_port(0) == 0, "thread 0 is picked as urgent");
    step();
    squash(3, window_in(0, 91), 2, 1'b1);
    wait_count_i[0] = WaitW'(UrgentWait + 1);
    #1;
    check(lost_o[0].valid, "the urgent pick loses bank 0 to a back-end restart");
    step();
    squash_i = '0;
    restart_fetch_i[3] = 1'b0;
    offer_i[3] = '0;
    wait_count_i[0] = WaitW'(UrgentWait + 2);
    #1;
    check(u_dut.insistent_q[0] && pick_port(0) == 0 && u_dut.pick_lead_d[0],
          "the insistent thread is picked again, and its pick leads");
    step();

    squash(1, window_in(0, 92), 15, 1'b1);
    squash(2, window_in(2, 93), 2, 1'b0);
    squash_next_i[0] = 1'b1;
    #1;
    check(u_dut.expect_taken == 4'b0100, "without the cancel thread 2's bus restart would issue");
    check(issue_o[1] == 2'd2 && issue_o[2] == '0 && issue_o[0] == '0,
          "with the cancel thread 1 takes both ports and thread 2's bus restart loses");
    step();

    squash_i = '0;
    squash_next_i = '0;
    restart_fetch_i[1] = 1'b0;
    offer_i[1] = '0;
    offer_restart(2, window_in(2, 93));
    #1;
    check(u_dut.kill_q[2] && issue_o[2] == '0, "any pick of thread 2 on the assumed outcome is killed");
    check(pick_port(2) >= 0 && u_dut.pick_d[pick_port(2)].window == window_in(2, 93),
          "thread 2 is picked again from its restart window");
    step();
    idle_inputs();
  endtask

  initial begin
    rst_ni = 1'b0;
    idle_inputs();
    $display("fetch_review: starting");
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    case_stale_pick();
    case_cancel_outcome();
    case_issue_order();
    case_room();
    case_cancel_insistent();

    finish_test("fetch_review unit test");
  end

  // Give up on a hang
  initial begin
    #1ms;
    $fatal(1, "fetch_review unit test timed out");
  end

endmodule
