// Instruction TLB

module mnu_itlb
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type req_t = fetch_req_t,
  parameter type resp_t = itlb_resp_t,
  parameter type stall_t = fetch_stall_t,
  parameter type walk_req_t = ptw_req_t,
  parameter type walk_resp_t = ptw_resp_t
) (
  input  logic                               clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                               rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Lookups from F0, answered in F1
  // verilator lint_off UNUSEDSIGNAL
  // Only the page number of a window and its thread and epoch matter here.
  input  req_t [FetchPorts-1:0]              req_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Threads-1:0][EpochW-1:0]     epoch_i,
  input  priv_e [Threads-1:0]                priv_i,
  input  logic [Threads-1:0][SatpW-1:0]      satp_i,
  output resp_t [FetchPorts-1:0]             resp_o,

  // Waits and kills
  // verilator lint_off UNUSEDSIGNAL
  // A stall is matched by port, thread and kind; a squash only by its valid bit.
  input  stall_t [FetchPorts-1:0]            stall_i,
  input  squash_t [Threads-1:0]              squash_i,
  input  sfence_t                            sfence_i,
  // verilator lint_on UNUSEDSIGNAL

  // L2 TLB port
  output logic                               ptw_req_valid_o,
  input  logic                               ptw_req_ready_i,
  output walk_req_t                          ptw_req_o,
  input  logic                               ptw_resp_valid_i,
  input  walk_resp_t                         ptw_resp_i,

  output logic [Threads-1:0]                 walk_wait_o
);

  localparam int unsigned Entries = Cfg.itlb_entries;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned Walks = Cfg.walks;
  localparam int unsigned ModeW = 4;
  localparam int unsigned SatpModeLsb = 60;
  localparam int unsigned SatpAsidLsb = 44;
  localparam int unsigned LevelBits = 9;
  localparam int unsigned Sv39Top = 38;
  localparam logic [1:0] Level2m = 2'd1;
  localparam logic [1:0] Level1g = 2'd2;
  localparam logic [1:0] Level512g = 2'd3;

  typedef struct packed {
    logic [TidW-1:0] thread;
    logic [AsidW-1:0] asid;
    logic global_page;
    logic sv48;
    logic [1:0] level;
    logic [VpnW-1:0] vpn;
    logic [PpnW-1:0] ppn;
    logic v;
    logic x;
    logic u;
    logic a;
  } entry_t;

  typedef struct packed {
    logic [TidW-1:0] thread;
    logic [VpnW-1:0] vpn;
    logic [SatpW-1:0] satp;
  } walk_t;

  typedef struct packed {
    logic [VpnW-1:0] vpn;
    logic [ModeW-1:0] mode;
    logic [AsidW-1:0] asid;
    fault_e fault;
  } record_t;

  // Compare page numbers at a page's level
  function automatic logic vpn_match(logic [VpnW-1:0] a, logic [VpnW-1:0] b, logic [1:0] level);
    logic [VpnW-1:0] mask;
    mask = '1;
    if (level >= Level2m) begin
      mask[LevelBits-1:0] = '0;
    end
    if (level >= Level1g) begin
      mask[2*LevelBits-1:LevelBits] = '0;
    end
    if (level >= Level512g) begin
      mask[3*LevelBits-1:2*LevelBits] = '0;
    end
    return ((a ^ b) & mask) == '0;
  endfunction

  // Level that lookups and installs see
  // An entry of a 512 GB leaf maps only the 1 GB piece around its walked address, while a fence by
  // address still compares it at the leaf's own level.
  function automatic logic [1:0] piece_level(logic [1:0] level);
    return level == Level512g ? Level1g : level;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Each helper reads one field of satp.
  function automatic logic [ModeW-1:0] satp_mode(logic [SatpW-1:0] satp);
    return satp[SatpW-1:SatpModeLsb];
  endfunction

  function automatic logic [AsidW-1:0] satp_asid(logic [SatpW-1:0] satp);
    return satp[SatpModeLsb-1:SatpAsidLsb];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Entry array
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] valid_d;
  entry_t [Entries-1:0] entry_q;
  logic [EntryW-1:0] replace_q;

  // F1 requests and the sideband they are translated under
  req_t [FetchPorts-1:0] req_q;
  logic [Threads-1:0][SatpW-1:0] satp_q;
  priv_e [Threads-1:0] priv_q;

  // Walk answer, taken in the cycle after it arrives
  logic answer_valid_q;
  walk_resp_t answer_q;

  // Walk slots
  logic [Walks-1:0] walk_valid_q;
  logic [Walks-1:0] walk_sent_q;
  logic [Walks-1:0] walk_stop_q;
  walk_t [Walks-1:0] walk_q;
  logic hold_q;
  logic [WalkIdW-1:0] hold_id_q;

  // Thread waits and fault records
  logic [Threads-1:0] wait_q;
  logic [Threads-1:0] wait_any_q;
  logic [Threads-1:0][WalkIdW-1:0] wait_id_q;
  logic [Threads-1:0] record_valid_q;
  record_t [Threads-1:0] record_q;

  // ------------------------------------------------------------------
  // F1 lookup
  // ------------------------------------------------------------------

  logic [FetchPorts-1:0][TidW-1:0] thread;
  logic [FetchPorts-1:0][VpnW-1:0] vpn;
  logic [FetchPorts-1:0][SatpW-1:0] satp;
  logic [FetchPorts-1:0] live;
  logic [FetchPorts-1:0] translate;
  logic [FetchPorts-1:0] canonical;
  logic [FetchPorts-1:0][Entries-1:0] hit_vec;
  logic [FetchPorts-1:0] hit;
  entry_t [FetchPorts-1:0] hit_entry;
  logic [FetchPorts-1:0] perm_fault;
  logic [FetchPorts-1:0] record_hit;
  logic [FetchPorts-1:0] miss;

  for (genvar p = 0; p < FetchPorts; p++) begin : g_lookup
    logic [ModeW-1:0] mode;
    logic [AsidW-1:0] asid;
    priv_e priv;

    assign thread[p] = req_q[p].thread;
    assign vpn[p] = req_q[p].window[VaW-1:12];
    assign satp[p] = satp_q[thread[p]];
    assign mode = satp_mode(satp[p]);
    assign asid = satp_asid(satp[p]);
    assign priv = priv_q[thread[p]];
    assign live[p] = req_q[p].valid && req_q[p].epoch == epoch_i[thread[p]]
        && !squash_i[thread[p]].valid;
    assign translate[p] = (mode == SatpModeSv39 || mode == SatpModeSv48) && priv != PRIV_M;
    assign canonical[p] = mode != SatpModeSv39 || req_q[p].window[VaW-1:Sv39Top] == '0
        || req_q[p].window[VaW-1:Sv39Top] == '1;

    // Match every entry
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      assign hit_vec[p][e] = valid_q[e] && entry_q[e].thread == thread[p]
          && entry_q[e].sv48 == (mode == SatpModeSv48)
          && (entry_q[e].global_page || entry_q[e].asid == asid)
          && vpn_match(
          entry_q[e].vpn, vpn[p], piece_level(entry_q[e].level)
      );
    end
    assign hit[p] = |hit_vec[p];

    // Read the hit entry
    always_comb begin
      hit_entry[p] = '0;
      for (int e = 0; e < Entries; e++) begin
        if (hit_vec[p][e]) begin
          hit_entry[p] |= entry_q[e];
        end
      end
    end

    // Check permissions for execution
    assign perm_fault[p] = !hit_entry[p].v || !hit_entry[p].x || !hit_entry[p].a
        || (priv == PRIV_U && !hit_entry[p].u) || (priv == PRIV_S && hit_entry[p].u);

    assign record_hit[p] = record_valid_q[thread[p]] && record_q[thread[p]].vpn == vpn[p]
        && record_q[thread[p]].mode == mode && record_q[thread[p]].asid == asid;

    // Answer the lookup
    always_comb begin
      resp_o[p] = '0;
      miss[p] = 1'b0;
      if (req_q[p].valid) begin
        if (!translate[p]) begin
          resp_o[p].hit = 1'b1;
          resp_o[p].ppn = PpnW'(vpn[p]);
        end else if (!canonical[p]) begin
          resp_o[p].fault = FAULT_PAGE;
        end else if (record_hit[p]) begin
          resp_o[p].fault = record_q[thread[p]].fault;
        end else if (hit[p] && perm_fault[p]) begin
          resp_o[p].fault = FAULT_PAGE;
        end else if (hit[p]) begin
          resp_o[p].hit = 1'b1;
          resp_o[p].ppn = hit_entry[p].ppn;
          if (hit_entry[p].level >= Level2m) begin
            resp_o[p].ppn[LevelBits-1:0] = vpn[p][LevelBits-1:0];
          end
          if (hit_entry[p].level >= Level1g) begin
            resp_o[p].ppn[2*LevelBits-1:LevelBits] = vpn[p][2*LevelBits-1:LevelBits];
          end
        end else begin
          resp_o[p].miss = 1'b1;
          miss[p] = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Walk slots
  // ------------------------------------------------------------------

  logic done;
  logic [WalkIdW-1:0] done_id;
  logic done_fault;
  logic [Walks-1:0] stop_now;
  logic install;
  logic deliver_fault;
  logic [FetchPorts-1:0] want_walk;
  logic [FetchPorts-1:0] may_alloc;
  logic [FetchPorts-1:0] assign_valid;
  logic [FetchPorts-1:0][WalkIdW-1:0] assign_id;
  logic [FetchPorts-1:0] alloc;
  logic [Walks-1:0] walk_free;
  walk_t [FetchPorts-1:0] walk_tag;

  assign done = answer_valid_q;
  assign done_id = answer_q.id;
  assign done_fault = answer_q.fault != FAULT_NONE;

  // Stop walks of a fenced thread, including one answering now
  always_comb begin
    for (int s = 0; s < Walks; s++) begin
      stop_now[s] = walk_stop_q[s] || (sfence_i.valid && sfence_i.thread == walk_q[s].thread);
    end
  end

  assign install = done && !stop_now[done_id] && !done_fault;
  assign deliver_fault = done && !stop_now[done_id] && done_fault;

  // Join or start walks for live misses
  // Port 1 starts no walk when port 0 of its thread missed or faulted, because
  // the cache kills that younger window anyway. The two ports of one cycle
  // therefore never start two walks for one page.
  always_comb begin
    walk_free = ~walk_valid_q;
    for (int p = 0; p < FetchPorts; p++) begin
      walk_tag[p].thread = thread[p];
      walk_tag[p].vpn = vpn[p];
      walk_tag[p].satp = satp[p];
      want_walk[p] = live[p] && miss[p];
      may_alloc[p] = want_walk[p];
      if (p > 0 && req_q[0].valid && thread[0] == thread[p] && !resp_o[0].hit) begin
        may_alloc[p] = 1'b0;
      end
      assign_valid[p] = 1'b0;
      assign_id[p] = '0;
      alloc[p] = 1'b0;

      for (int s = 0; s < Walks; s++) begin
        if (want_walk[p] && walk_valid_q[s] && !stop_now[s] && walk_q[s] == walk_tag[p]) begin
          assign_valid[p] = 1'b1;
          assign_id[p] = WalkIdW'(s);
        end
      end
      if (may_alloc[p] && !assign_valid[p]) begin
        for (int s = Walks - 1; s >= 0; s--) begin
          if (walk_free[s]) begin
            assign_valid[p] = 1'b1;
            assign_id[p] = WalkIdW'(s);
            alloc[p] = 1'b1;
          end
        end
        if (alloc[p]) begin
          walk_free[assign_id[p]] = 1'b0;
        end
      end
    end
  end

  // Present an unsent walk and hold it until taken
  logic [Walks-1:0] unsent;
  logic [WalkIdW-1:0] send_id;
  logic sent;

  always_comb begin
    unsent = walk_valid_q & ~walk_sent_q;
    send_id = '0;
    for (int s = Walks - 1; s >= 0; s--) begin
      if (unsent[s]) begin
        send_id = WalkIdW'(s);
      end
    end
    if (hold_q) begin
      send_id = hold_id_q;
    end
  end

  assign ptw_req_valid_o = |unsent;
  assign sent = ptw_req_valid_o && ptw_req_ready_i;

  always_comb begin
    ptw_req_o = '0;
    ptw_req_o.id = send_id;
    ptw_req_o.thread = walk_q[send_id].thread;
    ptw_req_o.vpn = walk_q[send_id].vpn;
    ptw_req_o.satp = walk_q[send_id].satp;
  end

  // ------------------------------------------------------------------
  // Thread waits and fault records
  // ------------------------------------------------------------------

  logic [Threads-1:0] walk_stall;
  logic [Threads-1:0] stall_assigned;
  logic [Threads-1:0][WalkIdW-1:0] stall_id;
  logic [Threads-1:0] stall_woken;
  logic [Threads-1:0] woken;
  logic [Threads-1:0] fault_for;
  logic [Threads-1:0] consume;
  logic [FetchPorts-1:0] port_on_done;
  logic [Threads-1:0] fault_done;
  logic [Threads-1:0] fault_stalled;

  // Match each port's walk against the answer before any stall picks a port
  // The stall arrives late from the cache, so it only selects among these and the record's
  // write enable waits for no compare of walk ids.
  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      port_on_done[p] = assign_valid[p] && assign_id[p] == done_id;
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      // Take the oldest walk stall of the thread
      walk_stall[t] = 1'b0;
      stall_assigned[t] = 1'b0;
      stall_id[t] = '0;
      fault_stalled[t] = 1'b0;
      for (int p = FetchPorts - 1; p >= 0; p--) begin
        if (stall_i[p].valid && stall_i[p].kind == STALL_WALK && stall_i[p].thread == TidW'(t))
        begin
          walk_stall[t] = 1'b1;
          stall_assigned[t] = assign_valid[p];
          stall_id[t] = assign_id[p];
          fault_stalled[t] = port_on_done[p];
        end
      end

      // A walk answering in the stall cycle wakes its waiter at once. A stall
      // with no walk of its own waits for any walk, if one is left to answer.
      if (stall_assigned[t]) begin
        stall_woken[t] = done && stall_id[t] == done_id;
      end else begin
        stall_woken[t] = done || (walk_valid_q == '0 && alloc == '0);
      end
      woken[t] = wait_q[t] && done && (wait_any_q[t] || wait_id_q[t] == done_id);
      fault_done[t] = deliver_fault && walk_q[done_id].thread == TidW'(t);
      fault_for[t] = fault_done[t]
          && ((wait_q[t] && !wait_any_q[t] && wait_id_q[t] == done_id)
              || fault_stalled[t]);

      consume[t] = 1'b0;
      for (int p = 0; p < FetchPorts; p++) begin
        if (live[p] && translate[p] && canonical[p] && record_hit[p] && thread[p] == TidW'(t)) begin
          consume[t] = 1'b1;
        end
      end
    end
  end

  assign walk_wait_o = wait_q;

  // ------------------------------------------------------------------
  // Install and fence
  // ------------------------------------------------------------------

  entry_t fill;
  logic [Entries-1:0] overlap;
  logic [Entries-1:0] fenced;
  logic [EntryW-1:0] victim;
  logic victim_free;
  logic victim_overlap;

  // Build the new entry
  always_comb begin
    fill = '0;
    fill.thread = walk_q[done_id].thread;
    fill.asid = satp_asid(walk_q[done_id].satp);
    fill.global_page = answer_q.flags[PteG];
    fill.sv48 = satp_mode(walk_q[done_id].satp) == SatpModeSv48;
    fill.vpn = walk_q[done_id].vpn;
    fill.ppn = answer_q.ppn;
    fill.level = answer_q.level;
    if (answer_q.level == Level512g) begin
      fill.ppn[3*LevelBits-1:2*LevelBits] = walk_q[done_id].vpn[3*LevelBits-1:2*LevelBits];
    end
    fill.v = answer_q.flags[PteV];
    fill.x = answer_q.flags[PteX];
    fill.u = answer_q.flags[PteU];
    fill.a = answer_q.flags[PteA];
  end

  // Find entries the new one covers or the fence removes
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic [1:0] entry_piece;
      logic [1:0] fill_piece;
      entry_piece = piece_level(entry_q[e].level);
      fill_piece = piece_level(fill.level);
      overlap[e] = valid_q[e] && entry_q[e].thread == fill.thread && entry_q[e].sv48 == fill.sv48
          && (entry_q[e].global_page || fill.global_page || entry_q[e].asid == fill.asid)
          && vpn_match(entry_q[e].vpn, fill.vpn,
                       entry_piece > fill_piece ? entry_piece : fill_piece);
      fenced[e] = sfence_i.valid && valid_q[e] && entry_q[e].thread == sfence_i.thread
          && (!sfence_i.addr_valid
              || vpn_match(entry_q[e].vpn, sfence_i.addr[VaW-1:12], entry_q[e].level))
          && (!sfence_i.asid_valid
              || (!entry_q[e].global_page && entry_q[e].asid == sfence_i.asid));
    end
  end

  // Replace a covered entry, else a free one, else the round-robin one
  always_comb begin
    victim = replace_q;
    victim_free = 1'b0;
    victim_overlap = 1'b0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        victim = EntryW'(e);
        victim_free = 1'b1;
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (overlap[e]) begin
        victim = EntryW'(e);
        victim_overlap = 1'b1;
      end
    end
  end

  always_comb begin
    valid_d = valid_q & ~fenced;
    if (install) begin
      valid_d = valid_d & ~overlap;
      valid_d[victim] = 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Flops
  // ------------------------------------------------------------------

  // Entry payload is storage and is only read under its valid bit
  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_q[victim] <= fill;
    end
  end

  // Register lookups, sideband and walk answers
  // The sideband and the L2 TLB answer arrive late in the cycle from outside
  // the block, so both are registered before any lookup or install uses them.
  // A satp or privilege change always comes with a redirect, which leaves a
  // cycle before the first lookup of the new path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      replace_q <= '0;
      req_q <= '0;
      satp_q <= '0;
      priv_q <= '{default: PRIV_U};
      answer_valid_q <= 1'b0;
      answer_q <= '0;
    end else begin
      valid_q <= valid_d;
      if (install && !victim_free && !victim_overlap) begin
        replace_q <= replace_q == EntryW'(Entries - 1) ? '0 : replace_q + 1'b1;
      end
      req_q <= req_i;
      satp_q <= satp_i;
      priv_q <= priv_i;
      answer_valid_q <= ptw_resp_valid_i;
      if (ptw_resp_valid_i) begin
        answer_q <= ptw_resp_i;
      end
    end
  end

  // Update walk slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= '0;
      walk_sent_q <= '0;
      walk_stop_q <= '0;
      walk_q <= '0;
      hold_q <= 1'b0;
      hold_id_q <= '0;
    end else begin
      for (int s = 0; s < Walks; s++) begin
        walk_stop_q[s] <= stop_now[s];
        if (done && done_id == WalkIdW'(s)) begin
          walk_valid_q[s] <= 1'b0;
          walk_sent_q[s] <= 1'b0;
          walk_stop_q[s] <= 1'b0;
        end
      end
      if (sent) begin
        walk_sent_q[send_id] <= 1'b1;
      end
      for (int p = 0; p < FetchPorts; p++) begin
        if (alloc[p]) begin
          walk_valid_q[assign_id[p]] <= 1'b1;
          walk_sent_q[assign_id[p]] <= 1'b0;
          walk_stop_q[assign_id[p]] <= 1'b0;
          walk_q[assign_id[p]] <= walk_tag[p];
        end
      end
      hold_q <= ptw_req_valid_o && !ptw_req_ready_i;
      hold_id_q <= send_id;
    end
  end

  // Update waits and fault records
  // A squash drops the thread's wait and fault record, whatever else happens.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      wait_any_q <= '0;
      wait_id_q <= '0;
      record_valid_q <= '0;
      record_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        if (squash_i[t].valid) begin
          wait_q[t] <= 1'b0;
        end else if (walk_stall[t]) begin
          wait_q[t] <= !stall_woken[t];
          wait_any_q[t] <= !stall_assigned[t];
          wait_id_q[t] <= stall_id[t];
        end else if (woken[t]) begin
          wait_q[t] <= 1'b0;
        end

        if (squash_i[t].valid) begin
          record_valid_q[t] <= 1'b0;
        end else if (fault_for[t]) begin
          record_valid_q[t] <= 1'b1;
          record_q[t].vpn <= walk_q[done_id].vpn;
          record_q[t].mode <= satp_mode(walk_q[done_id].satp);
          record_q[t].asid <= satp_asid(walk_q[done_id].satp);
          record_q[t].fault <= answer_q.fault;
        end else if (consume[t]) begin
          record_valid_q[t] <= 1'b0;
        end
      end
    end
  end

  // Check the build against the package widths
  if (Cfg.threads != Threads || Cfg.fetch_ports != FetchPorts || Walks != (1 << WalkIdW))
  begin : g_cfg_check
    $error("mnu_itlb: Cfg does not match the package widths");
  end
  if (Entries != MnuDefaultCfg.itlb_entries) begin : g_entries_check
    $error("mnu_itlb: Cfg.itlb_entries must equal the default");
  end

`ifndef SYNTHESIS
  // PTW request holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_req_valid_o && !ptw_req_ready_i |=> ptw_req_valid_o && $stable(
      ptw_req_o
  ))
  else $error("walk request changed before it was taken");

  // At most two walks, each answered once
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      walk_valid_q
  ) <= Walks && $countones(
      walk_sent_q
  ) <= Walks)
  else $error("too many walks");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_resp_valid_i |-> walk_valid_q[ptw_resp_i.id] && walk_sent_q[ptw_resp_i.id])
  else $error("walk response for id %0d that is not outstanding", ptw_resp_i.id);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_sent_q == (walk_sent_q & walk_valid_q))
  else $error("sent flag on a free walk slot");

  // Live walks never duplicate each other
  for (genvar s = 0; s < Walks; s++) begin : g_assert_walk
    for (genvar r = s + 1; r < Walks; r++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          walk_valid_q[s] && walk_valid_q[r] && !walk_stop_q[s] && !walk_stop_q[r]
          |-> walk_q[s] != walk_q[r])
      else $error("walks %0d and %0d for one page", s, r);
    end
  end

  for (genvar p = 0; p < FetchPorts; p++) begin : g_assert_port
    // Never two entries for one address
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_q[p].valid |-> $onehot0(hit_vec[p]))
    else $error("port %0d hits two entries", p);

    // Exactly one answer per lookup
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_q[p].valid |-> $onehot(
        {resp_o[p].hit, resp_o[p].miss, resp_o[p].fault != FAULT_NONE}
    ))
    else $error("port %0d answer is not exactly one of hit, miss and fault", p);

    // A walk stall comes from a live miss
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stall_i[p].valid && stall_i[p].kind == STALL_WALK |-> live[p] && resp_o[p].miss)
    else $error("walk stall on port %0d without a live miss", p);
  end

  // A waiting thread waits on a live walk or on any walk
  for (genvar t = 0; t < Threads; t++) begin : g_assert_thread
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_q[t] && !wait_any_q[t] |-> walk_valid_q[wait_id_q[t]])
    else $error("thread %0d waits on a free walk slot", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_q[t] && wait_any_q[t] |-> walk_valid_q != '0)
    else $error("thread %0d waits with no walk outstanding", t);
  end
`endif

endmodule
