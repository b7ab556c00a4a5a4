// Restart latency against the fetch pick

module tb_fetch_bound;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int unsigned HalfPeriod = 5;

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Inputs
  fetch_policy_e policy_i;
  logic [Threads-1:0] running_i;
  logic [Threads-1:0] enabled_i;
  logic [Threads-1:0] enabled_next_i;
  logic [Threads-1:0] squash_next_i;
  logic [Threads-1:0] restart_open_i;
  logic [Threads-1:0] be_ready_i;
  logic [Threads-1:0][IcountSumW-1:0] icount_i;
  logic [Threads-1:0][WaitW-1:0] wait_count_i;
  logic [Threads-1:0][Threads-1:0] fetch_above_i;
  logic [Threads-1:0] wait_aged_i;
  logic [Threads-1:0] wait_urgent_i;
  logic [Threads-1:0] restart_fetch_i;
  logic [Threads-1:0][Threads-1:0] restart_older_i;
  fetch_offer_t [Threads-1:0] offer_i;
  squash_t [Threads-1:0] squash_i;
  fetch_stall_t [FetchPorts-1:0] stall_i;
  logic [Threads-1:0] fill_wait_i;
  logic [Threads-1:0] walk_wait_i;
  logic [Threads-1:0][AlignFreeW-1:0] align_free_i;
  logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot_i;
  fill_slot_t fill_req_i;

  // Outputs
  logic [Threads-1:0] restart_fetch_grant_o;
  logic [Threads-1:0][1:0] issue_o;
  logic [Threads-1:0][1:0] advance_o;
  fetch_stall_t [Threads-1:0] lost_o;
  logic fill_grant_o;
  fetch_req_t [FetchPorts-1:0] req_o;
  logic [Threads-1:0][EpochW-1:0] epoch_o;
  logic [Threads-1:0] fetch_waiting_o;
  logic [Threads-1:0] fault_stop_o;
  logic [Threads-1:0] obs_fetchable_o;

  mnu_fetch_sel u_dut (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .policy_i             (policy_i),
    .running_i            (running_i),
    .enabled_i            (enabled_i),
    .enabled_next_i       (enabled_next_i),
    .be_ready_i           (be_ready_i),
    .icount_i             (icount_i),
    .wait_count_i         (wait_count_i),
    .fetch_above_i        (fetch_above_i),
    .wait_aged_i          (wait_aged_i),
    .wait_urgent_i        (wait_urgent_i),
    .restart_fetch_i      (restart_fetch_i),
    .restart_older_i      (restart_older_i),
    .restart_fetch_grant_o(restart_fetch_grant_o),
    .offer_i              (offer_i),
    .restart_open_i       (restart_open_i),
    .advance_o            (advance_o),
    .lost_o               (lost_o),
    .issue_o              (issue_o),
    .squash_i             (squash_i),
    .squash_next_i        (squash_next_i),
    .stall_i              (stall_i),
    .fill_wait_i          (fill_wait_i),
    .walk_wait_i          (walk_wait_i),
    .align_free_i         (align_free_i),
    .align_free_hot_i     (align_free_hot_i),
    .fill_req_i           (fill_req_i),
    .fill_grant_o         (fill_grant_o),
    .req_o                (req_o),
    .epoch_o              (epoch_o),
    .fetch_waiting_o      (fetch_waiting_o),
    .fault_stop_o         (fault_stop_o),
    .obs_fetchable_o      (obs_fetchable_o)
  );

  // Classify waits as thread control does at the reset limit
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      wait_aged_i[t] = wait_count_i[t] >= WaitW'(AgingLimitReset);
      wait_urgent_i[t] = wait_count_i[t] >= WaitW'(UrgentWait);
    end
  end

  // Open every restart entry that the squash offers
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      restart_open_i[t] = squash_i[t].valid && !squash_i[t].stop && offer_i[t].first.valid;
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      align_free_hot_i[t] = AlignFreeHotW'(1) << align_free_i[t];
    end
  end

  // Order threads by class, restart age and wait as thread control registers it
  function automatic int fetch_class(int t);
    if (wait_urgent_i[t]) return 3;
    if (restart_fetch_i[t]) return 2;
    if (wait_aged_i[t]) return 1;
    return 0;
  endfunction

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        if (t == u) begin
          fetch_above_i[t][u] = 1'b0;
        end else if (fetch_class(t) != fetch_class(u)) begin
          fetch_above_i[t][u] = fetch_class(t) > fetch_class(u);
        end else if (fetch_class(t) == 2) begin
          fetch_above_i[t][u] = restart_older_i[t][u];
        end else if (fetch_class(t) != 0) begin
          fetch_above_i[t][u] = wait_count_i[t] > wait_count_i[u];
        end else begin
          fetch_above_i[t][u] = policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];
        end
      end
    end
  end

  // End one cycle
  task automatic step();
    @(posedge clk_i);
    #1;
  endtask

  function automatic logic [VaW-1:5] window_in(int bank, int tag);
    logic [VaW-1:5] window;
    window = '0;
    window[6:5] = 2'(bank);
    window[20:7] = 14'(tag);
    return window;
  endfunction

  task automatic idle_inputs();
    policy_i = FETCH_POLICY_ICOUNT;
    running_i = '1;
    enabled_i = '1;
    enabled_next_i = '1;
    squash_next_i = '0;
    be_ready_i = '1;
    icount_i = '0;
    wait_count_i = '0;
    restart_fetch_i = '0;
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) restart_older_i[t][u] = t < u;
    end
    offer_i = '0;
    squash_i = '0;
    stall_i = '0;
    fill_wait_i = '0;
    walk_wait_i = '0;
    for (int t = 0; t < Threads; t++) align_free_i[t] = AlignFreeW'(MnuDefaultCfg.align_windows);
    fill_req_i = '0;
  endtask

  // Idle until no window is in flight
  task automatic quiet();
    idle_inputs();
    repeat (3) step();
  endtask

  task automatic offer(int t, int bank, int tag, int second_bank = -1);
    offer_i[t] = '0;
    offer_i[t].first.valid = 1'b1;
    offer_i[t].first.thread = TidW'(t);
    offer_i[t].first.window = window_in(bank, tag);
    offer_i[t].second.thread = TidW'(t);
    if (second_bank >= 0) begin
      offer_i[t].second.valid = 1'b1;
      offer_i[t].second.window = window_in(second_bank, tag + 1);
    end
  endtask

  // Offer a restart entry's first two windows, as the FTQ does before the length
  task automatic offer_restart(int t, logic [VaW-1:5] window);
    offer_i[t] = '0;
    offer_i[t].first.valid = 1'b1;
    offer_i[t].first.thread = TidW'(t);
    offer_i[t].first.index = FtqIdxW'(4);
    offer_i[t].first.window = window;
    offer_i[t].first.restart = 1'b1;
    offer_i[t].second = offer_i[t].first;
    offer_i[t].second.window = window + 1'b1;
    offer_i[t].second.speculative = 1'b1;
  endtask

  // Put a squash of thread t on the bus
  task automatic squash(int t, logic [VaW-1:5] window, int parcel, bit backend);
    squash_i[t] = '0;
    squash_i[t].valid = 1'b1;
    squash_i[t].backend = backend;
    squash_i[t].index = FtqIdxW'(3);
    squash_i[t].target = {window, 4'(parcel), 1'b0};
    offer_restart(t, window);
    restart_fetch_i[t] = 1'b1;
  endtask

  function automatic int pick_port(int t);
    for (int p = 0; p < FetchPorts; p++) begin
      if (u_dut.pick_d[p].valid && int'(u_dut.pick_d[p].thread) == t) return p;
    end
    return -1;
  endfunction

  function automatic bit issued_window(int t, logic [VaW-1:5] window);
    for (int p = 0; p < FetchPorts; p++) begin
      if (req_o[p].valid && int'(req_o[p].thread) == t && req_o[p].window == window) return 1'b1;
    end
    return 1'b0;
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
    check(issue_o[0] == 2'd1 && req_o[0].window == window_in(0, 10),
          "the back-end restart takes bank 0 in its squash cycle");
    check(pick_port(1) >= 0 && u_dut.pick_d[pick_port(1)].window == target,
          "the predecode restart is picked from its first window");
    check(issue_o[1] == 2'd1, "two pending restarts: the predecode restart fetches in its squash cycle");
    step();

    squash_i = '0;
    restart_fetch_i[0] = 1'b0;
    offer_i[0] = '0;
    #1;
    check(issued_window(1, target) && restart_fetch_grant_o[1],
          "the predecode restart fetches one cycle after its squash");
    step();
    idle_inputs();
  endtask

  // A lone restart beside an urgent pick in its bank
  task automatic case_urgent_bank();
    $display("fetch_bound: lone restart and an urgent pick in its bank");
    quiet();
    offer(2, 0, 20);
    wait_count_i[2] = WaitW'(UrgentWait);
    #1;
    check(pick_port(2) == 0, "the urgent thread is picked");
    step();

    squash(0, window_in(0, 21), 2, 1'b1);
    #1;
    check(issued_window(2, window_in(0, 20)), "the urgent pick keeps bank 0");
    check(issue_o[0] == 2'd1,
          "an urgent pick counts as one older restart: the restart fetches in its squash cycle");
    step();
    idle_inputs();
  endtask

  // A lone restart behind three urgent threads in its bank
  // Each urgent pick counts as an older restart, so the bound of four pending
  // restarts (cycle 8) needs the first window two cycles after the squash cycle.
  task automatic case_three_urgent();
    int first_issue;
    $display("fetch_bound: lone restart behind three urgent threads in its bank");
    quiet();
    for (int t = 1; t < Threads; t++) begin
      offer(t, 0, 50 + t);
      wait_count_i[t] = WaitW'(UrgentWait + 4 - t);
    end
    step();

    squash(0, window_in(0, 60), 2, 1'b1);
    first_issue = -1;
    for (int c = 0; c < 6 && first_issue < 0; c++) begin
      #1;
      if (issued_window(0, window_in(0, 60))) first_issue = c;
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
    check(first_issue == 3, "the urgent threads issue first, one a cycle");
    check(first_issue >= 0 && first_issue <= 2,
          "three urgent picks count as three older restarts: the first window within two cycles");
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
      check(issue_o[thread] == 2'd1 && !fill_grant_o,
            $sformatf("bus restart %0d takes bank 0 from the young fill write", k));
      step();
      squash_i = '0;
      restart_fetch_i = '0;
      offer_i = '0;
    end
    #1;
    check(u_dut.fill_aged, "the fill write has aged");

    squash(0, window_in(0, 40), 2, 1'b1);
    #1;
    check(issue_o[0] == 2'd1 && issued_window(0, window_in(0, 40)),
          "one restart pending: the restart fetches in its squash cycle, ahead of the aged fill write");
    check(!fill_grant_o, "the aged fill write waits behind the restart");
    check(u_dut.win_a[Threads], "the aged fill write wins the pick for the next cycle");
    step();

    squash_i = '0;
    restart_fetch_i = '0;
    offer_i = '0;
    squash(3, window_in(0, 41), 2, 1'b0);
    #1;
    check(issue_o[3] == 2'd1 && !fill_grant_o,
          "a bus restart goes ahead of the aged fill write that won the pick");
    step();

    squash_i = '0;
    restart_fetch_i = '0;
    offer_i = '0;
    #1;
    check(fill_grant_o, "the aged fill write takes its bank in the first cycle without a restart");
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
    check(pick_port(1) == 0 && !u_dut.pick_protect_d[0], "the aged thread is picked unprotected");
    step();

    offer(1, 2, 71);
    wait_count_i[1] = WaitW'(UrgentWait);
    #1;
    check(issued_window(1, window_in(2, 70)), "the aged pick issues");
    check(u_dut.pick_live[1] && !u_dut.pick_protect_d[0],
          "the thread at the urgent wait is served, so its next pick is not urgent");
    step();

    wait_count_i[1] = '0;
    offer(1, 2, 72);
    squash(0, window_in(2, 73), 2, 1'b1);
    #1;
    check(issue_o[0] == 2'd1 && issued_window(0, window_in(2, 73)),
          "one restart pending: the back-end restart fetches in its squash cycle");
    step();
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
    case_aged_fill();
    case_urgent_as_served();

    finish_test("fetch_bound unit test");
  end

  // Give up on a hang
  initial begin
    #1ms;
    $fatal(1, "fetch_bound unit test timed out");
  end

endmodule
