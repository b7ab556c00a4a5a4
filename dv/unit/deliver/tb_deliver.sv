// Deliver unit testbench

module tb_deliver;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int SkidDepth = MnuDefaultCfg.skid_depth;
  localparam int MaxReports = 30;
  localparam int SourceDepth = 24;

  // Port hold and pause of a refused thread, and the wait bound that follows from them
  localparam int HoldOffers = 8;
  localparam int HoldLimit = 128;
  localparam int PauseRatio = 7;
  localparam int QuickOffers = 4;
  localparam int WaitBound = 4 * HoldOffers;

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

  function automatic int unsigned rnd();
    return 32'(xorshift64(rng_state));
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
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
  squash_t squash_next[Threads];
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
  bit raised[Threads];
  int raise_from[Threads];
  int ready_percent;
  int backend_permille;
  int aging_percent;
  bit check_wait;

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

  // The model's hold rule: refused offers in a row, the hold length, then the pause
  int refusals[Threads];
  int long_turn;
  bit long_req[Threads];
  int hold_length[Threads];
  int pause_until[Threads];
  bit held_model[Threads];
  bit outranked[Threads];
  bit restarting[Threads];
  int on_port_run[Threads];
  bit [Threads-1:0] bound_threads;
  int no_transfer[Threads];
  int max_no_transfer;
  int phase_transferred[Threads];
  int stalled_on_port;
  int stalled_run;
  int stalled_longest_run;
  int masked_on_port[Threads];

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
      READY_SLOW_SET: return slow_period[t] == 0 || ((cycle + slow_phase[t]) % slow_period[t]) == 0;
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
    bit aged_now[Threads];

    // Drive this cycle's inputs
    for (int t = 0; t < Threads; t++) begin
      squash[t] = squash_next[t];
      squash_next[t] = '0;
      be_ready[t] = ready_of(t);
      wait_count[t] = chance(aging_percent) ? WaitW'(rnd_range(0, 20)) : '0;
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
      for (int t = 0; t < Threads; t++) any_flush |= squash[t].valid && squash[t].backend;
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
      check(!(squash[t].valid && squash[t].backend),
            $sformatf("lane %0d offers thread %0d in its back-end squash cycle", l, t));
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
      check(!(squash[t].valid && squash[t].backend && served >= 0),
            $sformatf("thread %0d fed in its back-end squash cycle", t));
      if (squash[t].valid && !squash[t].backend && take[t] != '0) squash_cycle_takes++;
      if (served < 0) begin
        check(take[t] == '0, $sformatf("thread %0d takes %0d without a predecode port", t, take[t]));
      end else begin
        int room;
        int transfer_now;
        transfer_now = (be_ready[t] && !(squash[t].valid && squash[t].backend)) ? shown[t] : 0;
        room = SkidDepth - (pending[t].size() - transfer_now);
        if (squash[t].valid && squash[t].backend) room = SkidDepth;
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

    // Keep held threads on the port and pausing ones off it
    // A held thread gives its place only to an aged or restarting thread.
    for (int t = 0; t < Threads; t++) begin
      if (held_model[t] && !outranked[t] && !(squash[t].valid && squash[t].backend)) begin
        check(shown[t] != 0, $sformatf("thread %0d refused but not offered again", t));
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
      int long_thread;
      int refused_count[Threads];
      bit refused_now[Threads];
      bit long_before[Threads];
      long_thread = -1;
      for (int t = 0; t < Threads; t++) begin
        bit flushed;
        flushed = squash[t].valid && squash[t].backend;
        long_before[t] = shown[t] != 0 && refusals[t] >= HoldOffers;
        refused_now[t] = shown[t] != 0 && !be_ready[t];
        if (shown[t] != 0 && be_ready[t] && refusals[t] < QuickOffers) hold_length[t] = HoldOffers;
        if (be_ready[t] || flushed) refusals[t] = 0;
        else if (refused_now[t]) refusals[t]++;
        refused_count[t] = refusals[t];
      end

      // Let one thread at a time go past its eighth offer
      // The holder keeps it. Otherwise a thread at its eighth offer starts it, the first from the
      // long-hold turn, unless the turn names another thread that asks for it.
      for (int k = 0; k < Threads; k++) begin
        int t;
        t = (long_turn + k) % Threads;
        if (long_thread < 0 && refused_now[t] && long_before[t] && refusals[t] < hold_length[t])
          long_thread = t;
      end
      for (int k = 0; k < Threads; k++) begin
        int t;
        t = (long_turn + k) % Threads;
        if (long_thread < 0 && refused_now[t] && refusals[t] == HoldOffers
            && refusals[t] < hold_length[t] && (!long_req[long_turn] || t == long_turn))
          long_thread = t;
      end
      for (int t = 0; t < Threads; t++) begin
        holds_next[t] = refused_now[t] && refusals[t] < hold_length[t]
            && (refusals[t] < HoldOffers || t == long_thread);
        // Ask for the long hold after a cut hold
        if (refused_now[t] && refusals[t] >= HoldOffers && refusals[t] < hold_length[t]
            && !holds_next[t])
          long_req[t] = 1'b1;
        if ((holds_next[t] && refusals[t] >= HoldOffers) || (shown[t] != 0 && be_ready[t])
            || squash[t].valid)
          long_req[t] = 1'b0;
        if (refused_now[t] && !holds_next[t]) begin
          pause_until[t] = cycle + PauseRatio * hold_length[t];
          if (hold_length[t] < HoldLimit) hold_length[t] *= 2;
          refusals[t] = 0;
        end else if ((be_ready[t] || (squash[t].valid && squash[t].backend))
                     && pause_until[t] > cycle + 1) begin
          pause_until[t] = cycle + 1;
        end
        paused_next[t] = cycle + 1 <= pause_until[t];
      end

      // Move the long-hold turn to the next asking thread when a long hold ends
      for (int t = 0; t < Threads; t++) begin
        if (long_before[t] && !holds_next[t]) begin
          long_turn = (t + 1) % Threads;
          for (int k = Threads - 1; k > 0; k--) begin
            if (long_req[(t+k)%Threads]) long_turn = (t + k) % Threads;
          end
        end
      end
    end

    // Note who can take a held thread's place
    for (int t = 0; t < Threads; t++) begin
      aged_now[t] = wait_count[t] >= WaitW'(aging_limit);
    end
    for (int t = 0; t < Threads; t++) begin
      outranked[t] = 1'b0;
      for (int u = 0; u < Threads; u++) begin
        if (u != t && (aged_now[u] || (restarting[u] && group[u].valid))) outranked[t] = 1'b1;
      end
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

    // Aged threads with a group and room take the picks that held threads leave
    // The choice is made before this cycle's ready is known, so room counts the shown slots as
    // gone.
    begin
      int aged_ready;
      int aged_held;
      int aged_served;
      int holds;
      aged_ready = 0;
      aged_held = 0;
      aged_served = 0;
      holds = 0;
      for (int t = 0; t < Threads; t++) begin
        if (holds_next[t]) holds++;
        if (wait_count[t] >= WaitW'(aging_limit) && group[t].valid
            && !(squash[t].valid && squash[t].backend)
            && (pending[t].size() - shown[t]) < SkidDepth && !paused_next[t]) begin
          if (holds_next[t]) aged_held++;
          else aged_ready++;
          for (int p = 0; p < FetchPorts; p++) begin
            if (pd_group[p].valid && int'(pd_group[p].thread) == t) aged_served++;
          end
        end
      end
      if (aged_ready + aged_held != 0) begin
        int want;
        want = aged_ready + aged_held;
        aged_checks++;
        check(aged_served == ((want < FetchPorts) ? want : FetchPorts),
              $sformatf("%0d aged threads ready and %0d held beside %0d holds, but %0d fed",
                        aged_ready, aged_held, holds, aged_served));
      end
    end

    // Feed a restart's first group unless two aged or restarting threads go ahead
    // The rank lasts until the group is fed, so a restart passed over in one cycle keeps it.
    for (int t = 0; t < Threads; t++) begin
      if (restarting[t] && group[t].valid && !(squash[t].valid && squash[t].backend)
          && (pending[t].size() - shown[t]) < SkidDepth && !paused_next[t]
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
    // A cycle in which a refused thread keeps its pick does not count.
    for (int t = 0; t < Threads; t++) begin
      bit any_held;
      any_held = 1'b0;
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
    if (ready_mode == READY_STALL_MASK) begin
      for (int t = 0; t < Threads; t++) begin
        if (stall_mask[t] && shown[t] != 0) masked_on_port[t]++;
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
      if (be_ready[t] && !(squash[t].valid && squash[t].backend)) begin
        for (int k = 0; k < shown[t]; k++) begin
          void'(pending[t].pop_front());
          transferred[t]++;
          phase_transferred[t]++;
          moved++;
          moved_thread++;
        end
      end

      // Bound the cycles a thread holds slots without a transfer
      if (holding[t] && moved_thread == 0) begin
        no_transfer[t]++;
      end else begin
        no_transfer[t] = 0;
      end
      if (bound_threads[t]) begin
        if (no_transfer[t] > max_no_transfer) max_no_transfer = no_transfer[t];
        check(no_transfer[t] < WaitBound,
              $sformatf("thread %0d holds slots for %0d cycles without a transfer", t,
                        no_transfer[t]));
      end
    end
    transferred_total += moved;
    if (moved != 0) busy_cycles++;
    if (moved == Lanes) full_cycles++;
    if (moved > max_per_cycle) max_per_cycle = moved;

    for (int t = 0; t < Threads; t++) begin
      if (squash[t].valid && squash[t].backend) begin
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
      if (squash[t].valid && squash[t].backend) begin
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

  // Full groups under a ready pattern, with every thread's wait bounded
  task automatic pattern_phase(string name, int cycles, ready_mode_e mode, int period, int thread,
                               bit [Threads-1:0] threads);
    string shares;
    int total;
    ready_mode = mode;
    ready_period = period;
    special_thread = thread;
    active = threads;
    bound_threads = '1;
    max_no_transfer = 0;
    for (int t = 0; t < Threads; t++) begin
      phase_transferred[t] = 0;
      no_transfer[t] = 0;
    end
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
    ready_mode = READY_RANDOM;
    active = '1;
    bound_threads = '0;
  endtask

  // One thread's back end stalls for the whole phase while the others take every slot
  task automatic stall_phase(string name, int cycles, int thread);
    int allowed;
    ready_mode = READY_ONE_STALLED;
    special_thread = thread;
    stalled_on_port = 0;
    stalled_run = 0;
    stalled_longest_run = 0;
    max_no_transfer = 0;
    bound_threads = '1;
    bound_threads[thread] = 1'b0;
    for (int t = 0; t < Threads; t++) no_transfer[t] = 0;
    phase(name, cycles, 0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    allowed = cycles / (PauseRatio + 1) + HoldLimit;
    $display("phase: %s: thread %0d on the port in %0d cycles, at most %0d in a row", name, thread,
             stalled_on_port, stalled_longest_run);
    $display("phase: %s: longest run of another thread without a transfer %0d cycles", name,
             max_no_transfer);
    check(stalled_longest_run <= HoldLimit,
          $sformatf("stalled thread %0d held the port for %0d cycles in a row", thread,
                    stalled_longest_run));
    check(stalled_on_port <= allowed,
          $sformatf("stalled thread %0d on the port in %0d of %0d cycles, %0d allowed", thread,
                    stalled_on_port, cycles, allowed));
    ready_mode = READY_RANDOM;
    bound_threads = '0;
  endtask

  // Several stalled back ends share the port with the ready threads
  // Each stalled thread is on the port in at most one cycle in eight, plus one longest hold.
  task automatic stall_mask_phase(string name, int cycles, bit [Threads-1:0] mask);
    int allowed;
    int start_count;
    string shares;
    ready_mode = READY_STALL_MASK;
    stall_mask = mask;
    max_no_transfer = 0;
    bound_threads = ~mask;
    for (int t = 0; t < Threads; t++) begin
      no_transfer[t] = 0;
      masked_on_port[t] = 0;
    end
    start_count = transferred_total;
    phase(name, cycles, 0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    allowed = cycles / (PauseRatio + 1) + HoldLimit;
    shares = "";
    for (int t = 0; t < Threads; t++) begin
      if (mask[t]) begin
        shares = {shares, $sformatf(" t%0d %0d", t, masked_on_port[t])};
        check(masked_on_port[t] <= allowed,
              $sformatf("stalled thread %0d on the port in %0d of %0d cycles, %0d allowed", t,
                        masked_on_port[t], cycles, allowed));
      end
    end
    $display("phase: %s: port cycles of the stalled threads%s of %0d, %0.2f slots per cycle", name,
             shares, cycles, real'(transferred_total - start_count) / cycles);
    stall_mask = '0;
    ready_mode = READY_RANDOM;
    bound_threads = '0;
  endtask

  // One thread ready one cycle in every period, alone or beside ready threads
  // Up to 8 the delivery bound applies. Above it the thread must settle within 8 periods to a
  // transfer every period and never go 5 periods without one.
  task automatic period_phase(int period, bit alone);
    int cycles;
    int start;
    int longest;
    int settled;
    int start_failed;
    start_failed = failed;
    cycles = (10 * period + 200 > 400) ? 10 * period + 200 : 400;
    ready_mode = READY_ONE_SLOW;
    ready_period = period;
    special_thread = 0;
    active = alone ? 4'b0001 : 4'b1111;
    bound_threads = (period <= HoldOffers) ? 4'b1111 : 4'b1110;
    max_no_transfer = 0;
    for (int t = 0; t < Threads; t++) no_transfer[t] = 0;
    traffic(0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    start = cycle;
    longest = 0;
    settled = 0;
    for (int i = 0; i < cycles; i++) begin
      step();
      if (no_transfer[0] > longest) longest = no_transfer[0];
      if (period > HoldOffers) begin
        check(no_transfer[0] < 5 * period,
              $sformatf("ready one in %0d: thread 0 holds slots for %0d cycles without a transfer",
                        period, no_transfer[0]));
        if (cycle - start > 8 * period) begin
          if (no_transfer[0] > settled) settled = no_transfer[0];
          check(no_transfer[0] < period,
                $sformatf("ready one in %0d: %0d cycles without a transfer after settling", period,
                          no_transfer[0]));
        end
      end
    end
    $display("phase: ready one in %0d, %s: longest run without a transfer %0d, %0d settled, %0d failed",
             period, alone ? "alone" : "beside ready threads", longest, settled,
             failed - start_failed);
    ready_mode = READY_RANDOM;
    active = '1;
    bound_threads = '0;
  endtask

  // Several threads ready one cycle in their own period beside ready threads
  // After 2,500 cycles a slow thread must transfer at least once in every 2 (P1 + P2) cycles when
  // two are slow. Three slow threads are only reported, because one of them can starve.
  task automatic slow_set_phase(int period_a, int phase_a, int period_b, int phase_b,
                                int period_c, int phase_c);
    int start_failed;
    int limit;
    int longest[Threads];
    int periods[3];
    int phases[3];
    int slow_count;
    start_failed = failed;
    periods = '{period_a, period_b, period_c};
    phases = '{phase_a, phase_b, phase_c};
    slow_count = (period_c == 0) ? 2 : 3;
    limit = 2 * (period_a + period_b);
    for (int t = 0; t < Threads; t++) begin
      slow_period[t] = (t < 3) ? periods[t] : 0;
      slow_phase[t] = (t < 3) ? phases[t] : 0;
      longest[t] = 0;
      no_transfer[t] = 0;
    end
    ready_mode = READY_SLOW_SET;
    active = 4'b1111;
    bound_threads = (slow_count == 2) ? 4'b1100 : 4'b1000;
    max_no_transfer = 0;
    traffic(0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    for (int i = 0; i < 5000; i++) begin
      step();
      if (i >= 2500) begin
        for (int t = 0; t < slow_count; t++) begin
          if (no_transfer[t] > longest[t]) longest[t] = no_transfer[t];
          if (slow_count == 2) begin
            check(no_transfer[t] < limit,
                  $sformatf("slow threads %0d and %0d: thread %0d %0d cycles without a transfer",
                            period_a, period_b, t, no_transfer[t]));
          end
        end
      end
    end
    $display("phase: ready one in %0d, %0d and %0d beside ready threads: longest runs %0d, %0d, %0d, %0d failed",
             period_a, period_b, period_c, longest[0], longest[1], longest[2],
             failed - start_failed);
    ready_mode = READY_RANDOM;
    for (int t = 0; t < Threads; t++) slow_period[t] = 0;
    bound_threads = '0;
  endtask

  // Two slow threads beside two threads ready one cycle in 8
  // Threads 1 and 3 are ready in the cycles whose number modulo their period is the given residue,
  // threads 0 and 2 in cycles 1 and 7 modulo 8. The fast threads keep the delivery bound, and
  // after 2,500 cycles each slow thread must transfer at least once in every 2 (P1 + P2) cycles.
  task automatic slow_pair_beside_eighths(int period_a, int residue_a, int period_b,
                                          int residue_b);
    int start_failed;
    int limit;
    int longest[Threads];
    int periods[Threads];
    int residues[Threads];
    start_failed = failed;
    periods = '{HoldOffers, period_a, HoldOffers, period_b};
    residues = '{1, residue_a, 7, residue_b};
    limit = 2 * (period_a + period_b);
    for (int t = 0; t < Threads; t++) begin
      slow_period[t] = periods[t];
      slow_phase[t] = (periods[t] - residues[t] % periods[t]) % periods[t];
      longest[t] = 0;
      no_transfer[t] = 0;
    end
    ready_mode = READY_SLOW_SET;
    active = 4'b1111;
    bound_threads = 4'b0101;
    max_no_transfer = 0;
    traffic(0, 100, 0, 0, 0, 0, 0, 0, 1'b0);
    for (int i = 0; i < 6000; i++) begin
      step();
      if (i >= 2500) begin
        for (int t = 1; t < Threads; t += 2) begin
          if (no_transfer[t] > longest[t]) longest[t] = no_transfer[t];
          check(no_transfer[t] < limit,
                $sformatf("slow threads %0d and %0d beside eighths: thread %0d %0d cycles without a transfer",
                          period_a, period_b, t, no_transfer[t]));
        end
      end
    end
    $display("phase: ready one in %0d and %0d beside threads ready one in 8: longest runs %0d, %0d, fast threads %0d, %0d failed",
             period_a, period_b, longest[1], longest[3], max_no_transfer, failed - start_failed);
    ready_mode = READY_RANDOM;
    for (int t = 0; t < Threads; t++) slow_period[t] = 0;
    bound_threads = '0;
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
    while (!(on_port_run[0] == 1 && on_port_run[1] == 1 && !restarting[2]) && waited < 2000) begin
      step();
      waited++;
    end
    stall_pair = 1'b1;
    run(3);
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

    // Refuse one lone slot for its whole hold
    run(3);
    supply[0] = 1;
    script_ready = 1'b0;
    waited = 0;
    while (on_port_run[0] == 0 && waited < 100) begin
      step();
      waited++;
    end
    hold = hold_length[0];
    longest = 0;
    // Stop a port that never lets go after two of the longest holds
    while (on_port_run[0] != 0 && longest <= 2 * HoldLimit) begin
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

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    real rate;
    int long_periods[] = '{50, 64, 100, 128};
    // Derive the stream from the simulator's seed
    seed = {32'($urandom()), 32'($urandom())} * 64'h9e37_79b9_7f4a_7c15 + 64'h0dd_ba11_5eed_0001;
    rng_state = seed | 1;
    report_limit = MaxReports;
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
    avail_mode = 0;
    active = '1;
    ready_mode = READY_RANDOM;
    ready_period = 1;
    special_thread = 0;
    for (int t = 0; t < Threads; t++) begin
      gap_left[t] = 0;
      slow_period[t] = 0;
      slow_phase[t] = 0;
    end
    long_turn = 0;
    for (int t = 0; t < Threads; t++) long_req[t] = 1'b0;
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
      refusals[t] = 0;
      hold_length[t] = HoldOffers;
      pause_until[t] = -1;
      held_model[t] = 1'b0;
      outranked[t] = 1'b0;
      restarting[t] = 1'b0;
      on_port_run[t] = 0;
      supply[t] = -1;
      no_transfer[t] = 0;
      phase_transferred[t] = 0;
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

    // Two and three slow threads share the long hold
    slow_set_phase(9, 0, 9, 4, 0, 0);
    slow_set_phase(12, 5, 30, 0, 0, 0);
    slow_set_phase(20, 3, 33, 5, 0, 0);
    slow_set_phase(43, 0, 64, 21, 0, 0);
    slow_set_phase(64, 10, 17, 2, 0, 0);
    slow_set_phase(50, 7, 50, 31, 0, 0);
    slow_set_phase(15, 1, 30, 4, 30, 2);
    slow_set_phase(24, 3, 40, 11, 9, 5);

    // Two slow threads beside threads ready one in 8 take the long hold in turn
    slow_pair_beside_eighths(23, 15, 23, 21);
    slow_pair_beside_eighths(9, 0, 13, 5);
    slow_pair_beside_eighths(11, 3, 17, 8);
    slow_pair_beside_eighths(16, 2, 29, 11);
    slow_pair_beside_eighths(20, 6, 41, 9);
    slow_pair_beside_eighths(31, 4, 37, 20);
    slow_pair_beside_eighths(12, 5, 64, 30);
    slow_pair_beside_eighths(40, 1, 57, 33);
    slow_pair_beside_eighths(19, 0, 19, 9);

    // A stalled back end leaves the port to the others
    stall_phase("thread 3 stalled", 4000, 3);
    stall_mask_phase("threads 2 and 3 stalled", 4000, 4'b1100);
    stall_mask_phase("threads 1 to 3 stalled", 4000, 4'b1110);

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
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(be_slot == '0, "port cleared at once by reset");
    for (int t = 0; t < Threads; t++) begin
      pending[t].delete();
      squash_next[t] = '0;
      refusals[t] = 0;
      hold_length[t] = HoldOffers;
      pause_until[t] = -1;
      held_model[t] = 1'b0;
      outranked[t] = 1'b0;
      restarting[t] = 1'b0;
      new_stream(t);
    end
    long_turn = 0;
    for (int t = 0; t < Threads; t++) long_req[t] = 1'b0;
    squash = '0;
    repeat (2) @(posedge clk);
    #1;
    check(held == '0, "skids empty in reset");
    @(negedge clk);
    rst_n = 1'b1;
    phase("after reset", 3000, 1, 60, 5, 10, 10, 3, 1, 10, 1'b0);

    $display("coverage: predecode squashes %0d, back-end squashes %0d, aged checks %0d, restart checks %0d",
             pd_squashes, be_squashes, aged_checks, restart_checks);
    $display("coverage: takes in a predecode squash cycle %0d, short takes %0d, longest lane wait %0d",
             squash_cycle_takes, unknown_holds, max_lane_wait);
    check(pd_squashes > 0 && be_squashes > 0 && aged_checks > 0 && restart_checks > 0
          && squash_cycle_takes > 0,
          "random phases reached squashes of both kinds, aging and takes in a predecode squash cycle");

    finish_test("deliver test");
  end

endmodule
