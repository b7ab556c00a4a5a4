// Deliver unit testbench

module tb_deliver;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int SkidDepth = MnuDefaultCfg.skid_depth;
  localparam int MaxReports = 30;
  localparam int SourceDepth = 24;

  // Holds and pauses of refused threads, and the port bounds that follow from them
  localparam int HoldOffers = 8;
  localparam int TopLevel = 21;
  localparam int RecentGaps = 3;
  localparam int PauseRatio = 7;
  localparam int WaitBound = 4 * HoldOffers;
  localparam int SlowMargin = 64;
  localparam logic [WaitW-1:0] AgedWait = '1;

  // Marker bytes read by the stand-in predecode
  localparam logic [7:0] MarkRedirect = 8'ha5;
  localparam logic [7:0] MarkTransfer = 8'h7e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  align_group_t [Threads-1:0] group;
  logic [Threads-1:0][TakeW-1:0] take;
  align_group_t [FetchPorts-1:0] pd_group;
  be_slot_t [Threads-1:0][Lanes-1:0] pd_slot;
  logic [Threads-1:0][TakeW-1:0] pd_take;
  squash_t [Threads-1:0] squash;
  logic [Threads-1:0] be_ready;
  logic [Threads-1:0][WaitW-1:0] wait_count;
  logic [3:0] aging_limit;
  logic [Threads-1:0] wait_aged;
  be_slot_t [Lanes-1:0] be_slot;
  logic [Threads-1:0][HeldW-1:0] held;

  // Classify waits as thread control registers them
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      wait_aged[t] = wait_count[t] >= WaitW'(aging_limit);
    end
  end

  mnu_deliver u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .group_i      (group),
    .take_o       (take),
    .pd_slot_i    (pd_slot),
    .pd_take_i    (pd_take),
    .squash_i     (squash),
    .wait_aged_i  (wait_aged),
    .be_ready_i   (be_ready),
    .be_slot_o    (be_slot),
    .held_o       (held)
  );

  // Show which group each predecode port takes
  // The ports are internal to the unit, so the choice is read from the design.
  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      pd_group[p] = u_dut.fed[p] ? group[u_dut.pick_thread[p]] : '0;
    end
  end

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  // ---------------------------------------------------------------------------
  // Checking and random numbers
  // ---------------------------------------------------------------------------
  int cycle;
  longint unsigned rng_state;
  longint unsigned draw_state;

  function automatic int unsigned rnd();
    return 32'(xorshift64(rng_state));
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // Draw from a stream of its own, which the design's behaviour does not move
  function automatic int draw_range(int low, int high);
    return low + int'(32'(xorshift64(draw_state)) % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Source of aligner groups
  // ---------------------------------------------------------------------------
  align_inst_t source_q[Threads][$];
  int serial[Threads];
  int generation[Threads];
  bit halted[Threads];
  int unknown_left[Threads];
  int avail_mode;
  bit [Threads-1:0] active;
  int supply[Threads];
  int redirect_percent;
  int transfer_percent;
  int fault_permille;
  int unknown_percent;
  bit raised[Threads];
  int raise_from[Threads];
  squash_t squash_next[Threads];

  function automatic align_inst_t make_inst(int t);
    align_inst_t inst;
    inst = '0;
    inst.valid = 1'b1;
    inst.pc = {8'(generation[t]), 4'(t), 4'h0, 32'(serial[t] * 4)};
    inst.raw[15:0] = 16'(serial[t]);
    inst.raw[1:0] = chance(50) ? 2'b11 : 2'b01;
    inst.raw[23:16] = chance(transfer_percent) ? MarkTransfer : 8'h00;
    inst.raw[31:24] = chance(redirect_percent) ? MarkRedirect : 8'h00;
    inst.index = FtqIdxW'(serial[t] / 5);
    inst.offset = LenW'(serial[t] % 5);
    inst.entry_last = (serial[t] % 5) == 4;
    inst.pred_end_type = end_type_e'(rnd() % 7);
    inst.pred_target = {16'(t), 32'(rnd())};
    if (unknown_left[t] == 0 && chance(unknown_percent)) begin
      unknown_left[t] = rnd_range(1, 12);
    end
    if (unknown_left[t] != 0) begin
      inst.length_known = 1'b0;
      unknown_left[t]--;
    end else begin
      inst.length_known = 1'b1;
    end
    if ((rnd() % 1000) < fault_permille) begin
      inst.fault = chance(50) ? FAULT_PAGE : FAULT_ACCESS;
      inst.fault_upper = chance(50);
    end
    serial[t]++;
    return inst;
  endfunction

  function automatic void refill(int t);
    while (!halted[t] && !raised[t] && source_q[t].size() < SourceDepth) begin
      align_inst_t inst;
      inst = make_inst(t);
      source_q[t].push_back(inst);
      if (inst.fault != FAULT_NONE) halted[t] = 1'b1;
    end
  endfunction

  function automatic void new_stream(int t);
    source_q[t].delete();
    restart_stream(t);
  endfunction

  // Go on at a new target after what the thread keeps
  function automatic void restart_stream(int t);
    raised[t] = 1'b0;
    generation[t]++;
    serial[t] = 0;
    halted[t] = 1'b0;
    unknown_left[t] = 0;
    refill(t);
  endfunction

  // Show what the aligner would have ready
  // A held entry gets its length a few cycles later, as after an aligner re-cut.
  function automatic void drive_groups();
    for (int t = 0; t < Threads; t++) begin
      int count;
      if (source_q[t].size() != 0 && !source_q[t][0].length_known && chance(30)) begin
        for (int k = 0; k < source_q[t].size(); k++) source_q[t][k].length_known = 1'b1;
      end
      group[t] = '0;
      group[t].thread = TidW'(t);
      case (avail_mode)
        0: count = Lanes;
        1: count = chance(25) ? 0 : rnd_range(1, Lanes);
        default: count = chance(70) ? 0 : rnd_range(1, 3);
      endcase
      if (!active[t]) count = 0;
      if (supply[t] >= 0 && count > supply[t]) count = supply[t];
      if (count > source_q[t].size()) count = source_q[t].size();
      // The aligner offers nothing in a back-end squash cycle
      if (squash[t].valid && squash[t].backend) count = 0;
      for (int k = 0; k < count; k++) begin
        group[t].inst[k] = source_q[t][k];
      end
      group[t].valid = count != 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stand-in predecode
  // ---------------------------------------------------------------------------
  function automatic void predecode(align_group_t g, output be_slot_t [Lanes-1:0] slots,
                                    output logic [TakeW-1:0] count);
    slots = '0;
    count = '0;
    if (!g.valid) return;
    for (int k = 0; k < Lanes; k++) begin
      align_inst_t inst;
      inst = g.inst[k];
      if (!inst.valid) break;
      // Hold a transfer while the entry length is unknown
      if (!inst.length_known && inst.fault == FAULT_NONE && inst.raw[23:16] == MarkTransfer) break;
      slots[k].valid = 1'b1;
      slots[k].instr = inst.raw;
      slots[k].compressed = inst.raw[1:0] != 2'b11;
      slots[k].pc = inst.pc;
      slots[k].thread = g.thread;
      slots[k].ftq_index = inst.index;
      slots[k].pred_taken = inst.entry_last && inst.length_known;
      slots[k].fault = inst.fault;
      slots[k].fault_upper = inst.fault_upper;
      count++;
      if (inst.fault != FAULT_NONE) break;
      if (inst.length_known && inst.raw[31:24] == MarkRedirect) break;
    end
  endfunction

  // Raise a predecode redirect as F3 does, at the first known redirect the aligner holds
  // The aligner keeps the instructions up to it and drops the rest, so the source is cut there
  // until the squash.
  function automatic void raise_redirect(int t);
    for (int k = 0; k < source_q[t].size(); k++) begin
      if (source_q[t][k].fault != FAULT_NONE) return;
      if (source_q[t][k].length_known && source_q[t][k].raw[31:24] == MarkRedirect) begin
        while (source_q[t].size() > k + 1) void'(source_q[t].pop_back());
        raised[t] = 1'b1;
        squash_next[t] = '0;
        squash_next[t].valid = 1'b1;
        squash_next[t].index = source_q[t][k].index;
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected slots waiting for the back end
  // ---------------------------------------------------------------------------
  be_slot_t pending[Threads][$];
  int transferred[Threads];
  int transferred_total;
  int busy_cycles;
  int full_cycles;
  int max_per_cycle;
  int lane_wait[Threads];
  int max_lane_wait;
  int aged_checks;
  int restart_checks;
  int pd_squashes;
  int be_squashes;
  int unknown_holds;
  int squash_cycle_takes;
  int ready_percent;
  int backend_permille;
  int aging_percent;
  bit check_wait;
  bit [Threads-1:0] aged_force;

  // Back-end ready patterns
  typedef enum int {
    READY_RANDOM,
    READY_TURNS,
    READY_ONE_SLOW,
    READY_PAIRS,
    READY_GAPS,
    READY_ONE_STALLED,
    READY_TWO_STALLED,
    READY_SCRIPT,
    READY_SLOW_SET,
    READY_STALL_MASK
  } ready_mode_e;
  int slow_period[Threads];
  int slow_phase[Threads];
  bit script_ready;
  bit stall_pair;
  bit [Threads-1:0] stall_mask;
  int took_seen[Threads];
  bit group_seen[Threads];
  ready_mode_e ready_mode;
  int ready_period;
  int special_thread;
  int gap_left[Threads];

  // The model's hold rule: refused offers in a row, the level, the ask and the long hold
  int refusals[Threads];
  int level[Threads];
  int ready_gap[Threads];
  int recent_level[Threads][RecentGaps];
  bit asking[Threads];
  int pause_until[Threads];
  bit pause_full[Threads];
  bit cut_pause[Threads];
  bit from_cut[Threads];
  int long_owner;
  int long_ptr;
  int holder_due;
  bit held_model[Threads];
  bit outranked[Threads];
  bit holder_outranked;
  bit holder_leads;
  bit displaced[Threads];
  bit fresh[Threads];
  bit fresh_pending[Threads];
  bit restarting[Threads];
  int on_port_run[Threads];
  int long_takes;
  int long_passes;
  int cut_receipts;
  int long_ends;
  int long_ends_from_cut;
  int spent_ends;
  int cut_holds;

  // Port share of threads whose ready stays low, as 8 times the cycles on the port less the cycles
  int share_sum[Threads];
  int share_low[Threads];
  int share_checks[Threads];
  int share_margin;

  // Bounds of the port
  bit [Threads-1:0] bound_threads;
  int no_transfer[Threads];
  int max_no_transfer;
  int phase_transferred[Threads];
  int last_move[Threads];
  bit ready_last[Threads];
  int moved_last[Threads];
  int bound_failed;
  int stalled_on_port;
  int stalled_run;
  int stalled_longest_run;
  int masked_on_port[Threads];
  int masked_longest[Threads];

  function automatic int hold_of(int thread_level);
    return HoldOffers << thread_level;
  endfunction

  // Level whose long hold covers a gap between readies and a short hold before it
  function automatic int gap_level_of(int gap);
    int need;
    need = 1;
    while (need < TopLevel && hold_of(need) < gap + 1 + HoldOffers) need++;
    return need;
  endfunction

  function automatic int lambda(int period);
    return $clog2(period);
  endfunction

  // Judge a port bound, and count its failures apart from the rule checks
  function automatic void bound_check(bit ok, string what);
    if (!ok) bound_failed++;
    check(ok, what);
  endfunction

  function automatic bit ready_of(int t);
    case (ready_mode)
      READY_TURNS: return !active[t] || (cycle % ready_period) == t;
      READY_ONE_SLOW: return t != special_thread || (cycle % ready_period) == 0;
      READY_PAIRS: return ((cycle - t + 4) % 4) < 2;
      READY_GAPS: begin
        if (gap_left[t] != 0) begin
          gap_left[t]--;
          return 1'b0;
        end
        gap_left[t] = rnd_range(0, ready_period - 1);
        return 1'b1;
      end
      READY_ONE_STALLED: return t != special_thread;
      READY_TWO_STALLED: return t > 1 || !stall_pair;
      READY_SCRIPT: return t != special_thread || script_ready;
      READY_SLOW_SET: begin
        if (stall_mask[t]) return 1'b0;
        // A negative period draws each gap from 1 to its magnitude
        if (slow_period[t] < 0) begin
          if (gap_left[t] != 0) begin
            gap_left[t]--;
            return 1'b0;
          end
          gap_left[t] = rnd_range(0, -slow_period[t] - 1);
          return 1'b1;
        end
        return slow_period[t] == 0 || ((cycle + slow_phase[t]) % slow_period[t]) == 0;
      end
      READY_STALL_MASK: return !stall_mask[t];
      default: return chance(ready_percent);
    endcase
  endfunction

  function automatic string slot_text(be_slot_t s);
    return $sformatf("t%0d pc %h instr %h idx %0d taken %0d fault %0d", s.thread, s.pc, s.instr,
                     s.ftq_index, s.pred_taken, s.fault);
  endfunction

  task automatic step();
    be_slot_t [Threads-1:0][Lanes-1:0] slots;
    logic [Threads-1:0][TakeW-1:0] counts;
    int shown[Threads];
    int first_thread;
    int second_thread;
    int threads_on_port;
    int moved;
    bit order_ok;
    align_group_t [FetchPorts-1:0] fed;
    logic [Threads-1:0][TakeW-1:0] took;
    bit holding[Threads];
    bit holds_next[Threads];
    bit paused_next[Threads];
    bit spent[Threads];
    bit aged_now[Threads];
    bit flushed[Threads];
    int holder_before;

    // Drive this cycle's inputs
    for (int t = 0; t < Threads; t++) begin
      squash[t] = squash_next[t];
      squash_next[t] = '0;
      be_ready[t] = ready_of(t);
      if (aged_force[t]) wait_count[t] = AgedWait;
      else wait_count[t] = chance(aging_percent) ? WaitW'(rnd_range(0, 20)) : '0;
    end
    aging_limit = 4'(rnd_range(1, 11));
    drive_groups();
    #1;
    for (int t = 0; t < Threads; t++) begin
      be_slot_t [Lanes-1:0] s;
      logic [TakeW-1:0] n;
      predecode(group[t], s, n);
      slots[t] = s;
      counts[t] = n;
    end
    pd_slot = slots;
    pd_take = counts;
    #1;
    for (int t = 0; t < Threads; t++) flushed[t] = squash[t].valid && squash[t].backend;

    // Check the held counts against the model
    for (int t = 0; t < Threads; t++) begin
      check(int'(held[t]) == pending[t].size(),
            $sformatf("thread %0d holds %0d, model %0d", t, held[t], pending[t].size()));
    end

    // Check the port: each thread shows its oldest pending slots, in one run of lanes
    first_thread = -1;
    second_thread = -1;
    threads_on_port = 0;
    order_ok = 1'b1;
    for (int t = 0; t < Threads; t++) shown[t] = 0;
    begin
      bit any_flush;
      bit hole;
      any_flush = 1'b0;
      hole = 1'b0;
      for (int t = 0; t < Threads; t++) any_flush |= flushed[t];
      // Lanes of a thread in its back-end squash cycle are switched off and leave holes
      for (int l = 0; l < Lanes; l++) begin
        if (!be_slot[l].valid) hole = 1'b1;
        else if (hole) check(any_flush, $sformatf("lane %0d valid after an empty lane", l));
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      be_slot_t s;
      int t;
      s = be_slot[l];
      if (!s.valid) continue;
      t = int'(s.thread);
      check(!flushed[t], $sformatf("lane %0d offers thread %0d in its back-end squash cycle", l, t));
      if (first_thread < 0) begin
        first_thread = t;
        threads_on_port = 1;
      end else if (t != first_thread) begin
        if (second_thread < 0) begin
          second_thread = t;
          threads_on_port = 2;
        end else if (t != second_thread) begin
          threads_on_port = 3;
        end
        if (t == first_thread || (second_thread >= 0 && t != second_thread)) order_ok = 1'b0;
      end
      if (second_thread >= 0 && t == first_thread) order_ok = 1'b0;
      if (shown[t] < pending[t].size()) begin
        check(s == pending[t][shown[t]],
              $sformatf("lane %0d: got %s want %s", l, slot_text(s),
                        slot_text(pending[t][shown[t]])));
      end else begin
        fail($sformatf("lane %0d shows %s that the thread does not hold", l, slot_text(s)));
      end
      shown[t]++;
    end
    check(threads_on_port <= 2, "at most two threads on the port");
    check(order_ok, "each thread's lanes form one run");

    // Check takes and redirects against the stand-in predecode
    for (int t = 0; t < Threads; t++) begin
      int served;
      served = -1;
      for (int p = 0; p < FetchPorts; p++) begin
        if (pd_group[p].valid && int'(pd_group[p].thread) == t) served = p;
      end
      check(!(flushed[t] && served >= 0),
            $sformatf("thread %0d fed in its back-end squash cycle", t));
      if (squash[t].valid && !squash[t].backend && take[t] != '0) squash_cycle_takes++;
      if (served < 0) begin
        check(take[t] == '0, $sformatf("thread %0d takes %0d without a predecode port", t, take[t]));
      end else begin
        int room;
        int transfer_now;
        transfer_now = (be_ready[t] && !flushed[t]) ? shown[t] : 0;
        room = SkidDepth - (pending[t].size() - transfer_now);
        if (flushed[t]) room = SkidDepth;
        check(int'(take[t]) == ((int'(pd_take[t]) < room) ? int'(pd_take[t]) : room),
              $sformatf("thread %0d takes %0d of %0d with room %0d", t, take[t],
                        pd_take[t], room));
        begin
          int offered;
          offered = 0;
          for (int k = 0; k < Lanes; k++) offered += group[t].inst[k].valid;
          if (int'(pd_take[t]) < offered) unknown_holds++;
        end
      end
    end

    // Keep held threads and the holder of the long hold on the port, and pausing ones off it
    // A held thread gives its place only to threads ranked above it.
    for (int t = 0; t < Threads; t++) begin
      if (held_model[t] && !outranked[t] && !flushed[t]) begin
        check(shown[t] != 0, $sformatf("thread %0d refused but not offered again", t));
      end
      if (holder_due == t && !holder_outranked && !flushed[t]) begin
        check(shown[t] != 0, $sformatf("thread %0d holds the long hold but is not on the port", t));
      end
      if (cycle <= pause_until[t]) begin
        check(shown[t] == 0, $sformatf("thread %0d on the port %0d cycles before its pause ends",
                                       t, pause_until[t] - cycle + 1));
      end
      on_port_run[t] = (shown[t] != 0) ? on_port_run[t] + 1 : 0;
    end

    // Step the hold rule of every thread
    // The count survives cycles off the port, and a ready cycle or a back-end squash clears it
    // and ends a pause.
    begin
      int taker;
      int owner_next;
      int end_before[Threads];
      bit full_before[Threads];
      bit refused_now[Threads];
      bit moves_now[Threads];
      bit hold_used[Threads];
      bit hold_cut[Threads];
      bit ask_next[Threads];

      holder_before = long_owner;
      for (int t = 0; t < Threads; t++) begin
        end_before[t] = pause_until[t];
        // A holder new to the port ranks below held threads and is never displaced
        fresh[t] = fresh_pending[t] && shown[t] == 0 && !flushed[t] && t == holder_before;
        displaced[t] = shown[t] == 0 && !flushed[t] && (held_model[t] || displaced[t])
            && !fresh[t];
        full_before[t] = pause_full[t];
        refused_now[t] = shown[t] != 0 && !be_ready[t] && !flushed[t];
        moves_now[t] = shown[t] != 0 && be_ready[t] && !flushed[t];
        spent[t] = t == holder_before && cycle >= pause_until[t]
            && refusals[t] >= hold_of(level[t]);
        holds_next[t] = 1'b0;
        hold_used[t] = 1'b0;
        hold_cut[t] = 1'b0;
      end

      // Give a free long hold to the first refused thread after the pointer
      taker = -1;
      if (holder_before < 0) begin
        for (int k = 1; k <= Threads; k++) begin
          int u;
          u = (long_ptr + k) % Threads;
          if (taker < 0 && refused_now[u]) taker = u;
        end
      end

      // Hold refused threads for their long or short hold
      for (int t = 0; t < Threads; t++) begin
        if (refused_now[t]) begin
          int limit;
          limit = (t == holder_before || t == taker) ? hold_of(level[t]) : HoldOffers;
          if (refusals[t] + 1 < limit) begin
            holds_next[t] = 1'b1;
            refusals[t]++;
          end else if (t == holder_before) begin
            hold_used[t] = 1'b1;
          end else begin
            hold_cut[t] = 1'b1;
          end
        end else if (spent[t] && !be_ready[t] && !flushed[t]) begin
          hold_used[t] = 1'b1;
        end
      end

      // Expect the holder on the port in the next cycle whenever it can be offered
      // A holder that transfers passes the long hold on and ranks as any other thread.
      holder_due = -1;
      if (holder_before >= 0) begin
        int h;
        bit can_offer;
        h = holder_before;
        if (refused_now[h]) begin
          can_offer = holds_next[h];
        end else if (moves_now[h]) begin
          can_offer = 1'b0;
        end else begin
          can_offer = !flushed[h] && !spent[h] && cycle >= pause_until[h]
              && (pending[h].size() > shown[h]
                  || (group[h].valid && SkidDepth - pending[h].size() + shown[h] != 0));
        end
        if (can_offer) holder_due = h;
      end

      // Set the level to cover the longest of the last four gaps between readies
      for (int t = 0; t < Threads; t++) begin
        if (be_ready[t]) begin
          int gap_level;
          gap_level = gap_level_of(ready_gap[t]);
          level[t] = gap_level;
          for (int g = 0; g < RecentGaps; g++) begin
            if (recent_level[t][g] > level[t]) level[t] = recent_level[t][g];
          end
          for (int g = RecentGaps - 1; g > 0; g--) recent_level[t][g] = recent_level[t][g-1];
          recent_level[t][0] = gap_level;
          ready_gap[t] = 0;
        end else if (ready_gap[t] < (1 << 24) - 1) begin
          ready_gap[t]++;
        end
      end

      // Start and end pauses
      for (int t = 0; t < Threads; t++) begin
        if (be_ready[t] || flushed[t]) begin
          refusals[t] = 0;
          cut_pause[t] = 1'b0;
          from_cut[t] = 1'b0;
          if (pause_until[t] > cycle + 1) begin
            pause_until[t] = cycle + 1;
            pause_full[t] = 1'b0;
          end
        end else if (hold_used[t]) begin
          pause_until[t] = cycle + PauseRatio * hold_of(level[t]);
          pause_full[t] = 1'b1;
          cut_pause[t] = 1'b0;
          refusals[t] = 0;
          if (level[t] < TopLevel) level[t]++;
          if (spent[t]) spent_ends++;
          else long_ends++;
          if (from_cut[t] && !spent[t]) long_ends_from_cut++;
          from_cut[t] = 1'b0;
        end else if (hold_cut[t]) begin
          pause_until[t] = cycle + PauseRatio * HoldOffers;
          pause_full[t] = 1'b1;
          cut_pause[t] = 1'b1;
          refusals[t] = 0;
          cut_holds++;
        end
      end

      // Ask from a refusal without the long hold until a transfer, a squash or the long hold
      for (int t = 0; t < Threads; t++) begin
        ask_next[t] = (asking[t] || (refused_now[t] && t != holder_before && t != taker))
            && !moves_now[t] && !flushed[t];
      end

      // Pass the long hold to the next asking thread after the holder
      owner_next = holder_before;
      if (holder_before < 0) begin
        owner_next = taker;
      end else if (moves_now[holder_before] || flushed[holder_before] || hold_used[holder_before])
      begin
        owner_next = -1;
        for (int k = Threads - 1; k > 0; k--) begin
          if (ask_next[(holder_before+k)%Threads]) owner_next = (holder_before + k) % Threads;
        end
      end
      if (owner_next >= 0 && owner_next != holder_before) begin
        ask_next[owner_next] = 1'b0;
        long_ptr = owner_next;
        if (owner_next == taker) long_takes++;
        else long_passes++;
        // The long hold ends a cut hold's pause, its last cycle included, and the count goes on
        // from that hold's offers
        if (cut_pause[owner_next] && pause_until[owner_next] >= cycle) begin
          if (pause_until[owner_next] > cycle) begin
            pause_until[owner_next] = cycle + 1;
            pause_full[owner_next] = 1'b0;
          end
          cut_pause[owner_next] = 1'b0;
          refusals[owner_next] = HoldOffers;
          from_cut[owner_next] = 1'b1;
          cut_receipts++;
        end
      end
      long_owner = owner_next;

      // Mark a receipt, or a holder new to the port, that this cycle does not place
      for (int t = 0; t < Threads; t++) begin
        bit chosen;
        chosen = 1'b0;
        for (int p = 0; p < FetchPorts; p++) begin
          if (pd_group[p].valid && int'(pd_group[p].thread) == t) chosen = 1'b1;
        end
        fresh_pending[t] = !chosen && t == owner_next
            && (fresh[t] || (t != holder_before && t != taker));
      end
      for (int t = 0; t < Threads; t++) asking[t] = ask_next[t];

      // Judge the port share over every run since the last ready that ends with a whole pause
      // A cut hold's pause that the long hold ends early closes no run, because the long hold's
      // own pause covers the offers of that cut hold.
      for (int t = 0; t < Threads; t++) begin
        if (be_ready[t] || flushed[t]) begin
          share_sum[t] = 0;
          share_low[t] = 0;
        end else begin
          share_sum[t] += (shown[t] != 0) ? PauseRatio : -1;
          if (cycle == end_before[t] && full_before[t]) begin
            share_checks[t]++;
            if (share_sum[t] - share_low[t] > share_margin)
              share_margin = share_sum[t] - share_low[t];
            bound_check(share_sum[t] <= share_low[t],
                        $sformatf("thread %0d held low is on the port in more than one cycle in eight (%0d over)",
                                  t, share_sum[t] - share_low[t]));
          end
          if (share_sum[t] < share_low[t]) share_low[t] = share_sum[t];
        end
      end

      for (int t = 0; t < Threads; t++) paused_next[t] = cycle + 1 <= pause_until[t];
    end

    // Note who can take a held thread's place
    // A held thread keeps it unless two threads may rank above it: a holder of the long hold that
    // is refused or lost its place, aged threads, a restart's first group, other held threads and
    // threads that lost their place in the middle of a hold. Such a holder gives its place only to
    // two aged or restarting threads. A holder that comes to the port anew ranks below held
    // threads.
    for (int t = 0; t < Threads; t++) begin
      aged_now[t] = wait_count[t] >= WaitW'(aging_limit);
    end
    holder_leads = holder_due >= 0 && !fresh[holder_due]
        && (holds_next[holder_due] || displaced[holder_due]);
    begin
      int above;
      above = 0;
      for (int u = 0; u < Threads; u++) begin
        if (u != holder_due && (aged_now[u] || (restarting[u] && group[u].valid)
                                || (!holder_leads && (holds_next[u] || displaced[u]))))
          above++;
      end
      holder_outranked = above >= FetchPorts;
    end
    for (int t = 0; t < Threads; t++) begin
      int above;
      above = 0;
      for (int u = 0; u < Threads; u++) begin
        if (u != t && ((u == holder_due && holder_leads) || aged_now[u]
                       || (restarting[u] && group[u].valid) || holds_next[u] || displaced[u]))
          above++;
      end
      outranked[t] = above >= FetchPorts;
    end

    // Feed no thread whose pause covers the next cycle
    for (int t = 0; t < Threads; t++) begin
      for (int p = 0; p < FetchPorts; p++) begin
        if (paused_next[t]) begin
          check(!(pd_group[p].valid && int'(pd_group[p].thread) == t),
                $sformatf("thread %0d fed in its pause", t));
        end
      end
    end

    // Aged threads with a group and room take the picks
    // The choice is made before this cycle's ready is known, so room counts the shown slots as
    // gone.
    begin
      int aged_ready;
      int aged_held;
      int aged_served;
      int places;
      aged_ready = 0;
      aged_held = 0;
      aged_served = 0;
      for (int t = 0; t < Threads; t++) begin
        if (aged_now[t] && group[t].valid && !flushed[t]
            && (pending[t].size() - shown[t]) < SkidDepth && !paused_next[t] && !spent[t]) begin
          if (holds_next[t]) aged_held++;
          else aged_ready++;
          for (int p = 0; p < FetchPorts; p++) begin
            if (pd_group[p].valid && int'(pd_group[p].thread) == t) aged_served++;
          end
        end
      end
      places = FetchPorts;
      if (aged_ready + aged_held != 0) begin
        int want;
        want = aged_ready + aged_held;
        aged_checks++;
        check(aged_served == ((want < places) ? want : places),
              $sformatf("%0d aged threads ready and %0d held beside %0d places, but %0d fed",
                        aged_ready, aged_held, places, aged_served));
      end
    end

    // Feed a restart's first group unless two threads go ahead of it
    // The rank lasts until the group is fed, so a restart passed over in one cycle keeps it.
    for (int t = 0; t < Threads; t++) begin
      if (restarting[t] && group[t].valid && !flushed[t]
          && (pending[t].size() - shown[t]) < SkidDepth && !paused_next[t] && !spent[t]
          && !aged_now[t]) begin
        int ahead_count;
        bit served;
        ahead_count = 0;
        served = 1'b0;
        for (int u = 0; u < Threads; u++) begin
          if (u != t && (aged_now[u] || (restarting[u] && group[u].valid))) ahead_count++;
        end
        for (int p = 0; p < FetchPorts; p++) begin
          if (pd_group[p].valid && int'(pd_group[p].thread) == t) served = 1'b1;
        end
        if (ahead_count < FetchPorts) begin
          restart_checks++;
          check(served, $sformatf("restarting thread %0d not fed beside %0d threads ahead", t,
                                  ahead_count));
        end
      end
    end

    // Ready threads with slots reach the port in bounded time
    // A cycle in which a refused thread or the holder keeps its pick does not count.
    for (int t = 0; t < Threads; t++) begin
      bit any_held;
      any_held = holder_before >= 0;
      for (int u = 0; u < Threads; u++) any_held |= held_model[u];
      if (be_ready[t] && pending[t].size() != 0 && shown[t] == 0 && !any_held) begin
        lane_wait[t]++;
      end else if (shown[t] != 0) begin
        lane_wait[t] = 0;
      end
      if (lane_wait[t] > max_lane_wait) max_lane_wait = lane_wait[t];
      if (check_wait) begin
        check(lane_wait[t] <= 3, $sformatf("thread %0d waits %0d cycles for lanes", t, lane_wait[t]));
      end
    end

    for (int t = 0; t < Threads; t++) held_model[t] = holds_next[t];

    // Count the port cycles of stalled threads
    if (ready_mode == READY_STALL_MASK || ready_mode == READY_SLOW_SET) begin
      for (int t = 0; t < Threads; t++) begin
        if (stall_mask[t] && shown[t] != 0) masked_on_port[t]++;
        if (stall_mask[t] && on_port_run[t] > masked_longest[t]) masked_longest[t] = on_port_run[t];
      end
    end
    if (ready_mode == READY_ONE_STALLED) begin
      if (shown[special_thread] != 0) begin
        stalled_on_port++;
        stalled_run++;
        if (stalled_run > stalled_longest_run) stalled_longest_run = stalled_run;
      end else begin
        stalled_run = 0;
      end
    end

    fed = pd_group;
    took = take;
    for (int t = 0; t < Threads; t++) begin
      took_seen[t] = int'(take[t]);
      group_seen[t] = group[t].valid;
      ready_last[t] = be_ready[t];
    end
    for (int t = 0; t < Threads; t++) begin
      holding[t] = pending[t].size() != 0 || group[t].valid;
    end
    @(posedge clk);
    #1;
    cycle++;

    // Transfers, then new slots
    moved = 0;
    for (int t = 0; t < Threads; t++) begin
      int moved_thread;
      moved_thread = 0;
      if (be_ready[t] && !flushed[t]) begin
        for (int k = 0; k < shown[t]; k++) begin
          void'(pending[t].pop_front());
          transferred[t]++;
          phase_transferred[t]++;
          moved++;
          moved_thread++;
        end
      end
      moved_last[t] = moved_thread;
      if (moved_thread != 0) last_move[t] = cycle;

      // Bound the cycles a thread holds slots without a transfer
      if (holding[t] && moved_thread == 0) begin
        no_transfer[t]++;
      end else begin
        no_transfer[t] = 0;
      end
      if (bound_threads[t]) begin
        if (no_transfer[t] > max_no_transfer) max_no_transfer = no_transfer[t];
        bound_check(no_transfer[t] < WaitBound,
                    $sformatf("thread %0d holds slots for %0d cycles without a transfer", t,
                              no_transfer[t]));
      end
    end
    transferred_total += moved;
    if (moved != 0) busy_cycles++;
    if (moved == Lanes) full_cycles++;
    if (moved > max_per_cycle) max_per_cycle = moved;

    for (int t = 0; t < Threads; t++) begin
      if (flushed[t]) begin
        pending[t].delete();
      end
      for (int p = 0; p < FetchPorts; p++) begin
        if (fed[p].valid && int'(fed[p].thread) == t) begin
          for (int k = 0; k < int'(took[t]); k++) begin
            pending[t].push_back(slots[t][k]);
            void'(source_q[t].pop_front());
          end
        end
      end
      for (int p = 0; p < FetchPorts; p++) begin
        if (fed[p].valid && int'(fed[p].thread) == t) restarting[t] = 1'b0;
      end
      if (squash[t].valid) restarting[t] = !squash[t].stop;
      if (supply[t] > 0) supply[t] -= int'(took[t]);
      if (flushed[t]) begin
        be_squashes++;
        new_stream(t);
      end else if (squash[t].valid) begin
        pd_squashes++;
        restart_stream(t);
        // The restart's own instructions reach F3 four cycles after the squash at the earliest
        raise_from[t] = cycle + 4;
      end
      refill(t);
    end

    // Predecode redirects now and then, outside a squash cycle
    for (int t = 0; t < Threads; t++) begin
      if (!squash[t].valid && !raised[t] && (cycle >= raise_from[t]) && chance(50)) begin
        raise_redirect(t);
      end
    end

    // Back-end redirects and traps
    for (int t = 0; t < Threads; t++) begin
      bit trap;
      trap = halted[t] && source_q[t].size() == 0 && chance(20);
      if (trap || ((rnd() % 1000) < backend_permille)) begin
        squash_next[t] = '0;
        squash_next[t].valid = 1'b1;
        squash_next[t].backend = 1'b1;
      end
    end
  endtask

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) step();
  endtask

  // Set the traffic of the next cycles
  task automatic traffic(int mode, int ready_pct, int redirect_pct, int transfer_pct, int unknown_pct,
                         int backend_pm, int fault_pm, int aging_pct, bit wait_check);
    avail_mode = mode;
    ready_percent = ready_pct;
    redirect_percent = redirect_pct;
    transfer_percent = transfer_pct;
    unknown_percent = unknown_pct;
    backend_permille = backend_pm;
    fault_permille = fault_pm;
    aging_percent = aging_pct;
    check_wait = wait_check;
  endtask

  task automatic phase(string name, int cycles, int mode, int ready_pct, int redirect_pct,
                       int transfer_pct, int unknown_pct, int backend_pm, int fault_pm,
                       int aging_pct, bit wait_check);
    int start_passed;
    int start_failed;
    int start_total;
    int start_cycle;
    int start_full;
    $display("phase: %s (%0d cycles)", name, cycles);
    start_passed = passed;
    start_failed = failed;
    start_total = transferred_total;
    start_cycle = cycle;
    start_full = full_cycles;
    traffic(mode, ready_pct, redirect_pct, transfer_pct, unknown_pct, backend_pm, fault_pm, aging_pct,
            wait_check);
    for (int t = 0; t < Threads; t++) lane_wait[t] = 0;
    run(cycles);
    $display("phase: %s: %0d checks passed, %0d failed, %0.2f slots per cycle, %0d full cycles",
             name, passed - start_passed, failed - start_failed,
             real'(transferred_total - start_total) / (cycle - start_cycle),
             full_cycles - start_full);
  endtask

  // Start a phase of full groups under a ready pattern, bounded by the delivery bound
  task automatic start_bounds(bit [Threads-1:0] threads);
    bound_threads = threads;
    max_no_transfer = 0;
    for (int t = 0; t < Threads; t++) begin
      no_transfer[t] = 0;
      phase_transferred[t] = 0;
      last_move[t] = cycle;
    end
    traffic(0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
  endtask

  // Return to random traffic after a ready pattern
  task automatic end_bounds();
    ready_mode = READY_RANDOM;
    active = '1;
    bound_threads = '0;
    stall_mask = '0;
    aged_force = '0;
    for (int t = 0; t < Threads; t++) slow_period[t] = 0;
  endtask

  // Full groups under a ready pattern, with every thread's wait bounded
  task automatic pattern_phase(string name, int cycles, ready_mode_e mode, int period, int thread,
                               bit [Threads-1:0] threads);
    string shares;
    int total;
    ready_mode = mode;
    ready_period = period;
    special_thread = thread;
    active = threads;
    start_bounds('1);
    phase(name, cycles, 0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    total = 0;
    for (int t = 0; t < Threads; t++) total += phase_transferred[t];
    shares = "";
    for (int t = 0; t < Threads; t++) begin
      int share;
      share = (total == 0) ? 0 : 100 * phase_transferred[t] / total;
      shares = {shares, $sformatf(" t%0d %0d%%", t, share)};
    end
    $display("phase: %s: longest run without a transfer %0d cycles, shares%s", name,
             max_no_transfer, shares);
    end_bounds();
  endtask

  // Threads whose back ends are held low beside always-ready threads
  // The ready threads keep the delivery bound, and the share of each low thread is judged at the
  // end of each of its whole pauses.
  task automatic held_low_phase(string name, int cycles, bit [Threads-1:0] mask);
    int start_count;
    int start_checks[Threads];
    int start_bound;
    string counts;
    ready_mode = READY_STALL_MASK;
    stall_mask = mask;
    start_bounds(~mask);
    start_bound = bound_failed;
    for (int t = 0; t < Threads; t++) begin
      masked_on_port[t] = 0;
      masked_longest[t] = 0;
      start_checks[t] = share_checks[t];
    end
    start_count = transferred_total;
    phase(name, cycles, 0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    counts = "";
    for (int t = 0; t < Threads; t++) begin
      if (mask[t]) begin
        counts = {counts, $sformatf(" t%0d %0d (at most %0d in a row)", t, masked_on_port[t],
                                    masked_longest[t])};
        check(share_checks[t] > start_checks[t],
              $sformatf("%s: no whole pause of thread %0d to judge its share at", name, t));
      end
    end
    $display("phase: %s: port cycles of the low threads%s of %0d, %0.2f slots per cycle", name,
             counts, cycles, real'(transferred_total - start_count) / cycles);
    $display("phase: %s: longest run of a ready thread without a transfer %0d cycles, %0d bound checks failed",
             name, max_no_transfer, bound_failed - start_bound);
    end_bounds();
  endtask

  // One thread ready one cycle in every period, alone or beside ready threads
  // Up to 8 the delivery bound applies. Above it the thread must transfer in every ready cycle
  // from 2 lambda(P) P cycles on.
  task automatic period_phase(int period, bit alone);
    int cycles;
    int warm;
    int longest;
    int settled;
    int ready_cycles;
    int served;
    int start_bound;
    start_bound = bound_failed;
    warm = 2 * lambda(period) * period;
    cycles = warm + ((10 * period > 400) ? 10 * period : 400);
    ready_mode = READY_ONE_SLOW;
    ready_period = period;
    special_thread = 0;
    active = alone ? 4'b0001 : 4'b1111;
    start_bounds((period <= HoldOffers) ? 4'b1111 : 4'b1110);
    longest = 0;
    settled = 0;
    ready_cycles = 0;
    served = 0;
    for (int i = 0; i < cycles; i++) begin
      step();
      if (no_transfer[0] > longest) longest = no_transfer[0];
      if (period > HoldOffers && i >= warm) begin
        if (no_transfer[0] > settled) settled = no_transfer[0];
        if (ready_last[0]) begin
          ready_cycles++;
          if (moved_last[0] != 0) served++;
          bound_check(moved_last[0] != 0,
                      $sformatf("ready one in %0d: no transfer in a ready cycle %0d cycles into the pattern",
                                period, i));
        end
      end
    end
    $display("phase: ready one in %0d, %s: longest run without a transfer %0d, %0d settled, %0d of %0d ready cycles served, %0d bound checks failed",
             period, alone ? "alone" : "beside ready threads", longest, settled, served,
             ready_cycles, bound_failed - start_bound);
    end_bounds();
  endtask

  // Slow threads, each ready one cycle in its own period, beside the other threads
  // A period of 0 is always ready and 1 to 8 keeps the delivery bound. With k threads of periods
  // from 9 on, each transfers at least once in every P1 + ... + Pk + 64 cycles from
  // 2 lambda(Pmax) (P1 + ... + Pk + 64) cycles on. Only aged_thread may be aged, in
  // stretches, and then the delivery bound is judged for that thread alone.
  task automatic slow_set_phase(string name, int periods[Threads], int phases[Threads],
                                int aged_thread);
    int window;
    int warm;
    int cycles;
    int slowest;
    int longest[Threads];
    int stretch_left;
    int judged_from;
    int start_bound;
    bit [Threads-1:0] slow;
    bit [Threads-1:0] fast;
    string gaps;
    start_bound = bound_failed;
    window = SlowMargin;
    slowest = 0;
    slow = '0;
    for (int t = 0; t < Threads; t++) begin
      slow_period[t] = periods[t];
      slow_phase[t] = phases[t];
      longest[t] = 0;
      slow[t] = periods[t] > HoldOffers;
      if (slow[t]) window += periods[t];
      if (periods[t] > slowest) slowest = periods[t];
    end
    fast = ~slow;
    if (aged_thread >= 0) fast &= Threads'(1) << aged_thread;
    warm = 2 * lambda(slowest) * window;
    cycles = warm + ((8 * window > 3000) ? 8 * window : 3000);
    ready_mode = READY_SLOW_SET;
    active = '1;
    start_bounds(fast);
    stretch_left = 0;
    judged_from = 0;
    for (int i = 0; i < cycles; i++) begin
      // Age the thread in long stretches
      if (aged_thread >= 0) begin
        if (stretch_left == 0) begin
          aged_force[aged_thread] = !aged_force[aged_thread];
          stretch_left = aged_force[aged_thread] ? rnd_range(200, 1200) : rnd_range(50, 400);
        end
        stretch_left--;
      end
      if (i == warm) judged_from = cycle;
      step();

      // Count the cycles without a transfer inside the judged part
      for (int t = 0; t < Threads; t++) begin
        if (slow[t] && i >= warm) begin
          int gap;
          gap = cycle - ((last_move[t] > judged_from) ? last_move[t] : judged_from);
          if (gap > longest[t]) longest[t] = gap;
          bound_check(gap < window,
                      $sformatf("%s: thread %0d %0d cycles without a transfer, bound %0d", name, t,
                                gap, window));
        end
      end
    end
    gaps = "";
    for (int t = 0; t < Threads; t++) begin
      if (slow[t]) gaps = {gaps, $sformatf(" t%0d %0d", t, longest[t])};
    end
    $display("phase: %s: bound %0d cycles after %0d, longest gaps%s, fast threads %0d, %0d bound checks failed",
             name, window, warm, gaps, max_no_transfer, bound_failed - start_bound);
    end_bounds();
  endtask

  // Draw slow periods and phases for the given threads, the rest always ready
  task automatic random_slow_set(string kind, bit [Threads-1:0] slow_threads);
    int periods[Threads];
    int phases[Threads];
    string name;
    name = kind;
    for (int t = 0; t < Threads; t++) begin
      periods[t] = 0;
      phases[t] = 0;
      if (slow_threads[t]) begin
        periods[t] = draw_range(9, 64);
        phases[t] = draw_range(0, periods[t] - 1);
        name = {name, $sformatf(" %0d/%0d", periods[t], phases[t])};
      end
    end
    slow_set_phase(name, periods, phases, -1);
  endtask

  // Replay a ready pattern from reset, each thread ready in the cycles whose number since reset
  // is residues[t] modulo periods[t]
  task automatic slow_set_from_reset(string name, int periods[Threads], int residues[Threads]);
    int phases[Threads];
    reset_unit();
    for (int t = 0; t < Threads; t++) begin
      phases[t] = (periods[t] == 0) ? 0
          : ((periods[t] - (cycle + residues[t]) % periods[t]) % periods[t]);
    end
    slow_set_phase(name, periods, phases, -1);
  endtask

  // Draw two or three slow threads beside threads ready after random gaps of 1 to 8 cycles
  task automatic random_gaps_beside_slow();
    int periods[Threads];
    int phases[Threads];
    int slow_count;
    int first;
    string name;
    slow_count = draw_range(2, 3);
    first = draw_range(0, Threads - 1);
    name = "random gaps beside slow";
    for (int t = 0; t < Threads; t++) begin
      periods[t] = -HoldOffers;
      phases[t] = 0;
      gap_left[t] = 0;
    end
    for (int k = 0; k < slow_count; k++) begin
      int t;
      t = (first + k) % Threads;
      periods[t] = draw_range(9, 64);
      phases[t] = draw_range(0, periods[t] - 1);
    end
    for (int t = 0; t < Threads; t++) begin
      if (periods[t] > 0) name = {name, $sformatf(" %0d/%0d", periods[t], phases[t])};
      else name = {name, " gaps"};
    end
    slow_set_phase(name, periods, phases, -1);
  endtask

  // A restart's first group goes ahead of two held threads
  // With every thread ready the round robin places threads 0 and 1 together in every other cycle.
  // Their ready drops after such a cycle, so both are refused from their next offer with no
  // refusals before it.
  task automatic restart_beside_held();
    int waited;
    int start_failed;
    start_failed = failed;
    ready_mode = READY_TWO_STALLED;
    stall_pair = 1'b0;
    active = '1;
    avail_mode = 0;
    aging_percent = 0;
    backend_permille = 0;
    redirect_percent = 0;
    fault_permille = 0;
    run(50);
    waited = 0;
    // Start when no other thread holds the long hold, which would rank above both
    while (!(on_port_run[0] == 1 && on_port_run[1] == 1 && !restarting[2] && long_owner < 2)
           && waited < 2000) begin
      step();
      waited++;
    end
    stall_pair = 1'b1;
    run(3);
    // Wait for the two stalled threads to meet on the port, where both are held
    waited = 0;
    while (!(on_port_run[0] >= 2 && on_port_run[1] >= 2) && waited < 40) begin
      step();
      waited++;
    end
    check(on_port_run[0] >= 2 && on_port_run[1] >= 2, "threads 0 and 1 refused beside each other");
    squash_next[2] = '0;
    squash_next[2].valid = 1'b1;
    squash_next[2].backend = 1'b1;
    step();
    waited = 0;
    while (!group_seen[2] && waited < 10) begin
      step();
      waited++;
    end
    check(group_seen[2] && took_seen[2] != 0,
          "restart's first group taken beside two held threads");
    $display("phase: restart beside two held threads: first group %0s after %0d cycles, %0d failed",
             (took_seen[2] != 0) ? "taken" : "not taken", waited + 1, failed - start_failed);
    run(200);
    ready_mode = READY_RANDOM;
  endtask

  // A restart's first group goes ahead of two restarts refused on their first slots
  // Threads 1 and 2 are squashed from the back end one cycle apart and their back ends stay low,
  // so both are held on their first slots when thread 0 is squashed. Thread 0's first group must
  // be taken in the cycle it reaches F4.
  task automatic restart_beside_held_restarts();
    int waited;
    int start_failed;
    start_failed = failed;
    ready_mode = READY_STALL_MASK;
    stall_mask = '0;
    active = '1;
    avail_mode = 0;
    aging_percent = 0;
    backend_permille = 0;
    redirect_percent = 0;
    fault_permille = 0;
    run(50);

    // Squash threads 1 and 2 and refuse their first slots
    stall_mask = 4'b0110;
    squash_next[1] = '0;
    squash_next[1].valid = 1'b1;
    squash_next[1].backend = 1'b1;
    step();
    squash_next[2] = '0;
    squash_next[2].valid = 1'b1;
    squash_next[2].backend = 1'b1;
    step();
    waited = 0;
    while (!(on_port_run[1] >= 1 && on_port_run[2] >= 1) && waited < 20) begin
      step();
      waited++;
    end
    check(on_port_run[1] >= 1 && on_port_run[2] >= 1 && restarting[1] == 1'b0
          && restarting[2] == 1'b0, "threads 1 and 2 placed and refused on their first slots");

    // Squash thread 0 and watch its first group
    squash_next[0] = '0;
    squash_next[0].valid = 1'b1;
    squash_next[0].backend = 1'b1;
    step();
    waited = 0;
    while (!group_seen[0] && waited < 10) begin
      step();
      waited++;
    end
    check(group_seen[0] && took_seen[0] != 0 && on_port_run[1] >= 1 && on_port_run[2] >= 1,
          "restart's first group taken beside two held restarts");
    $display("phase: restart beside two held restarts: first group %0s after %0d cycles, threads 1 and 2 on the port for %0d and %0d, %0d failed",
             (took_seen[0] != 0) ? "taken" : "not taken", waited + 1, on_port_run[1],
             on_port_run[2], failed - start_failed);
    stall_mask = '0;
    run(200);
    ready_mode = READY_RANDOM;
  endtask

  // A lone refused slot stays on the port, and the pause starts after the last offer
  task automatic lone_slot();
    int hold;
    int longest;
    int waited;
    int start_failed;
    start_failed = failed;
    ready_mode = READY_SCRIPT;
    special_thread = 0;
    active = 4'b0001;
    avail_mode = 0;
    aging_percent = 0;
    backend_permille = 0;
    redirect_percent = 0;
    fault_permille = 0;
    script_ready = 1'b1;
    supply[0] = 0;
    run(40);
    check(pending[0].size() == 0, "thread 0 drained before the lone slot");

    // Refuse one lone slot five times, then take it
    supply[0] = 1;
    script_ready = 1'b0;
    waited = 0;
    while (on_port_run[0] == 0 && waited < 100) begin
      step();
      waited++;
    end
    run(5);
    check(on_port_run[0] == 6 && pending[0].size() == 1,
          $sformatf("lone slot on the port for %0d cycles, %0d held", on_port_run[0],
                    pending[0].size()));
    script_ready = 1'b1;
    step();
    check(pending[0].size() == 0, "lone slot taken on its first ready");
    $display("phase: lone slot refused five times, then taken");

    // Refuse one lone slot for its whole hold, the long hold at the thread's level
    run(3);
    check(long_owner < 0, "the long hold free before the lone slot");
    supply[0] = 1;
    script_ready = 1'b0;
    waited = 0;
    while (on_port_run[0] == 0 && waited < 100) begin
      step();
      waited++;
    end
    hold = hold_of(level[0]);
    longest = 0;
    // Stop a port that never lets go after two of its longest holds
    while (on_port_run[0] != 0 && longest <= 2 * hold) begin
      if (on_port_run[0] > longest) longest = on_port_run[0];
      step();
    end
    check(longest == hold, $sformatf("lone slot held for %0d offers, hold %0d", longest, hold));
    run(20);
    check(pending[0].size() == 1 && on_port_run[0] == 0, "lone slot off the port in its pause");
    script_ready = 1'b1;
    run(3);
    check(pending[0].size() == 0, "lone slot taken after a ready ended the pause");
    $display("phase: lone slot held for %0d offers, then paused, %0d failed", longest,
             failed - start_failed);
    supply[0] = -1;
    ready_mode = READY_RANDOM;
    active = '1;
  endtask

  // A slow thread whose back end then stays low
  task automatic slow_then_low(int period);
    int start_checks;
    int start_bound;
    int warm;
    int low_cycles;
    start_bound = bound_failed;
    warm = 2 * lambda(period) * period;
    ready_mode = READY_ONE_SLOW;
    ready_period = period;
    special_thread = 0;
    active = '1;
    start_bounds(4'b1110);
    run(warm + 4 * period);
    start_checks = share_checks[0];
    // Cover the longest hold at the level reached, its pause and the next hold
    low_cycles = 3 * PauseRatio * hold_of(level[0]) + 1000;
    $display("phase: ready one in %0d, then held low: level %0d when the ready stops", period,
             level[0]);
    ready_mode = READY_ONE_STALLED;
    masked_on_port[0] = 0;
    stalled_on_port = 0;
    run(low_cycles);
    check(share_checks[0] > start_checks, "no whole pause of the slow thread held low to judge");
    $display("phase: ready one in %0d, then held low: on the port in %0d of %0d cycles, %0d shares judged, %0d bound checks failed",
             period, stalled_on_port, low_cycles, share_checks[0] - start_checks,
             bound_failed - start_bound);
    end_bounds();
  endtask

  // Threads held low whose back ends then stay ready
  task automatic low_then_fast(bit [Threads-1:0] mask, int low_cycles, int fast_cycles);
    int start_bound;
    int start_count;
    start_bound = bound_failed;
    ready_mode = READY_STALL_MASK;
    stall_mask = mask;
    start_bounds(~mask);
    run(low_cycles);
    $display("phase: held low, then fast: levels %0d %0d %0d %0d when the ready returns", level[0],
             level[1], level[2], level[3]);
    stall_mask = '0;
    start_bounds('1);
    start_count = transferred_total;
    run(fast_cycles);
    $display("phase: held low, then fast: longest run without a transfer %0d cycles, %0.2f slots per cycle, %0d bound checks failed",
             max_no_transfer, real'(transferred_total - start_count) / fast_cycles,
             bound_failed - start_bound);
    end_bounds();
  endtask

  // A second stall starts from the level of the gaps before it, not from the first stall's
  // Thread 0 stalls for 3,000 cycles, every thread is ready for 400, and thread 0 stalls again
  // beside thread 1 ready one cycle in period. In the second stall thread 0 must pause by the
  // long hold of the level its last ready set, its share is judged at each whole pause, and
  // thread 1 must transfer in each whole pause of thread 0.
  task automatic stall_twice(int period, int offset);
    string name;
    int start_bound;
    int start_checks;
    int start_level;
    int first_offers;
    bit placed;
    int checks_seen;
    int slow_moves;
    int slow_total;
    int pauses_served;
    int start_count;
    bit was_paused;
    bit paused;
    name = $sformatf("stall, all high, stall beside 1 in %0d", period);
    start_bound = bound_failed;
    ready_mode = READY_SLOW_SET;
    for (int t = 0; t < Threads; t++) begin
      slow_period[t] = 0;
      slow_phase[t] = 0;
    end
    stall_mask = '0;
    active = '1;
    start_bounds(4'b1110);
    run(1500);

    // Stall thread 0, then let every thread be ready
    stall_mask = 4'b0001;
    run(3000);
    $display("phase: %s: level %0d when the first stall ends", name, level[0]);
    stall_mask = '0;
    run(400);

    // Stall thread 0 again beside the slow thread
    stall_mask = 4'b0001;
    slow_period[1] = period;
    slow_phase[1] = offset;
    start_bounds(4'b1100);
    masked_on_port[0] = 0;
    start_level = level[0];
    start_checks = share_checks[0];
    checks_seen = share_checks[0];
    start_count = transferred_total;
    first_offers = -1;
    placed = 1'b0;
    was_paused = 1'b0;
    slow_moves = 0;
    slow_total = 0;
    pauses_served = 0;
    for (int i = 0; i < 2400; i++) begin
      step();
      // Only the slow thread ranks above thread 0 in its hold, so leaving the port is its pause
      if (placed && on_port_run[0] == 0 && first_offers < 0) first_offers = masked_on_port[0];
      placed |= on_port_run[0] != 0;
      paused = pause_until[0] >= cycle;
      if (paused && !was_paused) slow_moves = 0;
      if (moved_last[1] != 0) begin
        slow_moves++;
        slow_total++;
      end
      if (share_checks[0] != checks_seen) begin
        checks_seen = share_checks[0];
        if (slow_moves != 0) pauses_served++;
        bound_check(slow_moves != 0,
                    $sformatf("%s: thread 1 does not transfer in a whole pause of thread 0", name));
      end
      was_paused = paused;
    end
    bound_check(first_offers >= 0 && first_offers <= hold_of(start_level),
                $sformatf("%s: first pause of the second stall after %0d offers, level %0d", name,
                          first_offers, start_level));
    bound_check(share_checks[0] - start_checks >= 2,
                $sformatf("%s: %0d whole pauses of thread 0 to judge its share at", name,
                          share_checks[0] - start_checks));
    $display("phase: %s: first pause after %0d offers at level %0d, on the port in %0d of 2400 cycles, %0d shares judged, thread 1 moved in %0d cycles and in %0d pauses, %0.2f slots per cycle, %0d bound checks failed",
             name, first_offers, start_level, masked_on_port[0], share_checks[0] - start_checks,
             slow_total, pauses_served, real'(transferred_total - start_count) / 2400,
             bound_failed - start_bound);
    end_bounds();
  endtask

  // The long hold given in the last cycles of a cut hold's pause ends the pause
  // Threads 1 and 2 alone are held low. Thread 2 takes the free long hold at level 3 (64 offers)
  // and thread 1 is cut after its 8 offers in cycle c, so thread 2's last offer comes in c + 55,
  // or in c + 56 when both are first refused together. Either receipt lies in the pause, so
  // thread 1 counts on from 8 and makes 8 more offers of its 16 before a pause of 112 cycles.
  task automatic cut_pause_receipt(bit last_cycle);
    string name;
    int start_failed;
    int cut_cycle;
    int last_offer;
    int back_cycle;
    int offers;
    int off_cycles;
    int waited;
    name = last_cycle ? "long hold in the last cycle of a cut hold's pause"
        : "long hold in the cycle before the last of a cut hold's pause";
    start_failed = failed;
    reset_unit();
    ready_mode = READY_STALL_MASK;
    active = 4'b0110;
    stall_mask = '0;
    start_bounds('0);
    run(20);

    // Raise thread 2 to level 3 with a gap of 40 cycles
    stall_mask = 4'b0100;
    run(39);
    stall_mask = '0;
    run(1);

    // Point the long hold at thread 1, which takes it free and gives it up at its next ready
    stall_mask = 4'b0010;
    run(1);
    stall_mask = '0;
    run(1);
    check(level[2] == 3 && level[1] == 1 && long_owner < 0 && long_ptr == 1,
          $sformatf("%s: levels %0d and %0d, owner %0d and pointer %0d before the holds", name,
                    level[1], level[2], long_owner, long_ptr));

    // Refuse thread 2, then thread 1
    stall_mask = 4'b0100;
    if (last_cycle) stall_mask = 4'b0110;
    step();
    stall_mask = 4'b0110;

    // Find thread 1's cut and thread 2's last offer
    cut_cycle = -1;
    last_offer = -1;
    waited = 0;
    while ((cut_cycle < 0 || last_offer < 0) && waited < 200) begin
      step();
      waited++;
      if (cut_cycle < 0 && on_port_run[1] == 0) cut_cycle = cycle - 2;
      if (last_offer < 0 && on_port_run[2] == 0) last_offer = cycle - 2;
    end
    check(last_offer - cut_cycle == (last_cycle ? 56 : 55),
          $sformatf("%s: thread 1 cut in %0d, thread 2's last offer in %0d", name, cut_cycle,
                    last_offer));

    // Count thread 1's offers after the pause and the cycles off the port after them
    waited = 0;
    while (on_port_run[1] == 0 && waited < 200) begin
      step();
      waited++;
    end
    back_cycle = cycle - 1;
    offers = 0;
    while (on_port_run[1] != 0 && offers < 200) begin
      offers++;
      step();
    end
    off_cycles = 0;
    while (on_port_run[1] == 0 && off_cycles < 400) begin
      off_cycles++;
      step();
    end
    check(back_cycle == cut_cycle + 57 && offers == hold_of(1) - HoldOffers
          && off_cycles == PauseRatio * hold_of(1),
          $sformatf("%s: thread 1 back in c + %0d for %0d offers, then off the port for %0d cycles",
                    name, back_cycle - cut_cycle, offers, off_cycles));
    $display("phase: %s: thread 1 back in c + %0d for %0d offers, then off the port for %0d cycles, %0d failed",
             name, back_cycle - cut_cycle, offers, off_cycles, failed - start_failed);
    end_bounds();
  endtask

  // Bring thread 0 to level 7 and give it the long hold, with thread 3 asking in a cut hold's pause
  // Thread 0 is held low from reset and then ready once, so its level covers a gap of about 1,000
  // cycles. Threads 1 and 2 turn to a ready once in 8 after thread 0 takes the free hold, and
  // thread 3 is held low until it asks and sits in the pause of a cut hold. Returns the first
  // cycle of the pattern, a cycle in which threads 1 and 2 are ready and thread first is on the
  // port beside the holder.
  task automatic late_asker_setup(string name, int first, output int origin);
    int waited;
    reset_unit();
    ready_mode = READY_STALL_MASK;
    active = '1;
    start_bounds('0);

    // Set thread 0's level from a long gap
    stall_mask = 4'b0001;
    run(1000);
    stall_mask = '0;
    run(1);

    // Let thread 0 take the free long hold
    stall_mask = 4'b0001;
    waited = 0;
    while (long_owner != 0 && waited < 50) begin
      step();
      waited++;
    end
    check(long_owner == 0 && level[0] == 7,
          $sformatf("%s: thread 0 at level %0d, long hold owned by %0d", name, level[0],
                    long_owner));

    // Hold thread 3 low beside threads 1 and 2 ready once in 8
    origin = cycle + 8 - (cycle % 8);
    waited = 0;
    while (waited < 200) begin
      stall_mask = 4'b1111;
      if (cycle >= origin && (cycle - origin) % 8 == 0) stall_mask = 4'b1001;
      if (waited >= 16 && cycle >= origin && (cycle - origin) % 8 == 0 && asking[3]
          && cut_pause[3] && cycle <= pause_until[3] && on_port_run[first] != 0)
        break;
      step();
      waited++;
    end
    check(waited < 200 && long_owner == 0,
          $sformatf("%s: no cut hold's pause of thread 3 to start from, owner %0d", name,
                    long_owner));
    origin = cycle;
  endtask

  // Turn a slow thread that asks for the long hold into a back end ready once in 8
  // Every thread but the holder is ready in the same cycles, once in 8. The row of 32 cycles is
  // judged for threads 1 and 2 from the pattern's start and for thread 3 from the cycle after its
  // second ready, when its last gap is the first of 8 cycles.
  task automatic late_asker_turns_fast(int first);
    string name;
    int origin;
    int judged_from;
    int first_move;
    int longest[Threads];
    int start_bound;
    bit [Threads-1:0] late_now;
    name = $sformatf("late asker turns to a ready once in 8, thread %0d on the port first", first);
    start_bound = bound_failed;
    late_asker_setup(name, first, origin);
    for (int t = 0; t < Threads; t++) longest[t] = 0;
    judged_from = origin + HoldOffers + 1;
    first_move = -1;

    // Run until thread 0's ready ends its hold
    while (cycle < origin + 680) begin
      int k;
      k = cycle - origin;
      stall_mask = (k % 8 == 0) ? 4'b0001 : 4'b1111;
      if (k == 679) stall_mask = '0;
      late_now = u_dut.late;
      step();

      // Trace the first cycles
      if (k < 40) begin
        string port;
        port = "";
        for (int t = 0; t < Threads; t++) begin
          if (on_port_run[t] != 0) port = {port, $sformatf(" t%0d", t)};
        end
        $display("phase: %s: c + %0d on the port%s, ready %b, late %b, thread 3 moved %0d", name,
                 k, port, {ready_last[3], ready_last[2], ready_last[1], ready_last[0]}, late_now,
                 moved_last[3]);
      end
      if (first_move < 0 && moved_last[3] != 0) first_move = k;

      // Judge the ready threads by the row of 32 cycles
      for (int t = 1; t < Threads; t++) begin
        int from;
        int gap;
        from = (t == 3) ? judged_from : origin;
        if (cycle <= from) continue;
        gap = cycle - ((last_move[t] > from) ? last_move[t] : from);
        if (gap > longest[t]) longest[t] = gap;
        bound_check(gap < WaitBound,
                    $sformatf("%s: thread %0d %0d cycles without a transfer, c + %0d", name, t,
                              gap, k));
      end
    end
    check(first_move >= 0, $sformatf("%s: thread 3 never transfers", name));
    $display("phase: %s: thread 3 first transfers in c + %0d, longest gaps t1 %0d t2 %0d t3 %0d from c + %0d, %0d bound checks failed",
             name, first_move, longest[1], longest[2], longest[3], judged_from - origin,
             bound_failed - start_bound);
    end_bounds();
  endtask

  // Displace a thread ready once in 8 from its short hold, and let its ready pass off the port
  // Thread 3 is always ready and aged for 24 cycles while thread 1 is held, so thread 1 loses its
  // place to thread 3 and the holder, and its ready comes while it is off the port. The row of
  // 32 cycles is judged for threads 1 and 2 after the aged stretch.
  task automatic late_asker_displaced();
    string name;
    int origin;
    int aged_end;
    int waited;
    int longest[Threads];
    int start_bound;
    int late_cycles;
    bit displaced_at_ready;
    bit asked_at_ready;
    name = "thread ready once in 8 displaced from its short hold";
    start_bound = bound_failed;
    late_asker_setup(name, 1, origin);
    for (int t = 0; t < Threads; t++) longest[t] = 0;

    // Wait for thread 1 held in the middle of its short hold
    waited = 0;
    while (waited < 200) begin
      int k;
      k = cycle - origin;
      stall_mask = (k % 8 == 0) ? 4'b0001 : 4'b0111;
      if (on_port_run[1] >= 2 && k % 8 >= 2 && k % 8 <= 4) break;
      step();
      waited++;
    end
    check(waited < 200, $sformatf("%s: thread 1 never held", name));

    // Age thread 3 over thread 1's ready
    aged_force[3] = 1'b1;
    aged_end = cycle + 24;
    displaced_at_ready = 1'b0;
    asked_at_ready = 1'b0;
    late_cycles = 0;
    while (cycle < origin + 600) begin
      int k;
      k = cycle - origin;
      if (cycle == aged_end) aged_force[3] = 1'b0;
      stall_mask = (k % 8 == 0) ? 4'b0001 : 4'b0111;
      if (k % 8 == 0 && cycle < aged_end && u_dut.shown_q[1] == '0) begin
        displaced_at_ready |= u_dut.displaced_q[1];
        asked_at_ready |= u_dut.ask_q[1];
      end
      if (cycle >= aged_end && u_dut.late[1]) late_cycles++;
      step();

      // Judge threads 1 and 2 after the aged stretch
      for (int t = 1; t < 3; t++) begin
        int gap;
        if (cycle <= aged_end) continue;
        gap = cycle - ((last_move[t] > aged_end) ? last_move[t] : aged_end);
        if (gap > longest[t]) longest[t] = gap;
        bound_check(gap < WaitBound,
                    $sformatf("%s: thread %0d %0d cycles without a transfer after the aged stretch",
                              name, t, gap));
      end
    end
    check(asked_at_ready, $sformatf("%s: thread 1 not asking at a ready off the port", name));
    $display("phase: %s: at a ready off the port thread 1 asked %0d and was displaced %0d, ranked late in %0d cycles after the aged stretch, longest gaps t1 %0d t2 %0d, %0d bound checks failed",
             name, asked_at_ready, displaced_at_ready, late_cycles, longest[1], longest[2],
             bound_failed - start_bound);
    end_bounds();
  endtask

  // Reset the unit with whatever it holds, and start every thread on a new stream
  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(be_slot == '0, "port cleared at once by reset");
    reset_model();
    for (int t = 0; t < Threads; t++) begin
      pending[t].delete();
      squash_next[t] = '0;
      new_stream(t);
    end
    squash = '0;
    repeat (2) @(posedge clk);
    #1;
    check(held == '0, "skids empty in reset");
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Clear the model's hold state, as reset does
  function automatic void reset_model();
    long_owner = -1;
    long_ptr = 0;
    holder_due = -1;
    holder_outranked = 1'b0;
    holder_leads = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      refusals[t] = 0;
      level[t] = 1;
      ready_gap[t] = 0;
      for (int g = 0; g < RecentGaps; g++) recent_level[t][g] = 1;
      asking[t] = 1'b0;
      pause_until[t] = -1;
      pause_full[t] = 1'b0;
      cut_pause[t] = 1'b0;
      from_cut[t] = 1'b0;
      held_model[t] = 1'b0;
      outranked[t] = 1'b0;
      displaced[t] = 1'b0;
      fresh[t] = 1'b0;
      fresh_pending[t] = 1'b0;
      restarting[t] = 1'b0;
      share_sum[t] = 0;
      share_low[t] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    real rate;
    int long_periods[];
    int random_draws;
    // Derive the stream from the simulator's seed
    seed = {32'($urandom()), 32'($urandom())} * 64'h9e37_79b9_7f4a_7c15 + 64'h0dd_ba11_5eed_0001;
    rng_state = seed | 1;
    draw_state = (seed ^ 64'h5bd1_e995_2b3c_4d5e) | 1;
    report_limit = MaxReports;
    long_periods = '{50, 64, 100, 128, 129, 130, 200, 400, 1000};
    cycle = 0;
    transferred_total = 0;
    busy_cycles = 0;
    full_cycles = 0;
    max_per_cycle = 0;
    max_lane_wait = 0;
    aged_checks = 0;
    restart_checks = 0;
    pd_squashes = 0;
    be_squashes = 0;
    unknown_holds = 0;
    squash_cycle_takes = 0;
    long_takes = 0;
    long_passes = 0;
    cut_receipts = 0;
    long_ends = 0;
    long_ends_from_cut = 0;
    spent_ends = 0;
    cut_holds = 0;
    share_margin = -1000000;
    bound_failed = 0;
    avail_mode = 0;
    active = '1;
    aged_force = '0;
    stall_mask = '0;
    ready_mode = READY_RANDOM;
    ready_period = 1;
    special_thread = 0;
    for (int t = 0; t < Threads; t++) begin
      gap_left[t] = 0;
      slow_period[t] = 0;
      slow_phase[t] = 0;
      share_checks[t] = 0;
    end
    reset_model();
    bound_threads = '0;
    max_no_transfer = 0;
    redirect_percent = 0;
    transfer_percent = 0;
    fault_permille = 0;
    unknown_percent = 0;
    for (int t = 0; t < Threads; t++) begin
      generation[t] = 0;
      serial[t] = 0;
      transferred[t] = 0;
      squash_next[t] = '0;
      lane_wait[t] = 0;
      raise_from[t] = 0;
      on_port_run[t] = 0;
      supply[t] = -1;
      no_transfer[t] = 0;
      phase_transferred[t] = 0;
      last_move[t] = 0;
      ready_last[t] = 1'b0;
      moved_last[t] = 0;
      new_stream(t);
    end
    group = '0;
    squash = '0;
    be_ready = '0;
    wait_count = '0;
    aging_limit = 4'd8;
    pd_slot = '0;
    pd_take = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(be_slot == '0 && held == '0, "port empty in reset");
    @(negedge clk);
    rst_n = 1'b1;

    // First cycle after reset: every thread offers a full group at once
    phase("first cycle", 1, 0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    check(take[0] != '0 || take[1] != '0 || take[2] != '0 || take[3] != '0,
          "groups accepted in the first cycle after reset");

    // Full rate: eight slots per cycle from two threads
    phase("full rate", 2000, 0, 100, 0, 0, 0, 0, 0, 0, 1'b1);
    rate = real'(transferred[0] + transferred[1] + transferred[2] + transferred[3]) / cycle;
    check(rate >= 7.9, $sformatf("full-rate port averages %0.2f slots per cycle", rate));
    check(max_per_cycle == Lanes, "port reaches eight slots in a cycle");

    // Short groups: the second thread fills the rest of the lanes
    phase("short groups", 2000, 1, 100, 0, 0, 0, 0, 0, 0, 1'b1);

    // Periodic ready: every thread keeps transferring
    pattern_phase("ready in turn over four threads", 2000, READY_TURNS, 4, 0, 4'b1111);
    pattern_phase("ready in turn over three threads", 2000, READY_TURNS, 3, 0, 4'b0111);
    pattern_phase("thread 0 ready one cycle in 3", 1000, READY_ONE_SLOW, 3, 0, 4'b1111);
    pattern_phase("thread 1 ready one cycle in 4", 1000, READY_ONE_SLOW, 4, 1, 4'b1111);
    pattern_phase("thread 2 ready one cycle in 5", 1000, READY_ONE_SLOW, 5, 2, 4'b1111);
    pattern_phase("ready two cycles in four", 2000, READY_PAIRS, 4, 0, 4'b1111);
    pattern_phase("ready after gaps of up to 7 cycles", 4000, READY_GAPS, HoldOffers, 0, 4'b1111);

    // Periods of one thread's ready, alone and beside ready threads
    for (int period = 1; period <= 40; period++) begin
      period_phase(period, 1'b1);
      period_phase(period, 1'b0);
    end
    foreach (long_periods[i]) begin
      period_phase(long_periods[i], 1'b1);
      period_phase(long_periods[i], 1'b0);
    end

    // Holds against restarts and lone slots
    restart_beside_held();
    restart_beside_held_restarts();
    lone_slot();

    // One slow thread beside threads ready one in 8
    slow_set_phase("slow 9/0 beside eighths", '{9, 8, 8, 8}, '{0, 7, 3, 1}, -1);
    slow_set_phase("slow 11/4 beside eighths", '{11, 8, 8, 8}, '{4, 7, 3, 1}, -1);
    slow_set_phase("slow 12/5 beside eighths", '{12, 8, 8, 8}, '{5, 1, 2, 6}, -1);
    slow_set_phase("slow 13/3 beside eighths", '{8, 13, 8, 8}, '{7, 3, 1, 4}, -1);
    slow_set_phase("slow 23/15 beside eighths", '{8, 8, 23, 8}, '{0, 4, 15, 2}, -1);
    slow_set_phase("slow 40/1 beside eighths", '{8, 8, 8, 40}, '{7, 6, 5, 1}, -1);
    slow_set_phase("slow 64/30 beside eighths", '{64, 8, 8, 8}, '{30, 7, 7, 7}, -1);
    slow_set_phase("slow 16/11 33/28 24/17 beside an eighth", '{16, 33, 8, 24}, '{11, 28, 0, 17}, -1);
    slow_set_phase("slow 33/17 24/16 17/0 beside an eighth", '{33, 24, 8, 17}, '{17, 16, 4, 0}, -1);
    slow_set_phase("slow 129/0 130/32 beside ready threads", '{129, 130, 1, 1}, '{0, 32, 0, 0}, -1);
    slow_set_phase("slow 130/7 beside eighths", '{130, 8, 8, 8}, '{7, 7, 3, 1}, -1);
    slow_set_phase("slow 200/0 beside eighths", '{8, 200, 8, 8}, '{5, 0, 3, 1}, -1);

    // Two slow threads beside two always-ready threads
    slow_set_phase("slow 9/0 9/4", '{9, 9, 0, 0}, '{0, 4, 0, 0}, -1);
    slow_set_phase("slow 12/5 30/0", '{12, 30, 0, 0}, '{5, 0, 0, 0}, -1);
    slow_set_phase("slow 20/3 33/5", '{20, 33, 0, 0}, '{3, 5, 0, 0}, -1);
    slow_set_phase("slow 43/0 64/21", '{43, 64, 0, 0}, '{0, 21, 0, 0}, -1);
    slow_set_phase("slow 64/10 17/2", '{64, 17, 0, 0}, '{10, 2, 0, 0}, -1);
    slow_set_phase("slow 50/7 50/31", '{50, 50, 0, 0}, '{7, 31, 0, 0}, -1);

    // Two slow threads beside threads ready one in 8, in cycles 1 and 7 modulo 8
    slow_set_phase("slow 23/15 23/21 beside eighths", '{8, 23, 8, 23}, '{7, 8, 1, 2}, -1);
    slow_set_phase("slow 9/0 13/5 beside eighths", '{8, 9, 8, 13}, '{7, 0, 1, 8}, -1);
    slow_set_phase("slow 11/3 17/8 beside eighths", '{8, 11, 8, 17}, '{7, 8, 1, 9}, -1);
    slow_set_phase("slow 16/2 29/11 beside eighths", '{8, 16, 8, 29}, '{7, 14, 1, 18}, -1);
    slow_set_phase("slow 20/6 41/9 beside eighths", '{8, 20, 8, 41}, '{7, 14, 1, 32}, -1);
    slow_set_phase("slow 31/4 37/20 beside eighths", '{8, 31, 8, 37}, '{7, 27, 1, 17}, -1);
    slow_set_phase("slow 12/5 64/30 beside eighths", '{8, 12, 8, 64}, '{7, 7, 1, 34}, -1);
    slow_set_phase("slow 40/1 57/33 beside eighths", '{8, 40, 8, 57}, '{7, 39, 1, 24}, -1);
    slow_set_phase("slow 19/0 19/9 beside eighths", '{8, 19, 8, 19}, '{7, 0, 1, 10}, -1);

    // Two slow threads beside an always-ready thread that is aged in long stretches
    slow_set_phase("slow 13/3 39/5 beside aged thread 0", '{0, 13, 39, 0}, '{0, 3, 5, 0}, 0);
    slow_set_phase("slow 15/3 38/5 beside aged thread 0", '{0, 15, 38, 0}, '{0, 3, 5, 0}, 0);
    slow_set_phase("slow 20/3 40/5 beside aged thread 0", '{0, 20, 40, 0}, '{0, 3, 5, 0}, 0);
    slow_set_phase("slow 55/3 38/5 beside aged thread 0", '{0, 55, 38, 0}, '{0, 3, 5, 0}, 0);

    // Three slow threads beside one always-ready thread
    slow_set_phase("slow 15/1 30/4 30/2", '{15, 30, 30, 0}, '{1, 4, 2, 0}, -1);
    slow_set_phase("slow 24/3 40/11 9/5", '{24, 40, 9, 0}, '{3, 11, 5, 0}, -1);
    random_draws = 10;
    for (int i = 0; i < random_draws; i++) random_slow_set("slow three", 4'b0111);

    // Four slow threads
    slow_set_phase("slow 9/0 17/3 33/7 64/11", '{9, 17, 33, 64}, '{0, 3, 7, 11}, -1);
    for (int i = 0; i < 4; i++) random_slow_set("slow four", 4'b1111);

    // Thread 3 ready at least once in 8 beside three slow threads, from reset
    slow_set_from_reset("holder new to the port moves the turn", '{15, 12, 24, 7}, '{0, 6, 13, 5});
    slow_set_from_reset("held remainder and holder stays", '{19, 24, 15, 5}, '{6, 6, 3, 1});
    slow_set_from_reset("cut in the cycle of the receipt", '{11, 21, 24, 5}, '{10, 6, 22, 3});

    // A slow thread that asks turns to a ready once in 8, from reset
    late_asker_turns_fast(1);
    late_asker_turns_fast(2);
    late_asker_displaced();

    random_draws = 40;
    for (int i = 0; i < random_draws; i++) random_gaps_beside_slow();

    // Back ends held low leave the port to the others, each phase from level 0
    $display("phase: reset before the held-low phases");
    reset_unit();
    held_low_phase("thread 3 held low", 4000, 4'b1000);
    reset_unit();
    held_low_phase("threads 2 and 3 held low", 4000, 4'b1100);
    reset_unit();
    held_low_phase("threads 1 to 3 held low", 4000, 4'b1110);
    reset_unit();
    slow_then_low(200);
    low_then_fast(4'b1100, 3000, 1000);
    reset_unit();
    stall_twice(23, 5);
    reset_unit();
    stall_twice(11, 3);
    cut_pause_receipt(1'b0);
    cut_pause_receipt(1'b1);

    phase("ready backpressure", 5000, 1, 50, 3, 10, 10, 2, 1, 0, 1'b0);
    phase("stalled back end", 3000, 0, 10, 3, 10, 10, 2, 1, 0, 1'b0);
    phase("redirects and holds", 4000, 1, 80, 10, 20, 25, 5, 2, 0, 1'b0);
    phase("aging", 4000, 2, 70, 3, 10, 10, 3, 1, 40, 1'b0);
    phase("sparse", 2000, 2, 90, 3, 10, 10, 3, 1, 0, 1'b1);

    // Reset with slots in the skids and on the port
    $display("phase: reset in mid-traffic");
    avail_mode = 0;
    ready_percent = 30;
    run(200);
    reset_unit();
    phase("after reset", 3000, 1, 60, 5, 10, 10, 3, 1, 10, 1'b0);

    $display("coverage: predecode squashes %0d, back-end squashes %0d, aged checks %0d, restart checks %0d",
             pd_squashes, be_squashes, aged_checks, restart_checks);
    $display("coverage: takes in a predecode squash cycle %0d, short takes %0d, longest lane wait %0d",
             squash_cycle_takes, unknown_holds, max_lane_wait);
    $display("coverage: long hold taken free %0d, passed on %0d, given in a cut hold's pause %0d, cut holds %0d",
             long_takes, long_passes, cut_receipts, cut_holds);
    $display("coverage: long holds used up %0d, of them going on from a cut hold's 8 offers %0d, ended at once at level 0 %0d",
             long_ends, long_ends_from_cut, spent_ends);
    $display("coverage: shares judged %0d %0d %0d %0d, closest margin %0d, %0d bound checks failed",
             share_checks[0], share_checks[1], share_checks[2], share_checks[3], share_margin,
             bound_failed);
    check(pd_squashes > 0 && be_squashes > 0 && aged_checks > 0 && restart_checks > 0
          && squash_cycle_takes > 0,
          "random phases reached squashes of both kinds, aging and takes in a predecode squash cycle");
    check(long_takes > 0 && long_passes > 0 && cut_receipts > 0 && long_ends_from_cut > 0
          && cut_holds > 0,
          "the long hold was taken, passed on, given in a cut hold's pause and used up from there");

    finish_test("deliver test");
  end

endmodule
