// Fetch wait bound with thread control

module tb_fetch_wait;
  import mnu_pkg::*;
  import tb_util_pkg::*;
  import tb_fetch_wait_trace_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int WaitBound = 16;
  localparam int RedirectCycles = 24;

  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Inputs
  redirect_t redirect_i;
  pd_redirect_t [Threads-1:0] pd_redirect_i;
  pd_redirect_t [FetchPorts-1:0] traced_pd;
  logic [Threads-1:0] be_ready_i;
  fetch_offer_t [Threads-1:0] offer_i;
  fetch_offer_t [Threads-1:0] offer_built;
  logic [Threads-1:0][AlignFreeW-1:0] align_free_i;
  logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot;

  // Inputs that only the replayed trace drives
  logic replay;
  fetch_offer_t [Threads-1:0] replay_offer;
  logic reg_valid_i;
  logic reg_write_i;
  logic [RegAddrW-1:0] reg_addr_i;
  logic [RegDataW-1:0] reg_wdata_i;
  logic [Threads-1:0][IcountW-1:0] be_icount_i;
  logic [Threads-1:0][HeldW-1:0] align_held_i;
  logic [Threads-1:0][HeldW-1:0] deliver_held_i;
  logic [15:0] train_drops_i;
  logic [Threads-1:0] pred_grant_i;
  fetch_stall_t [FetchPorts-1:0] stall_i;
  logic [Threads-1:0] fill_wait_i;
  logic [Threads-1:0] walk_wait_i;
  fill_slot_t fill_req_i;

  // Connections
  squash_t [Threads-1:0] squash;
  logic [Threads-1:0] running;
  logic [Threads-1:0] enabled;
  logic [Threads-1:0] enabled_next;
  logic [Threads-1:0] squash_next;
  logic [Threads-1:0] restart_open;
  logic [Threads-1:0] restart_pred;
  logic [Threads-1:0] restart_fetch;
  logic [Threads-1:0][Threads-1:0] restart_older;
  logic [Threads-1:0][IcountSumW-1:0] icount;
  logic [Threads-1:0][WaitW-1:0] wait_count;
  logic [Threads-1:0][Threads-1:0] fetch_above;
  logic [Threads-1:0][Threads-1:0] fetch_plain_above;
  logic [Threads-1:0] wait_aged;
  logic [Threads-1:0] wait_urgent;
  fetch_policy_e fetch_policy;
  logic [Threads-1:0] restart_fetch_grant;
  logic [Threads-1:0][1:0] fetch_issue;
  logic [Threads-1:0] fetch_waiting;
  logic [Threads-1:0] fault_stop;
  logic [Threads-1:0] fetchable;
  fetch_req_t [FetchPorts-1:0] fetch_req;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      align_free_hot[t] = AlignFreeHotW'(1) << align_free_i[t];
    end
  end

  mnu_thread_ctl u_thread_ctl (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .redirect_i           (redirect_i),
    .pd_redirect_i        (pd_redirect_i),
    .reg_valid_i          (reg_valid_i),
    .reg_write_i          (reg_write_i),
    .reg_addr_i           (reg_addr_i),
    .reg_wdata_i          (reg_wdata_i),
    .reg_ready_o          (),
    .reg_rvalid_o         (),
    .reg_rdata_o          (),
    .be_icount_i          (be_icount_i),
    .align_held_i         (align_held_i),
    .deliver_held_i       (deliver_held_i),
    .fetch_waiting_i      (fetch_waiting),
    .fetch_issue_i        (fetch_issue),
    .fault_stop_i         (fault_stop),
    .fill_wait_i          (fill_wait_i),
    .walk_wait_i          (walk_wait_i),
    .train_drops_i        (train_drops_i),
    .restart_pred_grant_i (replay ? pred_grant_i : restart_pred),
    .restart_fetch_grant_i(restart_fetch_grant),
    .squash_o             (squash),
    .fence_i_o            (),
    .sfence_o             (),
    .running_o            (running),
    .enabled_o            (enabled),
    .enabled_next_o       (enabled_next),
    .squash_next_o        (squash_next),
    .restart_pred_o       (restart_pred),
    .restart_fetch_o      (restart_fetch),
    .restart_older_o      (restart_older),
    .icount_o             (icount),
    .wait_count_o         (wait_count),
    .wait_aged_o          (wait_aged),
    .wait_urgent_o        (wait_urgent),
    .fetch_above_o        (fetch_above),
    .fetch_plain_above_o  (fetch_plain_above),
    .pred_policy_o        (),
    .fetch_policy_o       (fetch_policy)
  );

  mnu_fetch_sel u_fetch_sel (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .policy_i             (fetch_policy),
    .running_i            (running),
    .enabled_i            (enabled),
    .enabled_next_i       (enabled_next),
    .be_ready_i           (be_ready_i),
    .icount_i             (icount),
    .wait_count_i         (wait_count),
    .fetch_above_i        (fetch_above),
    .fetch_plain_above_i  (fetch_plain_above),
    .wait_aged_i          (wait_aged),
    .wait_urgent_i        (wait_urgent),
    .restart_fetch_i      (restart_fetch),
    .restart_older_i      (restart_older),
    .restart_fetch_grant_o(restart_fetch_grant),
    .offer_i              (offer_i),
    .restart_open_i       (restart_open),
    .advance_o            (),
    .lost_o               (),
    .issue_o              (fetch_issue),
    .squash_i             (squash),
    .squash_next_i        (squash_next),
    .stall_i              (stall_i),
    .fill_wait_i          (fill_wait_i),
    .walk_wait_i          (walk_wait_i),
    .align_free_i         (align_free_i),
    .align_free_hot_i     (align_free_hot),
    .fill_req_i           (fill_req_i),
    .fill_grant_o         (),
    .req_o                (fetch_req),
    .epoch_o              (),
    .fetch_waiting_o      (fetch_waiting),
    .fault_stop_o         (fault_stop),
    .obs_fetchable_o      (fetchable)
  );

  // Measure the wait with the bound monitor of the proof
  int longest[Threads];
  int squash_cycles;
  int squash_issues;

  fv_fetch_wait_check u_wait_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fetchable_i     (fetchable),
    .squash_i        (squash),
    .redirect_taken_i(squash_next),
    .req_i           (fetch_req),
    .wait_count_i    (wait_count)
  );

  function automatic bit issued(int t);
    for (int p = 0; p < FetchPorts; p++) begin
      if (fetch_req[p].valid && int'(fetch_req[p].thread) == t) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A cycle of the thread's own back-end redirect or squash is no waiting cycle, and
  // thread control's count must clear after it.
  int excluded_fetchable;
  int excluded_counted;
  logic [Threads-1:0] excluded_q;

  always @(posedge clk_i) begin
    for (int t = 0; t < Threads; t++) begin
      if (rst_ni && excluded_q[t] && wait_count[t] != '0) excluded_counted++;
      excluded_q[t] = rst_ni && (squash[t].valid || squash_next[t]);
      if (excluded_q[t] && fetchable[t]) excluded_fetchable++;
      if (rst_ni && u_wait_check.waiting[t] && int'(u_wait_check.waited_q[t]) + 1 > longest[t]) begin
        longest[t] = int'(u_wait_check.waited_q[t]) + 1;
      end
    end
    if (rst_ni && squash[2].valid && !squash_next[2]) begin
      squash_cycles++;
      if (issued(2)) squash_issues++;
    end
  end

  // Offer two windows per thread in banks 1 and 2, or the restart window on a squash
  always_comb begin
    offer_built = '0;
    for (int t = 0; t < Threads; t++) begin
      logic [VaW-1:5] window;
      window = '0;
      window[6:5] = 2'd1;
      window[20:7] = 14'(16 * t);
      if (squash[t].valid) window = squash[t].target[VaW-1:5];
      offer_built[t].first.valid = running[t] && !squash[t].stop;
      offer_built[t].first.thread = TidW'(t);
      offer_built[t].first.restart = squash[t].valid;
      offer_built[t].first.window = window;
      offer_built[t].second = offer_built[t].first;
      offer_built[t].second.restart = 1'b0;
      offer_built[t].second.speculative = squash[t].valid;
      offer_built[t].second.window = window + 1'b1;
    end
  end

  // Open a restart entry for every squash but a stop that has a window to offer
  assign offer_i = replay ? replay_offer : offer_built;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      restart_open[t] = squash[t].valid && !squash[t].stop && offer_i[t].first.valid;
    end
  end

  // Drive one cycle
  task automatic step();
    @(negedge clk_i);
    redirect_i = '0;
    pd_redirect_i = '0;
  endtask

  task automatic backend(int t, cause_e cause, int index);
    redirect_i = '0;
    redirect_i.valid = 1'b1;
    redirect_i.thread = TidW'(t);
    redirect_i.cause = cause;
    redirect_i.ftq_index = FtqIdxW'(index);
    redirect_i.target = VaW'(32'h4000 + 32'h40 * index + 32'h4);
    redirect_i.end_type = END_COND;
    redirect_i.length = LenW'(3);
  endtask

  // Clear the inputs that only the replayed trace drives
  task automatic replay_off();
    replay = 1'b0;
    replay_offer = '0;
    reg_valid_i = 1'b0;
    reg_write_i = 1'b0;
    reg_addr_i = '0;
    reg_wdata_i = '0;
    be_icount_i = '0;
    align_held_i = '0;
    deliver_held_i = '0;
    train_drops_i = '0;
    pred_grant_i = '0;
    stall_i = '0;
    fill_wait_i = '0;
    walk_wait_i = '0;
    fill_req_i = '0;
  endtask

  task automatic start(int t);
    rst_ni = 1'b0;
    replay_off();
    redirect_i = '0;
    pd_redirect_i = '0;
    be_ready_i = '1;
    for (int u = 0; u < Threads; u++) align_free_i[u] = AlignFreeW'(MnuDefaultCfg.align_windows);
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    step();
    backend(t, CAUSE_THREAD_START, 0);
    step();
    for (int u = 0; u < Threads; u++) longest[u] = 0;
    squash_cycles = 0;
    squash_issues = 0;
    excluded_fetchable = 0;
    excluded_counted = 0;
  endtask

  // Check the waiting-cycle rule over the last run
  task automatic check_excluded();
    check(excluded_fetchable == 0,
          $sformatf("%0d cycles fetchable beside the own redirect or squash", excluded_fetchable));
    check(excluded_counted == 0,
          $sformatf("%0d redirect or squash cycles counted as waits", excluded_counted));
  endtask

  // Redirect thread 2 from the back end in every cycle
  // Each redirect cancels the thread's claims in its own cycle, and the squash it
  // raises drops the pick made before it, so nothing of the thread issues.
  task automatic test_redirect_every_cycle();
    $display("fetch_wait: back-end redirect of one thread in every cycle");
    start(2);
    for (int c = 0; c < RedirectCycles; c++) begin
      backend(2, CAUSE_MISPREDICT, c % 16);
      step();
    end
    repeat (4) step();
    $display("fetch_wait:   longest wait of thread 2: %0d cycles, %0d of %0d squash cycles issued",
             longest[2], squash_issues, squash_cycles);
    check(longest[2] <= WaitBound,
          $sformatf("thread 2 fetchable for %0d cycles without a request", longest[2]));
    check(squash_cycles == 1 && squash_issues == 1, "the last restart issues in its squash cycle");
    check_excluded();
  endtask

  // Redirect thread 2 from the back end in every other cycle
  task automatic test_redirect_every_other_cycle();
    $display("fetch_wait: back-end redirect of one thread in every other cycle");
    start(2);
    for (int c = 0; c < RedirectCycles; c++) begin
      if (c % 2 == 0) backend(2, CAUSE_MISPREDICT, c % 16);
      step();
    end
    repeat (4) step();
    $display("fetch_wait:   longest wait of thread 2: %0d cycles, %0d of %0d squash cycles issued",
             longest[2], squash_issues, squash_cycles);
    check(squash_cycles == RedirectCycles / 2, $sformatf("%0d squash cycles", squash_cycles));
    check(squash_issues == squash_cycles, "every restart issues in its squash cycle");
    check(longest[2] <= WaitBound,
          $sformatf("thread 2 fetchable for %0d cycles without a request", longest[2]));
    check_excluded();
  endtask

  // Replay the proof's counterexample at an urgent wait of 12, on the selection taken back
  // Two threads turn urgent together in one bank. The waiting thread's first
  // urgent pick is killed behind a pick that lost its bank to a restart on the
  // squash bus, and the other urgent thread wins the bank twice, once in the
  // cycle its own urgent pick issues. With that wait the waiting thread has a
  // seventeenth waiting cycle in the last cycle of the trace.
  task automatic test_urgent_trace();
    int worst;
    $display("fetch_wait: counterexample of the wait proof at an urgent wait of 12, urgent wait %0d",
             UrgentWait);
    replay_off();
    replay = 1'b1;
    for (int u = 0; u < Threads; u++) longest[u] = 0;
    excluded_fetchable = 0;
    excluded_counted = 0;
    traced_pd = '0;
    for (int c = 0; c < TraceCycles; c++) begin
      @(negedge clk_i);
      rst_ni = TraceReset[c];
      redirect_i = TraceRedirect[c];
      // Move the traced redirects to their thread's input one cycle later. The trace has them
      // per port in their raise cycle, while thread control now takes the registered raise in
      // the squash cycle, so the squash cycles stay those of the trace.
      pd_redirect_i = '0;
      for (int p = 0; p < FetchPorts; p++) begin
        if (traced_pd[p].valid) pd_redirect_i[traced_pd[p].thread] = traced_pd[p];
      end
      traced_pd = TracePdRedirect[c];
      reg_valid_i = TraceRegValid[c];
      reg_write_i = TraceRegWrite[c];
      reg_addr_i = TraceRegAddr[c];
      reg_wdata_i = TraceRegWdata[c];
      be_icount_i = TraceBeIcount[c];
      align_held_i = TraceAlignHeld[c];
      deliver_held_i = TraceDeliverHeld[c];
      train_drops_i = TraceTrainDrops[c];
      pred_grant_i = TraceRestartPredGrant[c];
      be_ready_i = TraceBeReady[c];
      replay_offer = TraceOffer[c];
      stall_i = TraceStall[c];
      fill_wait_i = TraceFillWait[c];
      walk_wait_i = TraceWalkWait[c];
      align_free_i = TraceAlignFree[c];
      fill_req_i = TraceFillReq[c];
    end
    @(negedge clk_i);
    worst = 0;
    for (int u = 0; u < Threads; u++) begin
      if (longest[u] > worst) worst = longest[u];
    end
    $display("fetch_wait:   longest wait over the trace: %0d cycles (threads %0d %0d %0d %0d)", worst,
             longest[0], longest[1], longest[2], longest[3]);
    check(worst <= WaitBound,
          $sformatf("a thread fetchable for %0d cycles without a request", worst));
    check_excluded();
    start(0);
  endtask

  // Count cycles in which an urgent pick is lost to a back-end restart on the squash bus
  int urgent_lost_backend;

  always @(posedge clk_i) begin
    if (rst_ni && |u_fetch_sel.urgent_lost
        && |(u_fetch_sel.restart_taken & u_fetch_sel.restart_backend)) begin
      urgent_lost_backend++;
    end
  end

  // Replay the proof's counterexample at the first urgent wait past the proved one
  // Three threads turn urgent together in one bank, in the cycle in which the waiting
  // thread's aged pick loses its bank to a bus restart. Back-end restarts of other threads
  // into that bank then take it from the urgent picks of the waiting thread and of one
  // other urgent thread, and the waiting thread is served after the other two, in its
  // seventeenth waiting cycle at that urgent wait.
  task automatic test_lost_trace();
    int worst;
    $display("fetch_wait: counterexample of the wait proof at an urgent wait of %0d, urgent wait %0d",
             tb_fetch_wait_lost_pkg::TraceUrgentWait, UrgentWait);
    replay_off();
    replay = 1'b1;
    for (int u = 0; u < Threads; u++) longest[u] = 0;
    excluded_fetchable = 0;
    excluded_counted = 0;
    urgent_lost_backend = 0;
    for (int c = 0; c < tb_fetch_wait_lost_pkg::TraceCycles; c++) begin
      @(negedge clk_i);
      rst_ni = tb_fetch_wait_lost_pkg::TraceReset[c];
      redirect_i = tb_fetch_wait_lost_pkg::TraceRedirect[c];
      pd_redirect_i = tb_fetch_wait_lost_pkg::TracePdRedirect[c];
      reg_valid_i = tb_fetch_wait_lost_pkg::TraceRegValid[c];
      reg_write_i = tb_fetch_wait_lost_pkg::TraceRegWrite[c];
      reg_addr_i = tb_fetch_wait_lost_pkg::TraceRegAddr[c];
      reg_wdata_i = tb_fetch_wait_lost_pkg::TraceRegWdata[c];
      be_icount_i = tb_fetch_wait_lost_pkg::TraceBeIcount[c];
      align_held_i = tb_fetch_wait_lost_pkg::TraceAlignHeld[c];
      deliver_held_i = tb_fetch_wait_lost_pkg::TraceDeliverHeld[c];
      train_drops_i = tb_fetch_wait_lost_pkg::TraceTrainDrops[c];
      pred_grant_i = tb_fetch_wait_lost_pkg::TraceRestartPredGrant[c];
      be_ready_i = tb_fetch_wait_lost_pkg::TraceBeReady[c];
      replay_offer = tb_fetch_wait_lost_pkg::TraceOffer[c];
      stall_i = tb_fetch_wait_lost_pkg::TraceStall[c];
      fill_wait_i = tb_fetch_wait_lost_pkg::TraceFillWait[c];
      walk_wait_i = tb_fetch_wait_lost_pkg::TraceWalkWait[c];
      align_free_i = tb_fetch_wait_lost_pkg::TraceAlignFree[c];
      fill_req_i = tb_fetch_wait_lost_pkg::TraceFillReq[c];
    end
    @(negedge clk_i);
    worst = 0;
    for (int u = 0; u < Threads; u++) begin
      if (longest[u] > worst) worst = longest[u];
    end
    $display("fetch_wait:   longest wait over the trace: %0d cycles (threads %0d %0d %0d %0d)", worst,
             longest[0], longest[1], longest[2], longest[3]);
    $display("fetch_wait:   %0d cycles with an urgent pick lost to a back-end restart",
             urgent_lost_backend);
    check(worst <= WaitBound,
          $sformatf("a thread fetchable for %0d cycles without a request", worst));
    check(urgent_lost_backend > 0, "the trace no longer loses an urgent pick to a back-end restart");
    check_excluded();
    start(0);
  endtask

  // Write a register through the register port
  task automatic write_reg(logic [RegAddrW-1:0] addr, int data);
    reg_valid_i = 1'b1;
    reg_write_i = 1'b1;
    reg_addr_i = addr;
    reg_wdata_i = RegDataW'(data);
  endtask

  task automatic write_done();
    reg_valid_i = 1'b0;
    reg_write_i = 1'b0;
  endtask

  // Enable a thread by a register write while its entry is fetchable
  // Threads 0, 1 and 3 take banks 1 and 2 in turn under ICOUNT, and thread 2 ranks last, so it
  // waits until it turns urgent. The write cycle is a measured waiting cycle, while thread
  // control counts the wait from the next cycle on.
  task automatic test_enable_write();
    int waited;
    int served_at;
    int lag;
    $display("fetch_wait: thread enabled by a register write with a fetchable entry");
    start(0);
    backend(1, CAUSE_THREAD_START, 0);
    step();
    backend(2, CAUSE_THREAD_START, 0);
    step();
    backend(3, CAUSE_THREAD_START, 0);
    step();
    write_reg(RegAgingLimit, 11);
    step();
    write_reg(RegThreadEnable, 4'b1011);
    step();
    write_done();
    be_icount_i[2] = IcountW'(200);
    repeat (6) step();
    check(running[2] && !enabled[2] && !fetchable[2], "thread 2 runs disabled and is not fetchable");

    write_reg(RegThreadEnable, 4'b1111);
    #1;
    check(u_thread_ctl.reg_ready_q && fetchable[2] && !issued(2),
          "in the write cycle thread 2 is fetchable and gets no request");
    check(!fetch_waiting[2], "in the write cycle thread control does not count a wait");
    waited = 0;
    served_at = -1;
    lag = 0;
    for (int c = 0; c < 24 && served_at < 0; c++) begin
      #1;
      if (issued(2)) begin
        served_at = c;
      end else if (fetchable[2]) begin
        waited++;
      end
      lag = int'(u_wait_check.waited_q[2]) - int'(wait_count[2]);
      if (c > 0 && fetchable[2] && wait_count[2] == WaitW'(UrgentWait) && !u_fetch_sel.squashed[2]) begin
        $display("fetch_wait:   thread 2 urgent in cycle %0d after the write, %0d measured waiting cycles before it",
                 c, u_wait_check.waited_q[2]);
      end
      step();
      write_done();
    end
    $display("fetch_wait:   thread 2 served %0d cycles after the write, %0d waiting cycles, longest %0d, count behind the monitor by %0d",
             served_at, waited, longest[2], lag);
    check(served_at > 0, "thread 2 is served after the write");
    check(lag == 1, "thread control counts one waiting cycle fewer than the monitor");
    check(longest[2] <= WaitBound,
          $sformatf("thread 2 fetchable for %0d cycles without a request", longest[2]));
    check_excluded();
    be_icount_i = '0;
  endtask

  initial begin
    rst_ni = 1'b0;
    report_limit = 20;
    $display("fetch_wait: starting");
    test_urgent_trace();
    test_lost_trace();
    test_redirect_every_other_cycle();
    test_redirect_every_cycle();
    test_enable_write();
    finish_test("fetch_wait unit test");
  end

  // Give up on a hang
  initial begin
    #1ms;
    $fatal(1, "fetch_wait unit test timed out");
  end

endmodule
