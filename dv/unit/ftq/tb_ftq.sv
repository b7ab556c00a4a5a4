// FTQ unit test

module tb_ftq;
  import mnu_pkg::*;
  import tb_ftq_model_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int RandomCycles = 40000;
  localparam int ResetCycle = 17000;
  localparam int MaxReport = 30;
  localparam logic [VaW-1:0] CodeBase = 48'h0000_4000_0000;

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Stimulus and ports
  stim_t stim;
  squash_ckpt_t [Threads-1:0] squash_ckpt_o;
  logic [Threads-1:0][VaW-1:0] pred_start_o;
  logic [Threads-1:0][FtqIdxW-1:0] pred_index_o;
  logic [Threads-1:0] free_o;
  logic [Threads-1:0] next_free_o;
  logic [Threads-1:0][FtqCountW-1:0] entries_o;
  logic [Threads-1:0][FtqParcelW-1:0] parcels_o;
  fetch_offer_t [Threads-1:0] offer_o;
  ftq_rd_req_t [FtqRdPorts-1:0] rd_req_i;
  ftq_rd_resp_t [FtqRdPorts-1:0] rd_resp_o;
  retire_info_t retire_info_o;

  mnu_ftq u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .squash_i     (stim.squash),
    .squash_ckpt_o(squash_ckpt_o),
    .result_i     (stim.result),
    .live_top_i   (stim.live_top),
    .rewrite_i    (stim.rewrite),
    .pred_start_o (pred_start_o),
    .pred_index_o (pred_index_o),
    .free_o       (free_o),
    .next_free_o  (next_free_o),
    .entries_o    (entries_o),
    .parcels_o    (parcels_o),
    .offer_o      (offer_o),
    .issue_i      (stim.issue),
    .stall_i      (stim.stall),
    .lost_i       (stim.lost),
    .pick_i       (stim.pick),
    .lost_port_i  (stim.lost_port),
    .extend_i     (stim.extend),
    .rd_req_i     (rd_req_i),
    .rd_resp_o    (rd_resp_o),
    .retire_i     (stim.retire),
    .retire_info_o(retire_info_o)
  );

  // Four-entry queue of the reduced proof build
  function automatic mnu_cfg_t small_cfg();
    mnu_cfg_t cfg;
    cfg = MnuDefaultCfg;
    cfg.ftq_depth = 4;
    return cfg;
  endfunction

  localparam mnu_cfg_t SmallCfg = small_cfg();

  stim_t small_stim;
  ftq_rd_req_t [FtqRdPorts-1:0] small_rd_req;
  ftq_rd_resp_t [FtqRdPorts-1:0] small_rd_resp;
  logic [Threads-1:0][FtqIdxW-1:0] small_pred_index;
  fetch_offer_t [Threads-1:0] small_offer;

  mnu_ftq #(
    .Cfg(SmallCfg)
  ) u_small (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .squash_i     (small_stim.squash),
    .squash_ckpt_o(),
    .result_i     (small_stim.result),
    .live_top_i   (small_stim.live_top),
    .rewrite_i    (small_stim.rewrite),
    .pred_start_o (),
    .pred_index_o (small_pred_index),
    .free_o       (),
    .entries_o    (),
    .parcels_o    (),
    .offer_o      (small_offer),
    .issue_i      (small_stim.issue),
    .stall_i      (small_stim.stall),
    .lost_i       (small_stim.lost),
    .pick_i       (small_stim.pick),
    .lost_port_i  (small_stim.lost_port),
    .extend_i     (small_stim.extend),
    .rd_req_i     (small_rd_req),
    .rd_resp_o    (small_rd_resp),
    .retire_i     (small_stim.retire),
    .retire_info_o()
  );

  ftq_model model;
  ftq_scoreboard scoreboard;
  observed_t observed;
  expect_t expected;
  int cycle_count;

  // Scoreboard
  function automatic void check(bit ok, string what);
    scoreboard.check(ok, what);
  endfunction

  // Collect the outputs for the scoreboard
  always_comb begin
    observed.squash_ckpt = squash_ckpt_o;
    observed.pred_start = pred_start_o;
    observed.pred_index = pred_index_o;
    observed.free = free_o;
    observed.entries = entries_o;
    observed.parcels = parcels_o;
    observed.offer = offer_o;
    observed.rd_req = rd_req_i;
    observed.rd_resp = rd_resp_o;
    observed.retire_info = retire_info_o;
  end

  // Run one cycle: compare, clock, update the model
  task automatic cycle();
    #1;
    scoreboard.compare(model, stim, observed);
    @(posedge clk_i);
    model.clock(stim);
    while (model.problems.size() > 0) begin
      check(0, {"stimulus: ", model.problems.pop_front()});
    end
    cycle_count++;
    #1;
  endtask

  // Traffic generator state
  typedef struct {
    bit valid;
    int thread;
    int index;
    logic [VaW-1:0] start;
    logic [HistW-1:0] hist;
    bit restart;
  } pred_t;

  typedef struct {
    int thread;
    int index;
    logic [VaW-1:5] window;
    bit speculative;
    int port;
  } issued_t;

  bit running[Threads];
  pred_t stage2;
  pred_t stage3;
  pred_t stage1;
  ras_ptr_t tb_top[Threads];
  issued_t issued_prev[$];
  issued_t issued_now[$];

  function automatic logic [VaW-1:0] random_target();
    logic [VaW-1:0] va;
    va = CodeBase + VaW'($urandom_range(0, 16'hffff));
    va[0] = 1'b0;
    return va;
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return $urandom_range(1, 24);
    if (pick < 90) return $urandom_range(1, 64);
    return $urandom_range(64, MaxStreamParcels);
  endfunction

  function automatic end_type_e random_end();
    return end_type_e'($urandom_range(0, 7));
  endfunction

  function automatic ras_ptr_t random_slot();
    ras_ptr_t p;
    p.node = 1'b0;
    p.index = RasIdxW'($urandom_range(0, RasDepth - 1));
    return p;
  endfunction

  // Pick a live top: a committed slot, or the node of a known, older entry
  function automatic ras_ptr_t random_top(int t);
    ras_ptr_t p;
    int k;
    p = random_slot();
    if (model.q[t].size() > 0 && $urandom_range(0, 1) == 1) begin
      k = $urandom_range(0, model.q[t].size() - 1);
      if (model.q[t][k].known) begin
        p.node = 1'b1;
        p.index = RasIdxW'(model.q[t][k].idx);
      end
    end
    return p;
  endfunction

  function automatic void clear_stim();
    stim = '{default: '0};
    for (int t = 0; t < Threads; t++) stim.live_top[t] = tb_top[t];
    for (int p = 0; p < FtqRdPorts; p++) begin
      rd_req_i[p].thread = TidW'($urandom_range(0, Threads - 1));
      rd_req_i[p].index = FtqIdxW'($urandom_range(0, FtqDepth - 1));
    end
  endfunction

  // Drive the path_ras side: rewrite every retired entry's node
  function automatic void drive_rewrite();
    if (model.info.valid) begin
      stim.rewrite.valid = 1'b1;
      stim.rewrite.thread = model.info.thread;
      stim.rewrite.node = model.info.index;
      stim.rewrite.slot = RasIdxW'($urandom_range(0, RasDepth - 1));
    end
  endfunction

  function automatic pred_result_t make_result(int t, int index, logic [VaW-1:0] start,
                                               logic [HistW-1:0] hist, int length,
                                               end_type_e end_type, logic [VaW-1:0] target,
                                               bit restart);
    pred_result_t r;
    r = '0;
    r.valid = 1'b1;
    r.restart = restart;
    r.thread = TidW'(t);
    r.index = FtqIdxW'(index);
    r.start = start;
    r.history = hist;
    r.length = LenW'(length);
    r.target = target;
    r.end_type = end_type;
    r.meta = pred_meta_t'($urandom());
    return r;
  endfunction

  // Choose an extension the aligner could send
  function automatic int pick_extend(int t, int avoid);
    int n;
    int cand[$];
    n = model.q[t].size();
    for (int k = 0; k < n; k++) begin
      if (!model.q[t][k].known || model.q[t][k].idx == avoid) continue;
      if (model.q[t][k].length >= MaxStreamParcels || k + 1 >= n) continue;
      if (model.q[t][k+1].known && !model.q[t][k+1].moved && model.q[t][k+1].length >= 2
          && model.q[t][k+1].idx != avoid) begin
        cand.push_back(k);
      end
    end
    if (cand.size() == 0) return -1;
    return model.q[t][cand[$urandom_range(0, cand.size() - 1)]].idx;
  endfunction

  // Build one cycle of random traffic
  task automatic random_stim();
    bit squashed[Threads];
    int retire_thread;
    bit in_flight;
    int ports;
    clear_stim();
    drive_rewrite();

    // Redirects, thread start and stop
    for (int t = 0; t < Threads; t++) begin
      int pick;
      squashed[t] = 0;
      pick = $urandom_range(0, 999);
      if (!running[t]) begin
        if (pick < 30) begin
          stim.squash[t].valid = 1'b1;
          stim.squash[t].flush = 1'b1;
          stim.squash[t].target = random_target();
        end
      end else if (pick < 3) begin
        stim.squash[t].valid = 1'b1;
        stim.squash[t].flush = 1'b1;
        stim.squash[t].stop = pick < 1;
        stim.squash[t].target = random_target();
      end else if (pick < 25 && model.q[t].size() > 0) begin
        int k;
        k = $urandom_range(0, model.q[t].size() - 1);
        if ($urandom_range(0, 1) == 1) k = model.q[t].size() - 1 - $urandom_range(0, 2);
        if (k < 0) k = 0;
        stim.squash[t].valid = 1'b1;
        stim.squash[t].backend = $urandom_range(0, 1);
        stim.squash[t].index = FtqIdxW'(model.q[t][k].idx);
        stim.squash[t].end_type = random_end();
        stim.squash[t].length = stim.squash[t].end_type == END_TRAP && $urandom_range(0, 1) == 1
                                ? '0 : LenW'(random_length());
        stim.squash[t].target = random_target();
      end
      squashed[t] = stim.squash[t].valid;
    end

    // Retire the oldest fetched entry of one thread, once no window of it can still stall
    retire_thread = $urandom_range(0, Threads - 1);
    in_flight = 0;
    foreach (issued_prev[i]) begin
      if (issued_prev[i].thread == retire_thread && model.q[retire_thread].size() > 0
          && issued_prev[i].index == model.q[retire_thread][0].idx) in_flight = 1;
    end
    if ($urandom_range(0, 99) < 35 && model.q[retire_thread].size() > 0 && !in_flight
        && model.q[retire_thread][0].known && model.fk[retire_thread] > 0
        && !(squashed[retire_thread] && stim.squash[retire_thread].flush)) begin
      stim.retire.valid = 1'b1;
      stim.retire.thread = TidW'(retire_thread);
      stim.retire.ftq_index = FtqIdxW'(model.q[retire_thread][0].idx);
      stim.retire.length = LenW'(model.q[retire_thread][0].length);
      stim.retire.target = model.q[retire_thread][0].target;
      stim.retire.end_type = model.q[retire_thread][0].end_type;
      if ($urandom_range(0, 3) == 0) stim.retire.target = random_target();
    end

    // P3 of the prediction started two cycles ago
    if (stage3.valid && (!squashed[stage3.thread] || $urandom_range(0, 9) == 0)) begin
      int length;
      length = random_length();
      stim.result = make_result(stage3.thread, stage3.index, stage3.start, stage3.hist, length,
                                random_end(), random_target(), stage3.restart);
    end

    // F1 stalls of last cycle's windows
    if (issued_prev.size() > 0 && $urandom_range(0, 99) < 8) begin
      issued_t w;
      w = issued_prev[$urandom_range(0, issued_prev.size() - 1)];
      stim.stall[w.port].valid = 1'b1;
      stim.stall[w.port].thread = TidW'(w.thread);
      stim.stall[w.port].index = FtqIdxW'(w.index);
      stim.stall[w.port].window = w.window;
      stim.stall[w.port].kind = w.speculative ? STALL_DROP
                                : stall_kind_e'($urandom_range(0, 2));
      // A younger window of the same thread may stall too; port 0 wins
      if (w.port == 0 && issued_prev.size() > 1 && issued_prev[1].thread == w.thread
          && $urandom_range(0, 3) == 0) begin
        stim.stall[1].valid = 1'b1;
        stim.stall[1].thread = TidW'(w.thread);
        stim.stall[1].index = FtqIdxW'(issued_prev[1].index);
        stim.stall[1].window = issued_prev[1].window;
        stim.stall[1].kind = STALL_MISS;
      end
    end

    // Picks of last cycle's windows, by port, with random windows on idle ports
    for (int p = 0; p < FetchPorts; p++) begin
      stim.pick[p].valid = 1'b1;
      stim.pick[p].thread = TidW'($urandom_range(0, Threads - 1));
      stim.pick[p].index = FtqIdxW'($urandom_range(0, FtqDepth - 1));
      stim.pick[p].window = random_target()[VaW-1:5];
    end
    foreach (issued_prev[i]) begin
      stim.pick[issued_prev[i].port].thread = TidW'(issued_prev[i].thread);
      stim.pick[issued_prev[i].port].index = FtqIdxW'(issued_prev[i].index);
      stim.pick[issued_prev[i].port].window = issued_prev[i].window;
      stim.pick[issued_prev[i].port].speculative = issued_prev[i].speculative;
    end

    // Lost picks of last cycle's windows, which rewind to the older one
    // The older window is lost, or the window of port 1 when it is another thread's.
    if (issued_prev.size() > 0 && $urandom_range(0, 99) < 5) begin
      issued_t w;
      bit stalled;
      w = issued_prev[0];
      if (issued_prev.size() > 1 && issued_prev[1].thread != w.thread
          && $urandom_range(0, 2) == 0) begin
        w = issued_prev[1];
      end
      stalled = 0;
      for (int p = 0; p < FetchPorts; p++) begin
        if (stim.stall[p].valid && int'(stim.stall[p].thread) == w.thread) stalled = 1;
      end
      if (!stalled && !squashed[w.thread]) begin
        stim.lost[w.thread].valid = 1'b1;
        stim.lost[w.thread].thread = TidW'(w.thread);
        stim.lost[w.thread].index = FtqIdxW'(w.index);
        stim.lost[w.thread].window = w.window;
        stim.lost[w.thread].kind = STALL_MISS;
        stim.lost_port[w.thread] = 1'(w.port);
      end
    end

    // Extensions from the aligner
    for (int p = 0; p < FetchPorts; p++) begin
      int t;
      int a;
      int avoid;
      t = $urandom_range(0, Threads - 1);
      avoid = -1;
      if (p > 0 && stim.extend[0].valid && int'(stim.extend[0].thread) == t) begin
        avoid = int'(stim.extend[0].index);
      end
      if ($urandom_range(0, 99) < 4 && running[t] && !squashed[t]) begin
        a = pick_extend(t, avoid);
        if (a >= 0) begin
          stim.extend[p].valid = 1'b1;
          stim.extend[p].thread = TidW'(t);
          stim.extend[p].index = FtqIdxW'(a);
        end
      end
    end

    // Issue offered windows, two at most
    expected = model.outputs(stim);
    issued_now.delete();
    ports = 0;
    for (int i = 0; i < Threads; i++) begin
      int t;
      int want;
      bit stalled;
      t = (i + cycle_count) % Threads;
      stalled = 0;
      for (int p = 0; p < FetchPorts; p++) begin
        if (stim.stall[p].valid && int'(stim.stall[p].thread) == t) stalled = 1;
      end
      if (!expected.offer[t].first.valid || ports >= FetchPorts) continue;
      want = $urandom_range(0, 2);
      if (want == 2 && (!expected.offer[t].second.valid || ports + 2 > FetchPorts)) want = 1;
      stim.issue[t] = 2'(want);
      if (!stalled || squashed[t]) begin
        for (int w = 0; w < want; w++) begin
          fetch_req_t r;
          issued_t rec;
          r = w == 0 ? expected.offer[t].first : expected.offer[t].second;
          rec.thread = t;
          rec.index = int'(r.index);
          rec.window = r.window;
          rec.speculative = r.speculative;
          rec.port = ports + w;
          issued_now.push_back(rec);
        end
      end
      ports += want;
    end

    // Start a prediction in P1
    stage1.valid = 0;
    if ($urandom_range(0, 99) < 75) begin
      for (int i = 0; i < Threads; i++) begin
        int t;
        t = (i + $urandom_range(0, Threads - 1)) % Threads;
        if (!(running[t] || (squashed[t] && stim.squash[t].flush && !stim.squash[t].stop))) begin
          continue;
        end
        if (squashed[t] && stim.squash[t].stop) continue;
        if (!expected.free[t]) continue;
        if (!squashed[t] && ((stage2.valid && stage2.thread == t)
                             || (stage3.valid && stage3.thread == t))) continue;
        stage1.valid = 1;
        stage1.thread = t;
        stage1.index = int'(expected.pred_index[t]);
        stage1.start = expected.pred_start[t];
        stage1.hist = HistW'($urandom());
        stage1.restart = squashed[t] || model.open_r[t] || model.released[t];
        break;
      end
    end
  endtask

  // Advance the generator after the clock edge
  task automatic random_after();
    for (int t = 0; t < Threads; t++) begin
      if (stim.squash[t].valid) begin
        running[t] = !stim.squash[t].stop;
        if (stage2.valid && stage2.thread == t) stage2.valid = 0;
        tb_top[t] = stim.squash[t].flush ? '0 : random_top(t);
      end else if (stim.result.valid && int'(stim.result.thread) == t) begin
        tb_top[t] = random_top(t);
      end
      if (stim.rewrite.valid && int'(stim.rewrite.thread) == t && tb_top[t].node
          && tb_top[t].index == RasIdxW'(stim.rewrite.node)) begin
        tb_top[t].node = 1'b0;
        tb_top[t].index = stim.rewrite.slot;
      end
    end
    // Keep the top off the open restart entry, which is not predicted yet
    for (int t = 0; t < Threads; t++) begin
      if (tb_top[t].node && model.open_r[t]
          && model.q[t][model.q[t].size()-1].idx == int'(tb_top[t].index)) begin
        tb_top[t] = random_slot();
      end
    end
    stage3 = stage2;
    stage2 = stage1;
    issued_prev = issued_now;
  endtask

  task automatic clear_traffic();
    stage1.valid = 0;
    stage2.valid = 0;
    stage3.valid = 0;
    issued_prev.delete();
    issued_now.delete();
    for (int t = 0; t < Threads; t++) begin
      running[t] = 0;
      tb_top[t] = '0;
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    clear_traffic();
    clear_stim();
    model.reset();
    repeat (cycles) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    #1;
  endtask

  // Directed helpers
  task automatic idle(int cycles = 1);
    repeat (cycles) begin
      clear_stim();
      drive_rewrite();
      cycle();
    end
  endtask

  task automatic start_thread(int t, logic [VaW-1:0] target);
    clear_stim();
    drive_rewrite();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].flush = 1'b1;
    stim.squash[t].target = target;
    cycle();
    running[t] = 1;
    tb_top[t] = '0;
  endtask

  task automatic squash_at(int t, int index, end_type_e end_type, int length,
                           logic [VaW-1:0] target, int issue = 0);
    clear_stim();
    drive_rewrite();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].backend = 1'b1;
    stim.squash[t].index = FtqIdxW'(index);
    stim.squash[t].end_type = end_type;
    stim.squash[t].length = LenW'(length);
    stim.squash[t].target = target;
    stim.issue[t] = 2'(issue);
    cycle();
  endtask

  task automatic predict(int t, int length, end_type_e end_type, logic [VaW-1:0] target);
    clear_stim();
    drive_rewrite();
    stim.result = make_result(t, model.pred_idx(t), model.next_start[t], HistW'($urandom()),
                              length, end_type, target, model.open_r[t]);
    cycle();
  endtask

  task automatic issue(int t, int count);
    clear_stim();
    drive_rewrite();
    stim.issue[t] = 2'(count);
    cycle();
  endtask

  task automatic stall(int port, int t, int index, logic [VaW-1:5] window, stall_kind_e kind);
    clear_stim();
    drive_rewrite();
    stim.stall[port].valid = 1'b1;
    stim.stall[port].thread = TidW'(t);
    stim.stall[port].index = FtqIdxW'(index);
    stim.stall[port].window = window;
    stim.stall[port].kind = kind;
    cycle();
  endtask

  // Issue everything offered until the thread has nothing to fetch
  task automatic drain_fetch(int t);
    for (int i = 0; i < 64; i++) begin
      clear_stim();
      drive_rewrite();
      #1;
      if (!offer_o[t].first.valid) break;
      stim.issue[t] = offer_o[t].second.valid ? 2'd2 : 2'd1;
      cycle();
    end
  endtask

  // Issue one window at a time until the thread's fetch pointer reaches the parcel
  task automatic issue_to(int t, int entry, int offset);
    for (int i = 0; i < 8 && !(model.fk[t] == entry && model.foff[t] == offset); i++) begin
      clear_stim();
      drive_rewrite();
      #1;
      stim.issue[t] = 2'd1;
      cycle();
    end
  endtask

  function automatic void extend_entry(int port, int t, int index);
    stim.extend[port].valid = 1'b1;
    stim.extend[port].thread = TidW'(t);
    stim.extend[port].index = index;
  endfunction

  task automatic retire_oldest(int t);
    clear_stim();
    drive_rewrite();
    stim.retire.valid = 1'b1;
    stim.retire.thread = TidW'(t);
    stim.retire.ftq_index = FtqIdxW'(model.q[t][0].idx);
    stim.retire.length = LenW'(model.q[t][0].length);
    stim.retire.target = model.q[t][0].target;
    stim.retire.end_type = model.q[t][0].end_type;
    cycle();
  endtask

  // Sees only the DUT's outputs in the current cycle
  task automatic peek();
    clear_stim();
    drive_rewrite();
    #1;
  endtask

  // Directed cases
  task automatic test_windows();
    logic [VaW-1:0] target;
    $display("[%0t] case: window split of a restart and a predicted entry", $time);
    target = CodeBase + 48'h1010;
    start_thread(0, target);
    peek();
    check(offer_o[0].first.valid && offer_o[0].first.restart && !offer_o[0].first.speculative
          && offer_o[0].second.valid && offer_o[0].second.speculative
          && offer_o[0].second.window == target[VaW-1:5] + 1,
          "restart offers first and speculative second");
    issue(0, 1);
    peek();
    check(offer_o[0].first.valid && offer_o[0].first.speculative && !offer_o[0].second.valid,
          "speculative window offered alone");
    issue(0, 1);
    peek();
    check(!offer_o[0].first.valid, "restart waits for its length after two windows");
    predict(0, 40, END_COND, CodeBase + 48'h203e);
    peek();
    check(offer_o[0].first.valid && offer_o[0].first.window == target[VaW-1:5] + 2
          && !offer_o[0].first.speculative, "known length continues past the speculative window");
    drain_fetch(0);
    predict(0, 3, END_JUMP, CodeBase + 48'h3000);
    peek();
    check(offer_o[0].first.valid && offer_o[0].first.index == 1
          && offer_o[0].first.window == (CodeBase + 48'h203e) >> 5
          && offer_o[0].second.valid
          && offer_o[0].second.window == ((CodeBase + 48'h203e) >> 5) + 1,
          "entry ending past its last parcel offers two windows");
    drain_fetch(0);
    repeat (2) retire_oldest(0);
    idle(2);
  endtask

  task automatic test_full_queue();
    int t;
    t = 1;
    $display("[%0t] case: R5 redirects on a full queue", $time);
    start_thread(t, CodeBase + 48'h100);
    predict(t, 8, END_JUMP, CodeBase + 48'h200);
    for (int i = 1; i < FtqDepth; i++) predict(t, 8, END_JUMP, CodeBase + 48'h200 + 48'h100 * i);
    drain_fetch(t);
    peek();
    check(entries_o[t] == FtqCountW'(FtqDepth) && !free_o[t], "sixteen live entries, none free");
    check(!offer_o[t].first.valid && model.fk[t] == FtqDepth - 1,
          "youngest entry of a full queue is held back");
    // A redirect on the youngest fetched entry frees the youngest one
    squash_at(t, 14, END_COND, 4, CodeBase + 48'h7000);
    peek();
    check(entries_o[t] == FtqCountW'(FtqDepth) && free_o[t] && offer_o[t].first.valid
          && offer_o[t].first.index == 15 && offer_o[t].first.restart,
          "redirect-opened sixteenth entry is offered");
    predict(t, 20, END_RET, CodeBase + 48'h9000);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 15,
          "predicted redirect-opened youngest entry still offered");
    drain_fetch(t);
    // A second redirect on the redirect-opened entry finds no free entry
    squash_at(t, 15, END_CALL, 6, CodeBase + 48'ha000);
    peek();
    check(!free_o[t] && !offer_o[t].first.valid && pred_index_o[t] == 0
          && pred_start_o[t] == CodeBase + 48'ha000, "restart held until a retirement");
    idle(3);
    peek();
    check(!free_o[t] && model.waiting[t], "restart still held without retirement");
    // Read the held restart's index, still naming the oldest live entry
    rd_req_i[0].thread = TidW'(t);
    rd_req_i[0].index = 0;
    rd_req_i[1].thread = TidW'(t);
    rd_req_i[1].index = 1;
    #1;
    check(!rd_resp_o[0].valid && rd_resp_o[1].valid,
          "index of a held restart reads as not valid, the next one as live");
    // Retire the oldest entry, then open the restart from registered room
    clear_stim();
    drive_rewrite();
    stim.retire.valid = 1'b1;
    stim.retire.thread = TidW'(t);
    stim.retire.ftq_index = FtqIdxW'(model.q[t][0].idx);
    stim.retire.length = LenW'(model.q[t][0].length);
    stim.retire.target = model.q[t][0].target;
    stim.retire.end_type = model.q[t][0].end_type;
    #1;
    check(!offer_o[t].first.valid && next_free_o[t], "retirement tells only the look-ahead room");
    cycle();
    peek();
    check(free_o[t] && offer_o[t].first.valid && offer_o[t].first.index == 0
          && offer_o[t].first.restart && offer_o[t].first.window == (CodeBase + 48'ha000) >> 5,
          "held restart opens one cycle after the retirement");
    rd_req_i[0].thread = TidW'(t);
    rd_req_i[0].index = 0;
    #1;
    check(!rd_resp_o[0].valid, "restart index reads as not valid in its opening cycle");
    cycle();
    peek();
    rd_req_i[0].thread = TidW'(t);
    rd_req_i[0].index = 0;
    #1;
    check(rd_resp_o[0].valid && !rd_resp_o[0].length_known
          && rd_resp_o[0].start == CodeBase + 48'ha000, "opened restart reads with its own start");
    predict(t, 5, END_FALL, CodeBase + 48'ha00a);
    drain_fetch(t);
    // A redirect on the youngest of sixteen entries waits the same way
    for (int i = 0; i < FtqDepth - 1; i++) retire_oldest(t);
    for (int i = 0; i < FtqDepth - 1; i++) begin
      predict(t, 8, END_JUMP, CodeBase + 48'hb000 + 48'h40 * i);
    end
    peek();
    check(entries_o[t] == FtqCountW'(FtqDepth), "queue full again");
    squash_at(t, int'(model.q[t][FtqDepth-1].idx), END_TRAP, 0, CodeBase + 48'hc000);
    peek();
    check(!free_o[t] && model.waiting[t], "redirect on the youngest of sixteen holds its restart");
    drain_fetch(t);
    retire_oldest(t);
    peek();
    check(free_o[t] && offer_o[t].first.valid && offer_o[t].first.restart,
          "held restart opens after retirement");
    idle(1);
    // A retirement in the squash cycle is not counted, so the restart and its prediction start
    // a cycle later
    predict(t, 6, END_JUMP, CodeBase + 48'hd000);
    drain_fetch(t);
    peek();
    check(entries_o[t] == FtqCountW'(FtqDepth), "queue full with the restart predicted");
    clear_stim();
    drive_rewrite();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].backend = 1'b1;
    stim.squash[t].index = FtqIdxW'(model.q[t][FtqDepth-1].idx);
    stim.squash[t].end_type = END_JUMP;
    stim.squash[t].length = LenW'(3);
    stim.squash[t].target = CodeBase + 48'he000;
    stim.retire.valid = 1'b1;
    stim.retire.thread = TidW'(t);
    stim.retire.ftq_index = FtqIdxW'(model.q[t][0].idx);
    stim.retire.length = LenW'(model.q[t][0].length);
    stim.retire.target = model.q[t][0].target;
    stim.retire.end_type = model.q[t][0].end_type;
    #1;
    check(!free_o[t] && !offer_o[t].first.valid && next_free_o[t],
          "redirect on the youngest of sixteen with a retirement holds its restart a cycle");
    cycle();
    peek();
    check(free_o[t] && !model.waiting[t] && pred_start_o[t] == CodeBase + 48'he000
          && offer_o[t].first.valid && offer_o[t].first.restart
          && offer_o[t].first.window == (CodeBase + 48'he000) >> 5,
          "restart of the youngest of sixteen opens one cycle after its squash");
    clear_stim();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].flush = 1'b1;
    stim.squash[t].stop = 1'b1;
    cycle();
    running[t] = 0;
    idle(2);
  endtask

  task automatic test_double_redirect();
    int t;
    logic [VaW-1:0] first_target;
    ras_ptr_t top;
    t = 2;
    $display("[%0t] case: R4 second redirect before the restart is predicted", $time);
    start_thread(t, CodeBase + 48'h400);
    for (int i = 0; i < 5; i++) predict(t, 10, END_JUMP, CodeBase + 48'h800 + 48'h80 * i);
    drain_fetch(t);
    squash_at(t, 3, END_COND, 7, CodeBase + 48'h1200);
    peek();
    check(pred_index_o[t] == 4 && entries_o[t] == 5 && free_o[t], "first redirect opens entry 4");
    squash_at(t, 1, END_JUMP, 9, CodeBase + 48'h1400);
    peek();
    check(pred_index_o[t] == 2 && entries_o[t] == 3 && pred_start_o[t] == CodeBase + 48'h1400,
          "second redirect frees the unpredicted restart");
    first_target = CodeBase + 48'h1400;
    top.node = 1'b1;
    top.index = 1;
    tb_top[t] = top;
    issue(t, 1);
    idle(2);
    // review finding S3: a trap on the restart's first instruction
    clear_stim();
    drive_rewrite();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].index = 2;
    stim.squash[t].end_type = END_TRAP;
    stim.squash[t].length = '0;
    stim.squash[t].target = CodeBase + 48'h8000;
    #1;
    check(squash_ckpt_o[t].start == first_target && squash_ckpt_o[t].ckpt.top == top,
          "unpredicted entry checkpoints the restored state");
    cycle();
    peek();
    check(entries_o[t] == 4 && pred_index_o[t] == 3, "trap closes the unpredicted entry");
    predict(t, 6, END_FALL, CodeBase + 48'h800c);
    drain_fetch(t);
    for (int i = 0; i < 3; i++) retire_oldest(t);
    clear_stim();
    drive_rewrite();
    #1;
    check(retire_info_o.valid && retire_info_o.index == 2 && retire_info_o.length == 0
          && retire_info_o.end_type == END_TRAP && retire_info_o.meta == '0,
          "length-0 trap entry retires");
    cycle();
    peek();
    check(entries_o[t] == 1, "length-0 entry freed");
    retire_oldest(t);
    idle(2);
  endtask

  task automatic test_dropped_window();
    int t;
    logic [VaW-1:0] target;
    t = 3;
    $display("[%0t] case: review finding S2, dropped speculative window", $time);
    target = CodeBase + 48'h2006;
    start_thread(t, target);
    issue(t, 2);
    stall(1, t, 0, target[VaW-1:5] + 1, STALL_DROP);
    peek();
    check(!offer_o[t].first.valid, "dropped window waits for the length");
    // The length ends in the first window, so the pointer moves on
    predict(t, 5, END_JUMP, CodeBase + 48'h3000);
    idle(1);
    peek();
    check(!offer_o[t].first.valid && model.fk[t] == 1,
          "fetch pointer moves past the dropped window");
    predict(t, 4, END_JUMP, CodeBase + 48'h4000);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 1
          && offer_o[t].first.window == (CodeBase + 48'h3000) >> 5, "next entry offered");
    drain_fetch(t);
    // The length reaches the dropped window, so it is offered again
    squash_at(t, 1, END_JUMP, 4, target, 2);
    stall(1, t, 2, target[VaW-1:5] + 1, STALL_DROP);
    predict(t, 30, END_RET, CodeBase + 48'h5000);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.window == target[VaW-1:5] + 1
          && !offer_o[t].first.speculative && offer_o[t].first.index == 2,
          "dropped window offered once the length reaches it");
    drain_fetch(t);
    // A speculative window issued past the end is passed over
    squash_at(t, 2, END_JUMP, 4, target, 2);
    predict(t, 3, END_COND, CodeBase + 48'h6000);
    idle(1);
    predict(t, 3, END_COND, CodeBase + 48'h7000);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 4,
          "speculative window past the end skipped");
    drain_fetch(t);
    while (model.q[t].size() > 0) retire_oldest(t);
    idle(2);
  endtask

  task automatic test_short_taken();
    int t;
    logic [VaW-1:0] target;
    t = 2;
    $display("[%0t] case: one-parcel taken entry on a window's last parcel", $time);
    target = CodeBase + 48'h201e;
    start_thread(t, CodeBase + 48'h1000);
    predict(t, 4, END_JUMP, target);
    drain_fetch(t);
    predict(t, 1, END_COND, CodeBase + 48'h5000);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 1
          && offer_o[t].first.window == target[VaW-1:5] && offer_o[t].second.valid
          && offer_o[t].second.index == 1 && offer_o[t].second.window == target[VaW-1:5] + 1
          && !offer_o[t].second.speculative,
          "one-parcel taken entry offers the window after its last parcel");
    issue(t, 1);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 1
          && offer_o[t].first.window == target[VaW-1:5] + 1,
          "window after the last parcel offered alone");

    // A miss there rewinds to it
    issue(t, 1);
    stall(0, t, 1, target[VaW-1:5] + 1, STALL_MISS);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 1
          && offer_o[t].first.window == target[VaW-1:5] + 1, "missed window after the last parcel offered again");
    drain_fetch(t);

    // A restart there gets the dropped second window back once the length shows
    squash_at(t, 1, END_JUMP, 1, target, 2);
    stall(1, t, 2, target[VaW-1:5] + 1, STALL_DROP);
    predict(t, 1, END_RET, CodeBase + 48'h6000);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 2
          && offer_o[t].first.window == target[VaW-1:5] + 1 && !offer_o[t].first.speculative,
          "dropped window after a one-parcel taken restart offered again");
    drain_fetch(t);
    while (model.q[t].size() > 0) retire_oldest(t);
    idle(2);
  endtask

  task automatic test_trap_zero();
    int t;
    t = 0;
    $display("[%0t] case: review finding S3, trap redirect with length 0", $time);
    start_thread(t, CodeBase + 48'h100);
    predict(t, 12, END_CALL, CodeBase + 48'h900);
    predict(t, 12, END_RET, CodeBase + 48'h118);
    predict(t, 12, END_FALL, CodeBase + 48'h130);
    drain_fetch(t);
    squash_at(t, 1, END_TRAP, 0, CodeBase + 48'hf000);
    peek();
    check(entries_o[t] == 3 && offer_o[t].first.valid && offer_o[t].first.index == 2,
          "trap with length 0 closes entry 1");
    predict(t, 9, END_JUMP, CodeBase + 48'hf100);
    drain_fetch(t);
    retire_oldest(t);
    retire_oldest(t);
    clear_stim();
    drive_rewrite();
    #1;
    check(retire_info_o.valid && retire_info_o.index == 1 && retire_info_o.length == 0
          && retire_info_o.pred_length == 12 && retire_info_o.pred_end_type == END_RET,
          "length-0 entry retires with its prediction");
    cycle();
    peek();
    check(entries_o[t] == 1 && parcels_o[t] == 9, "length-0 entry freed");
    retire_oldest(t);
    idle(2);
  endtask

  task automatic test_extension();
    int t;
    t = 1;
    $display("[%0t] case: extension of a fall-through end", $time);
    start_thread(t, CodeBase + 48'h3000);
    predict(t, 10, END_FALL, CodeBase + 48'h3014);
    predict(t, 6, END_COND, CodeBase + 48'h3400);
    clear_stim();
    drive_rewrite();
    extend_entry(0, t, 0);
    cycle();
    peek();
    rd_req_i[0].thread = TidW'(t);
    rd_req_i[0].index = 0;
    rd_req_i[1].thread = TidW'(t);
    rd_req_i[1].index = 1;
    #1;
    check(model.q[t][0].length == 11 && rd_resp_o[0].length == 11 && rd_resp_o[1].length == 5
          && rd_resp_o[1].start == CodeBase + 48'h3016
          && model.q[t][1].start == CodeBase + 48'h3016 && model.q[t][1].length == 5,
          "extension grows the entry and moves the next one");
    clear_stim();
    drive_rewrite();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].index = 1;
    stim.squash[t].end_type = END_CALL;
    stim.squash[t].length = 5;
    stim.squash[t].target = CodeBase + 48'h5000;
    #1;
    check(squash_ckpt_o[t].start == (CodeBase + 48'h3014 | 48'h1),
          "moved entry keeps its original start, flagged in bit 0");
    cycle();
    // Both ports extend consecutive entries in one cycle
    predict(t, 12, END_FALL, CodeBase + 48'h501e);
    predict(t, 4, END_FALL, CodeBase + 48'h5026);
    predict(t, 4, END_JUMP, CodeBase + 48'h6000);
    clear_stim();
    drive_rewrite();
    extend_entry(0, t, 2);
    extend_entry(1, t, 3);
    cycle();
    peek();
    check(model.q[t][3].start == CodeBase + 48'h5020 && model.q[t][3].moved
          && model.q[t][3].length == 4 && model.q[t][2].length == 13
          && model.q[t][4].start == CodeBase + 48'h5028 && model.q[t][4].length == 3,
          "two extensions in one cycle grow and move a chain of entries");
    // A move across a window boundary under the fetch pointer
    drain_fetch(t);
    predict(t, 9, END_FALL, CodeBase + 48'h601e);
    predict(t, 20, END_JUMP, CodeBase + 48'h7000);
    issue_to(t, 6, 1);
    clear_stim();
    drive_rewrite();
    extend_entry(0, t, 5);
    cycle();
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 6
          && offer_o[t].first.window == (CodeBase + 48'h6020) >> 5,
          "fetch pointer follows an entry moved into its next window");
    // A stall of the window the moved entry left behind restarts at its new start
    predict(t, 9, END_FALL, CodeBase + 48'h701e);
    predict(t, 20, END_JUMP, CodeBase + 48'h8000);
    issue_to(t, 8, 0);
    clear_stim();
    drive_rewrite();
    stim.issue[t] = 2'd1;
    extend_entry(0, t, 7);
    cycle();
    stall(0, t, 8, (CodeBase + 48'h701e) >> 5, STALL_MISS);
    peek();
    check(offer_o[t].first.valid && offer_o[t].first.index == 8
          && offer_o[t].first.window == (CodeBase + 48'h7020) >> 5,
          "stall below a moved entry's start refetches from its new start");
    drain_fetch(t);
    while (model.q[t].size() > 0) retire_oldest(t);
    idle(2);
  endtask

  // Step the four-entry queue while the main one idles
  task automatic small_step();
    idle(1);
    small_stim = '{default: '0};
  endtask

  task automatic small_predict(int index, logic [VaW-1:0] start, int length, bit restart);
    small_stim.result = make_result(0, index, start, '0, length, END_FALL,
                                    start + VaW'(2 * length), restart);
    small_step();
  endtask

  task automatic test_small_extension();
    logic [VaW-1:0] base;
    base = CodeBase + 48'h7000;
    $display("[%0t] case: extension of the last entry of a four-entry queue", $time);
    small_stim = '{default: '0};
    small_stim.squash[0].valid = 1'b1;
    small_stim.squash[0].flush = 1'b1;
    small_stim.squash[0].target = base;
    small_step();

    // Fill entries 0 to 3, retire entry 0 and predict entry 0 again
    small_predict(0, base, 8, 1'b1);
    small_predict(1, base + 16, 8, 1'b0);
    small_predict(2, base + 32, 8, 1'b0);
    small_predict(3, base + 48, 8, 1'b0);
    for (int i = 0; i < 8; i++) begin
      #1;
      if (!small_offer[0].first.valid) break;
      small_stim.issue[0] = small_offer[0].second.valid ? 2'd2 : 2'd1;
      small_step();
    end
    small_stim.retire.valid = 1'b1;
    small_stim.retire.ftq_index = 0;
    small_stim.retire.length = 8;
    small_stim.retire.target = base + 16;
    small_stim.retire.end_type = END_FALL;
    small_step();
    #1;
    check(small_pred_index[0] == 0, "four-entry queue predicts entry 0 after entry 3");
    small_predict(0, base + 64, 8, 1'b0);

    // Extend entry 3, which moves entry 0 past the wrap
    small_stim.extend[0].valid = 1'b1;
    small_stim.extend[0].index = 3;
    small_step();
    small_rd_req[0].thread = 0;
    small_rd_req[0].index = 3;
    small_rd_req[1].thread = 0;
    small_rd_req[1].index = 0;
    #1;
    $display("  entry 3 length %0d, entry 0 start %h length %0d", small_rd_resp[0].length,
             small_rd_resp[1].start, small_rd_resp[1].length);
    check(small_rd_resp[0].valid && small_rd_resp[0].length == 9,
          "four-entry queue grows its last entry");
    check(small_rd_resp[1].valid && small_rd_resp[1].start == base + 66
          && small_rd_resp[1].length == 7, "four-entry queue moves entry 0 after its last entry");
    small_stim.squash[0].valid = 1'b1;
    small_stim.squash[0].flush = 1'b1;
    small_stim.squash[0].stop = 1'b1;
    small_step();
  endtask

  task automatic test_rewrite_race();
    int t;
    ras_ptr_t node;
    int entry;
    t = 2;
    $display("[%0t] case: R2 call retiring with a checkpoint naming its node", $time);
    start_thread(t, CodeBase + 48'h100);
    predict(t, 8, END_CALL, CodeBase + 48'h900);
    node.node = 1'b1;
    node.index = 0;
    tb_top[t] = node;
    predict(t, 8, END_JUMP, CodeBase + 48'ha00);
    drain_fetch(t);
    retire_oldest(t);
    // Rewrite and a checkpoint naming node 0 in the same cycle
    clear_stim();
    stim.rewrite.valid = 1'b1;
    stim.rewrite.thread = TidW'(t);
    stim.rewrite.node = 0;
    stim.rewrite.slot = 5'd7;
    entry = model.pred_idx(t);
    stim.result = make_result(t, entry, model.next_start[t], '0, 6, END_RET, CodeBase + 48'h108,
                              0);
    #1;
    check(retire_info_o.valid && retire_info_o.index == 0, "call retire info out one cycle later");
    cycle();
    tb_top[t].node = 1'b0;
    tb_top[t].index = 5'd7;
    clear_stim();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].index = FtqIdxW'(entry);
    stim.squash[t].end_type = END_RET;
    stim.squash[t].length = 6;
    stim.squash[t].target = CodeBase + 48'h108;
    #1;
    check(squash_ckpt_o[t].ckpt.top.node == 1'b0 && squash_ckpt_o[t].ckpt.top.index == 7
          && squash_ckpt_o[t].ckpt.top == node_slot(7),
          "checkpoint written with the retiring node holds its slot");
    cycle();
    idle(1);
    clear_stim();
    stim.squash[t].valid = 1'b1;
    stim.squash[t].flush = 1'b1;
    stim.squash[t].stop = 1'b1;
    cycle();
    running[t] = 0;
    idle(2);
  endtask

  function automatic ras_ptr_t node_slot(int slot);
    ras_ptr_t p;
    p.node = 1'b0;
    p.index = RasIdxW'(slot);
    return p;
  endfunction

  task automatic test_random(int cycles, int reset_at);
    string names[$];
    $display("[%0t] case: random traffic with squashes, %0d cycles", $time, cycles);
    names = '{"squash of an unpredicted restart", "squash and retirement together",
              "restart issued in its squash cycle", "restart held by a full queue",
              "dropped speculative window", "stall rewind", "two stalls of one thread", "lost pick rewind",
              "lost pick of port 1 rewind",
              "dropped window passed over", "fetch pointer passes a finished entry",
              "fetch pointer follows a moved entry",
              "extension moves the next entry", "youngest of a full queue held",
              "redirect-opened youngest offered", "held restart opened by retirement",
              "held restart released in its squash cycle", "retirement of a length-0 entry"};
    model.hits.delete();
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("[%0t] reset in mid-traffic", $time);
        apply_reset(3);
        // Access in the first cycle after reset
        clear_stim();
        stim.squash[1].valid = 1'b1;
        stim.squash[1].flush = 1'b1;
        stim.squash[1].target = random_target();
        expected = model.outputs(stim);
        stage1.valid = 1;
        stage1.thread = 1;
        stage1.index = int'(expected.pred_index[1]);
        stage1.start = expected.pred_start[1];
        stage1.hist = '0;
        stage1.restart = 1;
        stim.issue[1] = 2'd2;
        cycle();
        random_after();
        continue;
      end
      random_stim();
      cycle();
      random_after();
      if (c % 5000 == 4999) $display("[%0t] %0d cycles, %0d passed, %0d failed", $time, c + 1,
                                     scoreboard.passed, scoreboard.failed);
    end
    // Each corner must have been reached by the random traffic
    foreach (names[i]) begin
      int count;
      count = model.hits.exists(names[i]) ? model.hits[names[i]] : 0;
      $display("  covered %6d  %s", count, names[i]);
      check(count > 0, {"random traffic never reached: ", names[i]});
    end
  endtask

  initial begin
    cycle_count = 0;
    small_stim = '{default: '0};
    small_rd_req = '0;
    model = new();
    scoreboard = new();
    clear_traffic();
    clear_stim();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    #1;

    // Access in the first cycle after reset
    $display("[%0t] case: first cycle after reset", $time);
    peek();
    check(free_o == '1 && entries_o == '0 && offer_o[0].first.valid == 1'b0, "idle after reset");
    test_windows();
    test_full_queue();
    test_double_redirect();
    test_dropped_window();
    test_short_taken();
    test_trap_zero();
    test_extension();
    test_small_extension();
    test_rewrite_race();
    apply_reset(2);
    test_random(RandomCycles, ResetCycle);

    $display("%0d passed, %0d failed", scoreboard.passed, scoreboard.failed);
    if (scoreboard.failed != 0) $fatal(1, "FTQ unit test failed");
    $finish;
  end

endmodule
