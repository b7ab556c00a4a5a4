// Predictor slot selection unit test

module tb_pred_sel;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned RandomCycles = 15000;
  localparam int unsigned MaxReport = 20;
  localparam longint unsigned Seeds[3] = '{64'h7, 64'hfeed_0002, 64'h0bad_cafe_0003};

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Inputs
  pred_policy_e policy_i;
  logic [Threads-1:0] running_i;
  logic [Threads-1:0] enabled_i;
  logic [Threads-1:0] inflight_i;
  logic [Threads-1:0] ftq_free_i;
  logic [Threads-1:0][FtqCountW-1:0] ftq_entries_i;
  logic [Threads-1:0][FtqParcelW-1:0] ftq_parcels_i;
  logic [Threads-1:0][IcountSumW-1:0] icount_i;
  logic [Threads-1:0] restart_pred_i;
  logic [Threads-1:0][Threads-1:0] restart_older_i;
  logic [Threads-1:0][VaW-1:0] pred_start_i;
  logic [Threads-1:0][FtqIdxW-1:0] pred_index_i;
  logic [Threads-1:0][HistW-1:0] pred_history_i;
  train_req_t train_req_i;

  // Outputs
  logic train_grant_o;
  logic [Threads-1:0] restart_pred_grant_o;
  pred_req_t pred_req_o;
  logic [Threads-1:0] obs_eligible_o;

  mnu_pred_sel u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .policy_i            (policy_i),
    .running_i           (running_i),
    .enabled_i           (enabled_i),
    .inflight_i          (inflight_i),
    .ftq_free_i          (ftq_free_i),
    .ftq_entries_i       (ftq_entries_i),
    .ftq_parcels_i       (ftq_parcels_i),
    .icount_i            (icount_i),
    .restart_pred_i      (restart_pred_i),
    .restart_older_i     (restart_older_i),
    .pred_start_i        (pred_start_i),
    .pred_index_i        (pred_index_i),
    .pred_history_i      (pred_history_i),
    .train_req_i         (train_req_i),
    .train_grant_o       (train_grant_o),
    .restart_pred_grant_o(restart_pred_grant_o),
    .pred_req_o          (pred_req_o),
    .obs_eligible_o      (obs_eligible_o)
  );

  // Random numbers, the same sequence in every simulator
  longint unsigned rng;

  function automatic int unsigned below(int unsigned n);
    return int'(xorshift64(rng) % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  // Thread after which the round-robin search starts
  int m_last;

  // Expected slot of this cycle
  slot_kind_e e_kind;
  bit e_restart;
  int e_thread;
  bit [Threads-1:0] e_eligible;
  bit [Threads-1:0] e_grant;
  bit e_train;

  function automatic void model_reset();
    m_last = Threads - 1;
  endfunction

  function automatic int unsigned metric_of(int t);
    if (policy_i == PRED_POLICY_ICOUNT) return 32'(icount_i[t]);
    if (policy_i == PRED_POLICY_FTQ_ENTRIES) return 32'(ftq_entries_i[t]);
    if (policy_i == PRED_POLICY_FTQ_INSTS) return 32'(ftq_parcels_i[t]);
    return 0;
  endfunction

  function automatic void model_expect();
    bit candidate[Threads];
    int eligible_count;
    int oldest;

    e_kind = SLOT_IDLE;
    e_restart = 0;
    e_thread = -1;
    e_grant = '0;
    e_train = 0;
    eligible_count = 0;
    for (int t = 0; t < Threads; t++) begin
      e_eligible[t] = running_i[t] && enabled_i[t] && !inflight_i[t] && ftq_free_i[t]
                      && !restart_pred_i[t];
      candidate[t] = restart_pred_i[t] && ftq_free_i[t] && !inflight_i[t];
      eligible_count += int'(e_eligible[t]);
    end

    // Oldest restart that can go
    oldest = -1;
    for (int t = 0; t < Threads; t++) begin
      if (candidate[t]) begin
        bit beaten;
        beaten = 0;
        for (int u = 0; u < Threads; u++) begin
          if (u != t && candidate[u] && restart_older_i[u][t]) beaten = 1;
        end
        if (!beaten) oldest = t;
      end
    end

    if (oldest >= 0) begin
      e_kind = SLOT_PREDICT;
      e_restart = 1;
      e_thread = oldest;
      e_grant[oldest] = 1;
    end else if (train_req_i.valid && train_req_i.forced && eligible_count <= 2) begin
      e_train = 1;
    end else if (eligible_count > 0) begin
      int best;
      best = -1;
      for (int k = 1; k <= Threads; k++) begin
        int t;
        t = (m_last + k) % Threads;
        if (e_eligible[t] && (best < 0 || metric_of(t) < metric_of(best))) best = t;
      end
      e_kind = SLOT_PREDICT;
      e_thread = best;
    end else if (train_req_i.valid) begin
      e_train = 1;
    end
    if (e_train) begin
      e_kind = train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ;
    end
  endfunction

  function automatic void model_step();
    if (e_kind == SLOT_PREDICT && !e_restart) m_last = e_thread;
  endfunction

  function automatic void check_outputs();
    model_expect();
    check(obs_eligible_o === e_eligible,
          $sformatf("eligible %b, model %b", obs_eligible_o, e_eligible));
    check(restart_pred_grant_o === e_grant,
          $sformatf("restart grant %b, model %b", restart_pred_grant_o, e_grant));
    check(train_grant_o === e_train, $sformatf("train grant %b, model %b", train_grant_o, e_train));
    check(pred_req_o.kind === e_kind,
          $sformatf("slot kind %s, model %s (policy %s, last %0d)", pred_req_o.kind.name(),
                    e_kind.name(), policy_i.name(), m_last));
    check(pred_req_o.restart === e_restart, "slot restart flag");
    check(pred_req_o.train === train_req_i, "training payload passed through");
    if (e_kind == SLOT_PREDICT) begin
      check(pred_req_o.thread === TidW'(e_thread),
            $sformatf("slot thread %0d, model %0d (policy %s, restart %b, last %0d)",
                      pred_req_o.thread, e_thread, policy_i.name(), e_restart, m_last));
      check(pred_req_o.start === pred_start_i[e_thread] && pred_req_o.index === pred_index_i[e_thread]
            && pred_req_o.history === pred_history_i[e_thread], "slot start, index and history");
    end else if (e_train) begin
      check(pred_req_o.start === train_req_i.start && pred_req_o.history === train_req_i.history,
            "training slot start and history");
    end
  endfunction

  // ---------------------------------------------------------------------
  // Environment: predictor pipeline, restarts and training queue
  // ---------------------------------------------------------------------

  bit env_on;
  int p2_thread;
  int p3_thread;
  bit env_restart[Threads];
  int env_age[Threads];
  int env_clock;
  bit train_taken;
  int two_in_flight;
  int cov_restart_blocked;
  int cov_forced_taken;
  int cov_forced_refused;
  int cov_tie;
  int cov_restart_over_eligible;

  // Check every cycle and clock the inputs into the model
  always @(negedge clk_i) begin
    #1;
    check_outputs();
    if (rst_ni) begin
      if (env_on) env_observe();
      model_step();
    end
  end

  // Record what this cycle's slot does to the environment
  function automatic void env_observe();
    int eligible_count;
    eligible_count = 0;
    for (int t = 0; t < Threads; t++) eligible_count += int'(e_eligible[t]);
    if (pred_req_o.kind == SLOT_PREDICT) begin
      if (p2_thread == int'(pred_req_o.thread) || p3_thread == int'(pred_req_o.thread)) begin
        two_in_flight++;
      end
      if (restart_pred_grant_o != '0) begin
        env_restart[pred_req_o.thread] = 0;
        if (eligible_count > 0) cov_restart_over_eligible++;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (env_restart[t] && !restart_pred_grant_o[t] && restart_pred_grant_o != '0) begin
        cov_restart_blocked++;
      end
    end
    if (train_req_i.valid && train_req_i.forced) begin
      if (train_grant_o) cov_forced_taken++;
      else cov_forced_refused++;
    end
    train_taken = train_grant_o;
    p3_thread = p2_thread;
    p2_thread = pred_req_o.kind == SLOT_PREDICT ? int'(pred_req_o.thread) : -1;
  endfunction

  // Drive one cycle of environment traffic
  task automatic env_drive(int unsigned squash_pct, int unsigned full_pct);
    // Squash a thread: its P2 and P3 die and a restart becomes pending
    if (chance(squash_pct)) begin
      int t;
      t = below(Threads);
      if (p2_thread == t) p2_thread = -1;
      if (p3_thread == t) p3_thread = -1;
      if (chance(10)) begin
        env_restart[t] = 0;
        running_i[t] = 1'b0;
      end else if (running_i[t]) begin
        env_restart[t] = 1;
        env_age[t] = env_clock;
      end else if (chance(30)) begin
        running_i[t] = 1'b1;
        env_restart[t] = 1;
        env_age[t] = env_clock;
      end
    end
    env_clock++;

    // Thread state
    for (int t = 0; t < Threads; t++) begin
      inflight_i[t] = p2_thread == t || p3_thread == t;
      restart_pred_i[t] = env_restart[t];
      if (chance(full_pct)) ftq_free_i[t] = ~ftq_free_i[t];
      if (chance(2)) enabled_i[t] = ~enabled_i[t];
      if (chance(1)) running_i[t] = 1'b1;
      if (!running_i[t]) begin
        env_restart[t] = 0;
        restart_pred_i[t] = 1'b0;
      end
      for (int u = 0; u < Threads; u++) begin
        restart_older_i[t][u] = u != t
            && (env_age[t] < env_age[u] || (env_age[t] == env_age[u] && t < u));
      end
    end
    random_metrics();
    random_payload();

    // Training request, held until granted
    if (train_taken) begin
      train_req_i.valid = 1'b0;
      train_taken = 0;
    end
    if (!train_req_i.valid && chance(25)) begin
      train_req_i = random_train();
    end
    if (train_req_i.valid && chance(10)) train_req_i.forced = ~train_req_i.forced;

    // Policy changes in mid-traffic
    if (chance(1)) policy_i = pred_policy_e'(below(4));
  endtask

  function automatic void random_metrics();
    bit narrow;
    narrow = chance(70);
    for (int t = 0; t < Threads; t++) begin
      if (narrow) begin
        ftq_entries_i[t] = FtqCountW'(below(3));
        ftq_parcels_i[t] = FtqParcelW'(below(3));
        icount_i[t] = IcountSumW'(below(3));
      end else begin
        ftq_entries_i[t] = FtqCountW'(below(17));
        ftq_parcels_i[t] = FtqParcelW'(below(2049));
        icount_i[t] = IcountSumW'(below(766));
      end
    end
    begin
      int a;
      int b;
      a = below(Threads);
      b = below(Threads);
      if (a != b && metric_of(a) == metric_of(b)) cov_tie++;
    end
  endfunction

  function automatic void random_payload();
    for (int t = 0; t < Threads; t++) begin
      pred_start_i[t] = VaW'(xorshift64(rng));
      pred_index_i[t] = FtqIdxW'(xorshift64(rng));
      pred_history_i[t] = HistW'(xorshift64(rng));
    end
  endfunction

  function automatic train_req_t random_train();
    train_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.write = chance(50);
    request.forced = chance(30);
    request.tag = TrainTagW'(xorshift64(rng));
    request.start = VaW'(xorshift64(rng));
    request.history = HistW'(xorshift64(rng));
    request.l1_write = chance(50);
    request.l2_write = chance(50);
    for (int w = 0; w < PredWays; w++) begin
      request.l1_set[w].valid = chance(50);
      request.l1_set[w].tag = PredTagW'(xorshift64(rng));
      request.l1_set[w].target = TargetW'(xorshift64(rng));
      request.l2_set[w].length = LenW'(xorshift64(rng));
      request.l2_set[w].hysteresis = 2'(xorshift64(rng));
    end
    return request;
  endfunction

  // Fully random inputs with a consistent age order
  task automatic chaos_drive();
    int order[Threads];
    for (int t = 0; t < Threads; t++) order[t] = t;
    for (int t = Threads - 1; t > 0; t--) begin
      int j;
      int swap;
      j = below(t + 1);
      swap = order[t];
      order[t] = order[j];
      order[j] = swap;
    end
    for (int t = 0; t < Threads; t++) begin
      running_i[t] = chance(85);
      enabled_i[t] = chance(85);
      inflight_i[t] = chance(35);
      ftq_free_i[t] = chance(80);
      restart_pred_i[t] = chance(20);
    end
    for (int a = 0; a < Threads; a++) begin
      for (int b = 0; b < Threads; b++) begin
        restart_older_i[order[a]][order[b]] = a < b;
      end
    end
    random_metrics();
    random_payload();
    train_req_i = chance(50) ? random_train() : '0;
    policy_i = pred_policy_e'(below(4));
  endtask

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  task automatic clear_inputs();
    policy_i = PRED_POLICY_ROUND_ROBIN;
    running_i = '1;
    enabled_i = '1;
    inflight_i = '0;
    ftq_free_i = '1;
    ftq_entries_i = '0;
    ftq_parcels_i = '0;
    icount_i = '0;
    restart_pred_i = '0;
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        restart_older_i[t][u] = t < u;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      pred_start_i[t] = VaW'(32'h1000 * (t + 1));
      pred_index_i[t] = FtqIdxW'(t + 4);
      pred_history_i[t] = HistW'(20'h100 * (t + 1));
    end
    train_req_i = '0;
  endtask

  task automatic tick();
    @(negedge clk_i);
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_ni = 1'b0;
    model_reset();
    repeat (cycles) tick();
    rst_ni = 1'b1;
  endtask

  // Order the restart ages as given, oldest first
  task automatic set_age_order(int first, int second, int third, int fourth);
    int order[4];
    order = '{first, second, third, fourth};
    for (int a = 0; a < Threads; a++) begin
      for (int b = 0; b < Threads; b++) begin
        restart_older_i[order[a]][order[b]] = a < b;
      end
    end
  endtask

  // Wait for the checker, then compare the slot with a value worked out by hand
  task automatic expect_slot(slot_kind_e kind, int thread, bit restart, string what);
    #2;
    check(pred_req_o.kind === kind && (kind != SLOT_PREDICT || pred_req_o.thread === TidW'(thread))
          && pred_req_o.restart === restart,
          $sformatf("%s: slot %s thread %0d restart %b, expected %s thread %0d restart %b", what,
                    pred_req_o.kind.name(), pred_req_o.thread, pred_req_o.restart, kind.name(),
                    thread, restart));
    tick();
  endtask

  // ---------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------

  task automatic test_round_robin();
    $display("case: round robin after reset");
    clear_inputs();
    expect_slot(SLOT_PREDICT, 0, 0, "first cycle after reset");
    expect_slot(SLOT_PREDICT, 1, 0, "round robin 1");
    expect_slot(SLOT_PREDICT, 2, 0, "round robin 2");
    expect_slot(SLOT_PREDICT, 3, 0, "round robin 3");
    expect_slot(SLOT_PREDICT, 0, 0, "round robin wraps");
    inflight_i = 4'b0010;
    expect_slot(SLOT_PREDICT, 2, 0, "in-flight thread skipped");
    inflight_i = 4'b0000;
    running_i = 4'b1011;
    expect_slot(SLOT_PREDICT, 3, 0, "idle thread skipped");
    running_i = '1;
    enabled_i = 4'b1110;
    expect_slot(SLOT_PREDICT, 1, 0, "disabled thread skipped");
    enabled_i = '1;
    ftq_free_i = 4'b1011;
    expect_slot(SLOT_PREDICT, 3, 0, "full FTQ skipped");
    ftq_free_i = '0;
    expect_slot(SLOT_IDLE, 0, 0, "nothing eligible");
    clear_inputs();
  endtask

  task automatic test_policies();
    $display("case: ICOUNT, FTQ entries and FTQ parcels with ties");

    // The last policy choice was thread 3, so ties start from thread 0
    clear_inputs();
    policy_i = PRED_POLICY_ICOUNT;
    icount_i = '{10'd9, 10'd3, 10'd3, 10'd5};
    expect_slot(SLOT_PREDICT, 1, 0, "ICOUNT tie goes to the first thread after the last choice");
    icount_i = '{10'd9, 10'd3, 10'd3, 10'd5};
    expect_slot(SLOT_PREDICT, 2, 0, "ICOUNT tie moves on");
    icount_i = '{10'd0, 10'd700, 10'd701, 10'd699};
    expect_slot(SLOT_PREDICT, 3, 0, "ICOUNT zero");

    policy_i = PRED_POLICY_FTQ_ENTRIES;
    ftq_entries_i = '{5'd16, 5'd2, 5'd1, 5'd2};
    icount_i = '{10'd0, 10'd9, 10'd9, 10'd9};
    expect_slot(SLOT_PREDICT, 1, 0, "fewest FTQ entries");
    ftq_entries_i = '{5'd2, 5'd2, 5'd2, 5'd2};
    expect_slot(SLOT_PREDICT, 2, 0, "FTQ entries tie after 1");

    policy_i = PRED_POLICY_FTQ_INSTS;
    ftq_parcels_i = '{12'd2048, 12'd17, 12'd300, 12'd16};
    ftq_entries_i = '{5'd0, 5'd9, 5'd9, 5'd9};
    expect_slot(SLOT_PREDICT, 0, 0, "fewest FTQ parcels");
    inflight_i = 4'b0001;
    expect_slot(SLOT_PREDICT, 2, 0, "lowest eligible when the best is in flight");

    policy_i = PRED_POLICY_ROUND_ROBIN;
    inflight_i = '0;
    expect_slot(SLOT_PREDICT, 3, 0, "round robin ignores metrics");
    clear_inputs();
  endtask

  task automatic test_restarts();
    $display("case: restart grants in age order");
    clear_inputs();
    restart_pred_i = 4'b1010;
    set_age_order(3, 1, 0, 2);
    expect_slot(SLOT_PREDICT, 3, 1, "oldest restart");
    restart_pred_i = 4'b0010;
    expect_slot(SLOT_PREDICT, 1, 1, "next restart");

    // An older restart without a free entry lets a younger one go
    restart_pred_i = 4'b0101;
    set_age_order(2, 1, 0, 3);
    ftq_free_i = 4'b1011;
    expect_slot(SLOT_PREDICT, 0, 1, "older restart without a free entry waits");
    restart_pred_i = 4'b0100;
    ftq_free_i = 4'b0100;
    train_req_i = random_train();
    train_req_i.forced = 1'b1;
    expect_slot(SLOT_PREDICT, 2, 1, "restart beats forced training");
    restart_pred_i = 4'b0100;
    ftq_free_i = 4'b0011;
    expect_slot(train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ, 0, 0,
                "blocked restart leaves the slot to forced training");
    restart_pred_i = 4'b0100;
    ftq_free_i = '1;
    inflight_i = 4'b0100;
    train_req_i = '0;
    expect_slot(SLOT_PREDICT, 0, 0, "restart waits while its thread is in flight");
    clear_inputs();
  endtask

  task automatic test_training();
    $display("case: forced and unforced training");
    clear_inputs();
    train_req_i = random_train();
    train_req_i.forced = 1'b1;
    train_req_i.write = 1'b0;
    running_i = 4'b0011;
    expect_slot(SLOT_TRAIN_READ, 0, 0, "forced training with two eligible");
    running_i = 4'b0111;
    expect_slot(SLOT_PREDICT, 1, 0, "forced training waits with three eligible");
    train_req_i.forced = 1'b0;
    train_req_i.write = 1'b1;
    running_i = 4'b0001;
    expect_slot(SLOT_PREDICT, 0, 0, "unforced training waits for an eligible thread");
    running_i = 4'b0000;
    expect_slot(SLOT_TRAIN_WRITE, 0, 0, "unforced training in an idle slot");
    train_req_i = '0;
    expect_slot(SLOT_IDLE, 0, 0, "idle slot");
    running_i = '1;
    train_req_i = random_train();
    train_req_i.forced = 1'b1;
    inflight_i = 4'b0110;
    expect_slot(train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ, 0, 0,
                "forced training with two of four eligible");
    clear_inputs();
  endtask

  task automatic test_reset_mid_traffic();
    $display("case: reset in mid-traffic and a slot in the first cycle after it");
    clear_inputs();
    expect_slot(SLOT_PREDICT, 1, 0, "before reset");
    expect_slot(SLOT_PREDICT, 2, 0, "before reset");
    rst_ni = 1'b0;
    model_reset();
    tick();
    tick();
    rst_ni = 1'b1;
    expect_slot(SLOT_PREDICT, 0, 0, "round robin restarts at thread 0");
    clear_inputs();
  endtask

  // ---------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------

  task automatic random_run(longint unsigned seed, int unsigned cycles);
    int unsigned until_reset;
    int passed_before;
    int failed_before;
    passed_before = passed;
    failed_before = failed;
    rng = seed;
    until_reset = 400 + below(1500);
    clear_inputs();
    p2_thread = -1;
    p3_thread = -1;
    for (int t = 0; t < Threads; t++) begin
      env_restart[t] = 0;
      env_age[t] = 0;
    end
    for (int unsigned c = 0; c < cycles; c++) begin
      bit chaos;
      chaos = (c % 5000) >= 4000;
      env_on = !chaos;
      if (chaos) begin
        chaos_drive();
      end else begin
        env_drive((c % 3000 < 1500) ? 25 : 5, (c % 2000 < 1000) ? 3 : 10);
      end

      // Reset in mid-traffic; the pipeline empties with it
      if (until_reset == 0) begin
        rst_ni = 1'b0;
        model_reset();
        repeat (1 + below(3)) tick();
        rst_ni = 1'b1;
        p2_thread = -1;
        p3_thread = -1;
        for (int t = 0; t < Threads; t++) inflight_i[t] = 1'b0;
        until_reset = 400 + below(1500);
      end else begin
        until_reset--;
      end
      tick();
      if (c % 5000 == 4999) begin
        $display("  seed %h: %0d cycles, %0d checks passed, %0d failed", seed, c + 1,
                 passed - passed_before, failed - failed_before);
      end
    end
    env_on = 0;
  endtask

  // ---------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------

  initial begin
    report_limit = MaxReport;
    env_on = 0;
    env_clock = 0;
    train_taken = 0;
    two_in_flight = 0;
    cov_restart_blocked = 0;
    cov_forced_taken = 0;
    cov_forced_refused = 0;
    cov_tie = 0;
    cov_restart_over_eligible = 0;
    rng = 64'h1;
    p2_thread = -1;
    p3_thread = -1;
    rst_ni = 1'b0;
    model_reset();
    clear_inputs();
    @(negedge clk_i);
    apply_reset(2);

    test_round_robin();
    test_policies();
    test_restarts();
    test_training();
    test_reset_mid_traffic();
    $display("directed cases: %0d passed, %0d failed so far", passed, failed);

    foreach (Seeds[i]) begin
      $display("random traffic, seed %h", Seeds[i]);
      apply_reset(2);
      random_run(Seeds[i], RandomCycles);
    end

    // Require that the random traffic reached every case of interest
    $display("cover: restart behind older %0d, restart over eligible %0d, ties %0d",
             cov_restart_blocked, cov_restart_over_eligible, cov_tie);
    $display("cover: forced training taken %0d, refused %0d", cov_forced_taken,
             cov_forced_refused);
    check(two_in_flight == 0, $sformatf("%0d predictions for a thread in flight", two_in_flight));
    check(cov_restart_blocked > 0 && cov_restart_over_eligible > 0 && cov_tie > 0,
          "random traffic covers restarts and ties");
    check(cov_forced_taken > 0 && cov_forced_refused > 0, "random traffic covers forced training");

    finish_test("tb_pred_sel");
  end

endmodule
