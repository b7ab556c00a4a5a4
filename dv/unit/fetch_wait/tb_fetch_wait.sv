// Fetch wait bound with thread control

module tb_fetch_wait;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int WaitBound = 16;
  localparam int RedirectCycles = 24;

  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Inputs
  redirect_t redirect_i;
  pd_redirect_t [FetchPorts-1:0] pd_redirect_i;
  logic [Threads-1:0] be_ready_i;
  fetch_offer_t [Threads-1:0] offer_i;
  logic [Threads-1:0][AlignFreeW-1:0] align_free_i;
  logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot;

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
    .reg_valid_i          (1'b0),
    .reg_write_i          (1'b0),
    .reg_addr_i           ('0),
    .reg_wdata_i          ('0),
    .reg_ready_o          (),
    .reg_rvalid_o         (),
    .reg_rdata_o          (),
    .be_icount_i          ('0),
    .align_held_i         ('0),
    .deliver_held_i       ('0),
    .fetch_waiting_i      (fetch_waiting),
    .fetch_issue_i        (fetch_issue),
    .fault_stop_i         (fault_stop),
    .fill_wait_i          ('0),
    .walk_wait_i          ('0),
    .train_drops_i        ('0),
    .restart_pred_grant_i (restart_pred),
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
    .stall_i              ('0),
    .fill_wait_i          ('0),
    .walk_wait_i          ('0),
    .align_free_i         (align_free_i),
    .align_free_hot_i     (align_free_hot),
    .fill_req_i           ('0),
    .fill_grant_o         (),
    .req_o                (fetch_req),
    .epoch_o              (),
    .fetch_waiting_o      (fetch_waiting),
    .fault_stop_o         (fault_stop),
    .obs_fetchable_o      (fetchable)
  );

  // Measure the wait as the bound monitor does
  int waited[Threads];
  int longest[Threads];
  int squash_cycles;
  int squash_issues;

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
      if (!rst_ni || !fetchable[t] || excluded_q[t] || issued(t)) begin
        waited[t] = 0;
      end else begin
        waited[t]++;
        if (waited[t] > longest[t]) longest[t] = waited[t];
      end
    end
    if (rst_ni && squash[2].valid && !squash_next[2]) begin
      squash_cycles++;
      if (issued(2)) squash_issues++;
    end
  end

  // Offer two windows per thread in banks 1 and 2, or the restart window on a squash
  always_comb begin
    offer_i = '0;
    restart_open = '0;
    for (int t = 0; t < Threads; t++) begin
      logic [VaW-1:5] window;
      window = '0;
      window[6:5] = 2'd1;
      window[20:7] = 14'(16 * t);
      if (squash[t].valid) window = squash[t].target[VaW-1:5];
      offer_i[t].first.valid = running[t] && !squash[t].stop;
      offer_i[t].first.thread = TidW'(t);
      offer_i[t].first.restart = squash[t].valid;
      offer_i[t].first.window = window;
      offer_i[t].second = offer_i[t].first;
      offer_i[t].second.restart = 1'b0;
      offer_i[t].second.speculative = squash[t].valid;
      offer_i[t].second.window = window + 1'b1;
      restart_open[t] = squash[t].valid && offer_i[t].first.valid;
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

  task automatic start(int t);
    rst_ni = 1'b0;
    redirect_i = '0;
    pd_redirect_i = '0;
    be_ready_i = '1;
    for (int u = 0; u < Threads; u++) align_free_i[u] = AlignFreeW'(MnuDefaultCfg.align_windows);
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    step();
    backend(t, CAUSE_THREAD_START, 0);
    step();
    for (int u = 0; u < Threads; u++) begin
      waited[u] = 0;
      longest[u] = 0;
    end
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

  initial begin
    report_limit = 20;
    $display("fetch_wait: starting");
    test_redirect_every_other_cycle();
    test_redirect_every_cycle();
    finish_test("fetch_wait unit test");
  end

  // Give up on a hang
  initial begin
    #1ms;
    $fatal(1, "fetch_wait unit test timed out");
  end

endmodule
