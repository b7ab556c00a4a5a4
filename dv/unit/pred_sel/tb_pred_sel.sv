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
  logic [Threads-1:0] squash_next_i;
  logic [Threads-1:0] in_p2_i;
  logic [Threads-1:0] inflight_i;
  logic [Threads-1:0] ftq_free_i;
  logic [Threads-1:0] next_free_i;
  logic [Threads-1:0][FtqCountW-1:0] ftq_entries_i;
  logic [Threads-1:0][FtqParcelW-1:0] ftq_parcels_i;
  logic [Threads-1:0][IcountSumW-1:0] icount_i;
  squash_t [Threads-1:0] squash_i;
  logic [Threads-1:0] restart_pred_i;
  logic [Threads-1:0][Threads-1:0] restart_older_i;
  logic [Threads-1:0][VaW-1:0] pred_start_i;
  logic [Threads-1:0][FtqIdxW-1:0] pred_index_i;
  logic [Threads-1:0][HistW-1:0] pred_history_i;
  logic [Threads-1:0][VaW-1:0] next_start_i;
  logic [Threads-1:0][HistW-1:0] next_history_i;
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
    .enabled_next_i      (enabled_i),
    .squash_next_i       (squash_next_i),
    .in_p2_i             (in_p2_i),
    .inflight_i          (inflight_i),
    .ftq_free_i          (ftq_free_i),
    .ftq_next_free_i     (next_free_i),
    .ftq_entries_i       (ftq_entries_i),
    .ftq_parcels_i       (ftq_parcels_i),
    .icount_i            (icount_i),
    .squash_i            (squash_i),
    .restart_pred_i      (restart_pred_i),
    .restart_older_i     (restart_older_i),
    .pred_start_i        (pred_start_i),
    .pred_index_i        (pred_index_i),
    .pred_history_i      (pred_history_i),
    .next_start_i        (next_start_i),
    .next_history_i      (next_history_i),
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

  typedef enum int {
    PICK_NONE,
    PICK_THREAD,
    PICK_RESTART,
    PICK_TRAIN
  } pick_e;

  // Registered pick and state of the model
  pick_e m_pick;
  bit m_pick_forced;
  int m_pick_thread;
  bit [L1IdxW-1:0] m_pick_l1;
  bit [L2IdxW-1:0] m_pick_l2;
  bit [Threads-1:0] m_eligible_q;
  bit [Threads-1:0] m_passed_q;
  int m_last;

  // Expected P1 slot of this cycle
  slot_kind_e e_kind;
  bit e_restart;
  int e_thread;
  bit [L1IdxW-1:0] e_l1;
  bit [L2IdxW-1:0] e_l2;
  bit [Threads-1:0] e_grant;
  bit e_train;

  // Expected pick for the next cycle
  pick_e n_pick;
  bit n_forced;
  int n_thread;
  bit [Threads-1:0] n_eligible;
  bit [Threads-1:0] n_passed;

  function automatic void model_reset();
    m_last = Threads - 1;
    m_pick = PICK_NONE;
    m_pick_forced = 0;
    m_pick_thread = 0;
    m_eligible_q = '0;
    m_passed_q = '0;
  endfunction

  function automatic int unsigned metric_of(int t);
    if (policy_i == PRED_POLICY_ICOUNT) return 32'(icount_i[t]);
    if (policy_i == PRED_POLICY_FTQ_ENTRIES) return 32'(ftq_entries_i[t]);
    if (policy_i == PRED_POLICY_FTQ_INSTS) return 32'(ftq_parcels_i[t]);
    return 0;
  endfunction

  // Oldest of a set of threads by the restart order
  function automatic int oldest_of(bit [Threads-1:0] set);
    int oldest;
    oldest = -1;
    for (int t = 0; t < Threads; t++) begin
      if (set[t]) begin
        bit beaten;
        beaten = 0;
        for (int u = 0; u < Threads; u++) begin
          if (u != t && set[u] && restart_older_i[u][t]) beaten = 1;
        end
        if (!beaten) oldest = t;
      end
    end
    return oldest;
  endfunction

  // Work out the slot of this cycle and the pick for the next
  function automatic void model_expect();
    bit [Threads-1:0] bus;
    bit [Threads-1:0] ready;
    bit [Threads-1:0] busy;
    bit picked_live;
    bit older_waits;
    int eligible_count;
    int oldest;

    // P1: a picked restart, then the squash bus, then the pick
    e_kind = SLOT_IDLE;
    e_restart = 0;
    e_thread = -1;
    e_grant = '0;
    e_train = 0;
    e_l1 = m_pick_l1;
    e_l2 = m_pick_l2;
    for (int t = 0; t < Threads; t++) begin
      bus[t] = squash_i[t].valid && restart_pred_i[t] && ftq_free_i[t] && !squash_next_i[t];
    end
    picked_live = (m_pick == PICK_THREAD || m_pick == PICK_RESTART)
                  && !squash_i[m_pick_thread].valid
                  && !(m_pick == PICK_RESTART && squash_next_i[m_pick_thread]);

    // A restart passed over for a picked one that dies keeps the bus out of this slot
    older_waits = 0;
    for (int t = 0; t < Threads; t++) begin
      if (m_passed_q[t] && restart_pred_i[t] && !squash_i[t].valid && !squash_next_i[t]) begin
        older_waits = 1;
      end
    end
    if (picked_live && m_pick == PICK_RESTART) begin
      e_kind = SLOT_PREDICT;
      e_restart = 1;
      e_thread = m_pick_thread;
    end else if (bus != '0 && !older_waits) begin
      e_kind = SLOT_PREDICT;
      e_restart = 1;
      e_thread = oldest_of(bus);
      e_l1 = l1_index(squash_i[e_thread].target);
      e_l2 = l2_index(squash_i[e_thread].target, pred_history_i[e_thread]);
    end else if (picked_live) begin
      e_kind = SLOT_PREDICT;
      e_thread = m_pick_thread;
    end else if (m_pick == PICK_TRAIN && train_req_i.valid) begin
      e_train = 1;
      e_kind = train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ;
      e_l1 = train_req_i.l1_row;
      e_l2 = train_req_i.l2_row;
    end
    if (e_restart) e_grant[e_thread] = 1;

    // PS: threads free of P1 and P2 in the next cycle
    eligible_count = 0;
    for (int t = 0; t < Threads; t++) begin
      busy[t] = (e_kind == SLOT_PREDICT && e_thread == t) || in_p2_i[t];
      n_eligible[t] = running_i[t] && enabled_i[t] && !restart_pred_i[t] && !busy[t]
                      && next_free_i[t] && !squash_next_i[t];
      ready[t] = restart_pred_i[t] && !busy[t] && next_free_i[t] && !squash_next_i[t];
      eligible_count += int'(n_eligible[t]);
    end
    n_pick = PICK_NONE;
    n_forced = 0;
    n_thread = 0;
    oldest = oldest_of(ready);
    n_passed = ready;
    if (oldest >= 0) n_passed[oldest] = 0;
    if (oldest >= 0) begin
      n_pick = PICK_RESTART;
      n_thread = oldest;
    end else if (train_req_i.valid && train_req_i.forced && !e_train && eligible_count <= 2) begin
      n_pick = PICK_TRAIN;
      n_forced = 1;
    end else if (eligible_count > 0) begin
      int best;
      best = -1;
      for (int k = 1; k <= Threads; k++) begin
        int t;
        t = (m_last + k) % Threads;
        if (n_eligible[t] && (best < 0 || metric_of(t) < metric_of(best))) best = t;
      end
      n_pick = PICK_THREAD;
      n_thread = best;
    end else if (train_req_i.valid) begin
      n_pick = PICK_TRAIN;
    end
  endfunction

  function automatic void model_step();
    if (n_pick == PICK_THREAD) m_last = n_thread;
    m_pick = n_pick;
    m_pick_forced = n_forced;
    m_pick_thread = n_thread;
    if (n_pick == PICK_THREAD || n_pick == PICK_RESTART) begin
      m_pick_l1 = l1_index(next_start_i[n_thread]);
      m_pick_l2 = l2_index(next_start_i[n_thread], next_history_i[n_thread]);
    end
    m_eligible_q = n_eligible;
    m_passed_q = n_passed;
  endfunction

  function automatic void check_outputs();
    bit [Threads-1:0] e_obs;
    model_expect();
    for (int t = 0; t < Threads; t++) e_obs[t] = m_eligible_q[t] && !squash_i[t].valid;
    check(obs_eligible_o === e_obs,
          $sformatf("eligible %b, model %b", obs_eligible_o, e_obs));
    check(restart_pred_grant_o === e_grant,
          $sformatf("restart grant %b, model %b", restart_pred_grant_o, e_grant));
    check(train_grant_o === e_train, $sformatf("train grant %b, model %b", train_grant_o, e_train));
    check(pred_req_o.kind === e_kind,
          $sformatf("slot kind %s, model %s (policy %s, last %0d)", pred_req_o.kind.name(),
                    e_kind.name(), policy_i.name(), m_last));
    check(pred_req_o.restart === e_restart, "slot restart flag");
    begin
      train_req_t passed_train;
      passed_train = train_req_i;
      passed_train.forced = m_pick_forced;
      check(pred_req_o.train === passed_train, "training payload passed through, forced as picked");
    end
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
    if (e_kind != SLOT_IDLE) begin
      check(pred_req_o.l1_row === e_l1 && pred_req_o.l2_row === e_l2,
            $sformatf("slot rows %h %h, model %h %h", pred_req_o.l1_row, pred_req_o.l2_row,
                      e_l1, e_l2));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Environment: predictor pipeline, squashes, restarts and training queue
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
  int cov_pick_lost;
  int cov_picked_restart_first;
  int cov_pick_squashed;
  int cov_train_lost;
  int cov_older_waits;
  int cov_bus_cancelled;
  int cov_pick_cancelled;

  // Cases the random traffic must reach
  function automatic bit covers_restarts();
    return cov_restart_blocked > 0 && cov_restart_over_eligible > 0 && cov_tie > 0;
  endfunction

  function automatic bit covers_overrides();
    return cov_pick_lost > 0 && cov_pick_squashed > 0 && cov_picked_restart_first > 0
        && cov_train_lost > 0 && cov_older_waits > 0;
  endfunction

  function automatic bit covers_cancels();
    return cov_bus_cancelled > 0 && cov_pick_cancelled > 0;
  endfunction

  function automatic bit covers_training();
    return cov_forced_taken > 0 && cov_forced_refused > 0;
  endfunction

  function automatic bit reached_every_case();
    return covers_restarts() && covers_overrides() && covers_cancels() && covers_training();
  endfunction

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
    if (pred_req_o.kind == SLOT_PREDICT) begin
      if (p2_thread == int'(pred_req_o.thread) || p3_thread == int'(pred_req_o.thread)) begin
        two_in_flight++;
      end
      if (restart_pred_grant_o != '0) begin
        env_restart[pred_req_o.thread] = 0;
        if (m_eligible_q != '0) cov_restart_over_eligible++;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (env_restart[t] && !restart_pred_grant_o[t] && restart_pred_grant_o != '0) begin
        cov_restart_blocked++;
      end
    end
    if (m_pick == PICK_THREAD && squash_i[m_pick_thread].valid) cov_pick_squashed++;
    else if (m_pick == PICK_THREAD && pred_req_o.restart) cov_pick_lost++;
    if (m_pick == PICK_RESTART && pred_req_o.restart && restart_pred_grant_o[m_pick_thread]
        && squash_i != '0) begin
      for (int t = 0; t < Threads; t++) begin
        if (t != m_pick_thread && squash_i[t].valid && restart_pred_i[t]) cov_picked_restart_first++;
      end
    end
    if (m_pick == PICK_TRAIN && train_req_i.valid && pred_req_o.kind == SLOT_PREDICT) cov_train_lost++;
    if (m_pick == PICK_RESTART && squash_i[m_pick_thread].valid && pred_req_o.kind == SLOT_IDLE
        && (m_passed_q & restart_pred_i) != '0) begin
      cov_older_waits++;
    end
    if ((squash_next_i & restart_pred_i & pred_req_o.restart) != '0 && restart_pred_grant_o != '0) begin
      for (int t = 0; t < Threads; t++) begin
        if (squash_next_i[t] && squash_i[t].valid && restart_pred_i[t]) cov_bus_cancelled++;
      end
    end
    if (m_pick == PICK_RESTART && squash_next_i[m_pick_thread] && !squash_i[m_pick_thread].valid) begin
      cov_pick_cancelled++;
    end
    if (n_pick == PICK_TRAIN && train_req_i.forced) cov_forced_taken++;
    else if (train_req_i.valid && train_req_i.forced) cov_forced_refused++;
    train_taken = train_grant_o;
    p3_thread = p2_thread;
    p2_thread = pred_req_o.kind == SLOT_PREDICT ? int'(pred_req_o.thread) : -1;
  endfunction

  // Derive the pipeline inputs from the tracked stages
  function automatic void env_pipeline();
    for (int t = 0; t < Threads; t++) begin
      in_p2_i[t] = p2_thread == t && !squash_i[t].valid;
      inflight_i[t] = (p2_thread == t || p3_thread == t) && !squash_i[t].valid;
    end
  endfunction

  // Drive one cycle of environment traffic
  task automatic env_drive(int unsigned squash_pct, int unsigned full_pct);
    squash_i = '0;

    // Squash a thread: its P2 and P3 die and a restart becomes pending
    if (chance(squash_pct)) begin
      int t;
      t = below(Threads);
      squash_i[t].valid = 1'b1;
      squash_i[t].target = VaW'(xorshift64(rng));
      if (p2_thread == t) p2_thread = -1;
      if (p3_thread == t) p3_thread = -1;
      if (chance(10)) begin
        env_restart[t] = 0;
        running_i[t] = 1'b0;
        squash_i[t].stop = 1'b1;
      end else if (running_i[t]) begin
        env_restart[t] = 1;
        env_age[t] = env_clock;
      end else if (chance(30)) begin
        running_i[t] = 1'b1;
        env_restart[t] = 1;
        env_age[t] = env_clock;
      end else begin
        squash_i[t] = '0;
      end
    end
    env_clock++;

    // A picked restart stays pending unless its thread is squashed again
    if (m_pick == PICK_RESTART && !squash_i[m_pick_thread].valid && running_i[m_pick_thread]) begin
      env_restart[m_pick_thread] = 1;
    end

    // Room follows last cycle's look-ahead except in a squash
    for (int t = 0; t < Threads; t++) begin
      if (!squash_i[t].valid) ftq_free_i[t] = next_free_i[t];
    end

    // Thread state
    for (int t = 0; t < Threads; t++) begin
      restart_pred_i[t] = env_restart[t];
      squash_next_i[t] = chance(3);
      if (chance(full_pct)) next_free_i[t] = ~next_free_i[t];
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
    env_pipeline();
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
      next_start_i[t] = VaW'(xorshift64(rng));
      next_history_i[t] = HistW'(xorshift64(rng));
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
    request.l1_row = l1_index(request.start);
    request.l2_row = l2_index(request.start, request.history);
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
      ftq_free_i[t] = chance(80);
      next_free_i[t] = chance(80);
      squash_next_i[t] = chance(10);
      restart_pred_i[t] = running_i[t] && chance(20);
      squash_i[t] = '0;
      squash_i[t].valid = chance(10);
      squash_i[t].target = VaW'(xorshift64(rng));
    end

    // Keep the promises of the registered pick: its room, and a picked restart stays pending
    if (m_pick == PICK_THREAD || m_pick == PICK_RESTART) begin
      ftq_free_i[m_pick_thread] = 1'b1;
      if (m_pick == PICK_RESTART) begin
        restart_pred_i[m_pick_thread] = 1'b1;
        running_i[m_pick_thread] = 1'b1;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (squash_i[t].valid) begin
        if (p2_thread == t) p2_thread = -1;
        if (p3_thread == t) p3_thread = -1;
      end
    end
    env_pipeline();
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
    in_p2_i = '0;
    inflight_i = '0;
    squash_next_i = '0;
    ftq_free_i = '1;
    next_free_i = '1;
    ftq_entries_i = '0;
    ftq_parcels_i = '0;
    icount_i = '0;
    squash_i = '0;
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
      next_start_i[t] = VaW'(32'h1000 * (t + 1) + 32'h40);
      next_history_i[t] = HistW'(20'h123 * (t + 1));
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

  // Squash one thread in the current cycle and make its restart pending
  task automatic squash_now(int t, logic [VaW-1:0] target);
    squash_i = '0;
    squash_i[t].valid = 1'b1;
    squash_i[t].target = target;
    restart_pred_i[t] = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------

  // The pick is registered, so each case first lets the pick of its inputs settle a cycle.
  task automatic test_round_robin();
    $display("case: round robin after reset, one cycle ahead");
    clear_inputs();
    apply_reset(2);
    in_p2_i = '1;
    expect_slot(SLOT_IDLE, 0, 0, "first cycle after reset has no pick");
    in_p2_i = '0;
    expect_slot(SLOT_IDLE, 0, 0, "pick registered for the next cycle");
    expect_slot(SLOT_PREDICT, 0, 0, "round robin 0");
    expect_slot(SLOT_PREDICT, 1, 0, "round robin 1");
    in_p2_i = 4'b1000;
    expect_slot(SLOT_PREDICT, 2, 0, "round robin 2");
    in_p2_i = '0;
    expect_slot(SLOT_PREDICT, 0, 0, "thread 3 in P2 passed over");
    running_i = 4'b1110;
    next_free_i = 4'b1101;
    enabled_i = 4'b1011;
    expect_slot(SLOT_PREDICT, 1, 0, "round robin 1 again");
    running_i = '1;
    enabled_i = '1;
    next_free_i = '0;
    expect_slot(SLOT_PREDICT, 3, 0, "idle, full and disabled threads passed over");
    next_free_i = '1;
    expect_slot(SLOT_IDLE, 0, 0, "nothing had room");
    clear_inputs();
  endtask

  task automatic test_policies();
    $display("case: ICOUNT, FTQ entries and FTQ parcels with ties");
    clear_inputs();
    apply_reset(2);
    policy_i = PRED_POLICY_ICOUNT;
    icount_i = '{10'd9, 10'd3, 10'd3, 10'd5};
    expect_slot(SLOT_IDLE, 0, 0, "pick registered for the next cycle");
    expect_slot(SLOT_PREDICT, 1, 0, "ICOUNT tie goes to the first thread after the last choice");
    icount_i = '{10'd0, 10'd700, 10'd701, 10'd699};
    expect_slot(SLOT_PREDICT, 2, 0, "ICOUNT tie moves on");
    policy_i = PRED_POLICY_FTQ_ENTRIES;
    ftq_entries_i = '{5'd16, 5'd2, 5'd1, 5'd2};
    expect_slot(SLOT_PREDICT, 3, 0, "ICOUNT zero");
    ftq_entries_i = '{5'd2, 5'd2, 5'd2, 5'd2};
    expect_slot(SLOT_PREDICT, 1, 0, "fewest FTQ entries");
    policy_i = PRED_POLICY_FTQ_INSTS;
    ftq_parcels_i = '{12'd2048, 12'd17, 12'd300, 12'd16};
    expect_slot(SLOT_PREDICT, 2, 0, "FTQ entries tie after the last choice");
    expect_slot(SLOT_PREDICT, 0, 0, "fewest FTQ parcels");
    policy_i = PRED_POLICY_ROUND_ROBIN;
    expect_slot(SLOT_PREDICT, 2, 0, "lowest eligible when the best is in P1");
    expect_slot(SLOT_PREDICT, 3, 0, "round robin ignores metrics");
    clear_inputs();
  endtask

  task automatic test_restarts();
    $display("case: restarts on the squash bus and picked restarts");
    clear_inputs();
    apply_reset(2);
    running_i = 4'b0001;
    tick();

    // A redirect while the thread is in P3: the pick made from registers dies with the squash
    expect_slot(SLOT_PREDICT, 0, 0, "thread 0 starts");
    in_p2_i = 4'b0001;
    running_i = 4'b0000;
    expect_slot(SLOT_IDLE, 0, 0, "thread 0 in P2");
    in_p2_i = '0;
    running_i = 4'b0001;
    expect_slot(SLOT_IDLE, 0, 0, "thread 0 in P3, picked for the next cycle");
    squash_now(0, VaW'(48'h8000_1234));
    #2;
    check(pred_req_o.kind == SLOT_PREDICT && pred_req_o.restart && pred_req_o.thread == 2'd0
          && restart_pred_grant_o == 4'b0001, "redirect in P3: the restart takes the slot");
    check(pred_req_o.l1_row == l1_index(VaW'(48'h8000_1234))
          && pred_req_o.l2_row == l2_index(VaW'(48'h8000_1234), pred_history_i[0]),
          "redirect in P3: restart rows from the squash");
    tick();
    squash_i = '0;
    restart_pred_i = '0;
    in_p2_i = 4'b0001;
    expect_slot(SLOT_IDLE, 0, 0, "restarted thread in P2 is not picked again");
    in_p2_i = '0;
    tick();

    // A back-end redirect on the port keeps its thread out of the pick
    clear_inputs();
    apply_reset(2);
    running_i = 4'b0011;
    squash_next_i = 4'b0001;
    expect_slot(SLOT_IDLE, 0, 0, "first cycle, thread 0 redirected on the port");
    squash_next_i = '0;
    expect_slot(SLOT_PREDICT, 1, 0, "thread 1 picked instead of the redirected thread 0");

    // A pick that loses to a restart is picked again
    clear_inputs();
    running_i = 4'b0010;
    tick();
    squash_now(2, VaW'(48'h9000_0000));
    running_i = 4'b0110;
    #2;
    check(pred_req_o.restart && pred_req_o.thread == 2'd2, "restart of 2 beats the pick of 1");
    check(obs_eligible_o == 4'b0010, "the overridden pick stays eligible in its cycle");
    tick();
    squash_i = '0;
    restart_pred_i = '0;
    in_p2_i = 4'b0100;
    expect_slot(SLOT_PREDICT, 1, 0, "lost pick goes one cycle later");

    // A picked restart goes before the squash bus, and the bus restart follows
    clear_inputs();
    running_i = '0;
    restart_pred_i = 4'b1000;
    running_i = 4'b1000;
    set_age_order(3, 0, 1, 2);
    tick();
    squash_now(1, VaW'(48'ha000_0000));
    restart_pred_i[3] = 1'b1;
    running_i = 4'b1010;
    expect_slot(SLOT_PREDICT, 3, 1, "picked older restart keeps the slot");
    squash_i = '0;
    restart_pred_i = 4'b0010;
    in_p2_i = 4'b1000;
    expect_slot(SLOT_PREDICT, 1, 1, "bus restart picked for the cycle after");

    // An older restart without room lets a younger one go
    clear_inputs();
    restart_pred_i = 4'b0101;
    set_age_order(2, 1, 0, 3);
    next_free_i = 4'b1011;
    tick();
    expect_slot(SLOT_PREDICT, 0, 1, "older restart without room waits");
    restart_pred_i = 4'b0100;
    next_free_i = '1;
    in_p2_i = 4'b0001;
    train_req_i = random_train();
    train_req_i.forced = 1'b1;
    tick();
    expect_slot(SLOT_PREDICT, 2, 1, "restart beats forced training");
    clear_inputs();
    tick();
  endtask

  task automatic test_backend_cancel();
    $display("case: a back-end redirect on the port cancels its thread's restarts");
    clear_inputs();
    apply_reset(2);
    running_i = 4'b0110;
    in_p2_i = 4'b0110;
    tick();

    // Put predecode restarts of threads 1 and 2 on the bus beside thread 1's back-end redirect
    in_p2_i = '0;
    set_age_order(1, 2, 0, 3);
    squash_now(1, VaW'(48'hb000_0100));
    squash_i[2].valid = 1'b1;
    squash_i[2].target = VaW'(48'hb000_0200);
    restart_pred_i[2] = 1'b1;
    squash_next_i = 4'b0010;
    #2;
    check(restart_pred_grant_o == 4'b0100 && pred_req_o.l1_row == l1_index(VaW'(48'hb000_0200)),
          "the other thread's restart takes P1 in the back-end redirect's cycle");
    expect_slot(SLOT_PREDICT, 2, 1, "cancelled restart of thread 1 leaves P1 to thread 2");

    // Put thread 1's back-end squash on the bus with thread 2 in P2
    squash_i = '0;
    squash_next_i = '0;
    restart_pred_i = 4'b0010;
    in_p2_i = 4'b0100;
    set_age_order(2, 1, 0, 3);
    squash_now(1, VaW'(48'hc000_0000));
    squash_i[1].backend = 1'b1;
    #2;
    check(pred_req_o.l1_row == l1_index(VaW'(48'hc000_0000)), "back-end restart rows from its squash");
    expect_slot(SLOT_PREDICT, 1, 1, "back-end restart takes P1 in the next cycle");

    // Cancel a picked restart and let the bus restart of another thread take P1
    clear_inputs();
    running_i = 4'b1001;
    restart_pred_i = 4'b1000;
    set_age_order(3, 0, 1, 2);
    tick();
    squash_now(0, VaW'(48'hd000_0000));
    restart_pred_i[3] = 1'b1;
    squash_next_i = 4'b1000;
    expect_slot(SLOT_PREDICT, 0, 1, "picked restart of a redirected thread yields to the bus");
    clear_inputs();
    tick();
  endtask

  task automatic test_training();
    $display("case: forced and unforced training");
    clear_inputs();
    apply_reset(2);
    train_req_i = random_train();
    train_req_i.forced = 1'b1;
    train_req_i.write = 1'b0;
    running_i = 4'b0011;
    tick();
    expect_slot(SLOT_TRAIN_READ, 0, 0, "forced training with two eligible");
    expect_slot(SLOT_PREDICT, 0, 0, "no forced pick behind a granted training access");
    running_i = 4'b1111;
    expect_slot(train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ, 0, 0,
                "forced training with two of three free threads eligible");
    expect_slot(SLOT_PREDICT, 1, 0, "forced training waits with three eligible");
    train_req_i.forced = 1'b0;
    train_req_i.write = 1'b1;
    running_i = 4'b0000;
    tick();
    expect_slot(SLOT_TRAIN_WRITE, 0, 0, "unforced training in an idle slot");

    // Training that loses the slot to a restart stays queued
    tick();
    squash_now(3, VaW'(48'hb000_0000));
    running_i = 4'b1000;
    #2;
    check(pred_req_o.kind == SLOT_PREDICT && pred_req_o.restart && !train_grant_o,
          "restart takes the slot of the training pick, no grant");
    tick();
    squash_i = '0;
    restart_pred_i = '0;
    running_i = 4'b0000;
    in_p2_i = 4'b1000;
    tick();
    expect_slot(SLOT_TRAIN_WRITE, 0, 0, "training picked again");
    train_req_i = '0;
    tick();
    expect_slot(SLOT_IDLE, 0, 0, "idle slot");
    clear_inputs();
    tick();
  endtask

  // Three threads, each back in PS as its prediction reaches P3, fill every slot
  task automatic test_three_threads();
    int filled;
    $display("case: three eligible threads fill every slot");
    clear_inputs();
    apply_reset(2);
    env_on = 1;
    p2_thread = -1;
    p3_thread = -1;
    running_i = 4'b0111;
    filled = 0;
    for (int c = 0; c < 60; c++) begin
      env_pipeline();
      #2;
      if (c >= 3 && pred_req_o.kind == SLOT_PREDICT) filled++;
      tick();
    end
    env_on = 0;
    check(filled == 57, $sformatf("three threads filled %0d of 57 slots", filled));
    clear_inputs();
    tick();
    tick();
    tick();
  endtask

  task automatic test_reset_mid_traffic();
    $display("case: reset in mid-traffic");
    clear_inputs();
    apply_reset(2);
    tick();
    expect_slot(SLOT_PREDICT, 0, 0, "before reset");
    rst_ni = 1'b0;
    model_reset();
    tick();
    tick();
    rst_ni = 1'b1;
    expect_slot(SLOT_IDLE, 0, 0, "no pick survives reset");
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
    rng = seed ^ seed_offset();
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
      env_on = 1;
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
        in_p2_i = '0;
        inflight_i = '0;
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
    cov_pick_lost = 0;
    cov_picked_restart_first = 0;
    cov_pick_squashed = 0;
    cov_train_lost = 0;
    cov_older_waits = 0;
    cov_bus_cancelled = 0;
    cov_pick_cancelled = 0;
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
    test_backend_cancel();
    test_training();
    test_three_threads();
    test_reset_mid_traffic();
    $display("directed cases: %0d passed, %0d failed so far", passed, failed);

    foreach (Seeds[i]) begin
      $display("random traffic, seed %h", Seeds[i]);
      apply_reset(2);
      random_run(Seeds[i], RandomCycles);
    end

    // Run more traffic while a rare case is unreached
    // The bus held back for a passed-over restart comes up a few times per run, and not at all
    // on some seeds, so up to three more runs on fresh streams look for it before the checks.
    for (int extra = 0; extra < 3 && !reached_every_case(); extra++) begin
      longint unsigned again;
      again = xorshift64(rng) ^ seed_offset();
      $display("random traffic, seed %h, run again for an unreached case", again);
      apply_reset(2);
      random_run(again, RandomCycles);
    end

    // Require that the random traffic reached every case of interest
    $display("cover: restart behind older %0d, restart over eligible %0d, ties %0d",
             cov_restart_blocked, cov_restart_over_eligible, cov_tie);
    $display("cover: pick lost to a restart %0d, pick squashed %0d, picked restart first %0d",
             cov_pick_lost, cov_pick_squashed, cov_picked_restart_first);
    $display("cover: forced training taken %0d, refused %0d, training lost %0d", cov_forced_taken,
             cov_forced_refused, cov_train_lost);
    $display("cover: bus held back for a passed-over restart %0d", cov_older_waits);
    $display("cover: restart cancelled by a back-end redirect on the bus %0d, picked %0d",
             cov_bus_cancelled, cov_pick_cancelled);
    check(two_in_flight == 0, $sformatf("%0d predictions for a thread in flight", two_in_flight));
    check(covers_restarts(), "random traffic covers restarts and ties");
    check(covers_overrides(), "random traffic covers overrides of the pick");
    check(covers_cancels(), "random traffic covers restarts cancelled by a back-end redirect");
    check(covers_training(), "random traffic covers forced training");

    finish_test("tb_pred_sel");
  end

endmodule
