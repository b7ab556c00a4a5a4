// Predictor slot selection

module mnu_pred_sel
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                               clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                               rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Policy and thread state
  input  pred_policy_e                       policy_i,
  input  logic [Threads-1:0]                 running_i,
  input  logic [Threads-1:0]                 enabled_next_i,
  input  logic [Threads-1:0]                 squash_next_i,
  input  logic [Threads-1:0]                 in_p2_i,
  // verilator lint_off UNUSEDSIGNAL
  // Predictions in P2 and P3 are read only by the checks.
  input  logic [Threads-1:0]                 inflight_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Threads-1:0]                 ftq_free_i,
  input  logic [Threads-1:0]                 ftq_next_free_i,
  input  logic [Threads-1:0][FtqCountW-1:0]  ftq_entries_i,
  input  logic [Threads-1:0][FtqParcelW-1:0] ftq_parcels_i,
  input  logic [Threads-1:0][IcountSumW-1:0] icount_i,

  // Squash bus and pending restarts
  // verilator lint_off UNUSEDSIGNAL
  // Only the valid bit and the target of a squash are read.
  input  squash_t [Threads-1:0]              squash_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Threads-1:0]                 restart_pred_i,
  input  logic [Threads-1:0][Threads-1:0]    restart_older_i,

  // Stream of each thread in this cycle
  input  logic [Threads-1:0][VaW-1:0]        pred_start_i,
  input  logic [Threads-1:0][FtqIdxW-1:0]    pred_index_i,
  input  logic [Threads-1:0][HistW-1:0]      pred_history_i,

  // Stream of each thread in the next cycle
  input  logic [Threads-1:0][VaW-1:0]        next_start_i,
  input  logic [Threads-1:0][HistW-1:0]      next_history_i,

  // Training access
  input  train_req_t                         train_req_i,
  output logic                               train_grant_o,

  // P1 slot
  output logic [Threads-1:0]                 restart_pred_grant_o,
  output pred_req_t                          pred_req_o,
  output logic [Threads-1:0]                 obs_eligible_o
);

  localparam int unsigned MetricW = FtqParcelW > IcountSumW ?
      (FtqParcelW > FtqCountW ? FtqParcelW : FtqCountW) :
      (IcountSumW > FtqCountW ? IcountSumW : FtqCountW);
  localparam int unsigned KeyW = MetricW + TidW;
  localparam int unsigned ForcedMaxEligible = 2;
  localparam int unsigned CountW = $clog2(Threads + 1);

  localparam int unsigned Cases = 2 ** Threads;

  // Next pick for one set of redirected threads
  typedef struct packed {
    logic predict;
    logic restart;
    logic train;
    logic forced;
    logic [Threads-1:0] row_select;
    logic [TidW-1:0] thread;
    logic [TidW-1:0] rr;
    logic [Threads-1:0] eligible;
    logic [Threads-1:0] passed;
    // Read only by the checks
    logic [Threads-1:0] busy;
    logic [Threads-1:0] ready;
    logic [Threads-1:0] restart_grant;
    logic [Threads-1:0] policy_grant;
    logic [Threads-1:0] slot_grant;
    logic [CountW-1:0] eligible_count;
    logic any_eligible;
    logic policy;
  } pick_t;

  // Registered pick
  logic pick_predict_q;
  logic pick_restart_q;
  logic pick_train_q;
  logic pick_forced_q;
  logic [Threads-1:0] row_select_q;
  logic [TidW-1:0] pick_thread_q;
  logic [Threads-1:0][L1IdxW-1:0] next_l1_row_q;
  logic [Threads-1:0][L2IdxW-1:0] next_l2_row_q;
  logic [Threads-1:0] eligible_q;
  logic [Threads-1:0] passed_q;
  logic [TidW-1:0] rr_q;

  // P1 override
  logic [Threads-1:0] squashed;
  logic [Threads-1:0] bus_claim;
  logic [Threads-1:0] bus_ready;
  logic [Threads-1:0] bus_grant;
  logic [Threads-1:0] p1_restart_grant;
  logic [Threads-1:0] p1_busy;
  logic pick_cancel;
  logic pick_live;
  logic keep_restart;
  logic older_waits;
  logic any_bus;
  logic p1_predict;
  logic p1_train;
  logic [TidW-1:0] bus_thread;
  logic [TidW-1:0] p1_thread;
  logic [L1IdxW-1:0] bus_l1_row;
  logic [L2IdxW-1:0] bus_l2_row;
  logic [L1IdxW-1:0] pick_l1_row;
  logic [L2IdxW-1:0] pick_l2_row;

  // PS pick
  logic [Threads-1:0][MetricW-1:0] metric;
  logic [Threads-1:0][TidW-1:0] distance;
  logic [Threads-1:0][KeyW-1:0] key;
  logic [Threads-1:0][Threads-1:0] key_below;
  logic [Threads-1:0][L1IdxW-1:0] next_l1_row;
  logic [Threads-1:0][L2IdxW-1:0] next_l2_row;
  pick_t [Cases-1:0] case_pick;
  pick_t pick_d;

  // Find restarts on the squash bus
  // A squash kills the thread's pick of the same cycle. The restart it carries claims P1 in its
  // squash cycle, unless the pick is an older pending restart. When a squash kills a picked
  // restart, a restart that PS passed over for it is older than the bus, so the slot stays empty
  // and PS picks that one next.
  // A back-end redirect on the port cancels every restart of its thread in the same cycle, on the
  // bus, picked or passed over, so that a restart it dooms leaves P1 to the other threads.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      squashed[t] = squash_i[t].valid;
      bus_claim[t] = squashed[t] && restart_pred_i[t] && ftq_free_i[t];
      bus_ready[t] = bus_claim[t] && !squash_next_i[t];
    end
  end

  assign pick_cancel = pick_restart_q && squash_next_i[pick_thread_q];
  assign pick_live = pick_predict_q && !squashed[pick_thread_q] && !pick_cancel;
  assign keep_restart = pick_live && pick_restart_q;
  assign older_waits = |(passed_q & restart_pred_i & ~squashed & ~squash_next_i);

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      bus_grant[t] = bus_ready[t] && !keep_restart && !older_waits;
      for (int u = 0; u < Threads; u++) begin
        if (u != t && bus_ready[u] && restart_older_i[u][t]) begin
          bus_grant[t] = 1'b0;
        end
      end
    end
  end

  assign any_bus = |bus_grant;

  // Hash the rows of restarts on the bus
  // Their start and history are known only in the squash cycle, so this leg keeps the hash.
  always_comb begin
    bus_thread = '0;
    bus_l1_row = '0;
    bus_l2_row = '0;
    for (int t = 0; t < Threads; t++) begin
      if (bus_grant[t]) begin
        bus_thread = TidW'(t);
        bus_l1_row = l1_index(squash_i[t].target);
        bus_l2_row = l2_index(squash_i[t].target, pred_history_i[t]);
      end
    end
  end

  // Select the rows of the pick
  always_comb begin
    pick_l1_row = '0;
    pick_l2_row = '0;
    for (int t = 0; t < Threads; t++) begin
      pick_l1_row = pick_l1_row | ({L1IdxW{row_select_q[t]}} & next_l1_row_q[t]);
      pick_l2_row = pick_l2_row | ({L2IdxW{row_select_q[t]}} & next_l2_row_q[t]);
    end
  end

  // Resolve the P1 slot
  assign p1_predict = keep_restart || any_bus || pick_live;
  assign p1_thread = any_bus ? bus_thread : pick_thread_q;
  assign p1_train = !p1_predict && pick_train_q && train_req_i.valid;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      p1_restart_grant[t] = any_bus ? bus_grant[t] : keep_restart && pick_thread_q == TidW'(t);
      p1_busy[t] = p1_predict && p1_thread == TidW'(t);
    end
  end

  // Fill the P1 slot
  always_comb begin
    pred_req_o = '0;
    pred_req_o.train = train_req_i;
    pred_req_o.train.forced = pick_forced_q;
    pred_req_o.thread = p1_thread;
    pred_req_o.index = pred_index_i[p1_thread];
    pred_req_o.start = pred_start_i[p1_thread];
    pred_req_o.history = pred_history_i[p1_thread];
    if (any_bus) begin
      pred_req_o.l1_row = bus_l1_row;
      pred_req_o.l2_row = bus_l2_row;
    end else if (pick_train_q) begin
      pred_req_o.l1_row = train_req_i.l1_row;
      pred_req_o.l2_row = train_req_i.l2_row;
    end else begin
      pred_req_o.l1_row = pick_l1_row;
      pred_req_o.l2_row = pick_l2_row;
    end
    if (p1_predict) begin
      pred_req_o.kind = SLOT_PREDICT;
      pred_req_o.restart = keep_restart || any_bus;
    end else if (p1_train) begin
      pred_req_o.kind = train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ;
      pred_req_o.start = train_req_i.start;
      pred_req_o.history = train_req_i.history;
    end
  end

  assign restart_pred_grant_o = p1_restart_grant;
  assign train_grant_o = p1_train;

  // Form policy keys
  // The low key bits rank threads from the one after the last policy choice,
  // so equal metrics fall back to round robin.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      unique case (policy_i)
        PRED_POLICY_ICOUNT: metric[t] = MetricW'(icount_i[t]);
        PRED_POLICY_FTQ_ENTRIES: metric[t] = MetricW'(ftq_entries_i[t]);
        PRED_POLICY_FTQ_INSTS: metric[t] = MetricW'(ftq_parcels_i[t]);
        default: metric[t] = '0;
      endcase
      if (TidW'(t) > rr_q) begin
        distance[t] = TidW'(t) - rr_q - 1'b1;
      end else begin
        distance[t] = TidW'(TidW'(t) + TidW'(Threads) - rr_q - 1'b1);
      end
      key[t] = {metric[t], distance[t]};
    end
  end

  // Compare the keys of every pair
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        key_below[u][t] = key[u] < key[t];
      end
    end
  end

  // Hash the rows of every thread's next stream
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      next_l1_row[t] = l1_index(next_start_i[t]);
      next_l2_row[t] = l2_index(next_start_i[t], next_history_i[t]);
    end
  end

  // Pick for every set of redirected threads
  // The back-end redirect on the port arrives late, so the pick is formed for each value of
  // squash_next_i from the other inputs and the redirect only selects one of them.
  for (genvar k = 0; k < Cases; k++) begin : g_case
    localparam logic [Threads-1:0] Redirected = Threads'(k);

    logic live;
    logic keep;
    logic waits;
    logic claims;
    logic trains;
    logic [TidW-1:0] claim_thread;
    logic [Threads-1:0] claim_ready;
    logic [Threads-1:0] claim_grant;
    logic [Threads-1:0] busy;
    logic [Threads-1:0] eligible;
    logic [Threads-1:0] restart_ready;
    logic [Threads-1:0] restart_grant;
    logic [Threads-1:0] policy_grant;
    logic [Threads-1:0] slot_grant;
    logic [CountW-1:0] eligible_count;
    logic any_restart;
    logic any_eligible;
    logic take_forced;
    logic take_policy;
    logic take_train;
    logic [TidW-1:0] policy_thread;
    logic [TidW-1:0] slot_thread;
    pick_t pick;

    // Find the P1 user
    always_comb begin
      live = pick_predict_q && !squashed[pick_thread_q]
             && !(pick_restart_q && Redirected[pick_thread_q]);
      keep = live && pick_restart_q;
      waits = |(passed_q & restart_pred_i & ~squashed & ~Redirected);
      claim_ready = bus_claim & ~Redirected;
      claim_thread = '0;
      for (int t = 0; t < Threads; t++) begin
        claim_grant[t] = claim_ready[t] && !keep && !waits;
        for (int u = 0; u < Threads; u++) begin
          if (u != t && claim_ready[u] && restart_older_i[u][t]) begin
            claim_grant[t] = 1'b0;
          end
        end
        if (claim_grant[t]) begin
          claim_thread = TidW'(t);
        end
      end
      claims = |claim_grant;
      trains = !claims && !live && pick_train_q && train_req_i.valid;
      for (int t = 0; t < Threads; t++) begin
        busy[t] = claims ? claim_thread == TidW'(t) : live && pick_thread_q == TidW'(t);
      end
    end

    // Qualify threads for the next cycle
    // A prediction in P3 leaves in this cycle, so its thread may be picked again. A thread that a
    // back-end redirect on the port squashes in the next cycle is passed over, because its pick
    // would die there and, after a stop, leave the slot empty.
    always_comb begin
      eligible_count = '0;
      for (int t = 0; t < Threads; t++) begin
        eligible[t] = running_i[t] && enabled_next_i[t] && !restart_pred_i[t] && !busy[t]
                      && !in_p2_i[t] && ftq_next_free_i[t] && !Redirected[t];
        restart_ready[t] = restart_pred_i[t] && !busy[t] && !in_p2_i[t] && ftq_next_free_i[t]
                           && !Redirected[t];
        eligible_count = eligible_count + CountW'(eligible[t]);
      end
    end

    assign any_restart = |restart_ready;
    assign any_eligible = |eligible;

    // Pick the oldest ready restart
    always_comb begin
      for (int t = 0; t < Threads; t++) begin
        restart_grant[t] = restart_ready[t];
        for (int u = 0; u < Threads; u++) begin
          if (u != t && restart_ready[u] && restart_older_i[u][t]) begin
            restart_grant[t] = 1'b0;
          end
        end
      end
    end

    // Pick the eligible thread with the lowest key
    always_comb begin
      for (int t = 0; t < Threads; t++) begin
        policy_grant[t] = eligible[t];
        for (int u = 0; u < Threads; u++) begin
          if (u != t && eligible[u] && key_below[u][t]) begin
            policy_grant[t] = 1'b0;
          end
        end
      end
    end

    // Order the slot users
    // A forced access is not picked behind a granted one, because the offer seen now may be the
    // one leaving, and a forced slot must not stay empty while threads wait.
    assign take_forced = !any_restart && train_req_i.valid && train_req_i.forced && !trains
                         && eligible_count <= CountW'(ForcedMaxEligible);
    assign take_policy = !any_restart && !take_forced && any_eligible;
    assign take_train = take_forced || (!any_restart && !any_eligible && train_req_i.valid);
    assign slot_grant = any_restart ? restart_grant : take_policy ? policy_grant : '0;

    // Encode the picked thread
    always_comb begin
      policy_thread = '0;
      slot_thread = '0;
      for (int t = 0; t < Threads; t++) begin
        if (policy_grant[t]) begin
          policy_thread = TidW'(t);
        end
        if (slot_grant[t]) begin
          slot_thread = TidW'(t);
        end
      end
    end

    // Gather the next pick
    always_comb begin
      pick.predict = any_restart || take_policy;
      pick.restart = any_restart;
      pick.train = take_train;
      pick.forced = take_forced;
      pick.row_select = slot_grant == '0 ? '0 : Threads'(1) << slot_thread;
      pick.thread = slot_thread;
      pick.rr = take_policy ? policy_thread : rr_q;
      pick.eligible = eligible;
      pick.passed = restart_ready & ~restart_grant;
      pick.busy = busy;
      pick.ready = restart_ready;
      pick.restart_grant = restart_grant;
      pick.policy_grant = policy_grant;
      pick.slot_grant = slot_grant;
      pick.eligible_count = eligible_count;
      pick.any_eligible = any_eligible;
      pick.policy = take_policy;
    end

    assign case_pick[k] = pick;
  end

  // Select the pick of this cycle's redirects
  assign pick_d = case_pick[squash_next_i];

  // Register the pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_predict_q <= 1'b0;
      pick_restart_q <= 1'b0;
      pick_train_q <= 1'b0;
      pick_forced_q <= 1'b0;
      pick_thread_q <= '0;
      eligible_q <= '0;
      passed_q <= '0;
      rr_q <= TidW'(Threads - 1);
    end else begin
      pick_predict_q <= pick_d.predict;
      pick_restart_q <= pick_d.restart;
      pick_train_q <= pick_d.train;
      pick_forced_q <= pick_d.forced;
      pick_thread_q <= pick_d.thread;
      eligible_q <= pick_d.eligible;
      passed_q <= pick_d.passed;
      rr_q <= pick_d.rr;
    end
  end

  // Register the rows of every thread
  // The pick selects its thread's rows in P1, where the address pins have room, so the late
  // redirect reaches only the four select bits. The select has no reset, like the rows, so that
  // the first slot after reset carries the rows of the pick made during it.
  always_ff @(posedge clk_i) begin
    row_select_q <= pick_d.row_select;
    next_l1_row_q <= next_l1_row;
    next_l2_row_q <= next_l2_row;
  end

  // Report threads eligible for this cycle's slot
  assign obs_eligible_o = eligible_q & ~squashed;

  // Check the build against the package widths
  if (Cfg.threads != Threads) begin : g_cfg_check
    $error("mnu_pred_sel: Cfg does not match the package widths");
  end

