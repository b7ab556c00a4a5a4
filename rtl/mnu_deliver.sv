// Slot delivery to the back end

module mnu_deliver
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                                 clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                 rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Aligner groups
  input  align_group_t [Threads-1:0]           group_i,
  output logic [Threads-1:0][TakeW-1:0]        take_o,

  // Accepted prefix of each thread's group
  input  be_slot_t [Threads-1:0][Lanes-1:0]    pd_slot_i,
  input  logic [Threads-1:0][TakeW-1:0]        pd_take_i,

  // Thread control
  input  squash_t [Threads-1:0]                squash_i,
  input  logic [Threads-1:0]                   wait_aged_i,

  // Back-end port
  input  logic [Threads-1:0]                   be_ready_i,
  output be_slot_t [Lanes-1:0]                 be_slot_o,
  output logic [Threads-1:0][HeldW-1:0]        held_o
);

  localparam int unsigned SkidDepth = Cfg.skid_depth;
  localparam int unsigned SkidIdxW = $clog2(SkidDepth);
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned Picks = FetchPorts;
  // Lanes kept for the second thread of a cycle, so both chosen threads reach the port
  localparam int unsigned SecondShare = Lanes / 2;
  // A short hold is 8 offers, a long hold 8 << level offers (level 1 to 21), and a pause 7 times
  // the hold. The long hold starts at 16 offers, so a thread that takes or receives it with the 8
  // offers of a short hold always has offers left.
  localparam int unsigned HoldOffers = 8;
  localparam int unsigned HoldShift = $clog2(HoldOffers);
  localparam int unsigned Levels = 22;
  localparam int unsigned LevelW = $clog2(Levels);
  localparam int unsigned PauseRatio = 7;
  // The choice is made a cycle ahead of the port, so the pause count stops two short
  localparam int unsigned CutPauseLoad = PauseRatio * HoldOffers - 2;
  localparam int unsigned PauseLoadMax = PauseRatio * (HoldOffers << (Levels - 1)) - 2;
  localparam int unsigned CountW = $clog2(PauseLoadMax + 1);
  // Cycles since the last ready, up to the longest hold
  localparam int unsigned GapW = HoldShift + Levels - 1;
  // Earlier gaps kept beside the current one
  localparam int unsigned RecentGaps = 3;
  // Refused or taken, for each thread on the port
  localparam int unsigned Outcomes = 2 ** Picks;

  // The skid holds every slot shown on the port, so it must cover all lanes. Only the default
  // depth is verified.
  if (SkidDepth != MnuDefaultCfg.skid_depth) begin : g_skid_check
    $error("mnu_deliver: Cfg.skid_depth must equal the default");
  end
  if ((Cfg.threads != Threads) || (Cfg.lanes != Lanes) || (Cfg.fetch_ports != FetchPorts))
  begin : g_cfg_check
    $error("mnu_deliver: Cfg does not match the package build");
  end

  // Skid buffers and the lane register
  be_slot_t [Threads-1:0][SkidDepth-1:0] skid_q;
  logic [Threads-1:0][SkidIdxW-1:0] skid_head_q;
  logic [Threads-1:0][SkidCountW-1:0] skid_count_q;
  logic [Threads-1:0][SkidIdxW-1:0] skid_tail_q;
  logic [Threads-1:0][CountW-1:0] count_q;
  logic [Threads-1:0][CountW-1:0] count_d;
  (* keep *) logic [Threads-1:0][CountW-1:0] count_step;
  logic [Threads-1:0] pause_q;
  logic [Threads-1:0] pause_d;
  logic [Threads-1:0] cut_pause_q;
  logic [Threads-1:0] cut_pause_d;
  logic [Threads-1:0] ask_q;
  logic [Threads-1:0] ask_d;
  logic [Threads-1:0][LevelW-1:0] level_q;
  logic [Threads-1:0][LevelW-1:0] level_d;
  logic [Threads-1:0][GapW-1:0] gap_q;
  logic [Threads-1:0][GapW-1:0] gap_d;
  logic [Threads-1:0][LevelW-1:0] gap_level;
  logic [Threads-1:0][LevelW-1:0] window_level;
  logic [Threads-1:0][RecentGaps-1:0][LevelW-1:0] recent_q;
  logic [Threads-1:0][RecentGaps-1:0][LevelW-1:0] recent_d;
  logic [Threads-1:0] restart_q;
  logic [Threads-1:0] restart_d;
  be_slot_t [Lanes-1:0] lane_q;
  be_slot_t [Lanes-1:0] lane_d;
  logic [Threads-1:0][LaneCountW-1:0] shown_q;
  logic [Threads-1:0][LaneCountW-1:0] shown_d;
  logic [TidW-1:0] turn_q;
  logic [TidW-1:0] turn_d;
  logic [Threads-1:0] long_owner_q;
  logic [Threads-1:0] long_owner_d;
  logic [TidW-1:0] long_ptr_q;
  logic [TidW-1:0] long_ptr_d;
  logic [Picks-1:0][Threads-1:0] port_hot_q;

  // Per-thread state after this cycle's transfers
  logic [Threads-1:0] flush;
  logic [Threads-1:0][SkidIdxW-1:0] head_moved;
  logic [Threads-1:0][SkidCountW-1:0] count_moved;
  logic [Threads-1:0][SkidIdxW-1:0] head_after;
  logic [Threads-1:0][SkidCountW-1:0] count_after;
  logic [Threads-1:0][SkidCountW-1:0] room;
  logic [Threads-1:0][SkidCountW-1:0] count_next;
  logic [Threads-1:0][SkidIdxW-1:0] tail_next;
  logic [Threads-1:0][SkidCountW-1:0] room_hint;
  logic [Threads-1:0] unshown;
  logic [Threads-1:0] refused;
  logic [Threads-1:0] transfer;
  logic [Threads-1:0] displaced_q;
  logic [Threads-1:0] displaced_d;
  logic [Threads-1:0] coming_q;
  logic [Threads-1:0] coming_d;
  logic [Threads-1:0][CountW-1:0] long_high;
  logic [Threads-1:0] long_spent;
  logic [Threads-1:0] long_left;
  logic [Threads-1:0] short_left;
  logic [Threads-1:0][CountW-1:0] long_pause_load;
  logic long_free;
  logic [Threads-1:0][Threads-1:0] long_before;
  logic [Threads-1:0] held;
  logic [Threads-1:0] took_long;
  logic [Threads-1:0] hold_used;
  logic [Threads-1:0] hold_cut;
  logic [Threads-1:0] ask_next;
  logic [Threads-1:0] received;
  logic long_release;
  logic [Threads-1:0] group_ok;
  logic [Threads-1:0] feedable;
  logic [Threads-1:0] aged;
  logic [Threads-1:0] eligible;
  logic [Threads-1:0] group_first;
  logic [Threads-1:0] late;
  logic [Threads-1:0][TakeW-1:0] offer;
  logic [Threads-1:0][SkidCountW-1:0] thread_avail;
  logic [Threads-1:0][Lanes-1:0] thread_more;
  be_slot_t [Threads-1:0][Lanes-1:0] thread_item;

  // Thread choice
  logic [Threads-1:0][Threads-1:0] ahead;
  logic [Threads-1:0][Threads-1:0] decided;
  logic [Threads-1:0][Threads-1:0] first_by;
  logic [Outcomes-1:0][Threads-1:0] outcome_held;
  logic [Outcomes-1:0][Threads-1:0] outcome_take;
  logic [Outcomes-1:0][Threads-1:0] outcome_lead;
  logic [Outcomes-1:0][Picks-1:0][Threads-1:0] outcome_hot;
  logic [Outcomes-1:0][Threads-1:0] outcome_picked;
  logic [Picks-1:0] port_refused;
  logic [Picks-1:0][Threads-1:0] pick_hot;
  logic [Threads-1:0] picked;
  logic [Threads-1:0] lead;
  logic [Picks-1:0] pick_valid;
  logic [Picks-1:0][TidW-1:0] pick_thread;
  logic [Picks-1:0] fed;
  logic [Picks-1:0][Lanes-1:0] pick_more;
  be_slot_t [Picks-1:0][Lanes-1:0] pick_item;
  logic [Lanes-1:0] first_more;
  logic [Lanes-1:0] second_more;
  logic [Lanes-1:0] first_at;
  logic [LaneCountW-1:0] first_lanes;
  logic [LaneCountW-1:0] second_lanes;

  // Gate the port for a back-end squash
  // Slots on the port in the squash cycle are younger than the redirect, so they never transfer.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_port
    always_comb begin
      be_slot_o[lane] = lane_q[lane];
      be_slot_o[lane].valid = lane_q[lane].valid && !flush[lane_q[lane].thread];
    end
  end

  // Retire transferred slots
  // A back-end squash empties the skid by moving its head up to the tail. The skid after a
  // transfer is worked out from the registers, so the back-end ready and the squash only select.
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    assign flush[t] = squash_i[t].valid && squash_i[t].backend;
    assign head_moved[t] = skid_head_q[t] + SkidIdxW'(shown_q[t]);
    assign count_moved[t] = skid_count_q[t] - SkidCountW'(shown_q[t]);
    assign head_after[t] = flush[t] ? skid_tail_q[t]
        : be_ready_i[t] ? head_moved[t] : skid_head_q[t];
    assign count_after[t] = flush[t] ? '0 : be_ready_i[t] ? count_moved[t] : skid_count_q[t];
    assign room[t] = flush[t] ? SkidCountW'(SkidDepth)
        : be_ready_i[t] ? SkidCountW'(SkidDepth) - count_moved[t]
        : SkidCountW'(SkidDepth) - skid_count_q[t];
  end

  // Find threads that may be placed anew
  // The room counts the shown slots as gone, so the back-end ready only trims the accepted count
  // late in the cycle.
  for (genvar t = 0; t < Threads; t++) begin : g_rank
    assign room_hint[t] = SkidCountW'(SkidDepth) - skid_count_q[t] + SkidCountW'(shown_q[t]);
    assign unshown[t] = !flush[t] && (skid_count_q[t] != SkidCountW'(shown_q[t]));
    // The aligner withholds its group under a back-end squash and offers the kept instructions
    // under a predecode squash, so the squash bus stays off the thread choice.
    assign group_ok[t] = group_i[t].valid;
    assign feedable[t] = group_ok[t] && (room_hint[t] != '0);
    assign eligible[t] = !pause_q[t] && (feedable[t] || unshown[t]);
    assign aged[t] = wait_aged_i[t];
    assign group_first[t] = feedable[t] && (aged[t] || restart_q[t]);
    // A thread that asks ranks late in the rest while its back end looks slow, with a last gap
    // above 8 cycles or no ready for 8. A back end ready once in 8 looks slow only until its second
    // ready, so an ask left from a slow stretch holds it back no longer. A thread on the port is
    // either held or transfers and stops asking, so the flag needs no outcome of the port.
    assign late[t] = ask_q[t] && ((recent_q[t][0] != LevelW'(1)) || (gap_q[t] >= GapW'(HoldOffers)))
        && (shown_q[t] == '0) && !displaced_q[t] && !aged[t] && !group_first[t];
  end

  // Work out each thread's hold from its registers
  // The bits of long_high sit at and above log2 of the long hold H, so the count reaches H when
  // one of them is set and H - 1 when the bits below them are all set as well.
  for (genvar t = 0; t < Threads; t++) begin : g_hold
    for (genvar b = 0; b < CountW; b++) begin : g_high
      if (b < HoldShift) begin : g_low
        assign long_high[t][b] = 1'b0;
      end else begin : g_level
        assign long_high[t][b] = level_q[t] <= LevelW'(b - HoldShift);
      end
    end
    assign long_spent[t] = |(count_q[t] & long_high[t]);
    assign long_left[t] = !long_spent[t] && !(&(count_q[t] | long_high[t]));
    assign short_left[t] = count_q[t] < CountW'(HoldOffers - 1);
    assign long_pause_load[t] = (CountW'(PauseRatio * HoldOffers) << level_q[t]) - CountW'(2);

    assign refused[t] = (shown_q[t] != '0) && !be_ready_i[t] && !flush[t];

    assign transfer[t] = (shown_q[t] != '0) && be_ready_i[t] && !flush[t];
  end

  // Order refused threads that find the long hold free from the one after the pointer
  assign long_free = long_owner_q == '0;
  for (genvar t = 0; t < Threads; t++) begin : g_long_before
    for (genvar u = 0; u < Threads; u++) begin : g_pair
      if (u == t) begin : g_self
        assign long_before[t][u] = 1'b0;
      end else begin : g_other
        assign long_before[t][u] = (TidW'(u) - long_ptr_q - 1'b1) < (TidW'(t) - long_ptr_q - 1'b1);
      end
    end
  end

  // Select this cycle's holds and their ends
  assign held = outcome_held[port_refused];
  assign took_long = outcome_take[port_refused];
  for (genvar t = 0; t < Threads; t++) begin : g_hold_end
    assign hold_used[t] = long_owner_q[t] && refused[t] && !held[t];
    assign hold_cut[t] = refused[t] && !held[t] && !long_owner_q[t];
  end

  // Measure the gap between readies
  // Each gap is kept as the level whose long hold covers it and the 8 offers of a short hold
  // before it. At a ready the level is set, up or down, to the highest of the last four, so a
  // stall no longer leaves its level behind, and a back end ready in pairs keeps the level of its
  // long gaps. Holds that end without a transfer still raise the level between readies.
  for (genvar t = 0; t < Threads; t++) begin : g_gap
    assign gap_d[t] = be_ready_i[t] ? '0 : (&gap_q[t]) ? gap_q[t] : gap_q[t] + 1'b1;

    always_comb begin
      gap_level[t] = LevelW'(1);
      for (int l = 2; l < Levels; l++) begin
        if (32'(gap_q[t]) + 1 + HoldOffers > (HoldOffers << (l - 1))) begin
          gap_level[t] = LevelW'(l);
        end
      end
      window_level[t] = gap_level[t];
      for (int g = 0; g < RecentGaps; g++) begin
        if (recent_q[t][g] > window_level[t]) begin
          window_level[t] = recent_q[t][g];
        end
      end
    end

    assign recent_d[t] = be_ready_i[t] ? {recent_q[t][RecentGaps-2:0], gap_level[t]} : recent_q[t];
  end

  // Step each count from its registers alone
  // A pause counts down and a hold counts up, and the pause flag is a register, so the adder never
  // waits for this cycle's ready, which only selects its result.
  for (genvar t = 0; t < Threads; t++) begin : g_step
    assign count_step[t] = !pause_q[t] ? count_q[t] + 1'b1
        : (count_q[t] == '0) ? '0 : count_q[t] - 1'b1;
  end

  // Count refused offers, then the pause
  // A ready cycle ends the count whether or not the thread is on the port, because its back end
  // takes slots again. A thread off the port keeps its count, so one that loses its place to a
  // restart does not start its hold again.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      count_d[t] = count_q[t];
      pause_d[t] = pause_q[t];
      cut_pause_d[t] = cut_pause_q[t] && pause_q[t];
      level_d[t] = level_q[t];
      if (be_ready_i[t]) begin
        level_d[t] = window_level[t];
      end
      if (be_ready_i[t] || flush[t]) begin
        count_d[t] = '0;
        pause_d[t] = 1'b0;
        cut_pause_d[t] = 1'b0;
      end else if (pause_q[t]) begin
        count_d[t] = count_step[t];
        pause_d[t] = count_q[t] != '0;
      end else if (hold_used[t]) begin
        count_d[t] = long_pause_load[t];
        pause_d[t] = 1'b1;
        if (level_q[t] != LevelW'(Levels - 1)) begin
          level_d[t] = level_q[t] + 1'b1;
        end
      end else if (held[t]) begin
        count_d[t] = count_step[t];
      end else if (hold_cut[t]) begin
        count_d[t] = CountW'(CutPauseLoad);
        pause_d[t] = 1'b1;
        cut_pause_d[t] = 1'b1;
      end

      // End a cut hold's pause on receiving the long hold, and count on from that hold's offers
      // The choice leaves the pause a cycle before the port does, so the mark of a cut hold's
      // pause stays for that last cycle and a receipt there still counts on from 8.
      if (received[t] && (cut_pause_d[t] || cut_pause_q[t]) && !be_ready_i[t] && !flush[t]) begin
        count_d[t] = CountW'(HoldOffers);
        pause_d[t] = 1'b0;
        cut_pause_d[t] = 1'b0;
      end
    end
  end

  // Track threads whose restart has not been placed yet
  // A restarting thread goes ahead of other unaged threads for the F3 slots, because its first
  // group is on the redirect latency path while the others only lose a cycle of throughput. The
  // rank ends at the first placement even when nothing is taken, so a refused restart cannot keep
  // a position from a later one.
  always_comb begin
    restart_d = restart_q;
    for (int t = 0; t < Threads; t++) begin
      if (picked[t] && feedable[t]) begin
        restart_d[t] = 1'b0;
      end
      if (squash_i[t].valid) begin
        restart_d[t] = !squash_i[t].stop;
      end
    end
  end

  // Choose up to two threads
  // Aged threads go first, those with a group to drain from the aligner ahead of the rest, then
  // threads with the first group after a restart, then the holder of the long hold, then held
  // threads, then a holder that comes to the port anew, then the rest, those that ask for the long
  // hold last. Ties go round robin from the turn pointer, and a group does not beat skid slots
  // there, so a thread with only skid slots is not starved.
  // Every pair of threads is ranked at once. No two threads tie, so the first pick is the eligible
  // thread with no eligible thread ahead and the second the one with exactly one.
  for (genvar a = 0; a < Threads; a++) begin : g_ahead
    for (genvar b = 0; b < Threads; b++) begin : g_pair
      if (a == b) begin : g_self
        assign ahead[a][b] = 1'b0;
        assign decided[a][b] = 1'b0;
        assign first_by[a][b] = 1'b0;
      end else begin : g_other
        logic sooner;
        logic by_group;
        assign sooner = (TidW'(a) - turn_q) < (TidW'(b) - turn_q);
        assign by_group = (group_first[a] != group_first[b]) ? group_first[a] : sooner;
        assign ahead[a][b] = (aged[a] != aged[b]) ? aged[a] : by_group;
        assign decided[a][b] = (aged[a] != aged[b]) || (group_first[a] != group_first[b]);
        assign first_by[a][b] = (aged[a] != aged[b]) ? aged[a] : group_first[a];
      end
    end
  end

  // Choose once for each outcome on the port
  // At most two threads are on the port, one per pick register, so the choice is made for each
  // pair of refusals they may see, and this cycle's ready only selects the result. A holder on
  // the port that is not refused passes the long hold on in this cycle, so it ranks as any other
  // thread. Ranked first, it would come straight back, and two threads ready in turn would keep
  // the port from the rest.
  for (genvar o = 0; o < Outcomes; o++) begin : g_outcome
    logic [Threads-1:0] would_refuse;
    logic [Threads-1:0] would_take;
    logic [Threads-1:0] would_hold;
    logic [Threads-1:0] would_offer;
    logic [Threads-1:0] would_lead;
    logic [Threads-1:0] would_keep;

    always_comb begin
      for (int t = 0; t < Threads; t++) begin
        would_refuse[t] = 1'b0;
        for (int p = 0; p < Picks; p++) begin
          would_refuse[t] |= o[p] && port_hot_q[p][t] && (shown_q[t] != '0);
        end
      end
      for (int t = 0; t < Threads; t++) begin
        would_take[t] = long_free && would_refuse[t] && !(|(would_refuse & long_before[t]));
        would_hold[t] = would_refuse[t]
            && ((long_owner_q[t] || would_take[t]) ? long_left[t] : short_left[t]);
        would_offer[t] = would_refuse[t] ? would_hold[t] : eligible[t];
        would_keep[t] = would_hold[t] || ((shown_q[t] == '0) && displaced_q[t]);
        would_lead[t] = (long_owner_q[t] && !coming_q[t]
            && ((shown_q[t] == '0) || would_refuse[t])) || would_take[t];
      end
    end
    assign outcome_held[o] = would_hold;
    assign outcome_take[o] = would_take;
    assign outcome_lead[o] = would_lead;

    always_comb begin
      for (int t = 0; t < Threads; t++) begin
        logic [Threads-1:0] rivals;
        for (int u = 0; u < Threads; u++) begin
          rivals[u] = would_offer[u] && (decided[u][t] ? first_by[u][t]
              : (would_lead[u] != would_lead[t]) ? would_lead[u]
              : (would_keep[u] != would_keep[t]) ? would_keep[u]
              : (coming_q[u] != coming_q[t]) ? coming_q[u]
              : (late[u] != late[t]) ? late[t] : ahead[u][t]);
        end
        for (int p = 0; p < Picks; p++) begin
          outcome_hot[o][p][t] = would_offer[t] && ($countones(rivals) == p);
        end
        outcome_picked[o][t] = would_offer[t] && ($countones(rivals) < Picks);
      end
    end
  end

  for (genvar p = 0; p < Picks; p++) begin : g_refusal
    assign port_refused[p] = |(port_hot_q[p] & ~be_ready_i & ~flush);
  end
  assign pick_hot = outcome_hot[port_refused];
  assign picked = outcome_picked[port_refused];
  assign lead = outcome_lead[port_refused];

  always_comb begin
    pick_valid = '0;
    pick_thread = '0;
    for (int p = 0; p < Picks; p++) begin
      pick_valid[p] = |pick_hot[p];
      for (int t = 0; t < Threads; t++) begin
        if (pick_hot[p][t]) begin
          pick_thread[p] = TidW'(t);
        end
      end
    end
  end

  // Move the turn past the last thread placed anew by the round robin
  // Threads placed by their rank leave the turn alone, so an aged thread placed in every cycle
  // cannot keep sending the free position back to the thread after it.
  always_comb begin
    turn_d = turn_q;
    for (int p = 0; p < Picks; p++) begin
      if (pick_valid[p] && !held[pick_thread[p]] && !lead[pick_thread[p]]
          && !aged[pick_thread[p]] && !group_first[pick_thread[p]]
          && !displaced_q[pick_thread[p]] && !coming_q[pick_thread[p]]) begin
        turn_d = pick_thread[p] + 1'b1;
      end
    end
  end

  // Keep the rank of a held thread that lost its place until it is placed again
  // Its ready may come while it is off the port, and it still waits behind the threads placed in
  // its stead.
  assign displaced_d = (held | displaced_q) & ~picked & ~flush & ~coming_d;

  // Mark a thread that receives the long hold and is not placed in that cycle until it is placed
  // It comes to the port anew, and ranks below held threads even when it was cut in that cycle
  // or had lost its place in the middle of a short hold.
  assign coming_d = (coming_q | (received & ~took_long)) & ~picked & long_owner_d;

  // Ask for the long hold from a refusal without it
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      ask_next[t] = (ask_q[t] || (refused[t] && !long_owner_q[t] && !took_long[t]))
          && !transfer[t] && !flush[t];
    end
  end

  // Pass the long hold to the next asking thread after the holder
  assign long_release = |(long_owner_q & (transfer | flush | hold_used));
  always_comb begin
    long_owner_d = long_owner_q;
    if (long_free) begin
      long_owner_d = took_long;
    end else if (long_release) begin
      long_owner_d = '0;
      for (int h = 0; h < Threads; h++) begin
        if (long_owner_q[h]) begin
          for (int k = Threads - 1; k > 0; k--) begin
            if (ask_next[(h+k)%Threads]) begin
              long_owner_d = Threads'(1) << ((h + k) % Threads);
            end
          end
        end
      end
    end
  end
  assign received = long_owner_d & ~long_owner_q;
  assign ask_d = ask_next & ~received;

  always_comb begin
    long_ptr_d = long_ptr_q;
    for (int t = 0; t < Threads; t++) begin
      if (received[t]) begin
        long_ptr_d = TidW'(t);
      end
    end
  end

  // Offer each thread's group before the choice
  // Every thread works out what it would accept and line up, so the choice only selects.
  for (genvar t = 0; t < Threads; t++) begin : g_offer
    assign offer[t] = !feedable[t] ? '0
        : (pd_take_i[t] > TakeW'(room[t])) ? TakeW'(room[t]) : pd_take_i[t];
    assign thread_avail[t] = count_after[t] + SkidCountW'(offer[t]);
    for (genvar i = 0; i < Lanes; i++) begin : g_more
      assign thread_more[t][i] = thread_avail[t] > SkidCountW'(i);
    end

    // Line up the thread's oldest slots
    for (genvar item = 0; item < Lanes; item++) begin : g_item
      always_comb begin
        thread_item[t][item] = '0;
        if (SkidCountW'(item) < count_after[t]) begin
          thread_item[t][item] = skid_q[t][head_after[t]+SkidIdxW'(item)];
        end else begin
          for (int slot = 0; slot < Lanes; slot++) begin
            if (SkidCountW'(slot) + count_after[t] == SkidCountW'(item)) begin
              thread_item[t][item] = pd_slot_i[t][slot];
            end
          end
        end
      end
    end
  end

  // Select the chosen threads
  for (genvar p = 0; p < Picks; p++) begin : g_feed
    assign fed[p] = |(pick_hot[p] & feedable);

    always_comb begin
      pick_more[p] = '0;
      pick_item[p] = '0;
      for (int t = 0; t < Threads; t++) begin
        if (pick_hot[p][t]) begin
          pick_more[p] = pick_more[p] | thread_more[t];
          pick_item[p] = pick_item[p] | thread_item[t];
        end
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_take
    assign take_o[t] = picked[t] ? offer[t] : '0;
  end

  // Split the lanes between the two threads
  // The counts are kept as thermometers (bit i set for more than i lanes), so each limit is a
  // gate per bit. The second thread keeps up to SecondShare lanes, and the first takes the rest.
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      logic floor_more;
      floor_more = (Lanes - 1 - i < SecondShare) && pick_more[Picks-1][Lanes-1-i];
      first_more[i] = pick_more[0][i] && !floor_more;
    end
    for (int i = 0; i < Lanes; i++) begin
      second_more[i] = pick_more[Picks-1][i] && !first_more[Lanes-1-i];
    end
    for (int f = 0; f < Lanes; f++) begin
      first_at[f] = ((f == 0) || first_more[f-1]) && !first_more[f];
    end
    first_lanes = LaneCountW'($countones(first_more));
    second_lanes = LaneCountW'($countones(second_more));
  end

  // Pack the lanes
  always_comb begin
    lane_d = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (first_more[lane]) begin
        lane_d[lane] = pick_item[0][lane];
        lane_d[lane].valid = 1'b1;
      end else begin
        for (int item = 0; item <= lane; item++) begin
          if (first_at[lane-item] && second_more[item]) begin
            lane_d[lane] = pick_item[Picks-1][item];
            lane_d[lane].valid = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      shown_d[t] = pick_hot[0][t] ? first_lanes : pick_hot[Picks-1][t] ? second_lanes : '0;
    end
  end

  // Count the skid after new slots
  for (genvar t = 0; t < Threads; t++) begin : g_count
    assign count_next[t] = count_after[t] + SkidCountW'(take_o[t]);
    assign tail_next[t] = skid_tail_q[t] + SkidIdxW'(take_o[t]);
  end

  // Register control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_head_q <= '0;
      skid_tail_q <= '0;
      skid_count_q <= '0;
      count_q <= '0;
      pause_q <= '0;
      cut_pause_q <= '0;
      ask_q <= '0;
      level_q <= {Threads{LevelW'(1)}};
      gap_q <= '0;
      recent_q <= {(Threads * RecentGaps) {LevelW'(1)}};
      restart_q <= '0;
      lane_q <= '0;
      shown_q <= '0;
      turn_q <= '0;
      long_owner_q <= '0;
      long_ptr_q <= '0;
      displaced_q <= '0;
      coming_q <= '0;
      port_hot_q <= '0;
    end else begin
      skid_head_q <= head_after;
      skid_tail_q <= tail_next;
      skid_count_q <= count_next;
      count_q <= count_d;
      pause_q <= pause_d;
      cut_pause_q <= cut_pause_d;
      ask_q <= ask_d;
      level_q <= level_d;
      gap_q <= gap_d;
      recent_q <= recent_d;
      restart_q <= restart_d;
      lane_q <= lane_d;
      shown_q <= shown_d;
      turn_q <= turn_d;
      long_owner_q <= long_owner_d;
      long_ptr_q <= long_ptr_d;
      displaced_q <= displaced_d;
      coming_q <= coming_d;
      port_hot_q <= pick_hot;
    end
  end

  // Write accepted slots at the tail, which transfers never move
  // Each entry knows from the registered tail which new slot it would take, so only the port
  // choice and the accepted count come late.
  for (genvar t = 0; t < Threads; t++) begin : g_skid
    for (genvar e = 0; e < SkidDepth; e++) begin : g_entry
      logic [SkidIdxW-1:0] slot;

      assign slot = SkidIdxW'(e) - skid_tail_q[t];

      always_ff @(posedge clk_i) begin
        if (TakeW'(slot) < take_o[t]) begin
          skid_q[t][e] <= pd_slot_i[t][slot];
        end
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_held
    assign held_o[t] = HeldW'(skid_count_q[t]);
  end

`ifndef SYNTHESIS
  // Count the threads and order of the lanes
  logic [Threads-1:0] lane_threads;
  logic [$clog2(Threads + 1)-1:0] lane_thread_count;
  logic [Lanes-1:0] lane_in_order;
  always_comb begin
    logic [Threads-1:0][LaneCountW-1:0] seen;
    lane_threads = '0;
    lane_thread_count = '0;
    lane_in_order = '1;
    seen = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_q[lane].valid) begin
        lane_threads[lane_q[lane].thread] = 1'b1;
        // Each lane of a thread shows the next skid entry, oldest first
        lane_in_order[lane] = (lane_q[lane] == skid_q[lane_q[lane].thread][
            skid_head_q[lane_q[lane].thread] + SkidIdxW'(seen[lane_q[lane].thread])]);
        seen[lane_q[lane].thread] = seen[lane_q[lane].thread] + 1'b1;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      lane_thread_count = lane_thread_count + lane_threads[t];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_thread_count <= 2)
  else $error("mnu_deliver: more than two threads on the port");

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_q[lane].valid |-> lane_in_order[lane])
    else $error("mnu_deliver: lane %0d is not the next slot of its thread", lane);
    if (lane > 0) begin : g_prefix
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lane_q[lane].valid |-> lane_q[lane-1].valid)
      else $error("mnu_deliver: lane %0d valid after an empty lane", lane);
    end
    if (lane > 1) begin : g_runs
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lane_q[lane].valid && lane_q[lane-2].valid && (lane_q[lane].thread == lane_q[lane-2].thread)
          |-> (lane_q[lane-1].thread == lane_q[lane].thread))
      else $error("mnu_deliver: lanes of one thread are split at lane %0d", lane);
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skid_count_q[t] <= SkidCountW'(SkidDepth))
    else $error("mnu_deliver: thread %0d skid overflow", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skid_tail_q[t] == skid_head_q[t] + SkidIdxW'(skid_count_q[t]))
    else $error("mnu_deliver: thread %0d skid tail out of step", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        SkidCountW'(shown_q[t]) <= skid_count_q[t])
    else $error("mnu_deliver: thread %0d shows slots it does not hold", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        squash_i[t].valid && squash_i[t].backend |=> (shown_q[t] == '0) && (skid_count_q[t] == '0))
    else $error("mnu_deliver: thread %0d keeps slots after a back-end squash", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush[t] |-> !group_i[t].valid)
    else $error("mnu_deliver: thread %0d offers a group in its back-end squash cycle", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush[t] |-> (take_o[t] == '0))
    else $error("mnu_deliver: thread %0d takes a group in its back-end squash cycle", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (take_o[t] != '0) |-> group_i[t].valid && group_i[t].inst[take_o[t] - 1'b1].valid)
    else $error("mnu_deliver: thread %0d takes more than its group", t);
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_port_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        be_slot_o[lane].valid |-> !(squash_i[be_slot_o[lane].thread].valid
            && squash_i[be_slot_o[lane].thread].backend))
    else $error("mnu_deliver: lane %0d offers a slot of a squashed thread", lane);
  end

  for (genvar p = 0; p < Picks; p++) begin : g_pick_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fed[p] |-> group_i[pick_thread[p]].valid)
    else $error("mnu_deliver: predecode port %0d fed without a group", p);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid[0] && pick_valid[Picks-1] |-> (pick_thread[0] != pick_thread[Picks-1]))
  else $error("mnu_deliver: one thread chosen twice");

  // Mark threads off the port
  logic [Threads-1:0] off_port;
  for (genvar u = 0; u < Threads; u++) begin : g_off
    assign off_port[u] = shown_q[u] == '0;
  end

  for (genvar t = 0; t < Threads; t++) begin : g_hold_assert
    logic [Threads-1:0] may_rank_above;
    logic place_left;
    assign may_rank_above = (long_owner_q | aged | group_first | held | (displaced_q & off_port))
        & ~(Threads'(1) << t);
    assign place_left = $countones(may_rank_above) < Picks;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (shown_q[t] != '0) |-> port_hot_q[0][t] || port_hot_q[Picks-1][t])
    else $error("mnu_deliver: thread %0d on the port without a pick register", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni) held[t] && place_left |-> picked[t])
    else $error("mnu_deliver: held thread %0d left off the port", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pause_q[t] |-> (shown_q[t] == '0) && !picked[t])
    else $error("mnu_deliver: pausing thread %0d on the port", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cut_pause_q[t] |-> (shown_q[t] == '0) && (pause_q[t] || (count_q[t] == '0)))
    else $error("mnu_deliver: thread %0d marks a cut hold's pause outside a pause", t);
  end

  // Check the long hold
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(long_owner_q))
  else $error("mnu_deliver: more than one thread holds the long hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) long_free |-> (ask_q == '0))
  else $error("mnu_deliver: the long hold is free while threads ask for it");

  for (genvar t = 0; t < Threads; t++) begin : g_long_assert
    logic [Threads-1:0] may_rank_above;
    logic outranked;
    // A holder that comes to the port anew ranks below held threads
    assign may_rank_above = (aged | group_first
        | (coming_q[t] ? (held | (displaced_q & off_port)) : '0)) & ~(Threads'(1) << t);
    assign outranked = $countones(may_rank_above) >= Picks;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        coming_q[t] |-> long_owner_q[t] && !displaced_q[t] && (shown_q[t] == '0))
    else $error("mnu_deliver: thread %0d new to the port without the long hold or on the port", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        long_owner_q[t] |-> !ask_q[t] && !pause_q[t])
    else $error("mnu_deliver: holder %0d of the long hold asks for it or pauses", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        long_owner_q[t] && !transfer[t] && (refused[t] ? held[t] : eligible[t]) && !outranked
        |-> picked[t])
    else $error("mnu_deliver: holder %0d of the long hold left off the port", t);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_q[t] != '0) && (!long_owner_q[t] || !long_spent[t]))
    else $error("mnu_deliver: thread %0d holds the long hold with no offers left", t);
  end
`endif

endmodule
