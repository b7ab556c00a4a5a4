// Instruction TLB unit test

module tb_itlb;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int Entries = MnuDefaultCfg.itlb_entries;
  localparam int Walks = MnuDefaultCfg.walks;
  localparam int MaxShadow = 512;
  localparam int MaxOverrides = 32;
  localparam int MaxPool = 24;
  localparam int MaxReport = 30;
  localparam int QueueDepth = 8;

  // Directed pages live in 1 GB regions 0xA0 to 0xA3 of the low 512 GB
  localparam logic [9:0] DirectedTop = 10'd0;
  localparam logic [5:0] DirectedRegion = 6'h28;
  // The walker maps this 512 GB region of Sv48 with one leaf
  localparam logic [8:0] GiantRegion = 9'h0A5;
  // The fence cases map their own 512 GB leaf here
  localparam logic [8:0] FenceRegion = 9'h0B3;
  // Leaves of the fence race and of the global overlap cases
  localparam logic [8:0] RaceRegion = 9'h0B5;
  localparam logic [8:0] OverlapRegion = 9'h0B7;

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // DUT ports
  fetch_req_t [FetchPorts-1:0] req_i;
  logic [Threads-1:0][EpochW-1:0] epoch_i;
  priv_e [Threads-1:0] priv_i;
  logic [Threads-1:0][SatpW-1:0] satp_i;
  itlb_resp_t [FetchPorts-1:0] resp_o;
  fetch_stall_t [FetchPorts-1:0] stall_i;
  squash_t [Threads-1:0] squash_i;
  sfence_t sfence_i;
  logic ptw_req_valid_o;
  logic ptw_req_ready_i;
  ptw_req_t ptw_req_o;
  logic ptw_resp_valid_i;
  ptw_resp_t ptw_resp_i;
  logic [Threads-1:0] walk_wait_o;

  mnu_itlb u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_i           (req_i),
    .epoch_i         (epoch_i),
    .priv_i          (priv_i),
    .satp_i          (satp_i),
    .resp_o          (resp_o),
    .stall_i         (stall_i),
    .squash_i        (squash_i),
    .sfence_i        (sfence_i),
    .ptw_req_valid_o (ptw_req_valid_o),
    .ptw_req_ready_i (ptw_req_ready_i),
    .ptw_req_o       (ptw_req_o),
    .ptw_resp_valid_i(ptw_resp_valid_i),
    .ptw_resp_i      (ptw_resp_i),
    .walk_wait_o     (walk_wait_o)
  );

  int cycle;

  function automatic bit chance(int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  // ------------------------------------------------------------------
  // Page tables
  // ------------------------------------------------------------------

  typedef struct {
    fault_e fault;
    logic [1:0] level;
    logic [PpnW-1:0] ppn;
    logic [7:0] flags;
  } pte_t;

  typedef struct {
    bit valid;
    bit any_root;
    logic [PpnW-1:0] root;
    logic [1:0] level;
    logic [VpnW-1:0] vpn;
    pte_t pte;
  } override_t;

  override_t overrides[MaxOverrides];

  function automatic longint unsigned mix(longint unsigned x);
    x = x ^ (x >> 33);
    x = x * 64'hff51_afd7_ed55_8ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ce_b9fe_1a85_ec53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  function automatic logic [VpnW-1:0] leaf_base(logic [VpnW-1:0] vpn, int level);
    logic [VpnW-1:0] base;
    base = vpn;
    for (int l = 0; l < level; l++) base[l*9 +: 9] = '0;
    return base;
  endfunction

  function automatic bit directed_page(logic [VpnW-1:0] vpn);
    return vpn[35:26] == DirectedTop && vpn[25:20] == DirectedRegion;
  endfunction

  function automatic int page_level(logic [VpnW-1:0] vpn);
    if (vpn[35:27] == GiantRegion) return 3;
    if (mix(64'(vpn[35:18]) ^ 64'h1111) % 6 == 0) return 2;
    if (mix(64'(vpn[35:9]) ^ 64'h2222) % 4 == 0) return 1;
    return 0;
  endfunction

  // What the L2 TLB finds for a walk
  function automatic pte_t pt_walk(logic [SatpW-1:0] satp, logic [VpnW-1:0] vpn);
    pte_t pte;
    int level;
    logic [VpnW-1:0] base;
    bit global_page;
    longint unsigned h;

    for (int i = 0; i < MaxOverrides; i++) begin
      if (overrides[i].valid && leaf_base(vpn, int'(overrides[i].level)) == overrides[i].vpn
          && (overrides[i].any_root || overrides[i].root == satp[43:0])) begin
        return overrides[i].pte;
      end
    end
    pte.level = '0;
    pte.ppn = '0;
    pte.flags = '0;
    if (directed_page(vpn)) begin
      pte.fault = FAULT_PAGE;
      return pte;
    end

    level = page_level(vpn);
    if (level == 3 && satp[63:60] != SatpModeSv48) level = 2;
    base = leaf_base(vpn, level);
    global_page = mix(64'(base) ^ 64'h5555) % 7 == 0;
    h = mix(64'(base) ^ (global_page ? 64'd0 : 64'(satp[43:0]) * 64'h9e37_79b9) ^ 64'h777);
    pte.fault = h % 23 == 0 ? FAULT_PAGE : h % 37 == 0 ? FAULT_ACCESS : FAULT_NONE;
    pte.level = 2'(level);
    pte.ppn = PpnW'(h >> 7);
    for (int l = 0; l < level; l++) pte.ppn[l*9 +: 9] = '0;
    pte.flags[PteV] = 1'b1;
    pte.flags[PteR] = 1'b1;
    pte.flags[PteX] = h % 11 != 1;
    pte.flags[PteU] = (h >> 8) % 3 == 0;
    pte.flags[PteA] = h % 13 != 2;
    pte.flags[PteG] = global_page;
    return pte;
  endfunction

  function automatic logic [SatpW-1:0] make_satp(logic [3:0] mode, int asid);
    logic [SatpW-1:0] satp;
    satp = '0;
    satp[63:60] = mode;
    satp[59:44] = 16'(asid);
    satp[43:0] = 44'h100 + 44'(asid) * 44'h31;
    return satp;
  endfunction

  // ------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------

  typedef struct {
    bit valid;
    int thread;
    logic [AsidW-1:0] asid;
    bit global_page;
    bit sv48;
    int level;
    int leaf_level;
    logic [VpnW-1:0] vpn;
    logic [PpnW-1:0] ppn;
    logic [7:0] flags;
  } shadow_t;

  typedef struct {
    bit valid;
    bit sent;
    bit stopped;
    int id;
    int thread;
    logic [VpnW-1:0] vpn;
    logic [SatpW-1:0] satp;
    int born;
  } walk_t;

  typedef struct {
    logic [VpnW-1:0] vpn;
    logic [3:0] mode;
    logic [AsidW-1:0] asid;
    fault_e fault;
  } record_t;

  shadow_t shadow[MaxShadow];
  walk_t walks[Walks];
  bit m_wait[Threads];
  bit m_any[Threads];
  int m_walk[Threads];
  bit m_record_valid[Threads];
  record_t m_record[Threads];
  logic [Threads-1:0][EpochW-1:0] m_epoch;
  logic [Threads-1:0][SatpW-1:0] m_satp;
  priv_e [Threads-1:0] m_priv;
  bit m_answer_valid;
  ptw_resp_t m_answer;
  bit evictions;

  // F1 view and this cycle's decisions
  fetch_req_t [FetchPorts-1:0] f1;
  itlb_resp_t [FetchPorts-1:0] x_resp;
  bit x_live[FetchPorts];
  bit x_record[FetchPorts];
  int walks_started;
  int walks_joined;
  int waits_any;
  int faults_replayed;

  function automatic logic [VpnW-1:0] vpn_of(fetch_req_t req);
    return req.window[VaW-1:12];
  endfunction

  function automatic bit same_page(logic [VpnW-1:0] a, logic [VpnW-1:0] b, int level);
    return leaf_base(a, level) == leaf_base(b, level);
  endfunction

  function automatic bit translates(int t);
    logic [3:0] mode;
    mode = m_satp[t][63:60];
    return (mode == SatpModeSv39 || mode == SatpModeSv48) && m_priv[t] != PRIV_M;
  endfunction

  function automatic bit canonical_va(int t, logic [VaW-1:5] window);
    if (m_satp[t][63:60] != SatpModeSv39) return 1'b1;
    return window[VaW-1:38] == '0 || window[VaW-1:38] == '1;
  endfunction

  function automatic int shadow_find(int t, logic [VpnW-1:0] vpn);
    bit sv48;
    logic [AsidW-1:0] asid;
    int found;
    sv48 = m_satp[t][63:60] == SatpModeSv48;
    asid = m_satp[t][59:44];
    found = -1;
    for (int i = 0; i < MaxShadow; i++) begin
      if (shadow[i].valid && shadow[i].thread == t && shadow[i].sv48 == sv48
          && (shadow[i].global_page || shadow[i].asid == asid)
          && same_page(shadow[i].vpn, vpn, shadow[i].level)) begin
        check(found < 0, "model holds two entries for one address");
        found = i;
      end
    end
    return found;
  endfunction

  // Expected answer of one F1 lookup
  task automatic model_lookup();
    for (int p = 0; p < FetchPorts; p++) begin
      int t;
      logic [VpnW-1:0] vpn;
      x_resp[p] = '0;
      x_record[p] = 1'b0;
      t = int'(f1[p].thread);
      vpn = vpn_of(f1[p]);
      x_live[p] = f1[p].valid && f1[p].epoch == m_epoch[t] && !squash_i[t].valid;
      if (!f1[p].valid) continue;
      if (!translates(t)) begin
        x_resp[p].hit = 1'b1;
        x_resp[p].ppn = PpnW'(vpn);
      end else if (!canonical_va(t, f1[p].window)) begin
        x_resp[p].fault = FAULT_PAGE;
      end else if (m_record_valid[t] && m_record[t].vpn == vpn
                   && m_record[t].mode == m_satp[t][63:60] && m_record[t].asid == m_satp[t][59:44])
      begin
        x_resp[p].fault = m_record[t].fault;
        x_record[p] = 1'b1;
      end else begin
        int e;
        e = shadow_find(t, vpn);
        if (e >= 0 && evictions && resp_o[p].miss) begin
          shadow[e].valid = 1'b0;
          e = -1;
        end
        if (e < 0) begin
          x_resp[p].miss = 1'b1;
        end else begin
          logic [7:0] f;
          bit bad;
          f = shadow[e].flags;
          bad = !f[PteV] || !f[PteX] || !f[PteA] || (m_priv[t] == PRIV_U && !f[PteU])
              || (m_priv[t] == PRIV_S && f[PteU]);
          if (bad) begin
            x_resp[p].fault = FAULT_PAGE;
          end else begin
            x_resp[p].hit = 1'b1;
            x_resp[p].ppn = shadow[e].ppn;
            for (int l = 0; l < shadow[e].level; l++) begin
              x_resp[p].ppn[l*9 +: 9] = vpn[l*9 +: 9];
            end
          end
        end
      end
    end
  endtask

  task automatic compare_lookups();
    for (int p = 0; p < FetchPorts; p++) begin
      check(resp_o[p] == x_resp[p],
            $sformatf("port %0d thread %0d va %h: answer %p, model %p", p, f1[p].thread,
                      {f1[p].window, 5'b0}, resp_o[p], x_resp[p]));
    end
  endtask

  function automatic int walk_count();
    int count;
    count = 0;
    for (int s = 0; s < Walks; s++) count += int'(walks[s].valid);
    return count;
  endfunction

  function automatic bit walk_stopped_now(int s);
    return walks[s].stopped || (sfence_i.valid && int'(sfence_i.thread) == walks[s].thread);
  endfunction

  function automatic bit sfence_hits(shadow_t entry);
    if (!entry.valid || entry.thread != int'(sfence_i.thread)) return 1'b0;
    if (sfence_i.addr_valid
        && !same_page(entry.vpn, sfence_i.addr[VaW-1:12], entry.leaf_level)) begin
      return 1'b0;
    end
    if (sfence_i.asid_valid && (entry.global_page || entry.asid != sfence_i.asid)) return 1'b0;
    return 1'b1;
  endfunction

  // Install a walk result, dropping any entry it covers
  // A 512 GB leaf is held as its 1 GB piece for lookups, and a fence by address still removes the
  // piece for any address of the leaf.
  task automatic shadow_install(walk_t walk, ptw_resp_t resp);
    shadow_t entry;
    int count;
    int slot;
    entry.valid = 1'b1;
    entry.thread = walk.thread;
    entry.asid = walk.satp[59:44];
    entry.global_page = resp.flags[PteG];
    entry.sv48 = walk.satp[63:60] == SatpModeSv48;
    entry.level = int'(resp.level);
    entry.leaf_level = int'(resp.level);
    entry.vpn = walk.vpn;
    entry.ppn = resp.ppn;
    entry.flags = resp.flags;
    if (resp.level == 2'd3) begin
      entry.level = 2;
      entry.ppn[26:18] = walk.vpn[26:18];
    end
    entry.vpn = leaf_base(entry.vpn, entry.level);
    for (int l = 0; l < entry.level; l++) entry.ppn[l*9 +: 9] = '0;

    count = 0;
    slot = -1;
    for (int i = 0; i < MaxShadow; i++) begin
      if (shadow[i].valid && shadow[i].thread == entry.thread && shadow[i].sv48 == entry.sv48
          && (shadow[i].global_page || entry.global_page || shadow[i].asid == entry.asid)
          && same_page(shadow[i].vpn, entry.vpn,
                       shadow[i].level > entry.level ? shadow[i].level : entry.level)) begin
        shadow[i].valid = 1'b0;
      end
      if (shadow[i].valid) count++;
      if (!shadow[i].valid && slot < 0) slot = i;
    end
    if (count >= Entries) evictions = 1'b1;
    shadow[slot] = entry;
  endtask

  task automatic model_reset();
    for (int i = 0; i < MaxShadow; i++) shadow[i].valid = 1'b0;
    for (int s = 0; s < Walks; s++) walks[s].valid = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      m_wait[t] = 1'b0;
      m_any[t] = 1'b0;
      m_walk[t] = -1;
      m_record_valid[t] = 1'b0;
    end
    m_epoch = '0;
    m_satp = '0;
    m_priv = '{default: PRIV_U};
    m_answer_valid = 1'b0;
    m_answer = '0;
    f1 = '0;
    evictions = 1'b0;
  endtask

  // Advance the model over a clock edge
  task automatic model_commit();
    int done;
    int assigned[FetchPorts];
    bit allocated[FetchPorts];
    bit stall_walk[Threads];
    int stall_port[Threads];
    bit fault_for[Threads];
    bit consume[Threads];
    bit any_before;
    walk_t done_walk;

    // Request handshake takes one of the unsent walks. A walk stopped by sfence.vma and the
    // new walk of the same page can both wait unsent, and the port holds the older one until
    // it is taken, so the oldest match is the one sent.
    if (ptw_req_valid_o && ptw_req_ready_i) begin
      int match;
      match = -1;
      for (int s = 0; s < Walks; s++) begin
        if (walks[s].valid && !walks[s].sent && walks[s].born < cycle
            && walks[s].thread == int'(ptw_req_o.thread) && walks[s].vpn == ptw_req_o.vpn
            && walks[s].satp == ptw_req_o.satp
            && (match < 0 || walks[s].born < walks[match].born)) begin
          match = s;
        end
      end
      check(match >= 0, $sformatf("walk request %p not expected", ptw_req_o));
      for (int s = 0; s < Walks; s++) begin
        if (walks[s].valid && walks[s].sent) begin
          check(walks[s].id != int'(ptw_req_o.id), "walk id reused while outstanding");
        end
      end
      if (match >= 0) begin
        walks[match].sent = 1'b1;
        walks[match].id = int'(ptw_req_o.id);
      end
    end

    // Find the walk whose answer came in the cycle before
    done = -1;
    if (m_answer_valid) begin
      for (int s = 0; s < Walks; s++) begin
        if (walks[s].valid && walks[s].sent && walks[s].id == int'(m_answer.id)) done = s;
      end
      check(done >= 0, "response to no outstanding walk");
    end
    any_before = walk_count() != 0;

    // Join or start walks for live misses
    for (int p = 0; p < FetchPorts; p++) begin
      int t;
      assigned[p] = -1;
      allocated[p] = 1'b0;
      t = int'(f1[p].thread);
      if (!(x_live[p] && x_resp[p].miss)) continue;
      for (int s = 0; s < Walks; s++) begin
        if (walks[s].valid && !walk_stopped_now(s) && walks[s].thread == t
            && walks[s].vpn == vpn_of(f1[p]) && walks[s].satp == m_satp[t]) begin
          assigned[p] = s;
        end
      end
      if (assigned[p] >= 0) begin
        walks_joined++;
        continue;
      end
      if (p == 1 && f1[0].valid && f1[0].thread == f1[1].thread && !x_resp[0].hit) continue;
      if (walk_count() < Walks) begin
        for (int s = 0; s < Walks && assigned[p] < 0; s++) begin
          if (!walks[s].valid) begin
            walks[s].valid = 1'b1;
            walks[s].sent = 1'b0;
            walks[s].stopped = 1'b0;
            walks[s].thread = t;
            walks[s].vpn = vpn_of(f1[p]);
            walks[s].satp = m_satp[t];
            walks[s].born = cycle;
            assigned[p] = s;
            allocated[p] = 1'b1;
            walks_started++;
          end
        end
      end
    end

    // Walk stalls of this cycle
    for (int t = 0; t < Threads; t++) begin
      stall_walk[t] = 1'b0;
      stall_port[t] = 0;
      fault_for[t] = 1'b0;
      consume[t] = 1'b0;
      for (int p = FetchPorts - 1; p >= 0; p--) begin
        if (stall_i[p].valid && stall_i[p].kind == STALL_WALK && int'(stall_i[p].thread) == t) begin
          stall_walk[t] = 1'b1;
          stall_port[t] = p;
        end
      end
    end
    for (int p = 0; p < FetchPorts; p++) begin
      if (x_live[p] && x_record[p]) consume[f1[p].thread] = 1'b1;
    end

    // Answer of the finishing walk
    if (done >= 0) begin
      done_walk = walks[done];
      if (!walk_stopped_now(done)) begin
        if (m_answer.fault == FAULT_NONE) begin
          if (!(sfence_i.valid && int'(sfence_i.thread) == done_walk.thread)) begin
            shadow_install(done_walk, m_answer);
          end
        end else begin
          for (int t = 0; t < Threads; t++) begin
            fault_for[t] = t == done_walk.thread
                && ((m_wait[t] && !m_any[t] && m_walk[t] == done)
                    || (stall_walk[t] && assigned[stall_port[t]] == done));
          end
        end
      end
    end

    // Thread waits
    for (int t = 0; t < Threads; t++) begin
      if (squash_i[t].valid) begin
        m_wait[t] = 1'b0;
      end else if (stall_walk[t]) begin
        int s;
        s = assigned[stall_port[t]];
        if (s >= 0) begin
          m_wait[t] = done != s;
          m_any[t] = 1'b0;
          m_walk[t] = s;
        end else begin
          m_wait[t] = !(done >= 0 || (!any_before && !allocated[0] && !allocated[1]));
          m_any[t] = 1'b1;
          m_walk[t] = -1;
          if (m_wait[t]) waits_any++;
        end
      end else if (m_wait[t] && done >= 0 && (m_any[t] || m_walk[t] == done)) begin
        m_wait[t] = 1'b0;
      end
    end

    // Fault records
    for (int t = 0; t < Threads; t++) begin
      if (squash_i[t].valid) begin
        m_record_valid[t] = 1'b0;
      end else if (fault_for[t]) begin
        m_record_valid[t] = 1'b1;
        m_record[t].vpn = done_walk.vpn;
        m_record[t].mode = done_walk.satp[63:60];
        m_record[t].asid = done_walk.satp[59:44];
        m_record[t].fault = m_answer.fault;
      end else if (consume[t]) begin
        m_record_valid[t] = 1'b0;
        faults_replayed++;
      end
    end

    // Fence entries and walks of the thread
    if (sfence_i.valid) begin
      for (int i = 0; i < MaxShadow; i++) begin
        if (sfence_hits(shadow[i])) shadow[i].valid = 1'b0;
      end
      for (int s = 0; s < Walks; s++) begin
        if (walks[s].valid && walks[s].thread == int'(sfence_i.thread)) walks[s].stopped = 1'b1;
      end
    end
    if (done >= 0) walks[done].valid = 1'b0;

    // Epochs move on squashes and stalls, as fetch selection does
    for (int t = 0; t < Threads; t++) begin
      bit bump;
      bump = squash_i[t].valid;
      for (int p = 0; p < FetchPorts; p++) begin
        if (stall_i[p].valid && int'(stall_i[p].thread) == t) bump = 1'b1;
      end
      if (bump) m_epoch[t] = m_epoch[t] + 1'b1;
    end

    // Sideband and walk answers reach the lookups a cycle later
    m_satp = satp_i;
    m_priv = priv_i;
    m_answer_valid = ptw_resp_valid_i;
    m_answer = ptw_resp_i;
  endtask

  // Outputs that follow the model state
  task automatic check_state();
    bit unsent;
    for (int t = 0; t < Threads; t++) begin
      check(walk_wait_o[t] == m_wait[t],
            $sformatf("walk wait of thread %0d is %b, model %b", t, walk_wait_o[t],
                      m_wait[t]));
    end
    unsent = 1'b0;
    for (int s = 0; s < Walks; s++) unsent |= walks[s].valid && !walks[s].sent;
    check(ptw_req_valid_o == unsent,
          $sformatf("walk request valid %b, model %b", ptw_req_valid_o, unsent));
  endtask

  // ------------------------------------------------------------------
  // Cache stand-in: stalls from the answers, as the cache raises them
  // ------------------------------------------------------------------

  bit halted[Threads];
  int halt_timer[Threads];
  int k_cache_miss;

  task automatic drive_stalls();
    stall_i = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      int t;
      t = int'(f1[p].thread);
      if (!f1[p].valid || f1[p].epoch != m_epoch[t] || squash_i[t].valid) continue;
      if (p == 1 && stall_i[0].valid && stall_i[0].thread == f1[1].thread) continue;
      stall_i[p].thread = f1[p].thread;
      stall_i[p].index = f1[p].index;
      stall_i[p].window = f1[p].window;
      if (resp_o[p].miss) begin
        stall_i[p].valid = 1'b1;
        stall_i[p].kind = f1[p].speculative ? STALL_DROP : STALL_WALK;
      end else if (resp_o[p].fault != FAULT_NONE) begin
        stall_i[p].valid = 1'b1;
        stall_i[p].kind = f1[p].speculative ? STALL_DROP : STALL_FAULT;
        if (!f1[p].speculative) halted[t] = 1'b1;
      end else if (chance(k_cache_miss)) begin
        stall_i[p].valid = 1'b1;
        stall_i[p].kind = f1[p].speculative ? STALL_DROP : STALL_MISS;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // L2 TLB stand-in
  // ------------------------------------------------------------------

  typedef struct {
    bit valid;
    int id;
    int thread;
    logic [VpnW-1:0] vpn;
    logic [SatpW-1:0] satp;
    int due;
    bit release_walk;
  } pending_t;

  pending_t pending[QueueDepth];
  bit ptw_auto;
  int k_ready;
  int k_latency;
  int requests_seen;

  task automatic ptw_reset();
    for (int i = 0; i < QueueDepth; i++) pending[i].valid = 1'b0;
  endtask

  task automatic ptw_drive();
    int choices[QueueDepth];
    int count;
    ptw_req_ready_i = ptw_auto ? chance(k_ready) : 1'b1;
    ptw_resp_valid_i = 1'b0;
    ptw_resp_i = '0;
    count = 0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (pending[i].valid && (ptw_auto ? pending[i].due <= cycle : pending[i].release_walk)) begin
        choices[count++] = i;
      end
    end
    if (count != 0 && (!ptw_auto || chance(600))) begin
      int i;
      pte_t pte;
      i = choices[$urandom_range(count - 1)];
      pte = pt_walk(pending[i].satp, pending[i].vpn);
      ptw_resp_valid_i = 1'b1;
      ptw_resp_i.id = WalkIdW'(pending[i].id);
      ptw_resp_i.fault = pte.fault;
      ptw_resp_i.ppn = pte.ppn;
      ptw_resp_i.level = pte.level;
      ptw_resp_i.flags = pte.flags;
    end
  endtask

  task automatic ptw_commit(bit handshake, ptw_req_t req, bit resp_valid, ptw_resp_t resp);
    if (resp_valid) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (pending[i].valid && pending[i].id == int'(resp.id)) pending[i].valid = 1'b0;
      end
    end
    if (handshake) begin
      requests_seen++;
      for (int i = 0; i < QueueDepth; i++) begin
        if (!pending[i].valid) begin
          pending[i].valid = 1'b1;
          pending[i].id = int'(req.id);
          pending[i].thread = int'(req.thread);
          pending[i].vpn = req.vpn;
          pending[i].satp = req.satp;
          pending[i].due = cycle + $urandom_range(k_latency, 2);
          pending[i].release_walk = 1'b0;
          break;
        end
      end
    end
  endtask

  // Let the L2 TLB answer the walk of a page
  task automatic release_page(logic [VaW-1:0] va);
    for (int i = 0; i < QueueDepth; i++) begin
      if (pending[i].valid && pending[i].vpn == va[VaW-1:12]) pending[i].release_walk = 1'b1;
    end
  endtask

  function automatic int pending_count();
    int count;
    count = 0;
    for (int i = 0; i < QueueDepth; i++) count += int'(pending[i].valid);
    return count;
  endfunction

  // ------------------------------------------------------------------
  // Cycle
  // ------------------------------------------------------------------

  ptw_req_t held_req;
  bit held_valid;

  // Check and advance the model once per cycle. Stimulus changes one time unit
  // after the rising edge, the model looks at it later in the cycle and steps
  // on the falling edge, so the model code exists once however many tests run.
  initial begin : engine
    bit handshake;
    ptw_req_t req;
    bit resp_valid;
    ptw_resp_t resp;
    forever begin
      @(posedge clk_i);
      #2;
      if (rst_ni) begin
        for (int t = 0; t < Threads; t++) epoch_i[t] = m_epoch[t];
        ptw_drive();
      end
      #1;
      if (rst_ni) begin
        model_lookup();
        compare_lookups();
        drive_stalls();
      end
      #1;
      if (rst_ni) begin
        check_state();
        if (held_valid) begin
          check(ptw_req_valid_o && ptw_req_o == held_req,
                "walk request changed before it was taken");
        end
        handshake = ptw_req_valid_o && ptw_req_ready_i;
        held_valid = ptw_req_valid_o && !ptw_req_ready_i;
        held_req = ptw_req_o;
        req = ptw_req_o;
        resp_valid = ptw_resp_valid_i;
        resp = ptw_resp_i;
      end
      @(negedge clk_i);
      if (rst_ni) begin
        model_commit();
        ptw_commit(handshake, req, resp_valid, resp);
        f1 = req_i;
      end
      cycle++;
    end
  end

  // End one cycle of stimulus
  task automatic step();
    @(posedge clk_i);
    #1;
    req_i = '0;
    squash_i = '0;
    sfence_i = '0;
  endtask

  task automatic do_reset(int cycles);
    rst_ni = 1'b0;
    req_i = '0;
    squash_i = '0;
    sfence_i = '0;
    stall_i = '0;
    ptw_req_ready_i = 1'b0;
    ptw_resp_valid_i = 1'b0;
    ptw_resp_i = '0;
    repeat (cycles) @(posedge clk_i);
    #1;
    model_reset();
    ptw_reset();
    held_valid = 1'b0;
    stall_i = '0;
    rst_ni = 1'b1;
    for (int t = 0; t < Threads; t++) begin
      halted[t] = 1'b0;
      halt_timer[t] = 0;
    end
  endtask

  // ------------------------------------------------------------------
  // Directed helpers
  // ------------------------------------------------------------------

  function automatic logic [VaW-1:0] directed_va(int region, int middle, int low, int offset = 0);
    logic [VaW-1:0] va;
    va = '0;
    va[37:32] = DirectedRegion;
    va[31:30] = 2'(region);
    va[29:21] = 9'(middle);
    va[20:12] = 9'(low);
    va[11:5] = 7'(offset);
    return va;
  endfunction

  function automatic logic [7:0] pte_flags(bit x, bit u, bit a, bit g = 1'b0, bit v = 1'b1);
    logic [7:0] flags;
    flags = '0;
    flags[PteV] = v;
    flags[PteR] = 1'b1;
    flags[PteX] = x;
    flags[PteU] = u;
    flags[PteA] = a;
    flags[PteG] = g;
    return flags;
  endfunction

  // Map a leaf in every table, or only in the table of one ASID
  task automatic map_page(logic [VaW-1:0] va, int level, logic [PpnW-1:0] ppn, logic [7:0] flags,
                          fault_e fault = FAULT_NONE, int asid = -1);
    for (int i = 0; i < MaxOverrides; i++) begin
      if (!overrides[i].valid) begin
        logic [SatpW-1:0] satp;
        satp = make_satp(SatpModeSv48, asid);
        overrides[i].valid = 1'b1;
        overrides[i].any_root = asid < 0;
        overrides[i].root = asid < 0 ? '0 : satp[43:0];
        overrides[i].level = 2'(level);
        overrides[i].vpn = leaf_base(va[VaW-1:12], level);
        overrides[i].pte.fault = fault;
        overrides[i].pte.level = 2'(level);
        overrides[i].pte.ppn = ppn;
        overrides[i].pte.flags = flags;
        return;
      end
    end
    $fatal(1, "too many directed pages");
  endtask

  task automatic unmap_page(logic [VaW-1:0] va);
    for (int i = 0; i < MaxOverrides; i++) begin
      if (overrides[i].valid
          && leaf_base(va[VaW-1:12], int'(overrides[i].level)) == overrides[i].vpn) begin
        overrides[i].valid = 1'b0;
      end
    end
  endtask

  task automatic fetch(int port, int t, logic [VaW-1:0] va, bit speculative = 1'b0,
                       bit stale = 1'b0);
    req_i[port] = '0;
    req_i[port].valid = 1'b1;
    req_i[port].thread = TidW'(t);
    req_i[port].index = FtqIdxW'($urandom());
    req_i[port].epoch = m_epoch[t] - EpochW'(stale);
    req_i[port].window = va[VaW-1:5];
    req_i[port].speculative = speculative;
  endtask

  // Step until the thread's walks are answered
  task automatic finish_walks(logic [VaW-1:0] va);
    for (int i = 0; i < 20; i++) begin
      release_page(va);
      step();
    end
  endtask

  // Fetch a window and check the answer one cycle later
  task automatic lookup_expect(int t, logic [VaW-1:0] va, string what, bit hit,
                               logic [PpnW-1:0] ppn = '0, fault_e fault = FAULT_NONE,
                               bit miss = 1'b0);
    fetch(0, t, va);
    step();
    #1;
    check(resp_o[0].hit == hit && (!hit || resp_o[0].ppn == ppn)
          && resp_o[0].fault == fault && resp_o[0].miss == miss,
          $sformatf("%s: answer %p", what, resp_o[0]));
    step();
  endtask

  task automatic quiet(int cycles = 3);
    req_i = '0;
    repeat (cycles) step();
  endtask

  task automatic setup_threads();
    for (int t = 0; t < Threads; t++) begin
      priv_i[t] = PRIV_S;
      satp_i[t] = make_satp(SatpModeSv48, 1);
    end
  endtask

  // ------------------------------------------------------------------
  // Directed tests
  // ------------------------------------------------------------------

  task automatic test_first_cycle();
    $display("itlb: access in the first cycle after reset and pass-through");
    setup_threads();
    satp_i[0] = make_satp(SatpModeBare, 0);
    priv_i[1] = PRIV_M;
    do_reset(3);
    fetch(0, 0, 48'h1234_5678_9AC0);
    fetch(1, 1, 48'h8765_4321_0FE0);
    step();
    #1;
    check(resp_o[0].hit && resp_o[0].ppn == 44'h1_2345_6789,
          "bare mode passes the address through");
    check(resp_o[1].hit && resp_o[1].ppn == 44'h8_7654_3210,
          "M-mode passes the address through under Sv48");
    step();
    check(!ptw_req_valid_o && walk_wait_o == '0, "pass-through starts no walk");
    setup_threads();
    quiet();
  endtask

  task automatic test_page_sizes();
    logic [VaW-1:0] va;
    $display("itlb: 4 KB, 2 MB, 1 GB and 512 GB pages");
    setup_threads();
    map_page(directed_va(0, 1, 16), 0, 44'hABC_DE12_3400, pte_flags(1, 0, 1));
    map_page(directed_va(0, 2, 0), 1, 44'h123_4560_0000, pte_flags(1, 0, 1));
    map_page(directed_va(1, 0, 0), 2, 44'h777_0000_0000, pte_flags(1, 0, 1));

    va = directed_va(0, 1, 16, 3);
    lookup_expect(0, va, "4 KB page misses first", 1'b0, '0, FAULT_NONE, 1'b1);
    check(walk_wait_o[0], "thread waits for its walk");
    finish_walks(va);
    check(!walk_wait_o[0], "walk wakes the thread");
    lookup_expect(0, va, "4 KB page hits", 1'b1, 44'hABC_DE12_3400);

    va = directed_va(0, 2, 77, 9);
    lookup_expect(0, va, "2 MB page misses first", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(va);
    lookup_expect(0, va, "2 MB page hits", 1'b1, 44'h123_4560_0000 | 44'd77);
    lookup_expect(0, directed_va(0, 2, 300), "other 4 KB of the 2 MB page hits", 1'b1,
                  44'h123_4560_0000 | 44'd300);

    va = directed_va(1, 100, 200);
    lookup_expect(0, va, "1 GB page misses first", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(va);
    lookup_expect(0, directed_va(1, 5, 6), "1 GB page hits elsewhere", 1'b1,
                  44'h777_0000_0000 | {9'd5, 9'd6});

    // 512 GB leaf installed as the 1 GB page around the access
    va = {GiantRegion, 9'h033, 9'h044, 9'h055, 12'h040};
    map_page(va, 3, 44'hF00_0000_0000, pte_flags(1, 0, 1));
    lookup_expect(2, va, "512 GB leaf misses first", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(va);
    lookup_expect(2, {GiantRegion, 9'h033, 9'h100, 9'h1FF, 12'h000},
                  "512 GB leaf covers its 1 GB piece", 1'b1,
                  44'hF00_0000_0000 | {9'h033, 9'h100, 9'h1FF});
    va = {GiantRegion, 9'h034, 9'h044, 9'h055, 12'h040};
    lookup_expect(2, va, "next 1 GB of the 512 GB leaf needs its own walk", 1'b0, '0,
                  FAULT_NONE, 1'b1);
    finish_walks(va);
    quiet();
  endtask

  task automatic test_permissions();
    logic [VaW-1:0] exec_off;
    logic [VaW-1:0] user_page;
    logic [VaW-1:0] super_page;
    logic [VaW-1:0] unaccessed;
    logic [VaW-1:0] not_valid;
    $display("itlb: permissions per privilege");
    setup_threads();
    exec_off = directed_va(2, 1, 1);
    user_page = directed_va(2, 1, 2);
    super_page = directed_va(2, 1, 3);
    unaccessed = directed_va(2, 1, 4);
    not_valid = directed_va(2, 1, 5);
    map_page(exec_off, 0, 44'h11, pte_flags(0, 0, 1));
    map_page(user_page, 0, 44'h22, pte_flags(1, 1, 1));
    map_page(super_page, 0, 44'h33, pte_flags(1, 0, 1));
    map_page(unaccessed, 0, 44'h44, pte_flags(1, 0, 0));
    map_page(not_valid, 0, 44'h55, pte_flags(1, 0, 1, 0, 0));
    foreach (overrides[i]) begin
      logic [VaW-1:0] va;
      va = {overrides[i].vpn, 12'h0};
      if (overrides[i].valid && va[31:30] == 2'd2) begin
        lookup_expect(1, va, "permission page misses first", 1'b0, '0, FAULT_NONE, 1'b1);
        finish_walks(va);
      end
    end
    lookup_expect(1, exec_off, "X clear faults", 1'b0, '0, FAULT_PAGE);
    lookup_expect(1, user_page, "S-mode on a U page faults", 1'b0, '0, FAULT_PAGE);
    lookup_expect(1, super_page, "S-mode on an S page hits", 1'b1, 44'h33);
    lookup_expect(1, unaccessed, "A clear faults", 1'b0, '0, FAULT_PAGE);
    lookup_expect(1, not_valid, "V clear faults", 1'b0, '0, FAULT_PAGE);
    squash_i[1].valid = 1'b1;
    step();
    priv_i[1] = PRIV_U;
    lookup_expect(1, user_page, "U-mode on a U page hits", 1'b1, 44'h22);
    lookup_expect(1, super_page, "U-mode on an S page faults", 1'b0, '0, FAULT_PAGE);
    priv_i[1] = PRIV_M;
    lookup_expect(1, exec_off, "M-mode does not translate", 1'b1, exec_off[VaW-1:12]);
    setup_threads();
    quiet();
  endtask

  task automatic test_canonical();
    logic [VaW-1:0] va;
    int start;
    $display("itlb: Sv39 sign extension");
    setup_threads();
    start = requests_seen;
    satp_i[3] = make_satp(SatpModeSv39, 4);
    va = 48'h0100_0000_1000;
    lookup_expect(3, va, "Sv39 address not sign-extended from bit 38 faults", 1'b0, '0,
                  FAULT_PAGE);
    check(!ptw_req_valid_o && requests_seen == start, "no walk for a non-canonical address");
    satp_i[3] = make_satp(SatpModeSv48, 4);
    lookup_expect(3, va, "the same address under Sv48 misses", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(va);
    satp_i[3] = make_satp(SatpModeSv39, 4);
    va = 48'hFFC0_0000_2000;
    fetch(0, 3, va);
    step();
    #1;
    check(resp_o[0].fault == FAULT_NONE, "upper half of Sv39 is canonical");
    step();
    finish_walks(va);
    setup_threads();
    quiet();
  endtask

  task automatic test_joins();
    logic [VaW-1:0] page;
    logic [VaW-1:0] other;
    int start;
    $display("itlb: walk join rules");
    setup_threads();
    page = directed_va(3, 7, 7);
    other = directed_va(3, 7, 8);
    map_page(page, 0, 44'h7007, pte_flags(1, 0, 1));
    map_page(other, 0, 44'h7008, pte_flags(1, 0, 1));

    // A speculative miss starts a walk that a later miss of the thread joins
    start = requests_seen;
    fetch(0, 0, page, 1'b1);
    step();
    step();
    fetch(0, 0, page + 48'h40);
    step();
    step();
    check(walk_wait_o[0] && requests_seen == start + 1, "thread joins its own walk");

    // Another thread never joins
    fetch(0, 1, page);
    step();
    step();
    step();
    check(walk_wait_o[1] && requests_seen == start + 2, "other thread walks on its own");

    // A new ASID never joins
    satp_i[0] = make_satp(SatpModeSv48, 9);
    fetch(0, 0, page + 48'h80);
    step();
    step();
    check(requests_seen == start + 2, "third miss waits for a walk slot");
    finish_walks(page);
    quiet();
    fetch(0, 0, page + 48'h80);
    step();
    step();
    step();
    check(requests_seen == start + 3, "a miss under another ASID walks again");
    finish_walks(page);
    satp_i[0] = make_satp(SatpModeSv48, 1);
    lookup_expect(0, page, "first ASID kept its entry", 1'b1, 44'h7007);
    satp_i[0] = make_satp(SatpModeSv48, 9);
    lookup_expect(0, page, "second ASID has its own entry", 1'b1, 44'h7007);

    // Both ports of one cycle on one page start one walk
    start = requests_seen;
    fetch(0, 2, other);
    fetch(1, 2, other + 48'h20);
    step();
    step();
    step();
    check(requests_seen == start + 1, "two ports of one thread share one walk");
    finish_walks(other);
    setup_threads();
    quiet();
  endtask

  task automatic test_two_walks();
    logic [VaW-1:0] va[3];
    int start;
    $display("itlb: two walks outstanding and a third miss");
    setup_threads();
    for (int i = 0; i < 3; i++) begin
      va[i] = directed_va(3, 20 + i, 1);
      map_page(va[i], 0, 44'h900 + 44'(i), pte_flags(1, 0, 1));
    end
    start = requests_seen;
    fetch(0, 0, va[0]);
    fetch(1, 1, va[1]);
    step();
    fetch(0, 2, va[2]);
    step();
    step();
    step();
    check(requests_seen == start + 2 && walk_wait_o == 4'b0111,
          "two walks out, third thread waits for any walk");
    release_page(va[1]);
    step();
    step();
    check(walk_wait_o == 4'b0001, "second walk answers first and wakes two threads");
    fetch(0, 2, va[2]);
    step();
    step();
    step();
    check(requests_seen == start + 3, "woken thread starts its own walk");
    finish_walks(va[0]);
    finish_walks(va[2]);
    quiet();
  endtask

  task automatic test_walk_fault();
    logic [VaW-1:0] va;
    $display("itlb: walk fault and its replay");
    setup_threads();
    va = directed_va(3, 30, 1);
    map_page(va, 0, '0, '0, FAULT_ACCESS);
    lookup_expect(2, va, "faulting page misses first", 1'b0, '0, FAULT_NONE, 1'b1);
    check(walk_wait_o[2], "thread waits on the faulting walk");
    finish_walks(va);
    check(!walk_wait_o[2], "walk fault wakes the thread");
    lookup_expect(2, va, "replay gets the access fault", 1'b0, '0, FAULT_ACCESS);
    lookup_expect(2, va, "fault record is used once", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(va);
    squash_i[2].valid = 1'b1;
    step();
    lookup_expect(2, va, "a squash drops a fault record", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(va);
    lookup_expect(2, va + 48'h20, "replay after a new walk fault", 1'b0, '0, FAULT_ACCESS);
    quiet();
  endtask

  task automatic test_sfence();
    logic [VaW-1:0] local_a;
    logic [VaW-1:0] local_b;
    logic [VaW-1:0] shared;
    logic [VaW-1:0] late;
    logic [VaW-1:0] last;
    logic [VaW-1:0] other_thread;
    $display("itlb: sfence.vma variants with a walk outstanding");
    setup_threads();
    local_a = directed_va(3, 40, 1);
    local_b = directed_va(3, 40, 2);
    shared = directed_va(3, 40, 3);
    late = directed_va(3, 40, 4);
    other_thread = directed_va(3, 40, 5);
    last = directed_va(3, 40, 6);
    map_page(last, 0, 44'hA6, pte_flags(1, 0, 1));
    map_page(local_a, 0, 44'hA1, pte_flags(1, 0, 1));
    map_page(local_b, 0, 44'hA2, pte_flags(1, 0, 1));
    map_page(shared, 0, 44'hA3, pte_flags(1, 0, 1, 1));
    map_page(late, 0, 44'hA4, pte_flags(1, 0, 1));
    map_page(other_thread, 0, 44'hA5, pte_flags(1, 0, 1));

    // Fill entries under ASID 1 and 2, and one of another thread
    satp_i[3] = make_satp(SatpModeSv48, 1);
    lookup_expect(3, local_a, "fill ASID 1 page", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(local_a);
    lookup_expect(3, shared, "fill global page", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(shared);
    satp_i[3] = make_satp(SatpModeSv48, 2);
    lookup_expect(3, local_b, "fill ASID 2 page", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(local_b);
    lookup_expect(3, shared, "global page hits under ASID 2", 1'b1, 44'hA3);
    lookup_expect(0, other_thread, "fill thread 0 page", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(other_thread);

    // Fence ASID 1 while a walk of the thread is out
    satp_i[3] = make_satp(SatpModeSv48, 1);
    lookup_expect(3, late, "walk left outstanding", 1'b0, '0, FAULT_NONE, 1'b1);
    squash_i[3].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd3;
    sfence_i.asid_valid = 1'b1;
    sfence_i.asid = 16'd1;
    step();
    check(!walk_wait_o[3], "squash ends the wait");
    finish_walks(late);
    lookup_expect(3, late, "fenced walk installed nothing", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(late);
    lookup_expect(3, local_a, "ASID fence removed the ASID 1 page", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(local_a);
    lookup_expect(3, shared, "global page survives an ASID fence", 1'b1, 44'hA3);
    satp_i[3] = make_satp(SatpModeSv48, 2);
    lookup_expect(3, local_b, "ASID 2 page survives", 1'b1, 44'hA2);

    // Fence by address removes the global page too
    squash_i[3].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd3;
    sfence_i.addr_valid = 1'b1;
    sfence_i.addr = shared + 48'h7C0;
    step();
    lookup_expect(3, shared, "address fence removes a global page", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(shared);
    lookup_expect(3, local_b, "address fence keeps other pages", 1'b1, 44'hA2);

    // Fence by address and ASID keeps global pages
    squash_i[3].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd3;
    sfence_i.addr_valid = 1'b1;
    sfence_i.addr = shared;
    sfence_i.asid_valid = 1'b1;
    sfence_i.asid = 16'd2;
    step();
    lookup_expect(3, shared, "address and ASID fence keeps a global page", 1'b1, 44'hA3);
    squash_i[3].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd3;
    sfence_i.addr_valid = 1'b1;
    sfence_i.addr = local_b;
    sfence_i.asid_valid = 1'b1;
    sfence_i.asid = 16'd2;
    step();
    lookup_expect(3, local_b, "address and ASID fence removes its page", 1'b0, '0, FAULT_NONE,
                  1'b1);
    finish_walks(local_b);

    // Fence everything of the thread, with the walk answering in the fence cycle
    lookup_expect(3, last, "walk answering in the fence cycle", 1'b0, '0, FAULT_NONE, 1'b1);
    for (int i = 0; i < 6; i++) step();
    release_page(last);
    squash_i[3].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd3;
    step();
    check(pending_count() == 0, "walk answered in the fence cycle");
    lookup_expect(3, last, "walk answering with the fence installed nothing", 1'b0, '0,
                  FAULT_NONE, 1'b1);
    finish_walks(last);
    lookup_expect(3, shared, "full fence removes global pages", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(shared);
    lookup_expect(0, other_thread, "other threads keep their entries", 1'b1, 44'hA5);
    setup_threads();
    quiet();
  endtask

  // Fence a 1 GB piece of a 512 GB leaf by one address and expect it gone or kept
  task automatic giant_fence_case(int t, logic [VaW-1:0] piece, logic [PpnW-1:0] ppn,
                                  logic [VaW-1:0] addr, bit by_asid, int asid, bit removes,
                                  string what);
    int start;
    lookup_expect(t, piece, {what, ": piece held before the fence"}, 1'b1, ppn);
    squash_i[t].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = TidW'(t);
    sfence_i.addr_valid = 1'b1;
    sfence_i.addr = addr;
    sfence_i.asid_valid = by_asid;
    sfence_i.asid = 16'(asid);
    step();
    start = requests_seen;
    if (removes) begin
      lookup_expect(t, piece, {what, ": piece removed"}, 1'b0, '0, FAULT_NONE, 1'b1);
      quiet(2);
      check(requests_seen == start + 1, {what, ": a walk follows the fence"});
      finish_walks(piece);
      lookup_expect(t, piece, {what, ": piece walked again"}, 1'b1, ppn);
    end else begin
      lookup_expect(t, piece, {what, ": piece kept"}, 1'b1, ppn);
      quiet(2);
      check(requests_seen == start, {what, ": no walk after the fence"});
    end
  endtask

  task automatic test_giant_fence();
    int thread;
    logic [VaW-1:0] piece;
    logic [VaW-1:0] first;
    logic [VaW-1:0] last;
    logic [VaW-1:0] addrs[5];
    string names[5];
    bit in_leaf[5];
    logic [PpnW-1:0] leaf_ppn;
    logic [PpnW-1:0] piece_ppn;
    $display("itlb: sfence.vma by address on a 512 GB leaf");
    setup_threads();
    thread = 2;
    first = {FenceRegion, 39'h0};
    last = {FenceRegion, {39{1'b1}}};
    piece = {FenceRegion, 9'h033, 9'h044, 9'h055, 12'h040};
    leaf_ppn = 44'hE00_0000_0000;
    piece_ppn = leaf_ppn | {9'h033, 9'h044, 9'h055};

    // Name the fence addresses, in and around the leaf
    addrs[0] = {FenceRegion, 9'h1C0, 9'h002, 9'h003, 12'h7F8};
    names[0] = "another 1 GB of the leaf";
    addrs[1] = first;
    names[1] = "first address of the leaf";
    addrs[2] = last;
    names[2] = "last address of the leaf";
    addrs[3] = first - 1'b1;
    names[3] = "address below the leaf";
    addrs[4] = last + 1'b1;
    names[4] = "address above the leaf";
    for (int i = 0; i < 5; i++) in_leaf[i] = i < 3;

    for (int global_page = 0; global_page < 2; global_page++) begin
      string kind;
      kind = global_page ? "global" : "local";

      // Map the leaf and fill the piece in use
      map_page(piece, 3, leaf_ppn, pte_flags(1, 0, 1, global_page[0]));
      lookup_expect(thread, piece, "512 GB piece misses first", 1'b0, '0, FAULT_NONE, 1'b1);
      finish_walks(piece);

      // Fence by address alone, then by address and the entry's ASID, then another ASID
      for (int i = 0; i < 5; i++) begin
        giant_fence_case(thread, piece, piece_ppn, addrs[i], 1'b0, 0, in_leaf[i],
                         $sformatf("%s page, address fence, %s", kind, names[i]));
      end
      for (int i = 0; i < 5; i++) begin
        giant_fence_case(thread, piece, piece_ppn, addrs[i], 1'b1, 1,
                         in_leaf[i] && global_page == 0,
                         $sformatf("%s page, address and ASID fence, %s", kind, names[i]));
      end
      for (int i = 0; i < 5; i++) begin
        giant_fence_case(thread, piece, piece_ppn, addrs[i], 1'b1, 5, 1'b0,
                         $sformatf("%s page, address and other ASID fence, %s", kind, names[i]));
      end

      // Drop the piece before the leaf changes
      squash_i[thread].valid = 1'b1;
      sfence_i.valid = 1'b1;
      sfence_i.thread = TidW'(thread);
      step();
      unmap_page(piece);
    end

    // Fence two pieces of one leaf at once
    map_page(piece, 3, leaf_ppn, pte_flags(1, 0, 1));
    lookup_expect(thread, piece, "first piece misses", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(piece);
    lookup_expect(thread, addrs[0], "second piece misses", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(addrs[0]);
    lookup_expect(thread, addrs[0], "second piece hits", 1'b1,
                  leaf_ppn | {9'h1C0, 9'h002, 9'h003});
    giant_fence_case(thread, piece, piece_ppn, last, 1'b0, 0, 1'b1,
                     "two pieces, address fence in neither");
    lookup_expect(thread, addrs[0], "the same fence removed the second piece", 1'b0, '0, FAULT_NONE,
                  1'b1);
    finish_walks(addrs[0]);
    unmap_page(piece);
    setup_threads();
    quiet();
  endtask

  // Note the cycles of the last walk answer and the last fence
  int edges = 0;
  int answer_edge;
  int fence_edge;

  always @(posedge clk_i) edges++;

  always @(negedge clk_i) begin
    if (ptw_resp_valid_i) answer_edge = edges;
    if (sfence_i.valid) fence_edge = edges;
  end

  // Translate an address through a leaf of the given level
  function automatic logic [PpnW-1:0] leaf_ppn(logic [PpnW-1:0] ppn, logic [VaW-1:0] va, int level);
    logic [PpnW-1:0] result;
    result = ppn;
    for (int l = 0; l < level; l++) result[l*9 +: 9] = va[12 + l*9 +: 9];
    return result;
  endfunction

  // Answer a walk of the thread near a fence by address and expect nothing of it to survive
  // The answer arrives offset cycles after the cycle in which the fence is on sfence_i: -1, 0, 1,
  // or 3 after a miss of the new path on the walked page, which must start a walk of its own.
  task automatic fence_race_case(int t, logic [VaW-1:0] walked, logic [VaW-1:0] held,
                                 bit has_held, logic [VaW-1:0] fence_addr, int level,
                                 logic [PpnW-1:0] old_ppn, logic [PpnW-1:0] new_ppn, int offset,
                                 string what);
    int start;

    // Map the leaf, fill the held page and start the walk
    map_page(walked, level, old_ppn, pte_flags(1, 0, 1));
    if (has_held) begin
      lookup_expect(t, held, {what, ": held page misses"}, 1'b0, '0, FAULT_NONE, 1'b1);
      finish_walks(held);
      lookup_expect(t, held, {what, ": held page hits"}, 1'b1, leaf_ppn(old_ppn, held, level));
    end
    lookup_expect(t, walked, {what, ": walked page misses"}, 1'b0, '0, FAULT_NONE, 1'b1);
    quiet(2);
    check(pending_count() == 1, {what, ": walk outstanding before the fence"});

    // Answer the walk around the fence
    if (offset < 0) begin
      release_page(walked);
      step();
    end
    squash_i[t].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = TidW'(t);
    sfence_i.addr_valid = 1'b1;
    sfence_i.addr = fence_addr;
    if (offset == 0) release_page(walked);
    step();
    if (offset == 1) begin
      release_page(walked);
      step();
    end
    start = requests_seen;
    if (offset == 3) begin
      lookup_expect(t, walked, {what, ": miss after the fence"}, 1'b0, '0, FAULT_NONE, 1'b1);
      release_page(walked);
      step();
      quiet(2);
      check(requests_seen == start + 1, {what, ": the miss walks again and does not join"});
    end
    check(pending_count() == int'(offset == 3), {what, ": walk from before the fence answered"});
    check(answer_edge - fence_edge == offset,
          $sformatf("%s: answer %0d cycles after the fence", what, answer_edge - fence_edge));

    // Move the leaf so that a translation from before the fence cannot pass for a new one
    unmap_page(walked);
    map_page(walked, level, new_ppn, pte_flags(1, 0, 1));
    quiet(2);

    // Expect misses, then the moved leaf
    lookup_expect(t, walked, {what, ": walk from before the fence installed nothing"}, 1'b0, '0,
                  FAULT_NONE, 1'b1);
    finish_walks(walked);
    lookup_expect(t, walked, {what, ": walked page translates through the moved leaf"}, 1'b1,
                  leaf_ppn(new_ppn, walked, level));
    if (has_held) begin
      lookup_expect(t, held, {what, ": fence removed the held page"}, 1'b0, '0, FAULT_NONE, 1'b1);
      finish_walks(held);
      lookup_expect(t, held, {what, ": held page translates through the moved leaf"}, 1'b1,
                    leaf_ppn(new_ppn, held, level));
    end

    // Drop the thread's entries before the next case
    squash_i[t].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = TidW'(t);
    step();
    unmap_page(walked);
    quiet();
  endtask

  task automatic test_fence_race();
    logic [VaW-1:0] piece;
    logic [VaW-1:0] other_piece;
    logic [VaW-1:0] page;
    int offsets[4];
    string names[4];
    $display("itlb: walk answers around a fence by address");
    setup_threads();
    offsets = '{-1, 0, 1, 3};
    names = '{"answer in the cycle before the fence", "answer in the fence cycle",
              "answer in the cycle after the fence", "answer after a miss of the new path"};
    piece = {RaceRegion, 9'h033, 9'h044, 9'h055, 12'h040};
    other_piece = {RaceRegion, 9'h1C0, 9'h002, 9'h003, 12'h7C0};
    for (int i = 0; i < 4; i++) begin
      // Walk one 1 GB piece of a 512 GB leaf and fence by an address of another piece
      fence_race_case(1, other_piece, piece, 1'b1, piece + 48'h3_5000, 3,
                      44'hC00_0000_0000 + (44'(i) << 36), 44'hD00_0000_0000 + (44'(i) << 36),
                      offsets[i], $sformatf("512 GB piece, %s", names[i]));

      // Walk a 4 KB page and fence by an address inside it
      page = directed_va(3, 45, 1 + i, 9);
      fence_race_case(1, page, '0, 1'b0, page + 48'h7C, 0, 44'h4_5000 + 44'(i),
                      44'h5_5000 + 44'(i), offsets[i], $sformatf("4 KB page, %s", names[i]));
    end
    setup_threads();
    quiet();
  endtask

  // Fetch a window and expect exactly one entry to hit with the given translation
  task automatic single_hit_expect(int t, logic [VaW-1:0] va, string what, logic [PpnW-1:0] ppn);
    fetch(0, t, va);
    step();
    #1;
    check(resp_o[0].hit && resp_o[0].ppn == ppn, $sformatf("%s: answer %p", what, resp_o[0]));
    check($countones(u_dut.hit_vec[0]) == 1,
          $sformatf("%s: %0d entries hit", what, $countones(u_dut.hit_vec[0])));
    step();
  endtask

  // Fill a page under one ASID of the thread
  task automatic fill_under(int t, int asid, logic [VaW-1:0] va, logic [PpnW-1:0] ppn,
                            string what);
    satp_i[t] = make_satp(SatpModeSv48, asid);
    lookup_expect(t, va, {what, " misses"}, 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(va);
    single_hit_expect(t, va, {what, " hits"}, ppn);
  endtask

  task automatic test_global_overlap();
    logic [VaW-1:0] page;
    logic [VaW-1:0] near;
    logic [PpnW-1:0] global_ppn;
    logic [PpnW-1:0] local_ppn;
    $display("itlb: a global and a non-global entry of one page in one thread");
    setup_threads();

    // The two ASIDs map the page to different frames, so a double hit shows in the PPN as well.

    // Replace a non-global 4 KB page by a global 2 MB page of another ASID
    page = directed_va(0, 62, 5, 3);
    local_ppn = 44'h0C05;
    global_ppn = 44'h6_0000_0000;
    map_page(page, 0, local_ppn, pte_flags(1, 0, 1), FAULT_NONE, 1);
    map_page(page, 1, global_ppn, pte_flags(1, 0, 1, 1), FAULT_NONE, 2);
    fill_under(1, 1, page, local_ppn, "non-global 4 KB page under ASID 1");
    fill_under(1, 2, page, leaf_ppn(global_ppn, page, 1), "global 2 MB page under ASID 2");
    satp_i[1] = make_satp(SatpModeSv48, 1);
    single_hit_expect(1, page, "only the global 2 MB page hits under ASID 1",
                      leaf_ppn(global_ppn, page, 1));
    unmap_page(page);
    squash_i[1].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd1;
    step();

    // Replace a global 4 KB page by a non-global 2 MB page of another ASID
    page = directed_va(0, 63, 7, 1);
    near = directed_va(0, 63, 8, 1);
    local_ppn = 44'h7_0000_0000;
    global_ppn = 44'h0D07;
    map_page(page, 0, global_ppn, pte_flags(1, 0, 1, 1), FAULT_NONE, 2);
    map_page(page, 1, local_ppn, pte_flags(1, 0, 1), FAULT_NONE, 1);
    fill_under(1, 2, page, global_ppn, "global 4 KB page under ASID 2");
    satp_i[1] = make_satp(SatpModeSv48, 1);
    single_hit_expect(1, page, "the global 4 KB page hits under ASID 1", global_ppn);
    fill_under(1, 1, near, leaf_ppn(local_ppn, near, 1), "non-global 2 MB page under ASID 1");
    single_hit_expect(1, page, "only the non-global 2 MB page hits under ASID 1",
                      leaf_ppn(local_ppn, page, 1));
    satp_i[1] = make_satp(SatpModeSv48, 2);
    lookup_expect(1, page, "the replaced global page misses under ASID 2", 1'b0, '0, FAULT_NONE,
                  1'b1);
    finish_walks(page);
    unmap_page(page);
    squash_i[1].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd1;
    step();

    // Replace a non-global 4 KB page by a global piece of a 512 GB leaf of another ASID
    page = {OverlapRegion, 9'h021, 9'h042, 9'h063, 12'h080};
    local_ppn = 44'h0E09;
    global_ppn = 44'hA00_0000_0000;
    map_page(page, 0, local_ppn, pte_flags(1, 0, 1), FAULT_NONE, 1);
    map_page(page, 3, global_ppn, pte_flags(1, 0, 1, 1), FAULT_NONE, 2);
    fill_under(1, 1, page, local_ppn, "non-global 4 KB page under ASID 1");
    fill_under(1, 2, page, leaf_ppn(global_ppn, page, 3), "global 512 GB piece under ASID 2");
    satp_i[1] = make_satp(SatpModeSv48, 1);
    single_hit_expect(1, page, "only the global 512 GB piece hits under ASID 1",
                      leaf_ppn(global_ppn, page, 3));
    unmap_page(page);
    squash_i[1].valid = 1'b1;
    sfence_i.valid = 1'b1;
    sfence_i.thread = 2'd1;
    step();
    setup_threads();
    quiet();
  endtask

  task automatic test_overlap();
    logic [VaW-1:0] small_a;
    logic [VaW-1:0] small_b;
    logic [VaW-1:0] small_c;
    logic [VaW-1:0] page;
    $display("itlb: a new entry replaces every entry it covers");
    setup_threads();
    small_a = directed_va(0, 60, 1);
    small_b = directed_va(0, 60, 2);
    small_c = directed_va(0, 60, 3);
    map_page(small_a, 0, 44'h111_0000_00C1, pte_flags(1, 0, 1));
    map_page(small_b, 0, 44'h222_0000_00C2, pte_flags(1, 0, 1));
    lookup_expect(0, small_a, "first small page misses", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(small_a);
    lookup_expect(0, small_b, "second small page misses", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(small_b);
    lookup_expect(0, small_a, "first small page hits", 1'b1, 44'h111_0000_00C1);

    // Remap the region as one 2 MB page without a fence
    unmap_page(small_a);
    unmap_page(small_b);
    map_page(small_c, 1, 44'h5_0000_0000, pte_flags(1, 0, 1));
    lookup_expect(0, small_c, "2 MB page misses", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(small_c);
    lookup_expect(0, small_a, "2 MB page replaced the first small page", 1'b1,
                  44'h5_0000_0000 | 44'd1);
    lookup_expect(0, small_b, "2 MB page replaced the second small page", 1'b1,
                  44'h5_0000_0000 | 44'd2);
    unmap_page(small_c);

    // A global page replaces the entries of every ASID
    page = directed_va(0, 61, 1);
    map_page(page, 0, 44'hD1, pte_flags(1, 0, 1));
    for (int asid = 1; asid <= 2; asid++) begin
      satp_i[1] = make_satp(SatpModeSv48, asid);
      lookup_expect(1, page, "non-global page misses", 1'b0, '0, FAULT_NONE, 1'b1);
      finish_walks(page);
    end
    unmap_page(page);
    map_page(page, 0, 44'hD2, pte_flags(1, 0, 1, 1));
    satp_i[1] = make_satp(SatpModeSv48, 3);
    lookup_expect(1, page, "global page misses under a third ASID", 1'b0, '0, FAULT_NONE, 1'b1);
    finish_walks(page);
    satp_i[1] = make_satp(SatpModeSv48, 1);
    lookup_expect(1, page, "global page replaced the ASID 1 entry", 1'b1, 44'hD2);
    satp_i[1] = make_satp(SatpModeSv48, 2);
    lookup_expect(1, page, "global page replaced the ASID 2 entry", 1'b1, 44'hD2);
    unmap_page(page);
    setup_threads();
    quiet();
  endtask

  task automatic test_squash_and_stale();
    logic [VaW-1:0] va;
    int start;
    $display("itlb: squash during a wait and stale lookups");
    setup_threads();
    va = directed_va(3, 50, 1);
    map_page(va, 0, 44'hB1, pte_flags(1, 0, 1));
    start = requests_seen;
    fetch(0, 1, va, 1'b0, 1'b1);
    step();
    step();
    step();
    check(requests_seen == start && !walk_wait_o[1], "stale lookup starts no walk");
    lookup_expect(1, va, "live lookup misses", 1'b0, '0, FAULT_NONE, 1'b1);
    squash_i[1].valid = 1'b1;
    step();
    check(!walk_wait_o[1], "squash ends the wait");
    finish_walks(va);
    lookup_expect(1, va, "walk still installs after the squash", 1'b1, 44'hB1);
    quiet();
  endtask

  // ------------------------------------------------------------------
  // Random traffic
  // ------------------------------------------------------------------

  logic [VaW-1:0] pool[Threads][MaxPool];
  int pool_size;
  int asids[Threads][2];
  int k_issue;
  int k_squash;
  int k_fence;
  int k_switch;
  int k_mode;

  function automatic logic [VaW-1:0] random_va(bit sv39_safe);
    logic [VaW-1:0] va;
    va = VaW'({$urandom(), $urandom()});
    va[11:0] = '0;
    if (sv39_safe) begin
      va[VaW-1:38] = va[VaW-1] ? '1 : '0;
    end else if (chance(300)) begin
      va[VaW-1:39] = GiantRegion;
    end
    if (directed_page(va[VaW-1:12])) va[30] = ~va[30];
    return va;
  endfunction

  task automatic make_pools(int size, bit wide);
    pool_size = size;
    for (int t = 0; t < Threads; t++) begin
      for (int i = 0; i < size; i++) pool[t][i] = random_va(!wide || chance(700));
      asids[t][0] = $urandom_range(7) + 1;
      asids[t][1] = chance(300) ? asids[(t + 1) % Threads][0] : $urandom_range(200, 100);
    end
  endtask

  task automatic random_drive();
    for (int t = 0; t < Threads; t++) begin
      if (halted[t]) begin
        halt_timer[t]++;
        if (halt_timer[t] > 3 && chance(300)) begin
          squash_i[t].valid = 1'b1;
          halted[t] = 1'b0;
          halt_timer[t] = 0;
        end
      end else if (chance(k_squash)) begin
        squash_i[t].valid = 1'b1;
        if (chance(k_fence) && !sfence_i.valid) begin
          int pick;
          pick = $urandom_range(3);
          sfence_i.valid = 1'b1;
          sfence_i.thread = TidW'(t);
          sfence_i.addr_valid = pick[0];
          sfence_i.addr = pool[t][$urandom_range(pool_size - 1)] + VaW'($urandom_range(4095));
          if (sfence_i.addr[VaW-1:39] == GiantRegion && chance(500)) begin
            sfence_i.addr[38:0] = 39'({$urandom(), $urandom()});
          end
          sfence_i.asid_valid = pick[1];
          sfence_i.asid = 16'(asids[t][$urandom_range(1)]);
        end
        if (chance(k_switch)) begin
          logic [3:0] mode;
          mode = satp_i[t][63:60];
          if (chance(k_mode)) mode = chance(500) ? SatpModeSv39 : SatpModeSv48;
          satp_i[t] = make_satp(mode, asids[t][$urandom_range(1)]);
        end
        if (chance(100)) begin
          int pick;
          pick = $urandom_range(9);
          priv_i[t] = pick == 0 ? PRIV_M : pick < 4 ? PRIV_U : PRIV_S;
        end
      end
    end

    for (int p = 0; p < FetchPorts; p++) begin
      int t;
      if (!chance(k_issue)) continue;
      if (p == 1 && req_i[0].valid && chance(500)) begin
        t = int'(req_i[0].thread);
        fetch(1, t, {req_i[0].window, 5'b0} + 48'h20, chance(150));
        req_i[1].epoch = req_i[0].epoch;
        continue;
      end
      t = $urandom_range(Threads - 1);
      if (m_wait[t] || halted[t]) continue;
      fetch(p, t, pool[t][$urandom_range(pool_size - 1)] + VaW'($urandom_range(63) * 32),
            chance(100), chance(40));
    end
  endtask

  task automatic random_phase(string name, int cycles, int size, bit wide, int reset_at = -1);
    int start_failed;
    int start_walks;
    int start_joins;
    int start_any;
    int start_faults;
    bit reset_done;
    start_failed = failed;
    reset_done = 1'b0;
    start_walks = walks_started;
    start_joins = walks_joined;
    start_any = waits_any;
    start_faults = faults_replayed;
    make_pools(size, wide);
    for (int t = 0; t < Threads; t++) begin
      satp_i[t] = make_satp(wide && chance(500) ? SatpModeSv39 : SatpModeSv48, asids[t][0]);
      priv_i[t] = chance(300) ? PRIV_U : PRIV_S;
    end
    do_reset(2);
    for (int c = 0; c < cycles; c++) begin
      if (reset_at >= 0 && c >= reset_at && !reset_done && pending_count() != 0) begin
        reset_done = 1'b1;
        $display("itlb:   reset in mid-traffic at cycle %0d with %0d walks out", c,
                 pending_count());
        do_reset(2);
      end
      random_drive();
      step();
    end
    ptw_auto = 1'b1;
    $write("itlb: %s: %0d cycles, %0d walks, %0d joins,", name, cycles,
           walks_started - start_walks, walks_joined - start_joins);
    $display(" %0d waits for any walk, %0d fault replays, %s, %0d new failures",
             waits_any - start_any, faults_replayed - start_faults,
             evictions ? "entries replaced" : "no replacement", failed - start_failed);
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  initial begin
    int seed;
    report_limit = MaxReport;
    cycle = 0;
    walks_started = 0;
    walks_joined = 0;
    waits_any = 0;
    faults_replayed = 0;
    requests_seen = 0;
    held_valid = 1'b0;
    k_cache_miss = 0;
    for (int i = 0; i < MaxOverrides; i++) overrides[i].valid = 1'b0;
    seed = 32'h17b2_9c4d;
    void'($urandom(seed));
    rst_ni = 1'b0;
    req_i = '0;
    squash_i = '0;
    sfence_i = '0;
    stall_i = '0;
    ptw_auto = 1'b0;
    k_ready = 1000;
    k_latency = 8;
    $display("itlb: starting");

    test_first_cycle();
    test_page_sizes();
    test_permissions();
    test_canonical();
    test_joins();
    test_two_walks();
    test_walk_fault();
    test_sfence();
    test_giant_fence();
    test_overlap();
    test_fence_race();
    test_global_overlap();
    test_squash_and_stale();

    ptw_auto = 1'b1;
    k_cache_miss = 50;
    k_issue = 700;
    k_squash = 15;
    k_fence = 300;
    k_switch = 200;
    k_mode = 0;
    k_ready = 600;
    k_latency = 12;
    random_phase("small working set", 8000, 5, 1'b0);
    k_issue = 900;
    k_latency = 30;
    k_ready = 300;
    random_phase("slow walker", 6000, 5, 1'b0);
    k_squash = 40;
    k_fence = 500;
    k_latency = 6;
    k_ready = 800;
    random_phase("fences and squashes", 6000, 5, 1'b0, 3100);
    k_squash = 15;
    k_fence = 200;
    k_mode = 400;
    random_phase("capacity and modes", 10000, MaxPool, 1'b1, 6000);

    finish_test("itlb unit test");
  end

  // Give up on a hang
  initial begin
    #50ms;
    $fatal(1, "itlb unit test timed out");
  end

endmodule