`ifndef SYNTHESIS
  // Grants are one-hot
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      restart_pred_grant_o
  ) && $onehot0(
      pick_d.restart_grant
  ) && $onehot0(
      pick_d.policy_grant
  ))
  else $error("two grants of one kind");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_d.restart |-> $onehot(
      pick_d.restart_grant
  ))
  else $error("ready restart without grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pick_predict_q, pick_train_q}
  ) && (!pick_restart_q || pick_predict_q))
  else $error("pick register holds two users");

  // No prediction for a thread in flight or without a free entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req_o.kind == SLOT_PREDICT |-> !inflight_i[pred_req_o.thread]
          && ftq_free_i[pred_req_o.thread])
  else $error("prediction for thread %0d in flight or without a free entry", pred_req_o.thread);

  // A prediction in P1 is the pick, or a restart that overrides it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req_o.kind == SLOT_PREDICT && !pred_req_o.restart
      |-> pick_predict_q && !pick_restart_q && pred_req_o.thread == pick_thread_q
          && !squashed[pred_req_o.thread])
  else $error("thread %0d predicts without being picked", pred_req_o.thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req_o.kind == SLOT_PREDICT && pred_req_o.restart
      |-> restart_pred_grant_o[pred_req_o.thread] && restart_pred_i[pred_req_o.thread])
  else $error("restart slot without its grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req_o.kind == SLOT_PREDICT |-> pred_req_o.restart == |restart_pred_grant_o)
  else $error("restart grant without the restart slot");

  // A picked pending restart goes before the squash bus
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_restart |-> pred_req_o.restart && pred_req_o.thread == pick_thread_q)
  else $error("picked restart of thread %0d lost its slot", pick_thread_q);

  for (genvar t = 0; t < Threads; t++) begin : g_assert_thread
    for (genvar u = 0; u < Threads; u++) begin : g_pair
      if (u != t) begin : g_other
        // Restarts claim in age order
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            pick_d.restart_grant[t] && pick_d.ready[u] |-> restart_older_i[t][u])
        else $error("restart of %0d picked before older %0d", t, u);

        assert property (@(posedge clk_i) disable iff (!rst_ni)
            bus_grant[t] && bus_ready[u] |-> restart_older_i[t][u])
        else $error("restart of %0d on the bus granted before older %0d", t, u);
      end
    end

    // A back-end redirect on the port cancels its thread's restart
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        squash_next_i[t] |-> !restart_pred_grant_o[t])
    else $error("restart of thread %0d takes P1 beside its back-end redirect", t);

    // A thread is picked only when it will be free of P1 and P2
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_d.slot_grant[t] |-> !p1_busy[t] && !in_p2_i[t] && ftq_next_free_i[t])
    else $error("thread %0d picked while busy or full", t);
  end

  // The pick of the selected case sees the P1 user of this cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_d.busy == p1_busy)
  else $error("pick sees P1 users %b, slot holds %b", pick_d.busy, p1_busy);

  // Training takes only slots that no thread claims
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_grant_o |-> train_req_i.valid && pick_train_q && !any_bus)
  else $error("training grant without request or over a restart");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_d.train && !train_req_i.forced |-> !pick_d.any_eligible && !pick_d.restart)
  else $error("unforced training picked over an eligible thread");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_grant_o |-> pred_req_o.kind == (train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ))
  else $error("training slot of the wrong kind");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_d.eligible_count > CountW'(ForcedMaxEligible) && !pick_d.restart |-> pick_d.policy)
  else $error("pick lost with three or more eligible threads");

  // A live pick fills the slot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_live |-> pred_req_o.kind == SLOT_PREDICT)
  else $error("live pick of thread %0d left the slot", pick_thread_q);
`endif

endmodule
