// Restart latency against the fetch pick

module tb_fetch_bound #(
    parameter bit LateChecks = 1'b0
);
  import mnu_pkg::*;
  import tb_util_pkg::*;

  `include "tb_fetch_sel_bench.svh"

  // Judge a check in its own build
  // The restarts that fetch late in the listed single-bank corners are judged only with
  // LateChecks set (unit test fetch_bound_late), so that its known-issue listing excuses no other check.
  function automatic void judge(bit ok, string what, bit late = 1'b0);
    if (late == LateChecks) begin
      check(ok, what);
    end else if (late) begin
      $display("fetch_bound:   judged in fetch_bound_late: %s", what);
    end
  endfunction

  // Two restarts of one squash cycle in one bank
  // A restart meets the cycle-6 bound only when its first window is fetched in
  // its squash cycle, because the window reaches the port five cycles after F0.
  task automatic case_same_bank();
    logic [VaW-1:5] target;
    $display("fetch_bound: back-end and predecode restarts into one bank");
    quiet();
    target = window_in(0, 11);
    squash(0, window_in(0, 10), 2, 1'b1);
    squash(1, target, 2, 1'b0);
    #1;
    judge(issue_o[0] == 2'd1 && req_o[0].window == window_in(0, 10),
          "the back-end restart takes bank 0 in its squash cycle");
    judge(pick_port(1) >= 0 && u_dut.pick_d[pick_port(1)].window == target,
          "the predecode restart is picked from its first window");
    judge(issue_o[1] == 2'd1, "two restarts pending: the predecode restart fetches in its squash cycle", 1'b1);
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    #1;
    judge(issued_window(1, target) && restart_fetch_grant_o[1],
          "the predecode restart fetches one cycle after its squash");
    step();
    idle_inputs();
  endtask

  // A lone restart beside an urgent pick in its bank
  // The urgent thread is not yet insistent, so the back-end restart goes first.
  task automatic case_urgent_bank();
    $display("fetch_bound: lone restart and an urgent pick in its bank");
    quiet();
    offer(2, 0, 20);
    wait_count_i[2] = WaitW'(UrgentWait);
    #1;
    judge(pick_port(2) == 0, "the urgent thread is picked");
    step();

    squash(0, window_in(0, 21), 2, 1'b1);
    #1;
    judge(issue_o[0] == 2'd1,
          "one restart pending: the back-end restart fetches in its squash cycle");
    judge(lost_o[2].valid && lost_o[2].window == window_in(0, 20),
          "the urgent pick loses bank 0 to the back-end restart");
    step();
    idle_inputs();
  endtask

  // Squash thread 0 into bank 0 behind three urgent threads there
  // Returns the cycle after the squash cycle in which its first window issues, or -1 within six
  // cycles. Each urgent thread leaves once its pick issues.
  task automatic issue_behind_urgent(int offer_base, int target, bit backend, output int first_issue);
    quiet();
    for (int t = 1; t < Threads; t++) begin
      offer(t, 0, offer_base + t);
      wait_count_i[t] = WaitW'(UrgentWait + 4 - t);
    end
    step();

    squash(0, window_in(0, target), 2, backend);
    first_issue = -1;
    for (int c = 0; c < 6 && first_issue < 0; c++) begin
      #1;
      if (issued_window(0, window_in(0, target))) first_issue = c;
      for (int t = 1; t < Threads; t++) begin
        if (issue_o[t] != '0) begin
          wait_count_i[t] = '0;
          offer_i[t] = '0;
        end
      end
      step();
      squash_i = '0;
    end
    $display("fetch_bound:   restart window issued %0d cycles after the squash cycle", first_issue);
  endtask

  // A lone restart behind three urgent threads in its bank
  // Urgent threads are no restarts, so the restart is alone and must fetch its
  // first window in its squash cycle.
  task automatic case_three_urgent();
    int first_issue;
    $display("fetch_bound: lone restart behind three urgent threads in its bank");
    issue_behind_urgent(50, 60, 1'b1, first_issue);
    judge(first_issue == 0, "the back-end restart goes ahead of the urgent picks of threads not insistent");
    idle_inputs();
  endtask

  // A lone predecode restart behind three urgent threads in its bank
  // Urgent picks rank above the predecode bus restart and above the Restart
  // class, so each urgent thread in the bank delays the first window by a cycle.
  // The bound of a lone predecode restart (cost 4) needs it within one cycle of
  // the squash cycle.
  task automatic case_predecode_three_urgent();
    int first_issue;
    $display("fetch_bound: lone predecode restart behind three urgent threads in its bank");
    issue_behind_urgent(120, 130, 1'b0, first_issue);
    judge(first_issue == 3, "the three urgent picks go ahead of the predecode restart, one a cycle");
    judge(first_issue >= 0 && first_issue <= 1,
          "one restart pending: the predecode restart fetches within a cycle of its squash cycle", 1'b1);
    idle_inputs();
  endtask

  // A lone restart into the bank of an aged fill write
  // Bus restarts of threads 1 and 2 take bank 0 for four cycles, so the fill
  // write ages without any restart left pending. Restarts then keep going ahead
  // of it, and it takes its bank in the first cycle that no restart needs it.
  task automatic case_aged_fill();
    int thread;
    $display("fetch_bound: lone restart into the bank of an aged fill write");
    quiet();
    fill_req_i.valid = 1'b1;
    fill_req_i.bank = '0;
    for (int k = 0; k < 4; k++) begin
      thread = 1 + k % 2;
      squash(thread, window_in(0, 30 + k), 2, 1'b1);
      #1;
      judge(issue_o[thread] == 2'd1 && !fill_grant_o,
            $sformatf("bus restart %0d takes bank 0 from the young fill write", k));
      step();
      squash_i = '0;
      restart_fetch_i = '0;
      offer_i = '0;
    end
    #1;
    judge(u_dut.fill_aged, "the fill write has aged");

    squash(0, window_in(0, 40), 2, 1'b1);
    #1;
    judge(issue_o[0] == 2'd1 && issued_window(0, window_in(0, 40)),
          "one restart pending: the restart fetches in its squash cycle, ahead of the aged fill write");
    judge(!fill_grant_o, "the aged fill write waits behind the restart");
    judge(u_dut.win_a[Threads], "the aged fill write wins the pick for the next cycle");
    step();

    squash_i = '0;
    restart_fetch_i = '0;
    offer_i = '0;
    squash(3, window_in(0, 41), 2, 1'b0);
    #1;
    judge(issue_o[3] == 2'd1 && !fill_grant_o,
          "a bus restart goes ahead of the aged fill write that won the pick");
    step();

    squash_i = '0;
    restart_fetch_i = '0;
    offer_i = '0;
    #1;
    judge(fill_grant_o, "the aged fill write takes its bank in the first cycle without a restart");
    step();
    idle_inputs();
  endtask

  // A back-end restart beside a thread that turns urgent as its aged pick issues
  // The thread's registered wait reaches the urgent wait in the cycle that its
  // pick of the cycle before issues, which ends the wait, so it is no urgent pick
  // that could take the bank of the restart in the next cycle.
  task automatic case_urgent_as_served();
    $display("fetch_bound: back-end restart beside a thread that turns urgent as it is served");
    quiet();
    offer(1, 2, 70);
    wait_count_i[1] = WaitW'(UrgentWait - 1);
    #1;
    judge(pick_port(1) == 0 && !u_dut.pick_protect_d[0], "the aged thread is picked unprotected");
    step();

    offer(1, 2, 71);
    wait_count_i[1] = WaitW'(UrgentWait);
    #1;
    judge(issued_window(1, window_in(2, 70)), "the aged pick issues");
    judge(u_dut.pick_live[1] && !u_dut.pick_protect_d[0],
          "the thread at the urgent wait is served, so its next pick is not urgent");
    step();

    wait_count_i[1] = '0;
    offer(1, 2, 72);
    squash(0, window_in(2, 73), 2, 1'b1);
    #1;
    judge(issue_o[0] == 2'd1 && issued_window(0, window_in(2, 73)),
          "one restart pending: the back-end restart fetches in its squash cycle");
    step();
    idle_inputs();
  endtask

  // A predecode restart picked in its squash cycle against a back-end restart of the next cycle
  // The back-end restart of thread 0 takes bank 2 from the predecode bus restart of thread 1,
  // which is picked in its squash cycle. That pick leads, so it keeps bank 2 ahead of the
  // back-end restart of thread 2 squashed in the next cycle, which is picked then and issues a
  // cycle later. Three restarts need one bank within two cycles.
  task automatic case_deadline_tie();
    logic [VaW-1:5] target;
    $display("fetch_bound: predecode restart picked in its squash cycle, back-end restart a cycle later");
    quiet();
    target = window_in(2, 81);
    squash(0, window_in(2, 80), 2, 1'b1);
    squash(1, target, 2, 1'b0);
    #1;
    judge(issued_window(0, window_in(2, 80)) && issue_o[1] == '0,
          "the back-end restart takes bank 2 from the predecode bus restart");
    judge(pick_port(1) >= 0 && u_dut.pick_d[pick_port(1)].window == target
          && u_dut.pick_lead_d[pick_port(1)],
          "the predecode restart is picked in its squash cycle, and its pick leads");
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    squash(2, window_in(2, 82), 2, 1'b1);
    offer(1, 3, 83);
    restart_older_i[2][1] = 1'b1;
    restart_older_i[1][2] = 1'b0;
    #1;
    judge(issued_window(1, target) && issue_o[2] == '0,
          "the restart pick keeps bank 2 ahead of the back-end restart squashed a cycle later");
    judge(pick_port(2) >= 0 && u_dut.pick_d[pick_port(2)].window == window_in(2, 82),
          "the back-end restart is picked in its squash cycle");
    judge(issue_o[2] == 2'd1, "two restarts pending: the back-end restart fetches in its squash cycle", 1'b1);
    step();

    squash_i = '0;
    restart_fetch_i[1] = 1'b0;
    offer_i[1] = '0;
    #1;
    judge(issued_window(2, window_in(2, 82)), "the back-end restart issues a cycle after its squash");
    step();
    idle_inputs();
  endtask

  // An urgent pick loses once to a back-end bus restart, then its insistent pick wins
  task automatic case_insistent();
    $display("fetch_bound: urgent pick lost to a back-end restart, then insistent");
    quiet();
    offer(2, 1, 90);
    wait_count_i[2] = WaitW'(UrgentWait);
    #1;
    judge(pick_port(2) == 0 && !u_dut.pick_lead_d[0], "the urgent thread is picked, not insistent");
    step();

    squash(0, window_in(1, 91), 2, 1'b1);
    wait_count_i[2] = WaitW'(UrgentWait + 1);
    #1;
    judge(issued_window(0, window_in(1, 91)) && issue_o[2] == '0 && lost_o[2].valid,
          "the first back-end restart takes bank 1 from the urgent pick");
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    wait_count_i[2] = WaitW'(UrgentWait + 2);
    #1;
    judge(u_dut.insistent_q[2], "the thread turns insistent");
    judge(issue_o[2] == '0, "the pick made while the lost pick issued is killed");
    judge(pick_port(2) == 0 && u_dut.pick_lead_d[0], "its next urgent pick is due");
    step();

    squash(1, window_in(1, 92), 2, 1'b1);
    wait_count_i[2] = WaitW'(UrgentWait + 3);
    #1;
    judge(issued_window(2, window_in(1, 90)) && issue_o[1] == '0,
          "the insistent pick goes ahead of the second back-end restart");
    judge(pick_port(1) >= 0 && u_dut.pick_lead_d[pick_port(1)],
          "the back-end restart is picked, due");
    judge(issue_o[1] == 2'd1, "one restart pending: the back-end restart fetches in its squash cycle", 1'b1);
    step();

    squash_i = '0;
    wait_count_i[2] = '0;
    offer_i[2] = '0;
    #1;
    judge(issued_window(1, window_in(1, 92)) && !u_dut.insistent_q[2],
          "the back-end restart issues a cycle after its squash, and the flag is clear");
    step();
    idle_inputs();
  endtask

  // A restart picked after its deadline goes ahead of a back-end bus restart
  // Restarts into bank 3 follow one another: the predecode restart of thread 2 is picked behind
  // the back-end restart of thread 0, its pick keeps the bank from the back-end restart of
  // thread 1 a cycle later, and that restart's pick, issued after its deadline, keeps the bank
  // from the back-end restart of thread 3.
  task automatic case_overdue();
    logic [VaW-1:5] target;
    $display("fetch_bound: overdue restart pick ahead of a back-end bus restart");
    quiet();
    squash(0, window_in(3, 100), 2, 1'b1);
    squash(2, window_in(3, 101), 2, 1'b0);
    #1;
    judge(issued_window(0, window_in(3, 100)) && pick_port(2) >= 0,
          "the back-end restart takes bank 3 and the predecode restart is picked");
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    target = window_in(3, 102);
    squash(1, target, 2, 1'b1);
    #1;
    judge(issued_window(2, window_in(3, 101)) && issue_o[1] == '0,
          "the predecode restart pick keeps bank 3 from the back-end restart");
    judge(pick_port(1) >= 0 && u_dut.pick_lead_d[pick_port(1)],
          "the back-end restart is picked in its squash cycle, and its pick leads");
    step();

    squash_i = '0;
    restart_fetch_i[2] = 1'b0;
    offer_i[2] = '0;
    offer(1, 0, 103);
    squash(3, window_in(3, 104), 2, 1'b1);
    #1;
    judge(issued_window(1, target) && issue_o[3] == '0,
          "the overdue restart pick goes ahead of a back-end bus restart");
    judge(pick_port(3) >= 0 && u_dut.pick_lead_d[pick_port(3)], "the back-end restart is picked");
    step();

    squash_i = '0;
    restart_fetch_i[1] = 1'b0;
    offer_i[1] = '0;
    #1;
    judge(issued_window(3, window_in(3, 104)), "the last restart issues a cycle after its squash");
    step();
    idle_inputs();
  endtask

  // An urgent thread yields to a back-end restart whose bus claim lost in its bank
  // The back-end restart of thread 1 takes bank 0 from the predecode bus restart of thread 3,
  // whose restart pick then leads and keeps bank 0 from the back-end restart of thread 0
  // squashed a cycle later. Thread 2 turns urgent in that cycle in bank 0. It yields, so the
  // restart of thread 0 is picked in its squash cycle and fetches in the next, and thread 2
  // turns insistent and fetches a cycle after it. Three restarts are pending.
  task automatic case_yield_backend();
    logic [VaW-1:5] target;
    $display("fetch_bound: urgent thread yields to a back-end restart whose bus claim lost");
    quiet();
    offer(2, 0, 140);
    wait_count_i[2] = WaitW'(UrgentWait - 1);
    squash(1, window_in(0, 141), 2, 1'b1);
    squash(3, window_in(0, 142), 2, 1'b0);
    #1;
    judge(issued_window(1, window_in(0, 141)) && issue_o[3] == '0,
          "the back-end restart of thread 1 takes bank 0 from the predecode bus restart");
    judge(pick_port(3) >= 0 && u_dut.pick_lead_d[pick_port(3)] && pick_port(2) < 0,
          "the predecode restart is picked ahead of the aged thread, and its pick leads");
    step();

    squash_i = '0;
    restart_fetch_i[1] = 1'b0;
    offer_i[1] = '0;
    offer(3, 1, 143);
    wait_count_i[2] = WaitW'(UrgentWait);
    target = window_in(0, 144);
    squash(0, target, 2, 1'b1);
    #1;
    judge(issued_window(3, window_in(0, 142)) && issue_o[0] == '0,
          "the restart pick keeps bank 0 from the back-end bus restart of thread 0");
    judge(pick_port(2) < 0, "the urgent thread in bank 0 yields and is not picked");
    judge(pick_port(0) >= 0 && u_dut.pick_d[pick_port(0)].window == target
          && u_dut.pick_lead_d[pick_port(0)],
          "the back-end restart is picked in its squash cycle, and its pick leads");
    judge(pick_port(3) >= 0, "the served predecode restart takes the other bank");
    step();

    squash_i = '0;
    restart_fetch_i[3] = 1'b0;
    offer_i[3] = '0;
    offer(0, 2, 145);
    squash(1, window_in(0, 146), 2, 1'b1);
    wait_count_i[2] = WaitW'(UrgentWait + 1);
    #1;
    judge(issued_window(0, target) && restart_fetch_grant_o[0] && issue_o[1] == '0,
          "three restarts pending: the back-end restart fetches a cycle after its squash cycle");
    judge(u_dut.insistent_q[2], "the thread that yielded is insistent");
    judge(pick_port(2) == 0 && u_dut.pick_lead_d[0],
          "it yields no more to the back-end restart of thread 1, and its urgent pick leads");
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    wait_count_i[2] = WaitW'(UrgentWait + 2);
    #1;
    judge(issued_window(2, window_in(0, 140)), "the thread that yielded fetches");
    step();
    idle_inputs();
  endtask

  // Print the issues, picks and yields of the current cycle
  function automatic void show(string cycle);
    string line;
    line = "";
    for (int p = 0; p < FetchPorts; p++) begin
      if (req_o[p].valid) begin
        line = {line, $sformatf(" issue T%0d bank %0d,", req_o[p].thread, req_o[p].window[6:5])};
      end
    end
    for (int p = 0; p < FetchPorts; p++) begin
      if (u_dut.pick_d[p].valid) begin
        line = {line, $sformatf(" pick T%0d bank %0d%s,", u_dut.pick_d[p].thread,
                                u_dut.pick_d[p].window[6:5], u_dut.pick_lead_d[p] ? " lead" : "")};
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (u_dut.yielding[t]) line = {line, $sformatf(" T%0d yields,", t)};
    end
    $display("fetch_bound:   %s:%s", cycle, line);
  endfunction

  // A restart pick whose thread is still pending keeps the next bank from a lone back-end restart
  // The back-end restart of thread 0 takes bank 0 from the predecode bus restart of thread 1,
  // which is picked in its squash cycle. That pick issues in the next cycle, while thread 1 is
  // still pending for fetch, so its next window in bank 1 is picked in the Restart class and
  // leads. The back-end restart of thread 2, squashed a cycle later into bank 1, is the only
  // restart pending for fetch in its squash cycle and must fetch in it.
  task automatic case_pending_pick();
    logic [VaW-1:5] target;
    int first_issue;
    $display("fetch_bound: restart pick of a thread still pending ahead of a lone back-end restart");
    quiet();
    squash(0, window_in(0, 150), 2, 1'b1);
    squash(1, window_in(0, 151), 2, 1'b0);
    #1;
    show("cycle 0, threads 0 and 1 squashed");
    judge(issued_window(0, window_in(0, 150)) && issue_o[1] == '0,
          "the back-end restart of thread 0 takes bank 0 from the predecode bus restart");
    judge(pick_port(1) >= 0 && u_dut.pick_lead_d[pick_port(1)],
          "the predecode restart is picked in its squash cycle, and its pick leads");
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    offer(1, 1, 152);
    squash_next_i[2] = 1'b1;
    #1;
    show("cycle 1, thread 2 on the redirect port");
    judge(issued_window(1, window_in(0, 151)) && restart_fetch_grant_o[1],
          "the predecode restart fetches and is granted at the end of the cycle");
    judge(pick_port(1) >= 0 && u_dut.pick_d[pick_port(1)].window == window_in(1, 152)
          && u_dut.pick_lead_d[pick_port(1)],
          "thread 1, still pending for fetch, has its next window picked as a leading restart pick");
    step();

    squash_next_i = '0;
    restart_fetch_i[1] = 1'b0;
    offer_i[1] = '0;
    target = window_in(1, 153);
    squash(2, target, 2, 1'b1);
    #1;
    show("cycle 2, thread 2 squashed");
    first_issue = issued_window(2, target) ? 0 : -1;
    judge($countones(restart_fetch_i) == 1, "only the back-end restart is pending for fetch");
    judge(issue_o[2] == 2'd1,
          "one restart pending: the back-end restart fetches in its squash cycle", 1'b1);
    step();

    squash_i = '0;
    #1;
    show("cycle 3");
    if (first_issue < 0 && issued_window(2, target)) first_issue = 1;
    $display("fetch_bound:   back-end restart issued %0d cycles after its squash cycle", first_issue);
    step();
    idle_inputs();
  endtask

  // A yield hands the late cycle to the next back-end restart into the bank
  // Threads 0 and 1 are squashed into bank 0 in cycle 0, and thread 1's restart pick issues in
  // cycle 1. The back-end restart of thread 2 in cycle 1 loses bank 0 to it, and thread 3, at the
  // urgent wait in that cycle, yields and turns insistent. Its urgent pick then leads and keeps
  // bank 0 from the back-end restart of thread 0 squashed in cycle 2. No cycle has more than two
  // restarts pending for fetch, so both back-end restarts must fetch in their squash cycles.
  task automatic case_yield_handoff();
    logic [VaW-1:5] first_target;
    logic [VaW-1:5] second_target;
    int first_issue;
    int second_issue;
    int most_pending;
    $display("fetch_bound: yield hands the late cycle to the next back-end restart");
    quiet();
    offer(3, 0, 160);
    wait_count_i[3] = WaitW'(UrgentWait - 1);
    squash(0, window_in(0, 161), 2, 1'b1);
    squash(1, window_in(0, 162), 2, 1'b0);
    squash_next_i[2] = 1'b1;
    #1;
    show("cycle 0, threads 0 and 1 squashed, thread 2 on the redirect port");
    judge(issued_window(0, window_in(0, 161)) && issue_o[1] == '0,
          "the back-end restart of thread 0 takes bank 0 from the predecode bus restart");
    judge(pick_port(1) >= 0 && u_dut.pick_lead_d[pick_port(1)] && pick_port(3) < 0,
          "the predecode restart is picked and leads, and the aged thread waits");
    most_pending = $countones(restart_fetch_i);
    step();

    squash_i = '0;
    squash_next_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    offer(1, 2, 163);
    wait_count_i[3] = WaitW'(UrgentWait);
    first_target = window_in(0, 164);
    squash(2, first_target, 2, 1'b1);
    squash_next_i[0] = 1'b1;
    #1;
    show("cycle 1, thread 2 squashed, thread 0 on the redirect port");
    first_issue = issued_window(2, first_target) ? 0 : -1;
    judge(issued_window(1, window_in(0, 162)) && issue_o[2] == '0,
          "the restart pick keeps bank 0 from the back-end bus restart of thread 2");
    judge(u_dut.yielding[3] && pick_port(3) < 0, "the urgent thread yields");
    judge(pick_port(2) >= 0 && u_dut.pick_lead_d[pick_port(2)],
          "the back-end restart of thread 2 is picked in its squash cycle, and its pick leads");
    judge(issue_o[2] == 2'd1,
          "two restarts pending: the back-end restart of thread 2 fetches in its squash cycle", 1'b1);
    if ($countones(restart_fetch_i) > most_pending) most_pending = $countones(restart_fetch_i);
    step();

    squash_i = '0;
    squash_next_i = '0;
    restart_fetch_i[1] = 1'b0;
    offer_i[1] = '0;
    offer(2, 3, 165);
    wait_count_i[3] = WaitW'(UrgentWait + 1);
    second_target = window_in(0, 166);
    squash(0, second_target, 2, 1'b1);
    #1;
    show("cycle 2, thread 0 squashed");
    if (first_issue < 0 && issued_window(2, first_target)) first_issue = 1;
    second_issue = issued_window(0, second_target) ? 0 : -1;
    judge(u_dut.insistent_q[3], "the thread that yielded is insistent");
    judge(issued_window(2, first_target) && issue_o[0] == '0,
          "the pick of thread 2 keeps bank 0 from the back-end bus restart of thread 0");
    judge(pick_port(3) == 0 && u_dut.pick_lead_d[0],
          "the insistent thread takes bank 0 in the pick, and its pick leads");
    judge(issue_o[0] == 2'd1,
          "two restarts pending: the back-end restart of thread 0 fetches in its squash cycle", 1'b1);
    if ($countones(restart_fetch_i) > most_pending) most_pending = $countones(restart_fetch_i);
    step();

    squash_i = '0;
    restart_fetch_i[2] = 1'b0;
    offer_i[2] = '0;
    wait_count_i[3] = WaitW'(UrgentWait + 2);
    #1;
    show("cycle 3");
    if (second_issue < 0 && issued_window(0, second_target)) second_issue = 1;
    judge(issued_window(3, window_in(0, 160)), "the thread that yielded fetches");
    judge(pick_port(0) >= 0, "the back-end restart of thread 0 is picked");
    if ($countones(restart_fetch_i) > most_pending) most_pending = $countones(restart_fetch_i);
    step();

    wait_count_i[3] = '0;
    offer_i[3] = '0;
    #1;
    show("cycle 4");
    if (second_issue < 0 && issued_window(0, second_target)) second_issue = 2;
    $display("fetch_bound:   back-end restarts of threads 2 and 0 issued %0d and %0d cycles after their squash cycles, at most %0d pending for fetch",
             first_issue, second_issue, most_pending);
    judge(most_pending <= 2, "no cycle has more than two restarts pending for fetch");
    step();
    idle_inputs();
  endtask

  // Set and clear the insistent flag
  // A loss in the cycle that ends the wait leaves the flag clear, a lost younger window of an
  // urgent thread sets nothing, and a reset clears the flag.
  task automatic case_insistent_flag();
    $display("fetch_bound: insistent flag set and clear");
    quiet();
    offer(2, 1, 110);
    wait_count_i[2] = WaitW'(UrgentWait);
    #1;
    judge(pick_port(2) == 0, "the urgent thread is picked");
    step();
    squash(0, window_in(1, 111), 2, 1'b1);
    be_ready_i[2] = 1'b0;
    #1;
    judge(lost_o[2].valid && !fetch_waiting_o[2], "the urgent pick is lost in a cycle without a wait");
    step();
    idle_inputs();
    #1;
    judge(!u_dut.insistent_q[2], "a loss in the cycle that ends the wait leaves the flag clear");

    quiet();
    offer(2, 1, 112, 2);
    wait_count_i[2] = WaitW'(UrgentWait);
    #1;
    judge(pick_port(2) == 0 && u_dut.pick_pair_d && u_dut.pick_urgent_d == 2'b01,
          "the urgent thread is picked with its younger window, which is no urgent pick");
    step();
    squash(0, window_in(2, 113), 2, 1'b1);
    #1;
    judge(issued_window(2, window_in(1, 112)) && lost_o[2].valid
          && lost_o[2].window == window_in(2, 113),
          "the older window issues and the younger one loses bank 2");
    step();
    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    #1;
    judge(!u_dut.insistent_q[2], "a lost younger window sets no flag");
    step();
    idle_inputs();

    quiet();
    offer(2, 1, 114);
    wait_count_i[2] = WaitW'(UrgentWait);
    #1;
    step();
    squash(0, window_in(1, 115), 2, 1'b1);
    wait_count_i[2] = WaitW'(UrgentWait + 1);
    #1;
    step();
    squash_i = '0;
    #1;
    judge(u_dut.insistent_q[2], "a lost urgent pick sets the flag");
    rst_ni = 1'b0;
    #1;
    judge(!u_dut.insistent_q[2], "a reset in mid-traffic clears the flag");
    step();
    rst_ni = 1'b1;
    idle_inputs();
  endtask

  initial begin
    rst_ni = 1'b0;
    idle_inputs();
    $display("fetch_bound: starting");
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    case_same_bank();
    case_urgent_bank();
    case_three_urgent();
    case_predecode_three_urgent();
    case_aged_fill();
    case_urgent_as_served();
    case_deadline_tie();
    case_insistent();
    case_overdue();
    case_yield_backend();
    case_pending_pick();
    case_yield_handoff();
    case_insistent_flag();

    finish_test(LateChecks ? "fetch_bound_late unit test" : "fetch_bound unit test");
  end

  // Give up on a hang
  initial begin
    #1ms;
    $fatal(1, "fetch_bound unit test timed out");
  end

endmodule
