// Instruction cache unit test

module tb_icache
  import mnu_pkg::*;
  import tb_icache_pkg::*;
#(
  parameter int unsigned MshrCount = Mshrs,
  parameter int unsigned WayCount = CacheWays
);

  localparam int unsigned Ports = FetchPorts;
  localparam int unsigned Ids = 1 << AxiIdW;
  localparam int unsigned SharedPages = 4;
  localparam int unsigned FaultPage = 7;
  localparam int unsigned PagesPerThread = 32;
  localparam int unsigned WaitLimit = 3000;
  localparam int RetryLatencies[3] = '{2, 9, 24};

  typedef enum int {
    OUT_ANY,
    OUT_HIT,
    OUT_MISS,
    OUT_WALK,
    OUT_FAULT,
    OUT_DROP,
    OUT_SILENT
  } outcome_e;

  typedef struct {
    bit valid;
    fetch_req_t req;
    int pos;
    outcome_e expected;
  } record_t;

  typedef struct {
    bit valid;
    fetch_req_t req;
    fault_e fault;
    bit check_data;
    logic [WindowBits-1:0] data;
    int pos;
  } expect_t;

  typedef struct {
    logic [LineW-1:0] line;
    int id;
    int start;
    longint cycle;
  } ar_log_t;

  typedef struct {
    int thread;
    int page;
    longint at;
  } install_t;

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  // Size the miss file and the ways
  function automatic mnu_cfg_t test_cfg();
    mnu_cfg_t cfg;
    cfg = MnuDefaultCfg;
    cfg.mshrs = MshrCount;
    cfg.cache_ways = WayCount;
    return cfg;
  endfunction

  localparam mnu_cfg_t TestCfg = test_cfg();

  logic clk;
  logic rst_n;
  fetch_req_t [Ports-1:0] req;
  logic [Threads-1:0][EpochW-1:0] epoch;
  squash_t [Threads-1:0] squash;
  itlb_resp_t [Ports-1:0] itlb;
  fill_slot_t fill_req;
  logic fill_grant;
  logic fence;
  fetch_resp_t [Ports-1:0] resp;
  fetch_stall_t [Ports-1:0] stall;
  logic [Threads-1:0] fill_wait;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] arid;
  logic [PaW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  int unsigned version;
  int unsigned error_percent;

  mnu_icache #(
    .Cfg(TestCfg)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_i        (req),
    .epoch_i      (epoch),
    .squash_i     (squash),
    .itlb_i       (itlb),
    .fill_req_o   (fill_req),
    .fill_grant_i (fill_grant),
    .fence_i_i    (fence),
    .resp_o       (resp),
    .stall_o      (stall),
    .fill_wait_o  (fill_wait),
    .axi_arvalid_o(arvalid),
    .axi_arready_i(arready),
    .axi_arid_o   (arid),
    .axi_araddr_o (araddr),
    .axi_arlen_o  (arlen),
    .axi_arsize_o (arsize),
    .axi_arburst_o(arburst),
    .axi_arprot_o (arprot),
    .axi_rvalid_i (rvalid),
    .axi_rready_o (rready),
    .axi_rid_i    (rid),
    .axi_rdata_i  (rdata),
    .axi_rresp_i  (rresp),
    .axi_rlast_i  (rlast)
  );

  tb_icache_slave u_slave (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .arvalid_i      (arvalid),
    .arready_o      (arready),
    .arid_i         (arid),
    .araddr_i       (araddr),
    .rvalid_o       (rvalid),
    .rready_i       (rready),
    .rid_o          (rid),
    .rdata_o        (rdata),
    .rresp_o        (rresp),
    .rlast_o        (rlast),
    .version_i      (version),
    .error_percent_i(error_percent)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Checks and random numbers
  // ---------------------------------------------------------------------

  int passed;
  int failed;
  longint cycle;
  longint unsigned rng;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("  FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned random(int unsigned range);
    return int'(tb_util_pkg::xorshift64(rng) % 64'(range));
  endfunction

  // ---------------------------------------------------------------------
  // Address map and translation stand-in
  // ---------------------------------------------------------------------

  bit installed[Threads][PagesPerThread];
  install_t installs[$];
  int unsigned evict_permille;

  function automatic logic [VaW-1:5] va_window(int thread, int page, int set, int half);
    logic [VaW-1:0] va;
    va = (VaW'(32'h1_0000 + thread * 256 + page) << 12) | VaW'(set << 6) | VaW'(half << 5);
    return va[VaW-1:5];
  endfunction

  function automatic int page_of(logic [VaW-1:5] window);
    return int'(window[19:12]);
  endfunction

  // Spread page numbers over every tag bit. Page 31 differs from page 30 only in the top bit.
  function automatic logic [PpnW-1:0] page_ppn(int thread, int page);
    logic [63:0] hash;
    if (page == 31) return page_ppn(thread, 30) ^ {1'b1, {(PpnW - 1) {1'b0}}};
    hash = mix64(64'(page < SharedPages ? 1024 + page : thread * 256 + page));
    return hash[PpnW-1:0];
  endfunction

  function automatic bit page_faults(int thread, int page);
    return page == FaultPage && thread % 2 == 1;
  endfunction

  function automatic logic [LineW-1:0] pa_line(int thread, logic [VaW-1:5] window);
    return {page_ppn(thread, page_of(window)), window[11:6]};
  endfunction

  function automatic itlb_resp_t translate(fetch_req_t request);
    itlb_resp_t answer;
    int thread;
    int page;
    answer = '0;
    thread = int'(request.thread);
    page = page_of(request.window);
    if (!installed[thread][page]) begin
      answer.miss = 1'b1;
    end else if (page_faults(thread, page)) begin
      answer.fault = FAULT_PAGE;
    end else begin
      answer.hit = 1'b1;
      answer.ppn = page_ppn(thread, page);
    end
    return answer;
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------

  typedef enum int {
    MODE_DIRECTED,
    MODE_RANDOM
  } mode_e;

  typedef enum int {
    GRANT_RANDOM,
    GRANT_NEVER,
    GRANT_ALWAYS,
    GRANT_ONCE
  } grant_e;

  mode_e mode;
  grant_e grant_mode;
  int unsigned grant_percent;

  // Directed requests, squashes and fences for the next cycle
  bit directed_pending;
  fetch_req_t directed_req[Ports];
  outcome_e directed_expect[Ports];
  logic [Threads-1:0] directed_squash;
  bit directed_fence;

  // Pipeline records
  record_t f0_rec[Ports];
  record_t f1_rec[Ports];
  expect_t f2_exp[Ports];
  logic [Threads-1:0][EpochW-1:0] epoch_model;
  logic [Threads-1:0][EpochW-1:0] epoch_next;
  int unsigned version_model;
  logic [Threads-1:0] squash_now;
  logic [Threads-1:0] squash_last;
  logic [Threads-1:0] miss_last;
  logic [Threads-1:0] fill_wait_last;
  int wait_cycles[Threads];
  int longest_wait;
  bit ar_waiting;
  logic [AxiIdW-1:0] ar_last_id;
  logic [PaW-1:0] ar_last_addr;

  // Observed results for directed tests
  outcome_e last_outcome[Threads];
  fault_e last_fault[Threads];
  int outcome_count[Threads];
  longint sample_count;
  bit missed_line[logic [LineW-1:0]];
  ar_log_t ar_log[$];
  bit out_valid[Ids];
  logic [LineW-1:0] out_line[Ids];
  int out_beats[Ids];
  longint burst_end[Ids];
  int requests_after_reset;
  int counts[outcome_e];
  longint f1_cycle[Threads];
  int fence_with_grant;

  // Random threads
  logic [VaW-1:5] prog[Threads][$];
  int pos[Threads];
  int deliver_next[Threads];
  bit walk_waiting[Threads];
  int walk_page[Threads];
  bit fault_stopped[Threads];
  longint squash_at[Threads];
  int unsigned pair_percent;
  int unsigned spec_percent;
  int unsigned squash_permille;
  int unsigned fence_permille;

  function automatic logic [BankW-1:0] bank_of(logic [VaW-1:5] window);
    return window_bank(window);
  endfunction

  function automatic bit thread_done(int t);
    return deliver_next[t] >= prog[t].size();
  endfunction

  // ---------------------------------------------------------------------
  // Random thread controller
  // ---------------------------------------------------------------------

  task automatic random_squash(int t, int new_pos);
    squash_now[t] = 1'b1;
    pos[t] = new_pos;
    deliver_next[t] = new_pos;
    walk_waiting[t] = 0;
    fault_stopped[t] = 0;
  endtask

  task automatic random_drive(output bit grant_out);
    int order[Threads];
    int ports_free;
    bit bank_used[4];
    int port;

    // Redirect fault-stopped threads, and some others, and fence now and then
    for (int t = 0; t < Threads; t++) begin
      if (thread_done(t)) continue;
      if (fault_stopped[t] && cycle >= squash_at[t]) begin
        random_squash(t, deliver_next[t]);
      end else if (!fault_stopped[t] && random(1000) < squash_permille) begin
        random_squash(t, deliver_next[t] + random(3));
        if (deliver_next[t] > prog[t].size()) random_squash(t, prog[t].size());
      end
    end
    if (random(1000) < fence_permille) begin
      int t;
      t = random(Threads);
      if (!thread_done(t) && !fault_stopped[t]) begin
        random_squash(t, deliver_next[t]);
        fence = 1'b1;
      end
    end

    // Take the fill write first
    for (int b = 0; b < 4; b++) bank_used[b] = 0;
    ports_free = Ports;
    grant_out = 1'b0;
    if (fill_req.valid && random(100) < grant_percent) begin
      grant_out = 1'b1;
      bank_used[fill_req.bank] = 1;
      ports_free = 1;
    end

    // Offer windows of eligible threads in a random order
    for (int t = 0; t < Threads; t++) order[t] = t;
    for (int t = Threads - 1; t > 0; t--) begin
      int other;
      int swap;
      other = random(t + 1);
      swap = order[t];
      order[t] = order[other];
      order[other] = swap;
    end
    port = (ports_free == 1 && random(2) == 1) ? 1 : 0;
    for (int i = 0; i < Threads && ports_free > 0; i++) begin
      int t;
      logic [VaW-1:5] first;
      t = order[i];
      if (thread_done(t) || fill_wait[t] || walk_waiting[t] || fault_stopped[t]) continue;
      if (pos[t] >= prog[t].size()) continue;
      first = prog[t][pos[t]];
      if (bank_used[bank_of(first)]) continue;
      f0_rec[port] = '{valid: 1, req: '0, pos: pos[t], expected: OUT_ANY};
      f0_rec[port].req.valid = 1'b1;
      f0_rec[port].req.thread = TidW'(t);
      f0_rec[port].req.index = FtqIdxW'(pos[t]);
      f0_rec[port].req.epoch = epoch_model[t] + EpochW'(squash_now[t]);
      f0_rec[port].req.window = first;
      bank_used[bank_of(first)] = 1;
      ports_free--;
      port++;
      pos[t]++;

      // Issue the next window of the same thread on port 1
      if (ports_free > 0 && port == 1 && pos[t] < prog[t].size()
          && !bank_used[bank_of(prog[t][pos[t]])] && random(100) < pair_percent) begin
        f0_rec[1] = f0_rec[0];
        f0_rec[1].pos = pos[t];
        f0_rec[1].req.index = FtqIdxW'(pos[t]);
        f0_rec[1].req.window = prog[t][pos[t]];
        f0_rec[1].req.speculative = random(100) < spec_percent;
        bank_used[bank_of(prog[t][pos[t]])] = 1;
        ports_free--;
        port++;
        pos[t]++;
      end
    end
  endtask

  // Follow the results of random threads
  task automatic random_stall(int t, int at, stall_kind_e kind, logic speculative, int page);
    pos[t] = at;
    if (kind == STALL_WALK) begin
      walk_waiting[t] = 1;
      walk_page[t] = page;
    end
    if (kind == STALL_FAULT) begin
      fault_stopped[t] = 1;
      squash_at[t] = cycle + 3 + random(6);
    end
    if (kind == STALL_WALK || (speculative && !installed[t][page])) begin
      installs.push_back('{thread: t, page: page, at: cycle + 2 + random(10)});
    end
  endtask

  task automatic random_deliver(int t, int at, fault_e fault);
    check(at == deliver_next[t], $sformatf("thread %0d delivered position %0d, expected %0d", t, at,
                                           deliver_next[t]));
    deliver_next[t] = at + 1;
    check(fault == FAULT_NONE || fault_stopped[t], $sformatf("thread %0d fault without a stall", t));
  endtask

  // Build loops of short streams over a set of pages
  task automatic make_programs(int length, int pages, int streams);
    for (int t = 0; t < Threads; t++) begin
      logic [VaW-1:5] starts[$];
      int lengths[$];
      prog[t].delete();
      for (int s = 0; s < streams; s++) begin
        int page;
        int window;
        page = random(pages);
        window = random(128);
        starts.push_back(va_window(t, page, window / 2, window % 2));
        lengths.push_back(1 + random(6));
      end
      while (prog[t].size() < length) begin
        int s;
        logic [VaW-1:5] window;
        s = random(streams);
        window = starts[s];
        for (int k = 0; k < lengths[s]; k++) begin
          prog[t].push_back(window);
          if (window[11:5] == 7'h7f) break;
          window++;
        end
      end
      pos[t] = 0;
      deliver_next[t] = 0;
      walk_waiting[t] = 0;
      fault_stopped[t] = 0;
    end
  endtask

  // ---------------------------------------------------------------------
  // Cycle engine: drive after the rising edge, check at the falling edge
  // ---------------------------------------------------------------------

  task automatic drive_idle();
    req = '0;
    squash = '0;
    fence = 1'b0;
    fill_grant = 1'b0;
    itlb = '0;
  endtask

  task automatic reset_model();
    for (int p = 0; p < Ports; p++) begin
      f0_rec[p].valid = 0;
      f1_rec[p].valid = 0;
      f2_exp[p].valid = 0;
    end
    epoch = '0;
    epoch_model = '0;
    epoch_next = '0;
    squash_last = '0;
    miss_last = '0;
    fill_wait_last = '0;
    ar_waiting = 0;
    for (int i = 0; i < Ids; i++) out_valid[i] = 0;
    for (int t = 0; t < Threads; t++) begin
      wait_cycles[t] = 0;
      if (mode == MODE_RANDOM) begin
        pos[t] = deliver_next[t];
        walk_waiting[t] = 0;
        fault_stopped[t] = 0;
      end
    end
  endtask

  task automatic drive_cycle();
    bit grant_now;
    drive_idle();
    squash_now = '0;
    for (int p = 0; p < Ports; p++) f0_rec[p] = '{valid: 0, req: '0, pos: -1, expected: OUT_ANY};

    // Finish walks and drop a translation now and then
    for (int i = installs.size() - 1; i >= 0; i--) begin
      if (installs[i].at <= cycle) begin
        installed[installs[i].thread][installs[i].page] = 1;
        if (walk_waiting[installs[i].thread] && walk_page[installs[i].thread] == installs[i].page) begin
          walk_waiting[installs[i].thread] = 0;
        end
        installs.delete(i);
      end
    end
    if (random(1000) < evict_permille) begin
      installed[random(Threads)][random(PagesPerThread)] = 0;
    end

    if (mode == MODE_RANDOM) begin
      random_drive(grant_now);
    end else begin
      bit bank_used[4];
      for (int b = 0; b < 4; b++) bank_used[b] = 0;
      squash_now = directed_squash;
      fence = directed_fence;
      directed_squash = '0;
      directed_fence = 0;
      if (directed_pending) begin
        for (int p = 0; p < Ports; p++) begin
          f0_rec[p] = '{valid: directed_req[p].valid, req: directed_req[p], pos: -1,
                        expected: directed_expect[p]};
          if (directed_req[p].valid) bank_used[bank_of(directed_req[p].window)] = 1;
        end
        directed_pending = 0;
        requests_after_reset++;
      end
      grant_now = fill_req.valid && !bank_used[fill_req.bank]
          && (grant_mode == GRANT_ALWAYS || grant_mode == GRANT_ONCE
              || (grant_mode == GRANT_RANDOM && random(100) < grant_percent))
          && !(f0_rec[0].valid && f0_rec[1].valid);
      if (grant_now && grant_mode == GRANT_ONCE) grant_mode = GRANT_NEVER;
    end
    if (grant_now && fence) fence_with_grant++;

    // Drive the requests, the translations of F1 and the thread state
    for (int p = 0; p < Ports; p++) begin
      req[p] = f0_rec[p].valid ? f0_rec[p].req : '0;
      if (f1_rec[p].valid) itlb[p] = translate(f1_rec[p].req);
    end
    for (int t = 0; t < Threads; t++) squash[t].valid = squash_now[t];
    fill_grant = grant_now;
    epoch = epoch_model;
    version = version_model;
  endtask

  task automatic check_quiet_in_reset();
    check(!arvalid && !rready, "AXI handshake signals active in reset");
    check(!fill_req.valid && fill_wait == '0, "fill request or wait active in reset");
    for (int p = 0; p < Ports; p++) begin
      check(!stall[p].valid && !resp[p].req.valid, "stall or response in reset");
    end
  endtask

  // Check the response registered from the previous F1
  task automatic check_f2();
    for (int p = 0; p < Ports; p++) begin
      if (f2_exp[p].valid) begin
        int t;
        t = int'(f2_exp[p].req.thread);
        check(resp[p].req.valid, $sformatf("port %0d lost its response", p));
        check(resp[p].req.thread == f2_exp[p].req.thread && resp[p].req.index == f2_exp[p].req.index
              && resp[p].req.window == f2_exp[p].req.window && resp[p].req.epoch == f2_exp[p].req.epoch
              && resp[p].req.speculative == f2_exp[p].req.speculative,
              $sformatf("port %0d response names the wrong request", p));
        check(resp[p].fault == f2_exp[p].fault,
              $sformatf("port %0d fault %s, expected %s", p, resp[p].fault.name(), f2_exp[p].fault.name()));
        if (f2_exp[p].check_data) begin
          check(resp[p].data === f2_exp[p].data,
                $sformatf("port %0d thread %0d window %h data mismatch", p, t, {f2_exp[p].req.window, 5'b0}));
        end
        last_fault[t] = resp[p].fault;
        if (mode == MODE_RANDOM && f2_exp[p].pos >= 0 && !squash_now[t]) begin
          random_deliver(t, f2_exp[p].pos, f2_exp[p].fault);
        end
      end else begin
        check(!resp[p].req.valid, $sformatf("port %0d unexpected response", p));
      end
      f2_exp[p].valid = 0;
    end
  endtask

  // Check each F1 decision against the rules of the model
  task automatic check_f1();
    bit live0;
    live0 = 0;
    for (int p = 0; p < Ports; p++) begin
      record_t r;
      int t;
      bit live;
      outcome_e seen;
      bit allowed;
      fault_e fault;
      itlb_resp_t answer;
      r = f1_rec[p];
      if (!r.valid) begin
        check(!stall[p].valid, $sformatf("port %0d stall without a request", p));
        continue;
      end
      t = int'(r.req.thread);
      live = r.req.epoch == epoch[t] && !squash_now[t];
      if (p == 0) live0 = live;
      if (!live || (p == 1 && f1_rec[0].valid && live0 && f1_rec[0].req.thread == r.req.thread
                    && stall[0].valid)) begin
        check(!stall[p].valid, $sformatf("port %0d stale or killed window stalled", p));
        if (r.expected != OUT_ANY) check(r.expected == OUT_SILENT, $sformatf("port %0d was silent", p));
        counts[OUT_SILENT]++;
        continue;
      end

      // Name the result
      if (stall[p].valid) begin
        check(stall[p].thread == r.req.thread && stall[p].index == r.req.index
              && stall[p].window == r.req.window, $sformatf("port %0d stall names the wrong window", p));
        unique case (stall[p].kind)
          STALL_MISS: seen = OUT_MISS;
          STALL_WALK: seen = OUT_WALK;
          STALL_FAULT: seen = OUT_FAULT;
          default: seen = OUT_DROP;
        endcase
      end else begin
        seen = OUT_HIT;
      end
      counts[seen]++;

      // Work out what the model allows
      answer = itlb[p];
      fault = FAULT_NONE;
      if (answer.miss) begin
        allowed = seen == (r.req.speculative ? OUT_DROP : OUT_WALK);
      end else if (answer.fault != FAULT_NONE) begin
        allowed = seen == (r.req.speculative ? OUT_DROP : OUT_FAULT);
        fault = answer.fault;
      end else begin
        logic [LineW-1:0] line;
        bit error;
        line = {answer.ppn, r.req.window[11:6]};
        error = half_error(line, r.req.window[5], error_percent);
        if (seen != OUT_HIT) missed_line[line] = 1;
        if (r.req.speculative) begin
          allowed = seen == OUT_DROP || (seen == OUT_HIT && !error);
        end else if (error) begin
          allowed = seen == OUT_MISS || seen == OUT_FAULT;
          fault = FAULT_ACCESS;
        end else begin
          allowed = seen == OUT_MISS || seen == OUT_HIT;
        end
      end
      check(allowed, $sformatf("port %0d thread %0d window %h: %s not allowed (tlb %b%b%0d spec %0d)", p, t,
                               {r.req.window, 5'b0}, seen.name(), answer.hit, answer.miss, answer.fault,
                               r.req.speculative));
      if (r.expected != OUT_ANY) begin
        check(seen == r.expected, $sformatf("port %0d thread %0d: %s, expected %s", p, t, seen.name(),
                                          r.expected.name()));
      end

      // Expect the response in F2
      if (seen == OUT_HIT) begin
        f2_exp[p] = '{valid: 1, req: r.req, fault: FAULT_NONE, check_data: 1,
                      data: window_data({answer.ppn, r.req.window[11:5]}, version), pos: r.pos};
      end else if (seen == OUT_FAULT && !r.req.speculative) begin
        f2_exp[p] = '{valid: 1, req: r.req, fault: fault, check_data: 0, data: '0, pos: r.pos};
      end

      // Rewind the thread on a stall
      if (stall[p].valid) begin
        epoch_next[t] = epoch_model[t] + 1;
        if (seen == OUT_MISS) miss_last[t] = 1;
        if (mode == MODE_RANDOM) random_stall(t, r.pos, stall[p].kind, r.req.speculative,
                                              page_of(r.req.window));
      end
      last_outcome[t] = seen;
      outcome_count[t]++;
      f1_cycle[t] = cycle;
    end
  endtask

  // Check the AXI traffic against the misses seen
  task automatic check_axi();
    if (ar_waiting) begin
      check(arvalid && arid == ar_last_id && araddr == ar_last_addr, "AR changed before it was accepted");
    end
    if (arvalid && arready) begin
      logic [LineW-1:0] line;
      line = araddr[PaW-1:6];
      check(arlen == 8'd3 && arsize == 3'd4 && arburst == 2'b10 && arprot == 3'b100,
            "AR burst attributes");
      check(araddr[4:0] == '0, "AR address not at a window");
      check(!out_valid[arid], $sformatf("AR reuses busy ID %0d", arid));
      check(int'(arid) < MshrCount, $sformatf("AR ID %0d with %0d MSHRs", arid, MshrCount));
      for (int i = 0; i < Ids; i++) begin
        check(!(out_valid[i] && out_line[i] == line), $sformatf("line %h requested twice", {line, 6'b0}));
      end
      check(missed_line.exists(line), $sformatf("AR for line %h that never missed", {line, 6'b0}));
      out_valid[arid] = 1;
      out_line[arid] = line;
      out_beats[arid] = 0;
      ar_log.push_back('{line: line, id: int'(arid), start: int'(araddr[5]), cycle: cycle});
    end
    ar_waiting = arvalid && !arready;
    ar_last_id = arid;
    ar_last_addr = araddr;

    if (rvalid && rready) begin
      check(out_valid[rid], $sformatf("beat for idle ID %0d", rid));
      out_beats[rid]++;
      check(rlast == (out_beats[rid] == 4), "RLAST not on the fourth beat");
      if (out_beats[rid] == 4) begin
        out_valid[rid] = 0;
        burst_end[rid] = cycle;
      end
    end
  endtask

  // Check when fill waits start and end
  task automatic check_waits();
    for (int t = 0; t < Threads; t++) begin
      if (fill_wait[t] && !fill_wait_last[t]) begin
        check(miss_last[t], $sformatf("thread %0d waits without a miss", t));
      end
      if (squash_last[t]) begin
        check(!fill_wait[t], $sformatf("thread %0d still waits after a squash", t));
      end
      wait_cycles[t] = fill_wait[t] ? wait_cycles[t] + 1 : 0;
      if (wait_cycles[t] > longest_wait) longest_wait = wait_cycles[t];
      if (mode == MODE_RANDOM && wait_cycles[t] == WaitLimit) begin
        check(0, $sformatf("thread %0d waited %0d cycles", t, WaitLimit));
      end
    end
  endtask

  int fill_count;

  // Report two live MSHRs of one line. A half line held in two ways cannot be seen at the ports
  // cycle by cycle, so the one-way cases look for it as a line pushed out of a full set.
  task automatic check_mshr_lines();
    for (int i = 0; i < MshrCount; i++) begin
      for (int j = i + 1; j < MshrCount; j++) begin
        if (u_dut.mshr_valid[i] && u_dut.mshr_valid[j] && u_dut.mshr_line[i] == u_dut.mshr_line[j]) begin
          check(0, $sformatf("MSHRs %0d and %0d both hold line %h", i, j, {u_dut.mshr_line[i], 6'b0}));
        end
      end
    end
  endtask

  initial begin
    cycle = 0;
    sample_count = 0;
    fill_count = 0;
    forever begin
      @(posedge clk);
      #1;
      cycle++;
      if (!rst_n) begin
        drive_idle();
        reset_model();
      end else begin
        drive_cycle();
      end

      @(negedge clk);
      if (!rst_n) begin
        check_quiet_in_reset();
      end else begin
        epoch_next = epoch_model;
        check_waits();
        miss_last = '0;
        check_f2();
        check_f1();
        check_axi();
        check_mshr_lines();
        if (fill_grant && fill_req.valid) fill_count++;
        if (fence) version_model++;
        epoch_model = epoch_next;
        for (int t = 0; t < Threads; t++) begin
          if (squash_now[t]) epoch_model[t] = epoch_model[t] + 1;
        end
        for (int p = 0; p < Ports; p++) f1_rec[p] = f0_rec[p];
        fill_wait_last = fill_wait;
        squash_last = squash_now;
      end
      sample_count++;
    end
  end

  // ---------------------------------------------------------------------
  // Coverage of internal cases, read from the design for the report only
  // ---------------------------------------------------------------------

  int cover_two_allocs;
  int cover_join_new;
  int cover_wait_any;
  int cover_no_wait;
  int cover_rerequest;
  int cover_reuse;
  int cover_fence_drop;
  int cover_fence_fill;
  int cover_error_fill;
  int cover_join_at_end;
  int cover_any_freed;

  always @(posedge clk) begin
    if (rst_n) begin
      if (&u_dut.alloc) cover_two_allocs++;
      if (u_dut.alloc[0] && stall[1].valid && !u_dut.join_found[1] && !u_dut.alloc[1]
          && u_dut.line[1] == u_dut.line[0]) cover_join_new++;
      if (u_dut.alloc[0] && |u_dut.reusable[0]) cover_reuse++;
      if (u_dut.alloc[1] && |u_dut.second_reusable) cover_reuse++;
      if (fence && |u_dut.mshr_valid) cover_fence_drop++;
      if (fence && fill_grant && fill_req.valid) cover_fence_fill++;
      if (fill_grant && fill_req.valid && u_dut.fill_error) cover_error_fill++;
      for (int p = 0; p < Ports; p++) begin
        if (u_dut.wait_set[p] && u_dut.wait_any[p]) cover_wait_any++;
        if (u_dut.wait_set[p] && u_dut.wait_any[p] && |u_dut.mshr_free) cover_any_freed++;
        if (stall[p].valid && stall[p].kind == STALL_MISS && !u_dut.wait_set[p]) cover_no_wait++;
      end
      for (int m = 0; m < MshrCount; m++) begin
        if (u_dut.u_mshr.valid_q[m] && u_dut.u_mshr.dropped_q[m] && u_dut.u_mshr.count_q[m] == 4
            && |u_dut.waiters[m]) cover_rerequest++;
        if (u_dut.u_mshr.valid_q[m] && u_dut.u_mshr.dropped_q[m] && u_dut.u_mshr.count_q[m] == 4
            && u_dut.waiters_held[m] == '0 && u_dut.waiters[m] != '0) cover_join_at_end++;
      end
    end
  end

  task automatic report_cover();
    $display("  cover: two allocations %0d, join of a new entry %0d, wait for any entry %0d",
             cover_two_allocs, cover_join_new, cover_wait_any);
    $display("  cover: miss without wait %0d, repeated request %0d, way reused %0d", cover_no_wait,
             cover_rerequest, cover_reuse);
    $display("  cover: fence with live entries %0d, fence with a fill %0d, failed half written %0d",
             cover_fence_drop, cover_fence_fill, cover_error_fill);
    $display("  cover: join counted at the end of a dropped burst %0d", cover_join_at_end);
    $display("  cover: wait for any entry as one is freed %0d", cover_any_freed);
  endtask

  // ---------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------

  task automatic settle(int n);
    longint target;
    target = sample_count + n;
    wait (sample_count >= target);
    #3;
  endtask

  function automatic fetch_req_t make_req(int thread, logic [VaW-1:5] window, bit speculative = 0);
    fetch_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.thread = TidW'(thread);
    request.index = FtqIdxW'(window[8:5]);
    request.epoch = epoch_model[thread];
    request.window = window;
    request.speculative = speculative;
    return request;
  endfunction

  // Post up to two requests for the next cycle and return at once
  task automatic post(fetch_req_t first, outcome_e first_expect, fetch_req_t second = '0,
                      outcome_e second_expect = OUT_ANY);
    directed_req[0] = first;
    directed_req[1] = second;
    directed_expect[0] = first_expect;
    directed_expect[1] = second_expect;
    directed_pending = 1;
  endtask

  // Issue up to two requests in the next cycle and wait for their F1
  task automatic issue(fetch_req_t first, outcome_e first_expect, fetch_req_t second = '0,
                       outcome_e second_expect = OUT_ANY);
    post(first, first_expect, second, second_expect);
    wait (!directed_pending);
    settle(3);
  endtask

  task automatic fetch(int thread, logic [VaW-1:5] window, outcome_e expected);
    issue(make_req(thread, window), expected);
  endtask

  task automatic wait_fill(int thread, int limit = 400);
    int spent;
    spent = 0;
    while (fill_wait[thread] && spent < limit) begin
      settle(1);
      spent++;
    end
    check(!fill_wait[thread], $sformatf("thread %0d fill wait did not end", thread));
  endtask

  // Wait for eight quiet cycles: no burst, fill, address or fill wait
  task automatic wait_idle(int limit = 2000);
    int spent;
    int quiet;
    spent = 0;
    quiet = 0;
    while (quiet < 8 && spent < limit) begin
      bit busy;
      busy = fill_req.valid || arvalid || fill_wait != '0;
      for (int i = 0; i < Ids; i++) busy |= out_valid[i];
      quiet = busy ? 0 : quiet + 1;
      settle(1);
      spent++;
    end
    check(quiet == 8, "cache did not go idle");
  endtask

  function automatic int ar_count_since(logic [LineW-1:0] line, int from);
    int count;
    count = 0;
    foreach (ar_log[i]) if (i >= from && ar_log[i].line == line) count++;
    return count;
  endfunction

  function automatic int ar_count(logic [LineW-1:0] line);
    int count;
    count = 0;
    foreach (ar_log[i]) if (ar_log[i].line == line) count++;
    return count;
  endfunction

  task automatic apply_reset(int length = 3);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    #2;
    rst_n = 1'b1;
    settle(1);
  endtask

  task automatic install_all();
    for (int t = 0; t < Threads; t++) begin
      for (int k = 0; k < PagesPerThread; k++) installed[t][k] = 1;
    end
  endtask

  function automatic logic [LineW-1:0] line_of(int thread, int page, int set);
    return pa_line(thread, va_window(thread, page, set, 0));
  endfunction

  task automatic heading(string name);
    $display("[%0d] %s (%0d passed, %0d failed so far)", cycle, name, passed, failed);
  endtask

  // ---------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------

  task automatic test_first_access();
    logic [VaW-1:5] window;
    heading("access in the first cycle after reset");
    window = va_window(0, 4, 3, 0);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    directed_req[0] = make_req(0, window);
    directed_req[1] = '0;
    directed_expect[0] = OUT_MISS;
    directed_expect[1] = OUT_ANY;
    directed_pending = 1;
    requests_after_reset = 0;
    #2;
    rst_n = 1'b1;
    wait (!directed_pending);
    settle(1);
    check(requests_after_reset == 1, "request issued in the first cycle after reset");
    settle(2);
    wait_fill(0);
    fetch(0, window, OUT_HIT);
    wait_idle();
    fetch(0, va_window(0, 4, 3, 1), OUT_HIT);
  endtask

  task automatic test_same_line_one_thread();
    logic [LineW-1:0] line;
    heading("R1: one thread misses both halves of a line in one cycle");
    line = line_of(0, 5, 10);
    issue(make_req(0, va_window(0, 5, 10, 0)), OUT_MISS, make_req(0, va_window(0, 5, 10, 1)), OUT_SILENT);
    wait_fill(0);
    wait_idle();
    check(ar_count(line) == 1, $sformatf("line fetched %0d times", ar_count(line)));
    check(ar_log[$].line == line && ar_log[$].start == 0, "burst starts at the missed half");
    issue(make_req(0, va_window(0, 5, 10, 0)), OUT_HIT, make_req(0, va_window(0, 5, 10, 1)), OUT_HIT);
  endtask

  task automatic test_same_line_two_threads();
    logic [LineW-1:0] line;
    heading("R1: two threads miss one line in one cycle");
    line = line_of(1, 1, 20);
    check(line == line_of(2, 1, 20), "shared page maps both threads to one line");
    issue(make_req(1, va_window(1, 1, 20, 0)), OUT_MISS, make_req(2, va_window(2, 1, 20, 1)), OUT_MISS);
    settle(2);
    check(fill_wait[1] && fill_wait[2], "both threads wait");
    wait_fill(1);
    wait_fill(2);
    wait_idle();
    check(ar_count(line) == 1, $sformatf("line fetched %0d times", ar_count(line)));
    fetch(1, va_window(1, 1, 20, 1), OUT_HIT);
    fetch(2, va_window(2, 1, 20, 0), OUT_HIT);

    // Swap the ports so the burst starts at the upper half
    line = line_of(1, 2, 21);
    issue(make_req(2, va_window(2, 2, 21, 1)), OUT_MISS, make_req(1, va_window(1, 2, 21, 0)), OUT_MISS);
    wait_fill(1);
    wait_fill(2);
    wait_idle();
    check(ar_count(line) == 1, $sformatf("line fetched %0d times", ar_count(line)));
    check(ar_log[$].line == line && ar_log[$].start == 1, "burst starts at the upper half");
    issue(make_req(1, va_window(1, 2, 21, 1)), OUT_HIT, make_req(2, va_window(2, 2, 21, 0)), OUT_HIT);
  endtask

  task automatic test_two_lines();
    heading("two misses of different lines in one cycle");
    // Same set, so the two victims must differ
    issue(make_req(0, va_window(0, 6, 30, 0)), OUT_MISS, make_req(3, va_window(3, 9, 30, 1)), OUT_MISS);
    wait_fill(0);
    wait_fill(3);
    wait_idle();
    check(ar_count(line_of(0, 6, 30)) == 1 && ar_count(line_of(3, 9, 30)) == 1, "one burst per line");
    issue(make_req(0, va_window(0, 6, 30, 1)), OUT_HIT, make_req(3, va_window(3, 9, 30, 0)), OUT_HIT);
    issue(make_req(0, va_window(0, 6, 30, 0)), OUT_HIT, make_req(3, va_window(3, 9, 30, 1)), OUT_HIT);

    // Tags that differ only in the top bit
    fetch(0, va_window(0, 30, 33, 0), OUT_MISS);
    wait_fill(0);
    fetch(0, va_window(0, 31, 33, 0), OUT_MISS);
    wait_fill(0);
    wait_idle();
    fetch(0, va_window(0, 30, 33, 0), OUT_HIT);
    fetch(0, va_window(0, 31, 33, 0), OUT_HIT);

    // Different sets
    issue(make_req(1, va_window(1, 10, 2, 1)), OUT_MISS, make_req(2, va_window(2, 10, 9, 0)), OUT_MISS);
    wait_fill(1);
    wait_fill(2);
    wait_idle();
    issue(make_req(1, va_window(1, 10, 2, 0)), OUT_HIT, make_req(2, va_window(2, 10, 9, 1)), OUT_HIT);
  endtask

  task automatic test_fence_joined();
    logic [LineW-1:0] line;
    int first;
    heading("R13: fence.i during a fill, then a miss on the same line");
    line = line_of(0, 2, 40);
    u_slave.hold_beats[line] = 0;
    fetch(0, va_window(0, 2, 40, 0), OUT_MISS);
    while (ar_count(line) == 0) settle(1);
    first = ar_log.size() - 1;
    settle(3);

    // Fence from thread 3 while the burst is held
    directed_fence = 1;
    directed_squash[3] = 1'b1;
    settle(2);
    fetch(1, va_window(1, 2, 40, 1), OUT_MISS);
    settle(10);
    check(ar_count(line) == 1, "no second request while the dropped burst is out");
    check(fill_wait[0] && fill_wait[1], "both threads wait for the line");

    // Let the old burst finish and expect the line again on the same ID
    u_slave.hold_beats.delete(line);
    for (int spent = 0; spent < 500 && ar_count(line) < 2; spent++) settle(1);
    check(ar_count(line) == 2, "line requested again after the dropped burst");
    check(ar_log[$].id == ar_log[first].id, "request repeated on the same ID");
    check(ar_log[$].cycle > burst_end[ar_log[first].id], "repeat follows the end of the old burst");
    wait_fill(0);
    wait_fill(1);
    fetch(0, va_window(0, 2, 40, 0), OUT_HIT);
    fetch(1, va_window(1, 2, 40, 1), OUT_HIT);
    wait_idle();

    heading("fence.i during a fill with no waiter left");
    line = line_of(2, 11, 41);
    u_slave.hold_beats[line] = 0;
    fetch(2, va_window(2, 11, 41, 1), OUT_MISS);
    while (ar_count(line) == 0) settle(1);
    directed_fence = 1;
    directed_squash[2] = 1'b1;
    settle(2);
    check(!fill_wait[2], "squash clears the wait");
    u_slave.hold_beats.delete(line);
    wait_idle();
    check(ar_count(line) == 1, "dropped burst with no waiter is not repeated");
    fetch(2, va_window(2, 11, 41, 1), OUT_MISS);
    wait_fill(2);
    fetch(2, va_window(2, 11, 41, 1), OUT_HIT);
    wait_idle();
    check(ar_count(line) == 2, "line fetched again after the fence");

    heading("fence.i drops a fill whose only joiner wants the other half");
    line = line_of(0, 3, 42);
    u_slave.hold_beats[line] = 0;
    fetch(0, va_window(0, 3, 42, 0), OUT_MISS);
    while (ar_count(line) == 0) settle(1);
    first = ar_log.size() - 1;
    directed_fence = 1;
    directed_squash[0] = 1'b1;
    settle(2);
    fetch(2, va_window(2, 3, 42, 1), OUT_MISS);
    u_slave.hold_beats.delete(line);
    for (int spent = 0; spent < 500 && ar_count(line) < 2; spent++) settle(1);
    check(ar_count(line) == 2 && ar_log[$].id == ar_log[first].id, "line requested again on the same ID");
    check(ar_log[first].start == 0 && ar_log[$].start == 1, "repeat starts at the joiner's half");
    wait_fill(2);
    fetch(2, va_window(2, 3, 42, 1), OUT_HIT);
    wait_idle();

    heading("fence.i after the first half was written");
    line = line_of(0, 1, 43);
    u_slave.hold_beats[line] = 2;
    fetch(0, va_window(0, 1, 43, 0), OUT_MISS);
    wait_fill(0);
    fetch(0, va_window(0, 1, 43, 0), OUT_HIT);
    fetch(1, va_window(1, 1, 43, 1), OUT_MISS);
    directed_fence = 1;
    directed_squash[3] = 1'b1;
    settle(2);
    fetch(0, va_window(0, 1, 43, 0), OUT_MISS);
    settle(2);
    check(fill_wait[0], "miss on a written half of a dropped entry waits");
    u_slave.hold_beats.delete(line);
    wait_fill(0);
    wait_fill(1);
    fetch(0, va_window(0, 1, 43, 0), OUT_HIT);
    fetch(1, va_window(1, 1, 43, 1), OUT_HIT);
    check(ar_count(line) == 2, "line fetched again after the fence");
    wait_idle();
  endtask

  // Find a line of a shared page whose lower half is good and upper half fails
  function automatic int find_split_set(int page, bit failing_half);
    for (int s = 0; s < 64; s++) begin
      logic [LineW-1:0] line;
      line = line_of(0, page, s);
      if (half_error(line, failing_half, error_percent) && !half_error(line, !failing_half, error_percent)) begin
        return s;
      end
    end
    return -1;
  endfunction

  task automatic test_split_error();
    int set;
    logic [LineW-1:0] line;
    heading("R15: critical half OKAY, other half error");
    error_percent = 30;
    set = find_split_set(3, 1);
    check(set >= 0, "found a line with a failing upper half");
    line = line_of(0, 3, set);
    u_slave.hold_beats[line] = 0;
    issue(make_req(0, va_window(0, 3, set, 0)), OUT_MISS, make_req(1, va_window(1, 3, set, 1)), OUT_MISS);
    u_slave.hold_beats.delete(line);
    wait_fill(0);
    wait_fill(1);
    fetch(0, va_window(0, 3, set, 0), OUT_HIT);
    fetch(1, va_window(1, 3, set, 1), OUT_FAULT);
    check(last_fault[1] == FAULT_ACCESS, "replay of the failed half faults");
    directed_squash[1] = 1'b1;
    wait_idle();

    heading("R15: a miss joins after the good half was written");
    set = find_split_set(2, 1);
    line = line_of(0, 2, set);
    u_slave.hold_beats[line] = 2;
    fetch(2, va_window(2, 2, set, 0), OUT_MISS);
    wait_fill(2);
    fetch(2, va_window(2, 2, set, 0), OUT_HIT);
    fetch(3, va_window(3, 2, set, 1), OUT_MISS);
    settle(5);
    check(fill_wait[3], "joiner of the pending half waits");
    u_slave.hold_beats.delete(line);
    wait_fill(3);
    fetch(3, va_window(3, 2, set, 1), OUT_FAULT);
    directed_squash[3] = 1'b1;
    wait_idle();
    fetch(1, va_window(1, 2, set, 1), OUT_MISS);
    wait_fill(1);
    fetch(1, va_window(1, 2, set, 1), OUT_FAULT);
    directed_squash[1] = 1'b1;
    check(ar_count(line) == 2, "failed half fetched again by a new miss");
    wait_idle();

    heading("R15: critical half error, other half OKAY");
    set = find_split_set(1, 0);
    issue(make_req(0, va_window(0, 1, set, 0)), OUT_MISS, make_req(2, va_window(2, 1, set, 1)), OUT_MISS);
    wait_fill(0);
    wait_fill(2);
    fetch(0, va_window(0, 1, set, 0), OUT_FAULT);
    fetch(2, va_window(2, 1, set, 1), OUT_HIT);
    directed_squash[0] = 1'b1;
    wait_idle();
    error_percent = 0;
  endtask

  task automatic test_all_entries_busy();
    int logged;
    heading($sformatf("all %0d MSHRs busy", MshrCount));
    logged = ar_log.size();
    u_slave.hold_all = 1;

    // Fill every entry, with no more live fills in a set than it has ways
    for (int i = 0; i < MshrCount; i++) begin
      int t;
      int page;
      t = i % Threads;
      page = 12 + i / Threads * 4 + t;
      fetch(t, va_window(t, page, 50 + i / WayCount, 0), OUT_MISS);
      directed_squash[t] = 1'b1;
      settle(1);
    end
    settle(10);
    check(ar_log.size() - logged == MshrCount, $sformatf("%0d bursts outstanding", ar_log.size() - logged));

    // One more miss, in a set with no live fill, waits for a free entry
    fetch(0, va_window(0, 20, 60, 1), OUT_MISS);
    issue(make_req(1, va_window(1, 21, 61, 0), 1), OUT_DROP);
    settle(20);
    check(fill_wait[0], "miss beyond the MSHRs waits");
    check(ar_log.size() - logged == MshrCount, "no burst beyond the MSHRs while all entries are busy");
    u_slave.hold_all = 0;
    wait_fill(0, 1000);
    fetch(0, va_window(0, 20, 60, 1), OUT_MISS);
    wait_fill(0);
    fetch(0, va_window(0, 20, 60, 1), OUT_HIT);
    wait_idle();
    check(ar_count(line_of(0, 20, 60)) == 1, "line beyond the MSHRs fetched once");
    if (MshrCount > WayCount) test_all_ways_filling();
  endtask

  // With more MSHRs than ways, a miss waits while every way of its set has a live fill
  task automatic test_all_ways_filling();
    int logged;
    heading($sformatf("all %0d ways of a set filling", WayCount));
    logged = ar_log.size();
    u_slave.hold_all = 1;
    for (int i = 0; i < WayCount; i++) begin
      int t;
      t = i % Threads;
      fetch(t, va_window(t, 30 + i, 70, 0), OUT_MISS);
      directed_squash[t] = 1'b1;
      settle(1);
    end
    settle(10);
    check(ar_log.size() - logged == WayCount, $sformatf("%0d bursts in one set", ar_log.size() - logged));
    fetch(0, va_window(0, 20, 70, 1), OUT_MISS);
    settle(20);
    check(fill_wait[0], "miss waits while every way of its set fills");
    check(ar_log.size() - logged == WayCount, "no burst while every way of the set fills");
    u_slave.hold_all = 0;
    wait_fill(0, 1000);
    fetch(0, va_window(0, 20, 70, 1), OUT_MISS);
    wait_fill(0);
    fetch(0, va_window(0, 20, 70, 1), OUT_HIT);
    wait_idle();
    check(ar_count(line_of(0, 20, 70)) == 1, "line of the full set fetched once");
  endtask


  // Tree pseudo-LRU of one set: a clear node sends the victim to the lower half
  function automatic int model_victim(logic [WayCount-2:0] tree);
    int node;
    int low;
    int size;
    node = 0;
    low = 0;
    size = WayCount;
    while (size > 1) begin
      size /= 2;
      if (tree[node]) begin
        low += size;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  function automatic logic [WayCount-2:0] model_touch(logic [WayCount-2:0] tree, int way);
    int node;
    int low;
    int size;
    node = 0;
    low = 0;
    size = WayCount;
    while (size > 1) begin
      size /= 2;
      if (way >= low + size) begin
        tree[node] = 1'b0;
        low += size;
        node = 2 * node + 2;
      end else begin
        tree[node] = 1'b1;
        node = 2 * node + 1;
      end
    end
    return tree;
  endfunction

  task automatic test_replacement();
    logic [WayCount-2:0] tree;
    int line_in_way[WayCount];
    int way_of_line[WayCount + 1];
    int touches[4];
    int victim;
    int evicted;
    logic [LineW-1:0] extra;
    heading("tree pseudo-LRU victim, cleared at allocation");
    tree = '0;
    touches = '{3 % WayCount, 0, 6 % WayCount, 5 % WayCount};

    // Fill every way of set 45, one miss at a time
    for (int i = 0; i < WayCount; i++) begin
      fetch(i % 4, va_window(i % 4, 16 + i, 45, 0), OUT_MISS);
      victim = model_victim(tree);
      tree = model_touch(tree, victim);
      line_in_way[victim] = i;
      way_of_line[i] = victim;
      wait_fill(i % 4);
    end
    wait_idle();

    // Hit some lines to reorder the tree
    foreach (touches[k]) begin
      int i;
      i = touches[k];
      fetch(i % 4, va_window(i % 4, 16 + i, 45, 0), OUT_HIT);
      tree = model_touch(tree, way_of_line[i]);
    end

    // Miss one line more and hold its burst
    extra = line_of(0, 16 + WayCount, 45);
    u_slave.hold_beats[extra] = 0;
    fetch(0, va_window(0, 16 + WayCount, 45, 0), OUT_MISS);
    victim = model_victim(tree);
    tree = model_touch(tree, victim);
    evicted = line_in_way[victim];
    directed_squash[0] = 1'b1;
    settle(2);

    // Every other line still hits, the evicted one misses before the fill
    for (int i = 0; i < WayCount; i++) begin
      if (i == evicted) continue;
      fetch(i % 4, va_window(i % 4, 16 + i, 45, 0), OUT_HIT);
    end
    fetch(evicted % 4, va_window(evicted % 4, 16 + evicted, 45, 1), OUT_MISS);
    directed_squash[evicted % 4] = 1'b1;
    settle(2);
    fetch(evicted % 4, va_window(evicted % 4, 16 + evicted, 45, 0), OUT_MISS);
    u_slave.hold_beats.delete(extra);
    wait_fill(evicted % 4);
    wait_idle();
  endtask

  task automatic test_wake_at_once();
    logic [LineW-1:0] line;
    heading("a miss joins while its half is being written");
    line = line_of(0, 0, 60);
    grant_mode = GRANT_NEVER;
    fetch(0, va_window(0, 0, 60, 0), OUT_MISS);
    while (!fill_req.valid) settle(1);

    // Thread 1 reaches F1 in the cycle of the write
    directed_req[0] = make_req(1, va_window(1, 0, 60, 0));
    directed_req[1] = '0;
    directed_expect[0] = OUT_MISS;
    directed_expect[1] = OUT_ANY;
    directed_pending = 1;
    wait (!directed_pending);
    #3;
    grant_mode = GRANT_ALWAYS;
    settle(3);
    check(!fill_wait[1], "joiner of a half written now does not wait");
    check(!fill_wait[0], "waiter woken after the write");
    fetch(1, va_window(1, 0, 60, 0), OUT_HIT);
    fetch(0, va_window(0, 0, 60, 0), OUT_HIT);
    wait_idle();
    grant_mode = GRANT_RANDOM;
  endtask

  task automatic test_translation_and_kill();
    heading("walks, faults, drops, kills and stale windows");
    installed[0][13] = 0;
    issue(make_req(0, va_window(0, 13, 5, 0)), OUT_WALK, make_req(0, va_window(0, 13, 5, 1)), OUT_SILENT);
    issue(make_req(1, va_window(1, 13, 5, 1), 1), OUT_ANY, make_req(0, va_window(0, 13, 6, 0), 1), OUT_DROP);
    installed[0][13] = 1;
    issue(make_req(1, va_window(1, FaultPage, 5, 0)), OUT_FAULT, make_req(1, va_window(1, FaultPage, 5, 1)),
          OUT_SILENT);
    check(last_fault[1] == FAULT_PAGE, "page fault delivered to the aligner");
    directed_squash[1] = 1'b1;
    settle(1);
    issue(make_req(3, va_window(3, FaultPage, 5, 0), 1), OUT_DROP);

    // Port 0 hits, so port 1 of the same thread goes on
    fetch(2, va_window(2, 14, 7, 0), OUT_MISS);
    wait_fill(2);
    issue(make_req(2, va_window(2, 14, 7, 0)), OUT_HIT, make_req(2, va_window(2, 15, 7, 1)), OUT_MISS);
    wait_fill(2);

    // A window of an old epoch and a window squashed in F1 are dropped
    begin
      fetch_req_t old;
      old = make_req(2, va_window(2, 14, 7, 0));
      old.epoch = old.epoch - 1;
      issue(old, OUT_SILENT);
    end
    directed_req[0] = make_req(3, va_window(3, 14, 8, 0));
    directed_req[1] = '0;
    directed_expect[0] = OUT_SILENT;
    directed_expect[1] = OUT_ANY;
    directed_pending = 1;
    wait (!directed_pending);
    #3;
    directed_squash[3] = 1'b1;
    settle(2);
    wait_idle();
  endtask


  // ---------------------------------------------------------------------
  // Cases from the miss protocol models
  // ---------------------------------------------------------------------

  // Find a private page of a thread whose line in a set answers OKAY in both halves
  function automatic int find_good_page(int thread, int set);
    for (int page = 8; page < PagesPerThread; page++) begin
      logic [LineW-1:0] line;
      line = line_of(thread, page, set);
      if (!page_faults(thread, page) && !half_error(line, 0, error_percent)
          && !half_error(line, 1, error_percent)) begin
        return page;
      end
    end
    return -1;
  endfunction

  task automatic wait_requests(logic [LineW-1:0] line, int count, int limit = 200);
    for (int spent = 0; spent < limit && ar_count(line) < count; spent++) settle(1);
  endtask

  typedef struct {
    int thread;
    int page;
  } place_t;

  // Pick lines of private pages in a set whose halves both answer OKAY, spread over the threads
  task automatic pick_good_lines(int set, int count, ref place_t places[$]);
    places.delete();
    for (int page = 8; page < PagesPerThread && places.size() < count; page++) begin
      for (int t = 0; t < Threads && places.size() < count; t++) begin
        logic [LineW-1:0] line;
        line = line_of(t, page, set);
        if (!page_faults(t, page) && !half_error(line, 0, error_percent)
            && !half_error(line, 1, error_percent)) begin
          places.push_back('{thread: t, page: page});
        end
      end
    end
    check(places.size() == count, $sformatf("found %0d good lines in set %0d", count, set));
  endtask

  // Bring the lines in one miss at a time, with no hit between the allocations
  task automatic fill_lines(int set, place_t places[$]);
    foreach (places[i]) begin
      fetch(places[i].thread, va_window(places[i].thread, places[i].page, set, 0), OUT_MISS);
      wait_fill(places[i].thread);
      wait_idle();
    end
  endtask

  task automatic expect_lines_hit(int set, place_t places[$]);
    foreach (places[i]) begin
      fetch(places[i].thread, va_window(places[i].thread, places[i].page, set, 0), OUT_HIT);
      fetch(places[i].thread, va_window(places[i].thread, places[i].page, set, 1), OUT_HIT);
    end
  endtask

  // A line that claims a second way pushes one of the older lines out of a full set, so each case
  // fills every way but one first and brings its line into the last one
  task automatic test_one_way_per_line();
    place_t others[$];
    logic [LineW-1:0] line;
    int set;

    heading("a half line takes one way: one thread misses both halves in one cycle");
    apply_reset();
    set = 22;
    pick_good_lines(set, WayCount - 1, others);
    fill_lines(set, others);
    issue(make_req(0, va_window(0, 5, set, 0)), OUT_MISS, make_req(0, va_window(0, 5, set, 1)), OUT_SILENT);
    wait_fill(0);
    wait_idle();
    issue(make_req(0, va_window(0, 5, set, 0)), OUT_HIT, make_req(0, va_window(0, 5, set, 1)), OUT_HIT);
    expect_lines_hit(set, others);

    heading("a half line takes one way: two threads miss one line in one cycle");
    apply_reset();
    set = 23;
    pick_good_lines(set, WayCount - 1, others);
    fill_lines(set, others);
    issue(make_req(1, va_window(1, 1, set, 0)), OUT_MISS, make_req(2, va_window(2, 1, set, 1)), OUT_MISS);
    wait_fill(1);
    wait_fill(2);
    wait_idle();
    issue(make_req(1, va_window(1, 1, set, 1)), OUT_HIT, make_req(2, va_window(2, 1, set, 0)), OUT_HIT);
    expect_lines_hit(set, others);

    heading("a half line takes one way: a miss joins a fill in flight");
    apply_reset();
    set = 24;
    line = line_of(0, 2, set);
    pick_good_lines(set, WayCount - 1, others);
    fill_lines(set, others);
    u_slave.hold_beats[line] = 0;
    fetch(0, va_window(0, 2, set, 0), OUT_MISS);
    while (ar_count(line) == 0) settle(1);
    fetch(3, va_window(3, 2, set, 0), OUT_MISS);
    u_slave.hold_beats[line] = 2;
    wait_fill(0);
    wait_fill(3);
    fetch(1, va_window(1, 2, set, 1), OUT_MISS);
    u_slave.hold_beats.delete(line);
    wait_fill(1);
    wait_idle();
    check(ar_count(line) == 1, "joined line fetched once");
    issue(make_req(0, va_window(0, 2, set, 0)), OUT_HIT, make_req(1, va_window(1, 2, set, 1)), OUT_HIT);
    expect_lines_hit(set, others);
  endtask

  // One thread's pair hits the good half of a split line on port 0 and misses its failed half on port 1.
  // The good half's way is the victim before the pair, and the hit moves the victim elsewhere, so a
  // refill into any way but the good half's pushes one of the other lines out.
  task automatic test_error_half_pair();
    place_t others[$];
    logic [LineW-1:0] line;
    int set;
    int base;

    heading("failed half missed in the cycle its good half hits");
    error_percent = 30;
    set = find_split_set(2, 1);
    check(set >= 0, "found a line with a failing upper half");
    line = line_of(0, 2, set);
    fetch(0, va_window(0, 2, set, 0), OUT_MISS);
    wait_fill(0);
    wait_idle();

    // Fill the other ways after it, so the split line's way is the next victim
    pick_good_lines(set, WayCount - 1, others);
    fill_lines(set, others);

    // Miss the failed half beside a hit on the good half
    base = ar_count(line);
    issue(make_req(0, va_window(0, 2, set, 0)), OUT_HIT, make_req(0, va_window(0, 2, set, 1)), OUT_MISS);
    wait_fill(0);
    wait_idle();
    check(ar_count(line) == base + 1, "failed half requested again");
    fetch(0, va_window(0, 2, set, 1), OUT_FAULT);
    directed_squash[0] = 1'b1;
    settle(1);

    // Expect every line of the set still cached
    fetch(0, va_window(0, 2, set, 0), OUT_HIT);
    expect_lines_hit(set, others);
    wait_idle();
    error_percent = 0;
  endtask

  // A failed half stays invalid with its tag written, and a later miss on it refills the way
  // that holds the good half. The good half stays valid through the refill, so it is never valid in
  // two ways and its readers never wait for the retry.
  task automatic test_error_half_refill();
    int set;
    int base;
    int page;
    int good_way;
    logic [WayCount-2:0] tree;
    logic [LineW-1:0] line;
    logic [LineW-1:0] other;
    place_t others[$];

    heading("error half refetched by a new MSHR into the way of its good half");
    apply_reset();
    error_percent = 30;
    set = find_split_set(0, 1);
    check(set >= 0, "found a line with a failing upper half");
    line = line_of(0, 0, set);
    base = ar_count(line);

    // Fill every way but one first, so that the split line takes the last free way and a refill into
    // any other way pushes one of the others out
    pick_good_lines(set, WayCount - 1, others);
    fill_lines(set, others);

    // Thread 0 waits for the good half and thread 1 for the failing one
    issue(make_req(0, va_window(0, 0, set, 0)), OUT_MISS, make_req(1, va_window(1, 0, set, 1)), OUT_MISS);
    wait_fill(0);
    wait_fill(1);
    settle(2);
    check(ar_count(line) == base + 1, "split line fetched once");

    // Miss the failed half from another thread while the first MSHR is free
    u_slave.hold_beats[line] = 0;
    fetch(2, va_window(2, 0, set, 1), OUT_MISS);
    wait_requests(line, base + 2);
    check(ar_count(line) == base + 2, "failed half requested again by a new MSHR");

    // The good half stays valid in the way being refilled
    fetch(0, va_window(0, 0, set, 0), OUT_HIT);
    fetch(3, va_window(3, 0, set, 0), OUT_HIT);
    settle(2);
    check(!fill_wait[0] && !fill_wait[3], "good half served during the refill");

    // The woken waiter of the failed half still replays into its fault
    fetch(1, va_window(1, 0, set, 1), OUT_FAULT);
    check(last_fault[1] == FAULT_ACCESS, "failed half faults on replay");
    directed_squash[1] = 1'b1;
    settle(1);

    // Finish the refill, whose failing half fails again
    u_slave.hold_beats.delete(line);
    wait_fill(0);
    wait_fill(2);
    wait_fill(3);
    fetch(0, va_window(0, 0, set, 0), OUT_HIT);
    fetch(3, va_window(3, 0, set, 0), OUT_HIT);
    fetch(2, va_window(2, 0, set, 1), OUT_FAULT);
    directed_squash[2] = 1'b1;
    wait_idle();
    check(ar_count(line) == base + 2, "refill shared by every miss of the line");

    // Expect the older lines still cached, so the refill took the good half's way
    expect_lines_hit(set, others);

    // Fail the good half in the next refill: it must turn invalid once rewritten
    heading("a refill that fails the good half clears it");
    error_percent = 100;
    u_slave.hold_beats[line] = 0;
    fetch(1, va_window(1, 0, set, 1), OUT_MISS);
    wait_requests(line, base + 3);
    check(ar_count(line) == base + 3, "failed half requested a third time");
    error_percent = 30;
    fetch(0, va_window(0, 0, set, 0), OUT_HIT);
    u_slave.hold_beats.delete(line);
    wait_fill(1);
    fetch(1, va_window(1, 0, set, 1), OUT_FAULT);
    directed_squash[1] = 1'b1;
    wait_idle();
    error_percent = 100;
    fetch(0, va_window(0, 0, set, 0), OUT_MISS);
    wait_fill(0);
    fetch(0, va_window(0, 0, set, 0), OUT_FAULT);
    directed_squash[0] = 1'b1;
    wait_idle();
    error_percent = 30;
    fetch(0, va_window(0, 0, set, 0), OUT_MISS);
    wait_fill(0);
    fetch(0, va_window(0, 0, set, 0), OUT_HIT);
    wait_idle();

    heading("error half refetched while another miss evicts the way of its good half");
    apply_reset();
    set = find_split_set(1, 1);
    check(set >= 0, "found a second line with a failing upper half");
    line = line_of(0, 1, set);
    base = ar_count(line);
    tree = '0;
    fetch(0, va_window(0, 1, set, 0), OUT_MISS);
    good_way = model_victim(tree);
    tree = model_touch(tree, good_way);
    wait_fill(0);
    wait_idle();

    // Fill the other ways, so the split line's way is the next victim
    error_percent = 0;
    for (int i = 0; i < WayCount - 1; i++) begin
      fetch(i % 2, va_window(i % 2, 16 + i, set, 0), OUT_MISS);
      tree = model_touch(tree, model_victim(tree));
      wait_fill(i % 2);
      wait_idle();
    end
    check(model_victim(tree) == good_way, "split line's way is the next victim");

    // Port 0 evicts that way for a new line, port 1 misses the failed half in the same cycle
    error_percent = 30;
    page = find_good_page(2, set);
    check(page >= 0, "found a good line for the evicting miss");
    other = line_of(2, page, set);
    issue(make_req(2, va_window(2, page, set, 0)), OUT_MISS, make_req(3, va_window(3, 1, set, 1)), OUT_MISS);
    wait_fill(2);
    wait_fill(3);
    wait_idle();
    check(ar_count(line) == base + 2 && ar_count(other) == 1, "one new MSHR for each line");
    fetch(0, va_window(0, 1, set, 0), OUT_HIT);
    fetch(2, va_window(2, page, set, 0), OUT_HIT);
    fetch(2, va_window(2, page, set, 1), OUT_HIT);
    fetch(3, va_window(3, 1, set, 1), OUT_FAULT);
    directed_squash[3] = 1'b1;
    wait_idle();
    error_percent = 0;
  endtask

  // One thread fetches a split line's good half on port 0, which hits the way of that half, and its
  // failed half on port 1 in the same cycle. The way is the set's next victim, so a victim choice
  // that avoids port 0's way would refill the line into a second way and evict another line. The
  // refill is held while the good half is fetched again.
  task automatic test_failed_half_beside_hit();
    place_t others[$];
    logic [LineW-1:0] line;
    logic [WayCount-2:0] tree;
    int set;
    int base;
    int good_way;

    heading("failed half missed while the other port hits its good half");
    error_percent = 30;
    set = find_split_set(1, 1);
    check(set >= 0, "found a line with a failing upper half");
    line = line_of(0, 1, set);
    base = ar_count(line);
    tree = '0;
    fetch(0, va_window(0, 1, set, 0), OUT_MISS);
    good_way = model_victim(tree);
    tree = model_touch(tree, good_way);
    wait_fill(0);
    wait_idle();

    // Fill the other ways, so the split line's way is the next victim
    pick_good_lines(set, WayCount - 1, others);
    fill_lines(set, others);
    foreach (others[i]) tree = model_touch(tree, model_victim(tree));
    check(model_victim(tree) == good_way, "split line's way is the next victim");

    // Hit the good half on port 0 and miss the failed half on port 1, holding the refill
    u_slave.hold_beats[line] = 0;
    issue(make_req(3, va_window(3, 1, set, 0)), OUT_HIT, make_req(3, va_window(3, 1, set, 1)), OUT_MISS);
    wait_requests(line, base + 2);
    check(ar_count(line) == base + 2, "failed half requested again by a new MSHR");
    fetch(0, va_window(0, 1, set, 0), OUT_HIT);

    // Finish the refill and find every other line of the set still cached
    u_slave.hold_beats.delete(line);
    wait_fill(3);
    wait_idle();
    expect_lines_hit(set, others);
    fetch(0, va_window(0, 1, set, 0), OUT_HIT);
    fetch(3, va_window(3, 1, set, 1), OUT_FAULT);
    directed_squash[3] = 1'b1;
    wait_idle();
    error_percent = 0;
  endtask

  // Thread 1 faults on the failed upper half of a line and is redirected back to it again and
  // again, while thread 0 fetches the good lower half over and over. Each run uses a fixed slave
  // latency and a fixed redirect delay, so the retries keep one phase against the refills. Bound:
  // thread 0 misses once, while the line is still absent, and hits on every later fetch.
  task automatic failed_half_retry_run(int set, int latency, int delay, int cycles);
    typedef enum int {
      IDLE,
      FLIGHT,
      WAIT,
      HOLD
    } step_e;
    step_e step[2];
    int seen[2];
    int skip[2];
    int hold;
    int good_hits;
    int good_misses;
    int faults;
    int requests;
    bit fresh;
    longint need_start;
    longint longest_need;
    logic [LineW-1:0] line;
    fetch_req_t request[2];

    apply_reset();
    u_slave.min_latency = latency;
    u_slave.max_latency = latency;
    line = line_of(0, 3, set);
    requests = ar_log.size();
    good_hits = 0;
    good_misses = 0;
    faults = 0;
    hold = 0;
    longest_need = 0;
    fresh = 1;
    for (int k = 0; k < 2; k++) begin
      step[k] = IDLE;
      seen[k] = outcome_count[k];
      skip[k] = 0;
    end

    for (int spent = 0; spent < cycles || step[1] == WAIT || step[1] == FLIGHT || step[0] != IDLE;
         spent++) begin
      // Follow the outcome of each thread's last fetch
      for (int k = 0; k < 2; k++) begin
        if (step[k] == FLIGHT && outcome_count[k] != seen[k]) begin
          seen[k] = outcome_count[k];
          step[k] = IDLE;
          if (last_outcome[k] == OUT_MISS) begin
            step[k] = WAIT;
            skip[k] = 1;
          end
          if (k == 0 && last_outcome[k] == OUT_MISS) good_misses++;
          if (k == 0 && last_outcome[k] == OUT_HIT) begin
            good_hits++;
            fresh = 1;
            if (cycle - need_start > longest_need) longest_need = cycle - need_start;
          end
          if (k == 1) begin
            check(last_outcome[k] != OUT_HIT, "failed half hits");
            if (last_outcome[k] == OUT_FAULT) begin
              faults++;
              directed_squash[1] = 1'b1;
              step[k] = HOLD;
              hold = delay + 1;
            end
          end
        end else if (step[k] == WAIT) begin
          if (skip[k] > 0) skip[k]--;
          else if (!fill_wait[k]) step[k] = IDLE;
        end
      end
      if (step[1] == HOLD) begin
        hold--;
        if (hold < 0) step[1] = IDLE;
      end

      // Post the next fetch of each idle thread, thread 0 on port 0
      request[0] = '0;
      request[1] = '0;
      if (step[0] == IDLE && spent < cycles) begin
        request[0] = make_req(0, va_window(0, 3, set, 0));
        step[0] = FLIGHT;
        if (fresh) need_start = cycle;
        fresh = 0;
      end
      if (step[1] == IDLE && spent < cycles) begin
        request[1] = make_req(1, va_window(1, 3, set, 1));
        step[1] = FLIGHT;
      end
      if (step[1] == IDLE && spent >= cycles) step[1] = HOLD;
      post(request[0], OUT_ANY, request[1], OUT_ANY);
      wait (!directed_pending);
      settle(1);
    end
    wait_idle();

    requests = ar_count_since(line, requests);
    $display("[%0d]   latency %0d, redirect delay %0d: good half %0d hits, %0d misses, longest %0d cycles",
             cycle, latency, delay, good_hits, good_misses, longest_need);
    $display("[%0d]   failed half %0d faults, line requested %0d times", cycle, faults, requests);
    check(faults >= 4 && requests >= 4, $sformatf("failed half retried (%0d faults, %0d requests)", faults,
                                                  requests));
    check(good_misses <= 1, $sformatf("good half missed %0d times while the failed half was retried",
                                      good_misses));
    check(good_hits >= cycles / 8, $sformatf("good half hit %0d times in %0d cycles", good_hits, cycles));
  endtask

  task automatic test_failed_half_retry();
    int set;
    heading("a failed half retried again and again does not starve the good half");
    error_percent = 30;
    set = find_split_set(3, 1);
    check(set >= 0, "found a line with a failing upper half");
    u_slave.stall_percent = 0;
    u_slave.ready_percent = 100;
    grant_mode = GRANT_ALWAYS;
    foreach (RetryLatencies[i]) begin
      for (int delay = 0; delay < 8; delay++) begin
        failed_half_retry_run(set, RetryLatencies[i], delay, 600);
      end
    end
    grant_mode = GRANT_RANDOM;
    u_slave.stall_percent = 20;
    u_slave.ready_percent = 70;
    u_slave.min_latency = 2;
    u_slave.max_latency = 30;
    error_percent = 0;
  endtask

  // Place one fill write at an offset from a fence.i pulse: 0 is the same cycle, a negative offset
  // puts the fence first. The fence stands for a store to the line before it, so every copy written
  // from the burst is stale after the pulse.
  task automatic fence_fill_case(int offset, bit last_half);
    int set;
    int base;
    int grants;
    int fenced_grants;
    logic [LineW-1:0] line;

    set = 10 + offset + (last_half ? 5 : 0);
    line = line_of(0, 2, set);
    base = ar_count(line);
    $display("[%0d]   fence.i %0d cycles after the write of the %s half", cycle, offset,
             last_half ? "last" : "first");
    grant_mode = GRANT_NEVER;
    issue(make_req(0, va_window(0, 2, set, 0)), OUT_MISS, make_req(1, va_window(1, 2, set, 1)), OUT_MISS);

    // Write the first half early when the case is about the last one
    for (int spent = 0; spent < 200 && !fill_req.valid; spent++) settle(1);
    check(fill_req.valid, "first half ready");
    if (last_half) begin
      grant_mode = GRANT_ONCE;
      settle(2);
      check(grant_mode == GRANT_NEVER, "first half written");
      for (int spent = 0; spent < 200 && !fill_req.valid; spent++) settle(1);
      check(fill_req.valid, "last half ready");
    end

    // Line up the fill write and the fence
    grants = fill_count;
    fenced_grants = fence_with_grant;
    if (offset <= 0) begin
      directed_fence = 1;
      directed_squash[2] = 1'b1;
      if (offset < 0) settle(-offset);
      grant_mode = GRANT_ONCE;
    end else begin
      grant_mode = GRANT_ONCE;
      settle(offset);
      directed_fence = 1;
      directed_squash[2] = 1'b1;
    end
    settle(2);
    if (offset < 0) begin
      check(fill_count == grants, "dropped MSHR offers no fill write after the fence");
    end else begin
      check(fill_count == grants + 1, "fill written around the fence");
    end
    if (offset == 0) check(fence_with_grant == fenced_grants + 1, "fill write in the fence cycle");
    grant_mode = GRANT_NEVER;

    // No copy from before the fence may hit
    fetch(2, va_window(2, 2, set, 0), OUT_MISS);
    fetch(3, va_window(3, 2, set, 1), OUT_MISS);
    if (!fill_wait[0]) fetch(0, va_window(0, 2, set, 0), OUT_MISS);
    if (!fill_wait[1]) fetch(1, va_window(1, 2, set, 1), OUT_MISS);
    grant_mode = GRANT_RANDOM;
    for (int t = 0; t < Threads; t++) wait_fill(t);

    // Every thread gets the line as stored
    fetch(0, va_window(0, 2, set, 0), OUT_HIT);
    fetch(1, va_window(1, 2, set, 1), OUT_HIT);
    fetch(2, va_window(2, 2, set, 0), OUT_HIT);
    fetch(3, va_window(3, 2, set, 1), OUT_HIT);
    wait_idle();
    check(ar_count(line) == base + 2,
          $sformatf("line fetched %0d times, expected twice", ar_count(line) - base));
  endtask

  task automatic test_fence_with_fill();
    heading("fence.i beats a fill write in the same cycle");
    for (int offset = -1; offset <= 2; offset++) fence_fill_case(offset, 0);
    fence_fill_case(0, 1);
    fence_fill_case(1, 1);
  endtask

  // Drop an MSHR with three beats in, then miss its line again an offset of cycles from the cycle
  // its burst ends: 0 lands the join in that cycle.
  task automatic join_case(int offset, int half);
    int set;
    int base;
    int id;
    logic [LineW-1:0] line;
    logic [VaW-1:5] window;

    set = 44 + 2 * offset + half;
    line = line_of(0, 3, set);
    window = va_window(0, 3, set, half);
    base = ar_count(line);
    u_slave.hold_beats[line] = 3;
    fetch(0, va_window(0, 3, set, 0), OUT_MISS);
    wait_requests(line, base + 1);
    check(ar_count(line) == base + 1, "line requested");
    id = ar_log[$].id;
    for (int spent = 0; spent < 200 && out_beats[id] < 3; spent++) settle(1);
    check(out_beats[id] == 3, "three beats in");

    // Drop the MSHR, and its only waiter with the fencing thread
    directed_fence = 1;
    directed_squash[0] = 1'b1;
    settle(3);
    check(!fill_wait[0], "no waiter left on the dropped MSHR");

    // Release the last beat and miss the line again
    if (offset < 0) begin
      post(make_req(0, window), OUT_MISS);
      settle(-offset);
      u_slave.hold_beats[line] = 4;
    end else begin
      u_slave.hold_beats[line] = 4;
      if (offset > 0) settle(offset);
      post(make_req(0, window), OUT_MISS);
    end
    wait (!directed_pending);
    settle(3);
    $display("[%0d]   join of half %0d in F1 %0d cycles after the last beat", cycle, half,
             f1_cycle[0] - burst_end[id]);

    // The thread must get the line, which is asked for again at the joiner's half
    wait_fill(0);
    fetch(0, window, OUT_HIT);
    u_slave.hold_beats.delete(line);
    wait_idle();
    check(ar_count(line) == base + 2,
          $sformatf("line fetched %0d times, expected twice", ar_count(line) - base));
    check(ar_log[$].start == half, "repeat starts at the joiner's half");
    if (offset <= 0) check(ar_log[$].id == id, "repeat on the dropped MSHR's ID");
  endtask

  task automatic test_join_at_burst_end();
    int joins;
    heading("miss joins a dropped MSHR in the cycle its burst ends");
    joins = cover_join_at_end;
    u_slave.stall_percent = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      for (int half = 0; half < 2; half++) join_case(offset, half);
    end
    u_slave.stall_percent = 20;
    check(cover_join_at_end > joins, "a join landed in the burst-end cycle");
  endtask

  // Every MSHR is dropped by fence.i and waits for its burst. New misses wait for a free MSHR or
  // join a dropped one, and all go on once the bursts end.
  task automatic test_all_entries_dropped();
    localparam int Joined = MshrCount > 6 ? 6 : (MshrCount > 2 ? 2 : 1);
    // Threads of the joiner and of the two new lines
    localparam int Joiner = Joined % Threads;
    localparam int First = Joiner == 1 ? 2 : 1;
    localparam int Second = 3;
    logic [VaW-1:5] windows[$];
    logic [LineW-1:0] lines[$];
    logic [VaW-1:5] extra;
    logic [VaW-1:5] extra_second;
    int logged;
    int joined_id;

    heading($sformatf("all %0d MSHRs dropped by fence.i with their bursts held", MshrCount));
    logged = ar_log.size();
    u_slave.hold_all = 1;
    for (int i = 0; i < MshrCount; i++) begin
      int t;
      int round;
      logic [VaW-1:5] window;
      t = i % Threads;
      round = i / Threads;
      window = va_window(t, 12 + round * 4 + t, 20 + round * 8 + t * 2, round);
      windows.push_back(window);
      lines.push_back(pa_line(t, window));
      u_slave.hold_beats[lines[$]] = 0;
      fetch(t, window, OUT_MISS);
      directed_squash[t] = 1'b1;
      settle(1);
    end
    settle(10);
    check(ar_log.size() - logged == MshrCount, $sformatf("%0d bursts outstanding", ar_log.size() - logged));
    joined_id = ar_log[logged + Joined].id;
    check(ar_log[logged + Joined].line == lines[Joined], "bursts requested in miss order");
    u_slave.hold_all = 0;
    directed_fence = 1;
    directed_squash[0] = 1'b1;
    settle(2);

    // A new line waits for any MSHR, a dropped line joins its MSHR
    extra = va_window(First, 24, 36, 0);
    extra_second = va_window(Second, 25, 37, 1);
    fetch(First, extra, OUT_MISS);
    fetch(Joiner, windows[Joined], OUT_MISS);
    issue(make_req(Second, extra_second, 1), OUT_DROP);
    fetch(Second, extra_second, OUT_MISS);
    settle(20);
    check(fill_wait[First] && fill_wait[Joiner] && fill_wait[Second], "every new miss waits");
    check(ar_log.size() - logged == MshrCount, "no request while every MSHR is busy");

    // End one burst with no waiter: its MSHR frees and both waiters for any wake
    u_slave.hold_beats.delete(lines[0]);
    for (int spent = 0; spent < 300 && fill_wait[First]; spent++) settle(1);
    check(!fill_wait[First] && !fill_wait[Second], "a freed MSHR wakes the threads waiting for any");
    check(fill_wait[Joiner], "joiner of a dropped MSHR still waits");
    u_slave.hold_beats[pa_line(First, extra)] = 0;
    fetch(First, extra, OUT_MISS);
    fetch(Second, extra_second, OUT_MISS);
    settle(5);
    check(fill_wait[First] && fill_wait[Second], "one takes the free MSHR, the other waits again");
    check(ar_count_since(pa_line(First, extra), logged) == 1
          && ar_count_since(pa_line(Second, extra_second), logged) == 0, "only the first replay allocates");

    // End every burst and let every thread through
    foreach (lines[i]) u_slave.hold_beats.delete(lines[i]);
    u_slave.hold_beats.delete(pa_line(First, extra));
    wait_fill(First, 1000);
    wait_fill(Joiner, 1000);
    wait_fill(Second, 1000);
    fetch(Second, extra_second, OUT_MISS);
    wait_fill(Second);
    fetch(First, extra, OUT_HIT);
    fetch(Joiner, windows[Joined], OUT_HIT);
    fetch(Second, extra_second, OUT_HIT);
    wait_idle();
    check(ar_count_since(pa_line(First, extra), logged) == 1
          && ar_count_since(pa_line(Second, extra_second), logged) == 1, "new lines fetched once");
    foreach (lines[i]) begin
      if (i == Joined) begin
        check(ar_count_since(lines[i], logged) == 2, "joined line requested again after its dropped burst");
      end else begin
        check(ar_count_since(lines[i], logged) == 1,
              $sformatf("dropped line %0d with no waiter fetched again", i));
      end
    end
    foreach (ar_log[i]) begin
      if (i >= logged + MshrCount && ar_log[i].line == lines[Joined]) begin
        check(ar_log[i].id == joined_id, "joined line asked again on its own ID");
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Random phases
  // ---------------------------------------------------------------------

  task automatic run_random(string name, longint unsigned seed, int length, int pages, int streams,
                            int reset_at = -1);
    longint start;
    int limit;
    heading($sformatf("random: %s", name));
    seed ^= tb_util_pkg::seed_offset();
    rng = seed;
    u_slave.rng = seed ^ 64'h1234_5678;
    for (int t = 0; t < Threads; t++) begin
      for (int k = 0; k < PagesPerThread; k++) installed[t][k] = random(2) == 1;
    end
    make_programs(length, pages, streams);
    mode = MODE_RANDOM;
    start = cycle;
    limit = length * 120;
    while (!(thread_done(0) && thread_done(1) && thread_done(2) && thread_done(3))
           && cycle - start < limit) begin
      settle(1);
      if (reset_at >= 0 && cycle - start == reset_at) begin
        int busy;
        busy = 0;
        for (int i = 0; i < Ids; i++) busy += out_valid[i];
        $display("[%0d]   reset with %0d bursts outstanding", cycle, busy);
        requests_after_reset = 0;
        rst_n = 1'b0;
        settle(3);
        #1;
        rst_n = 1'b1;
        settle(1);
        check(f1_rec[0].valid || f1_rec[1].valid, "random thread fetched in the first cycle after reset");
      end
    end
    check(thread_done(0) && thread_done(1) && thread_done(2) && thread_done(3),
          $sformatf("random phase finished (%0d %0d %0d %0d of %0d)", deliver_next[0], deliver_next[1],
                    deliver_next[2], deliver_next[3], length));
    mode = MODE_DIRECTED;
    settle(2);
    wait_idle();
    $display("[%0d]   %0d cycles, hits %0d, misses %0d, walks %0d, faults %0d, drops %0d, longest wait %0d",
             cycle, cycle - start, counts[OUT_HIT], counts[OUT_MISS], counts[OUT_WALK], counts[OUT_FAULT],
             counts[OUT_DROP], longest_wait);
  endtask

  task automatic clear_counts();
    counts[OUT_HIT] = 0;
    counts[OUT_MISS] = 0;
    counts[OUT_WALK] = 0;
    counts[OUT_FAULT] = 0;
    counts[OUT_DROP] = 0;
    counts[OUT_SILENT] = 0;
    longest_wait = 0;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rng = 64'h00c0_ffee_1234_5678;
    rst_n = 1'b0;
    mode = MODE_DIRECTED;
    grant_mode = GRANT_RANDOM;
    grant_percent = 80;
    directed_pending = 0;
    directed_squash = '0;
    directed_fence = 0;
    version = 0;
    version_model = 0;
    error_percent = 0;
    evict_permille = 0;
    pair_percent = 50;
    spec_percent = 10;
    squash_permille = 0;
    fence_permille = 0;
    for (int t = 0; t < Threads; t++) begin
      last_outcome[t] = OUT_ANY;
      outcome_count[t] = 0;
      prog[t].delete();
      deliver_next[t] = 0;
    end
    clear_counts();
    drive_idle();
    install_all();

    // Directed cases
    test_first_access();
    test_same_line_one_thread();
    test_same_line_two_threads();
    test_two_lines();
    test_one_way_per_line();
    apply_reset();
    test_fence_joined();
    apply_reset();
    test_split_error();
    apply_reset();
    test_all_entries_busy();
    apply_reset();
    test_replacement();
    test_wake_at_once();
    test_translation_and_kill();
    apply_reset();
    test_error_half_refill();
    test_failed_half_retry();
    apply_reset();
    test_failed_half_beside_hit();
    apply_reset();
    test_fence_with_fill();
    apply_reset();
    test_join_at_burst_end();
    apply_reset();
    test_all_entries_dropped();

    // Random traffic
    apply_reset();
    clear_counts();
    run_random("small footprint", 64'h1, 400, 6, 12);
    apply_reset();
    clear_counts();
    error_percent = 5;
    evict_permille = 20;
    squash_permille = 3;
    fence_permille = 2;
    run_random("errors, fences, squashes and walks", 64'h2, 400, 10, 20);
    apply_reset();
    clear_counts();
    u_slave.min_latency = 20;
    u_slave.max_latency = 90;
    run_random("many pages, long latency", 64'h3, 300, 24, 40);
    apply_reset();
    clear_counts();
    u_slave.min_latency = 2;
    u_slave.max_latency = 30;
    u_slave.stall_percent = 50;
    u_slave.ready_percent = 40;
    grant_percent = 20;
    run_random("slow fill slots and a slow slave", 64'h4, 300, 10, 20);
    apply_reset();
    clear_counts();
    grant_percent = 80;
    u_slave.stall_percent = 20;
    u_slave.ready_percent = 70;
    u_slave.min_latency = 80;
    u_slave.max_latency = 200;
    squash_permille = 40;
    spec_percent = 60;
    pair_percent = 80;
    run_random("every entry busy", 64'h6, 300, 24, 40);
    apply_reset();
    clear_counts();
    u_slave.min_latency = 2;
    u_slave.max_latency = 30;
    squash_permille = 3;
    spec_percent = 10;
    pair_percent = 50;
    run_random("reset in mid-traffic", 64'h5, 400, 10, 20, 1500);
    apply_reset();
    clear_counts();
    run_random("errors, fences, squashes and walks, second seed", 64'h7, 600, 12, 24);

    // Run last, because the fault it finds stops builds that end on assertions
    apply_reset();
    evict_permille = 0;
    install_all();
    test_error_half_pair();

    report_cover();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "icache test failed");
    $finish;
  end

  // Give up on a hang
  initial begin
    #20ms;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "icache test timed out");
  end

endmodule
