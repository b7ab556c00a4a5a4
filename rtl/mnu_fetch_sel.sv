// Fetch pick and issue

module mnu_fetch_sel
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type req_t = fetch_req_t,
  parameter type offer_t = fetch_offer_t,
  parameter type stall_t = fetch_stall_t,
  parameter type fill_t = fill_slot_t
) (
  input  logic                               clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                               rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Thread state and fetch order
  input  logic [Threads-1:0]                 running_i,
  input  logic [Threads-1:0]                 enabled_i,
  input  logic [Threads-1:0]                 enabled_next_i,
  input  logic [Threads-1:0]                 be_ready_i,
  input  logic [Threads-1:0][Threads-1:0]    fetch_above_i,
  input  logic [Threads-1:0][Threads-1:0]    fetch_plain_above_i,
  input  logic [Threads-1:0]                 wait_aged_i,
  input  logic [Threads-1:0]                 wait_urgent_i,

  // Pending restarts
  input  logic [Threads-1:0]                 restart_fetch_i,
  output logic [Threads-1:0]                 restart_fetch_grant_o,

  // Policy, counts and restart age
  // verilator lint_off UNUSEDSIGNAL
  // Only the checks read them. Selection takes the order registered by thread control.
  input  fetch_policy_e                      policy_i,
  input  logic [Threads-1:0][IcountSumW-1:0] icount_i,
  input  logic [Threads-1:0][WaitW-1:0]      wait_count_i,
  input  logic [Threads-1:0][Threads-1:0]    restart_older_i,
  // verilator lint_on UNUSEDSIGNAL

  // FTQ offers
  input  offer_t [Threads-1:0]               offer_i,
  input  logic [Threads-1:0]                 restart_open_i,
  output logic [Threads-1:0][1:0]            advance_o,
  output stall_t [Threads-1:0]               lost_o,
  output req_t [FetchPorts-1:0]              pick_o,
  output logic [Threads-1:0]                 lost_port_o,
  output logic [Threads-1:0][1:0]            issue_o,

  // Kills and waits
  // verilator lint_off UNUSEDSIGNAL
  // Only the squash's valid, stop, flush, back-end, index and target fields are read.
  input  squash_t [Threads-1:0]              squash_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Threads-1:0]                 squash_next_i,
  // verilator lint_off UNUSEDSIGNAL
  // A stall names its thread and kind; its window is the FTQ's business.
  input  stall_t [FetchPorts-1:0]            stall_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Threads-1:0]                 fill_wait_i,
  input  logic [Threads-1:0]                 walk_wait_i,
  // verilator lint_off UNUSEDSIGNAL
  // The checks read the free count, selection its one-hot form.
  input  logic [Threads-1:0][AlignFreeW-1:0] align_free_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot_i,

  // Fill write slot
  input  fill_t                              fill_req_i,
  output logic                               fill_grant_o,

  // F0 requests
  output req_t [FetchPorts-1:0]              req_o,
  output logic [Threads-1:0][EpochW-1:0]     epoch_o,
  output logic [Threads-1:0]                 fetch_waiting_o,
  output logic [Threads-1:0]                 fault_stop_o,
  output logic [Threads-1:0]                 obs_fetchable_o
);

  // Candidates are the threads' first windows plus the fill write
  localparam int unsigned Cands = Threads + 1;
  localparam int unsigned FillCand = Threads;
  localparam int unsigned RoomW = AlignFreeW + 1;
  localparam int unsigned IssueW = 2;
  localparam logic [RoomW-1:0] AlignWindows = RoomW'(Cfg.align_windows);
  localparam logic [WaitW-1:0] UrgentCount = WaitW'(UrgentWait);
  localparam logic [3:0] ParcelLast = 4'hF;
  localparam int unsigned FillAgeW = 3;
  localparam logic [FillAgeW-1:0] FillAgeLimit = FillAgeW'(4);

  typedef enum logic [2:0] {
    CLASS_NORMAL = 3'd0,
    CLASS_FILL = 3'd1,
    CLASS_AGED = 3'd2,
    CLASS_FILL_AGED = 3'd3,
    CLASS_RESTART = 3'd4,
    CLASS_URGENT = 3'd5
  } class_e;

  // State
  logic [Threads-1:0][EpochW-1:0] epoch_q;
  logic [Threads-1:0] fault_stop_q;
  logic [Threads-1:0] pair_q;
  logic [Threads-1:0][IssueW-1:0] flight1_q;
  logic [Threads-1:0][IssueW-1:0] flight2_q;
  logic [TidW-1:0] rr_q;
  logic [FillAgeW-1:0] fill_age_q;
  logic fill_pick_q;
  logic fill_aged_q;
  logic [BankW-1:0] fill_pick_bank_q;
  logic [Threads-1:0] insistent_q;

  // Pick register
  req_t [FetchPorts-1:0] pick_q;
  logic pick_pair_q;
  logic [FetchPorts-1:0] pick_protect_q;
  logic [FetchPorts-1:0] pick_lead_q;
  logic [FetchPorts-1:0] pick_urgent_q;
  logic [Threads-1:0][IssueW-1:0] pick_count_q;
  logic [Threads-1:0] kill_q;

  // Per-thread view
  logic [Threads-1:0] squashed;
  logic [Threads-1:0] stalled;
  logic [Threads-1:0] faulted;
  logic [Threads-1:0] open;
  logic [Threads-1:0] fault_stop;
  logic [Threads-1:0] waiting_base;
  logic [Threads-1:0] pick_base;
  logic [Threads-1:0] bus_pair;
  logic [Threads-1:0][RoomW-1:0] flight;
  logic [Threads-1:0][RoomW-1:0] room;
  logic [Threads-1:0] room_one;
  logic [Threads-1:0] room_two;
  logic [Threads-1:0] fetchable;
  logic [Threads-1:0] pair;
  logic [Threads-1:0] second_ok;
  req_t [Threads-1:0] offer_first;
  req_t [Threads-1:0] offer_second;
  logic [Threads-1:0][BankW-1:0] first_bank;
  logic [Threads-1:0][EpochW-1:0] req_epoch;
  logic [Threads-1:0][TidW-1:0] distance;
  req_t [Threads-1:0][1:0] first_if;
  req_t [Threads-1:0][1:0] second_if;
  logic [Threads-1:0][1:0][RoomW-1:0] room_if;
  logic [Threads-1:0][1:0] room_one_if;
  logic [Threads-1:0][1:0] room_two_if;
  logic [Threads-1:0][1:0] fetchable_if;
  logic [Threads-1:0][1:0][BankW-1:0] first_bank_if;
  logic [Threads-1:0][1:0] second_ok_if;
  logic [Threads-1:0][1:0] pair_if;

  // Candidate view
  logic [Cands-1:0] cand;
  class_e [Cands-1:0] cand_class;
  logic [Cands-1:0][Cands-1:0] same_bank;
  logic [Cands-1:0][Cands-1:0] beats;
  logic [Cands-1:0] cand_taken;
  logic [Cands-1:0] cand_view;
  class_e [Cands-1:0][1:0] class_if;
  logic [Cands-1:0][1:0][BankW-1:0] bank_if;
  logic [Cands-1:0][Cands-1:0][1:0][1:0] same_bank_if;
  logic [Cands-1:0][Cands-1:0][1:0][1:0] beats_if;
  req_t [Threads-1:0] first_req;
  req_t [Threads-1:0] second_req;
  logic fill_aged;
  logic [CacheBanks-1:0] bus_banks;
  logic fill_sure;
  logic [FetchPorts-1:0] lead_live;
  logic [CacheBanks-1:0] lead_banks;
  logic [Threads-1:0] backend_lost;
  logic [Threads-1:0] yield_rank;
  logic [Threads-1:0] yielding;

  // Picks
  logic [Cands-1:0] win_a;
  logic [Cands-1:0] win_b;
  logic [TidW-1:0] thread_a;
  logic [TidW-1:0] thread_b;
  logic thread_pick_a;
  logic thread_pick_b;
  logic [BankW-1:0] bank_a;
  logic second_a;
  logic [Cands-1:0] pick_a;
  logic [Cands-1:0][Cands-1:0] cand_b_if;
  logic [Cands-1:0][Cands-1:0] win_b_if;
  logic [Threads-1:0] any_b_if;
  logic take_second;
  logic [Threads-1:0] chosen;
  logic [Threads-1:0] port0_first;
  logic [Threads-1:0] port1_first;
  logic [Threads-1:0] port1_second;
  logic [Threads-1:0][IssueW-1:0] count;
  req_t [FetchPorts-1:0] pick_d;
  logic pick_pair_d;
  logic [FetchPorts-1:0] pick_protect_d;
  logic [FetchPorts-1:0] pick_lead_d;
  logic [FetchPorts-1:0] pick_urgent_d;
  logic [Threads-1:0] protect;
  logic [Threads-1:0] lead;
  logic rr_move;
  logic [TidW-1:0] rr_next;

  // Issue
  logic [Threads-1:0] drop;
  logic [Threads-1:0] restart_valid;
  logic [Threads-1:0] restart_backend;
  req_t [Threads-1:0] restart_first;
  req_t [Threads-1:0] restart_second;
  logic [Threads-1:0][IssueW-1:0] issued;
  logic [Threads-1:0] restart_taken;
  logic [Threads-1:0] expect_taken;
  logic [Threads-1:0] lost;
  req_t [Threads-1:0] lost_req;
  logic [Threads-1:0] served;
  logic [Threads-1:0] pick_live;
  logic [Threads-1:0] urgent_picked;
  logic [Threads-1:0] urgent_lost;

  // Qualify threads
  // A squash clears the thread's fault stop and its fill and walk waits at the
  // end of the cycle, and the aligner drops every window of the thread, so the
  // restart window is judged as if all of that had already happened.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      squashed[t] = squash_i[t].valid;
      stalled[t] = 1'b0;
      faulted[t] = 1'b0;
      for (int p = FetchPorts - 1; p >= 0; p--) begin
        if (stall_i[p].valid && stall_i[p].thread == TidW'(t)) begin
          stalled[t] = 1'b1;
          faulted[t] = stall_i[p].kind == STALL_FAULT;
        end
      end

      fault_stop[t] = fault_stop_q[t] && !squashed[t];
      open[t] = !fault_stop[t] && !(fill_wait_i[t] && !squashed[t])
          && !(walk_wait_i[t] && !squashed[t]);

      bus_pair[t] = squash_i[t].target[4:1] == ParcelLast;
      waiting_base[t] = running_i[t] && enabled_i[t] && open[t]
          && (offer_i[t].first.valid || (pick_live[t] && enabled_next_i[t]));
      pick_base[t] = running_i[t] && enabled_next_i[t] && open[t];

      // Windows in the pick register and in F1 and F2 are not in the aligner's
      // registered free count yet.
      flight[t] = RoomW'(pick_count_q[t]) + RoomW'(flight1_q[t]) + RoomW'(flight2_q[t]);

      // Test the room for one and two windows against each free count
      // The in-flight count comes from flops, so the one-hot free count only
      // selects a compare made ahead of it.
      room_one[t] = 1'b0;
      room_two[t] = 1'b0;
      for (int k = 0; k < AlignFreeHotW; k++) begin
        room_one[t] |= align_free_hot_i[t][k] && RoomW'(k) > flight[t];
        room_two[t] |= align_free_hot_i[t][k] && RoomW'(k) >= flight[t] + RoomW'(2);
      end

      // Pick past the restart window when the bus override will issue it
      // A restart target on a window's last parcel issues both windows there, so its
      // thread offers nothing more until the length arrives. A restart that will
      // lose its bus claim is picked from its first window like a pending one.
      // The claim resolves late in the cycle, so the thread is viewed both ways
      // (view 1 issues the bus window), every compare of the pick is made on both
      // views, and the claim only selects among the results.
      for (int v = 0; v < 2; v++) begin
        if (squashed[t] && v == 1) begin
          first_if[t][v] = offer_i[t].second;
          first_if[t][v].valid = offer_i[t].second.valid && !bus_pair[t];
          second_if[t][v] = '0;
        end else begin
          first_if[t][v] = offer_i[t].first;
          second_if[t][v] = offer_i[t].second;
        end

        if (squashed[t]) begin
          room_if[t][v] = AlignWindows - (v == 0 ? '0 : bus_pair[t] ? RoomW'(2) : RoomW'(1));
          room_one_if[t][v] = room_if[t][v] != '0;
          room_two_if[t][v] = room_if[t][v] >= RoomW'(2);
        end else begin
          room_if[t][v] = RoomW'(align_free_i[t]) > flight[t]
              ? RoomW'(align_free_i[t]) - flight[t] : '0;
          room_one_if[t][v] = room_one[t];
          room_two_if[t][v] = room_two[t];
        end

        fetchable_if[t][v] = pick_base[t] && first_if[t][v].valid && room_one_if[t][v];
        first_bank_if[t][v] = window_bank(first_if[t][v].window);
        second_ok_if[t][v] = second_if[t][v].valid && room_two_if[t][v]
            && window_bank(second_if[t][v].window) != first_bank_if[t][v];
        pair_if[t][v] = restart_fetch_i[t] && (squashed[t] ? v == 0 && bus_pair[t] : pair_q[t]);
      end

      offer_first[t] = first_if[t][expect_taken[t]];
      offer_second[t] = second_if[t][expect_taken[t]];
      room[t] = room_if[t][expect_taken[t]];
      fetchable[t] = fetchable_if[t][expect_taken[t]];
      first_bank[t] = first_bank_if[t][expect_taken[t]];
      second_ok[t] = second_ok_if[t][expect_taken[t]];
      pair[t] = pair_if[t][expect_taken[t]];
      req_epoch[t] = epoch_q[t] + EpochW'(squashed[t]);

      if (TidW'(t) > rr_q) begin
        distance[t] = TidW'(t) - rr_q - 1'b1;
      end else begin
        distance[t] = TidW'(TidW'(t) + TidW'(Threads) - rr_q - 1'b1);
      end
    end
  end

  // Classify candidates
  assign fill_aged = fill_age_q >= FillAgeLimit;

  // Find threads whose registered pick is not dropped in this cycle
  // Their wait count is registered and still urgent in the cycle that ends the
  // wait, so without this they would take the urgent slot a second time. A pick
  // that loses its bank kills the pick of this cycle anyway.
  always_comb begin
    pick_live = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      if (pick_q[p].valid && !drop[pick_q[p].thread]) begin
        pick_live[pick_q[p].thread] = 1'b1;
      end
    end
  end

  // Leave out a fill write that is sure of its bank in this cycle
  // It held a slot of the last pick and no bus restart can take its bank, so the
  // request seen here is the one being written.
  always_comb begin
    bus_banks = '0;
    for (int t = 0; t < Threads; t++) begin
      if (restart_valid[t]) begin
        bus_banks[window_bank(restart_first[t].window)] = 1'b1;
        if (bus_pair[t]) begin
          bus_banks[window_bank(restart_second[t].window)] = 1'b1;
        end
      end
    end
  end

  assign fill_sure = fill_pick_q && fill_req_i.bank == fill_pick_bank_q
      && !bus_banks[fill_req_i.bank];

  // Find back-end restarts whose bus claim loses to a lead pick
  // Only lead picks go ahead of the back-end restart, so the loss follows from the
  // registered picks and the yield never waits for the issue cases. A lead pick in
  // the restart's bank, a second lead pick, or any lead pick beside a restart pair
  // takes the slot.
  always_comb begin
    lead_banks = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      lead_live[p] = pick_q[p].valid && pick_lead_q[p] && !drop[pick_q[p].thread];
      if (lead_live[p]) begin
        lead_banks[window_bank(pick_q[p].window)] = 1'b1;
      end
    end
    for (int r = 0; r < Threads; r++) begin
      backend_lost[r] = restart_valid[r] && restart_backend[r] && restart_fetch_i[r]
          && (lead_banks[window_bank(restart_first[r].window)] || &lead_live ||
          (|lead_live && bus_pair[r]));
    end
  end

  // Find urgent threads that yield to such a restart in their bank
  // The yield rank leaves out the thread's own fetchable term, which only the
  // candidate flag needs, and the restart thread need not be a candidate, so a
  // register write of this cycle stays off the pick. The yield counts as a lost
  // urgent pick for the insistent flag, so a thread yields once in a wait.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      yield_rank[t] = 1'b0;
      for (int r = 0; r < Threads; r++) begin
        if (r != t && backend_lost[r] && first_bank_if[r][0] == first_bank_if[t][0]) begin
          yield_rank[t] = 1'b1;
        end
      end
      yield_rank[t] = yield_rank[t] && wait_urgent_i[t] && !squashed[t] && !pick_live[t]
          && !insistent_q[t] && !restart_fetch_i[t];
      yielding[t] = yield_rank[t] && fetchable[t];
    end
  end

  // Class each thread in both views of its bus claim or of its yield
  // A thread that is not squashed has one bus view, so view 1 holds its class
  // when it yields, and the yield only selects the view as the claim outcome does.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int v = 0; v < 2; v++) begin
        if (wait_urgent_i[t] && !squashed[t] && !pick_live[t] && v == 0) begin
          class_if[t][v] = CLASS_URGENT;
        end else if (restart_fetch_i[t] && !(squashed[t] && v == 1)) begin
          class_if[t][v] = CLASS_RESTART;
        end else if (wait_aged_i[t]) begin
          class_if[t][v] = CLASS_AGED;
        end else begin
          class_if[t][v] = CLASS_NORMAL;
        end
      end
      bank_if[t] = first_bank_if[t];
      cand_taken[t] = expect_taken[t];
      cand_view[t] = squashed[t] ? expect_taken[t] : yield_rank[t];
      cand[t] = fetchable[t];
      cand_class[t] = class_if[t][cand_view[t]];
    end
    cand_taken[FillCand] = 1'b0;
    cand_view[FillCand] = 1'b0;
    cand[FillCand] = fill_req_i.valid && !fill_sure;
    cand_class[FillCand] = fill_aged ? CLASS_FILL_AGED : CLASS_FILL;
    class_if[FillCand] = {2{cand_class[FillCand]}};
    bank_if[FillCand] = {2{fill_req_i.bank}};
  end

  // Compare candidate banks pairwise
  always_comb begin
    for (int c = 0; c < Cands; c++) begin
      for (int d = 0; d < Cands; d++) begin
        for (int u = 0; u < 2; u++) begin
          for (int v = 0; v < 2; v++) begin
            same_bank_if[c][d][u][v] = bank_if[c][u] == bank_if[d][v];
          end
        end
        same_bank[c][d] = same_bank_if[c][d][cand_taken[c]][cand_taken[d]];
      end
    end
  end

  // Order candidates pairwise
  // Classes decide first. Thread control registers the order of threads by
  // class and rank inside a class, and what it leaves equal falls back to
  // round-robin distance, so the order is total. A restart whose bus window
  // issues in this cycle leaves the restart class at once, so only the class
  // compare sees it, and its registered order breaks ties inside its new class.
  // Below the urgent class the order without urgency is used, because a squashed
  // or served urgent thread ranks there as any other member.
  always_comb begin
    beats_if = '0;
    for (int u = 0; u < 2; u++) begin
      for (int v = 0; v < 2; v++) begin
        for (int c = 0; c < Cands; c++) begin
          for (int d = 0; d < Cands; d++) begin
            beats_if[c][d][u][v] = c != d && class_if[c][u] > class_if[d][v];
          end
        end
        for (int c = 0; c < Threads; c++) begin
          for (int d = 0; d < Threads; d++) begin
            if (c != d && class_if[c][u] == class_if[d][v]) begin
              if (class_if[c][u] == CLASS_URGENT) begin
                beats_if[c][d][u][v] = fetch_above_i[c][d]
                    || (!fetch_above_i[d][c] && distance[c] < distance[d]);
              end else begin
                beats_if[c][d][u][v] = fetch_plain_above_i[c][d]
                    || (!fetch_plain_above_i[d][c] && distance[c] < distance[d]);
              end
            end
          end
        end
      end
    end
    for (int c = 0; c < Cands; c++) begin
      for (int d = 0; d < Cands; d++) begin
        beats[c][d] = beats_if[c][d][cand_view[c]][cand_view[d]];
      end
    end
  end

  // Pick the first slot
  always_comb begin
    for (int c = 0; c < Cands; c++) begin
      win_a[c] = cand[c];
      for (int d = 0; d < Cands; d++) begin
        if (d != c && cand[d] && beats[d][c]) begin
          win_a[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    thread_a = '0;
    bank_a = fill_req_i.bank;
    for (int t = 0; t < Threads; t++) begin
      if (win_a[t]) begin
        thread_a = TidW'(t);
        bank_a = first_bank[t];
      end
    end
  end

  // Read the first pick's windows from its one-hot win
  assign thread_pick_a = |win_a[Threads-1:0];
  assign second_a = |(win_a[Threads-1:0] & second_ok);

  // Pick the second slot in another bank for each possible first pick
  // A restart pair's second window goes right behind its first and yields
  // only to urgent threads. Any other second window takes a slot that no other
  // candidate can use. Row FillCand stands for the fill write or for no pick at
  // all, and both leave the fill write's bank taken.
  always_comb begin
    for (int a = 0; a < Cands; a++) begin
      for (int c = 0; c < Cands; c++) begin
        cand_b_if[a][c] = cand[c] && c != a && !same_bank[c][a];
        if (a < Threads && second_ok[a] && pair[a] && cand_class[c] != CLASS_URGENT) begin
          cand_b_if[a][c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < Cands; a++) begin
      for (int c = 0; c < Cands; c++) begin
        win_b_if[a][c] = cand_b_if[a][c];
        for (int d = 0; d < Cands; d++) begin
          if (d != c && cand_b_if[a][d] && beats[d][c]) begin
            win_b_if[a][c] = 1'b0;
          end
        end
      end
    end
    for (int a = 0; a < Threads; a++) begin
      any_b_if[a] = |cand_b_if[a];
    end
  end

  // Select the second pick by the first
  assign pick_a = {!thread_pick_a, win_a[Threads-1:0]};

  always_comb begin
    win_b = '0;
    for (int a = 0; a < Cands; a++) begin
      if (pick_a[a]) begin
        win_b = win_b | win_b_if[a];
      end
    end
  end

  always_comb begin
    thread_b = '0;
    for (int t = 0; t < Threads; t++) begin
      if (win_b[t]) begin
        thread_b = TidW'(t);
      end
    end
  end

  assign thread_pick_b = |win_b[Threads-1:0];
  assign take_second = |(win_a[Threads-1:0] & second_ok & ~any_b_if[Threads-1:0]);

  // Count windows per thread
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      chosen[t] = win_a[t] || win_b[t];
      count[t] = IssueW'(chosen[t]) + IssueW'(take_second && win_a[t]);
    end
  end

  // Stamp each thread's windows with its epoch
  // The stamp is final: a stall or a lost pick of this cycle kills the pick
  // before it issues, and a squash is already counted.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      first_req[t] = offer_first[t];
      first_req[t].epoch = req_epoch[t];
      second_req[t] = offer_second[t];
      second_req[t].epoch = req_epoch[t];
    end
  end

  // Place the picks on the ports of the next cycle
  // Port 0 carries the older window whenever one thread takes both.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      port0_first[t] = win_a[t] || (!thread_pick_a && win_b[t]);
      port1_first[t] = thread_pick_a && win_b[t];
      port1_second[t] = take_second && win_a[t];
    end
  end

  // Keep urgent picks and pending restarts clear of the bus override
  // Of a thread's two windows only the older is kept clear, unless they are a
  // held restart pair, because one window already serves an urgent thread. Restart
  // picks and the urgent picks of insistent threads lead, ahead of the back-end
  // restart on the bus, and the flag is taken as registered in the pick cycle.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      protect[t] = cand_class[t] == CLASS_URGENT || cand_class[t] == CLASS_RESTART;
      lead[t] = cand_class[t] == CLASS_RESTART || (cand_class[t] == CLASS_URGENT && insistent_q[t]);
    end
  end

  always_comb begin
    pick_d = '0;
    pick_protect_d = '0;
    pick_lead_d = '0;
    pick_urgent_d = '0;
    for (int t = 0; t < Threads; t++) begin
      if (port0_first[t]) begin
        pick_d[0] = pick_d[0] | first_req[t];
        pick_protect_d[0] = protect[t];
        pick_lead_d[0] = lead[t];
        pick_urgent_d[0] = cand_class[t] == CLASS_URGENT;
      end
      if (port1_first[t]) begin
        pick_d[1] = pick_d[1] | first_req[t];
        pick_protect_d[1] = protect[t];
        pick_lead_d[1] = lead[t];
        pick_urgent_d[1] = cand_class[t] == CLASS_URGENT;
      end
      if (port1_second[t]) begin
        pick_d[1] = pick_d[1] | second_req[t];
        pick_protect_d[1] = protect[t] && pair[t];
        pick_lead_d[1] = lead[t] && pair[t];
      end
    end
    pick_pair_d = take_second;
  end

  // Issue the registered picks, overridden by restarts on the squash bus
  // A back-end redirect on the port cancels every claim of its thread in its own
  // cycle, because the squash of the next cycle would kill the windows.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      drop[t] = kill_q[t] || squashed[t];
      restart_valid[t] = squashed[t] && restart_open_i[t] && running_i[t] && enabled_i[t];
      restart_backend[t] = squash_i[t].backend;
    end
  end

  // Build the bus windows from the squash register alone
  // The FTQ offers the same windows, but through the fetch pointer's select,
  // which would reach the address pins.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      restart_first[t] = '0;
      restart_first[t].valid = 1'b1;
      restart_first[t].thread = TidW'(t);
      restart_first[t].index = squash_i[t].flush ? '0 : squash_i[t].index + 1'b1;
      restart_first[t].epoch = req_epoch[t];
      restart_first[t].window = squash_i[t].target[VaW-1:5];
      restart_first[t].restart = 1'b1;
      restart_second[t] = restart_first[t];
      restart_second[t].window = squash_i[t].target[VaW-1:5] + 1'b1;
      restart_second[t].speculative = 1'b1;
    end
  end

  // Issue for every thread that a back-end redirect on the port may name
  // Case 0 cancels nothing and case t + 1 cancels the claims of thread t. The
  // redirect arrives late from the port, so it only selects among results
  // built from registered state. Case 0 is also the outcome that the pick foresees.
  localparam int unsigned Cases = Threads + 1;

  req_t [Cases-1:0][FetchPorts-1:0] case_req;
  logic [Cases-1:0][Threads-1:0][IssueW-1:0] case_issue;
  logic [Cases-1:0][Threads-1:0] case_taken;
  logic [Cases-1:0][Threads-1:0] case_lost;
  req_t [Cases-1:0][Threads-1:0] case_lost_req;
  logic [Cases-1:0][Threads-1:0] case_lost_port;
  logic [Cases-1:0] case_fill_grant;
  logic [Cases-1:0] case_pick;
  logic [Threads-1:0][IssueW-1:0] bus_advance;
  logic [Cases-1:0][Threads-1:0][IssueW-1:0] case_advance;

  for (genvar c = 0; c < Cases; c++) begin : g_case
    mnu_fetch_issue #(
      .req_t (req_t),
      .fill_t(fill_t)
    ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pick_i           (pick_q),
      .pick_pair_i      (pick_pair_q),
      .pick_protect_i   (pick_protect_q),
      .pick_lead_i       (pick_lead_q),
      .drop_i           (drop),
      .restart_valid_i  (restart_valid),
      .restart_backend_i(restart_backend),
      .restart_pair_i   (bus_pair),
      .restart_first_i  (restart_first),
      .restart_second_i (restart_second),
      .cancel_i         (c == 0 ? '0 : Threads'(1) << (c - 1)),
      .fill_req_i       (fill_req_i),
      .fill_grant_o     (case_fill_grant[c]),
      .req_o            (case_req[c]),
      .issue_o          (case_issue[c]),
      .restart_taken_o  (case_taken[c]),
      .lost_o           (case_lost[c]),
      .lost_port_o      (case_lost_port[c]),
      .lost_req_o       (case_lost_req[c])
    );
  end

  assign expect_taken = case_taken[0];
  assign case_pick = {squash_next_i, !(|squash_next_i)};

  always_comb begin
    req_o = '0;
    issued = '0;
    restart_taken = '0;
    lost = '0;
    lost_req = '0;
    fill_grant_o = 1'b0;
    for (int c = 0; c < Cases; c++) begin
      if (case_pick[c]) begin
        req_o = req_o | case_req[c];
        issued = issued | case_issue[c];
        restart_taken = restart_taken | case_taken[c];
        lost = lost | case_lost[c];
        lost_req = lost_req | case_lost_req[c];
        fill_grant_o = fill_grant_o | case_fill_grant[c];
      end
    end
  end

  // Pass the picks and the lost pick's port to the FTQ
  // The FTQ locates both picked windows from registers, and the port redirect
  // only selects which of the two a thread rewinds to.
  assign pick_o = pick_q;

  always_comb begin
    lost_port_o = '0;
    for (int c = 0; c < Cases; c++) begin
      if (case_pick[c]) begin
        lost_port_o = lost_port_o | case_lost_port[c];
      end
    end
  end

  // Work out each case's advance before the port redirect selects one
  // The FTQ moves past the picked windows in the pick cycle. A restart whose bus
  // window did not issue keeps its fetch pointer at the restart window.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      bus_advance[t] = (bus_pair[t] ? IssueW'(2) : IssueW'(1)) + (expect_taken[t] ? count[t] : '0);
    end
    for (int c = 0; c < Cases; c++) begin
      for (int t = 0; t < Threads; t++) begin
        if (!squashed[t] || (!case_taken[c][t] && !expect_taken[t])) begin
          case_advance[c][t] = count[t];
        end else if (case_taken[c][t]) begin
          case_advance[c][t] = bus_advance[t];
        end else begin
          case_advance[c][t] = '0;
        end
      end
    end
  end

  // Report issues, advances and lost picks
  // A lost pick rewinds its thread to the older window.
  always_comb begin
    advance_o = '0;
    for (int c = 0; c < Cases; c++) begin
      if (case_pick[c]) begin
        advance_o = advance_o | case_advance[c];
      end
    end
    for (int t = 0; t < Threads; t++) begin
      issue_o[t] = issued[t];
      served[t] = issued[t] != '0;
      restart_fetch_grant_o[t] = restart_fetch_i[t] && served[t];
      lost_o[t] = '0;
      lost_o[t].valid = lost[t];
      lost_o[t].kind = STALL_MISS;
      lost_o[t].thread = TidW'(t);
      lost_o[t].index = lost_req[t].index;
      lost_o[t].window = lost_req[t].window;
    end
  end

  // Find urgent picks that lost their bank
  // Of a thread only the older window is urgent, and the younger one never issues
  // without it, so an urgent pick that lost leaves its thread with no issue.
  always_comb begin
    urgent_picked = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      if (pick_q[p].valid && pick_urgent_q[p]) begin
        urgent_picked[pick_q[p].thread] = 1'b1;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      urgent_lost[t] = urgent_picked[t] && lost[t] && issued[t] == '0;
    end
  end

  // Flag waiting and fetchable threads
  // A thread whose back-end redirect is on the port, or which is squashed, does not wait,
  // because the squash discards every window it could fetch in that cycle. A thread whose
  // only window is in the pick register has no offer while that pick issues, and still
  // waits, so a pick that loses its bank keeps the wait count. Such a thread waits and
  // shows as fetchable only while enabled for the next cycle, as a candidate does, so an
  // enable cleared now ends the wait in both.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      fetch_waiting_o[t] = waiting_base[t] && be_ready_i[t] && !served[t] && !squashed[t]
          && !squash_next_i[t];
      obs_fetchable_o[t] = (fetchable[t] || (pick_live[t] && running_i[t] && enabled_next_i[t]))
          && be_ready_i[t] && !squashed[t] && !squash_next_i[t];
    end
  end

  assign epoch_o = epoch_q;
  assign fault_stop_o = fault_stop_q;

  // Move the round-robin pointer to the last policy choice
  always_comb begin
    rr_move = 1'b0;
    rr_next = rr_q;
    if (thread_pick_a && cand_class[thread_a] == CLASS_NORMAL) begin
      rr_move = 1'b1;
      rr_next = thread_a;
    end
    if (thread_pick_b && cand_class[thread_b] == CLASS_NORMAL) begin
      rr_move = 1'b1;
      rr_next = thread_b;
    end
  end

  // Update thread state
  // Windows issued before a squash never reach the aligner, so the in-flight
  // count of a squashed thread keeps only the windows issued in its squash cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      fault_stop_q <= '0;
      pair_q <= '0;
      flight1_q <= '0;
      flight2_q <= '0;
      rr_q <= TidW'(Threads - 1);
      fill_age_q <= '0;
      insistent_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        // Clear the insistent flag with the wait count, which restarts from 0 in
        // every cycle that the thread does not wait.
        insistent_q[t] <= fetch_waiting_o[t] && (insistent_q[t] || urgent_lost[t] || yielding[t]);
        if (squashed[t] || stalled[t]) begin
          epoch_q[t] <= epoch_q[t] + 1'b1;
        end
        if (squashed[t]) begin
          fault_stop_q[t] <= 1'b0;
        end else if (faulted[t]) begin
          fault_stop_q[t] <= 1'b1;
        end
        if (squashed[t]) begin
          pair_q[t] <= bus_pair[t];
        end
        flight1_q[t] <= issued[t];
        flight2_q[t] <= squashed[t] ? '0 : flight1_q[t];
      end
      if (rr_move) begin
        rr_q <= rr_next;
      end
      if (!fill_req_i.valid || fill_grant_o) begin
        fill_age_q <= '0;
      end else if (!fill_aged) begin
        fill_age_q <= fill_age_q + 1'b1;
      end
    end
  end

  // Register the pick
  // A pick made in the cycle its thread stalls, loses its pick, or loses its bus
  // restart window was made from a fetch pointer that is rewound at the end of
  // the cycle, so it is killed before it issues.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_pick_q <= 1'b0;
      fill_aged_q <= 1'b0;
      fill_pick_bank_q <= '0;
      pick_q <= '0;
      pick_pair_q <= 1'b0;
      pick_protect_q <= '0;
      pick_lead_q <= '0;
      pick_urgent_q <= '0;
      pick_count_q <= '0;
      kill_q <= '0;
    end else begin
      fill_pick_q <= win_a[FillCand] || win_b[FillCand];
      fill_aged_q <= cand[FillCand] && fill_aged;
      fill_pick_bank_q <= fill_req_i.bank;
      pick_q <= pick_d;
      pick_pair_q <= pick_pair_d;
      pick_protect_q <= pick_protect_d;
      pick_lead_q <= pick_lead_d;
      pick_urgent_q <= pick_urgent_d;
      pick_count_q <= count;
      for (int t = 0; t < Threads; t++) begin
        kill_q[t] <= squashed[t] ? restart_taken[t] != expect_taken[t] : stalled[t] || lost[t];
      end
    end
  end

  // Check the build against the package widths
  if (Cfg.threads != Threads || Cfg.fetch_ports != 2 || Cfg.cache_banks != CacheBanks)
  begin : g_cfg_check
    $error("mnu_fetch_sel: Cfg does not match the package widths");
  end
  if (Cfg.align_windows != MnuDefaultCfg.align_windows) begin : g_align_check
    $error("mnu_fetch_sel: Cfg.align_windows must equal the default");
  end

`ifndef SYNTHESIS
  // The fill write has its bank to itself
  for (genvar p = 0; p < FetchPorts; p++) begin : g_assert_port
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_grant_o && req_o[p].valid |-> window_bank(
        req_o[p].window
    ) != fill_req_i.bank)
    else $error("fill write and port %0d share a bank", p);

    // Issued windows carry the thread's epoch
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_o[p].valid |-> req_o[p].epoch == req_epoch[req_o[p].thread])
    else $error("port %0d request with a stale epoch", p);

    // Picks differ in bank and stay clear of the fill write they passed over
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_d[p].valid && win_a[FillCand] |-> window_bank(
        pick_d[p].window
    ) != fill_req_i.bank)
    else $error("pick on port %0d in the fill write's bank", p);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_d[0].valid && pick_d[1].valid |-> window_bank(
      pick_d[0].window
  ) != window_bank(
      pick_d[1].window
  ))
  else $error("both picks in bank %0d", window_bank(pick_d[0].window));

  // One back-end redirect a cycle, so one issue case is selected
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(squash_next_i))
  else $error("back-end redirects of two threads in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_grant_o |-> fill_req_i.valid)
  else $error("fill grant without a fill request");

  // A fill write left out of the pick takes its bank
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_req_i.valid && fill_sure |-> fill_grant_o)
  else $error("fill write sure of bank %0d not granted", fill_req_i.bank);

  // An aged fill write yields its bank only to an urgent or restart pick or a bus restart
  logic [FetchPorts-1:0] fill_bank_used;
  logic [FetchPorts-1:0] fill_yield;

  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      fill_bank_used[p] = req_o[p].valid && window_bank(req_o[p].window) == fill_req_i.bank;
      fill_yield[p] = squashed[req_o[p].thread] && restart_taken[req_o[p].thread];
      for (int q = 0; q < FetchPorts; q++) begin
        if (pick_q[q].valid && pick_protect_q[q] && pick_q[q].thread == req_o[p].thread
            && pick_q[q].window == req_o[p].window) begin
          fill_yield[p] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_aged_q && fill_req_i.valid && fill_req_i.bank == fill_pick_bank_q && !fill_grant_o
      |-> |(fill_bank_used & fill_yield))
  else $error("aged fill write in bank %0d passed over", fill_req_i.bank);

  // Ports fill in order, and one thread's two windows keep program order
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_d[1].valid |-> pick_d[0].valid)
  else $error("port 1 picked without port 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_d[0].valid && pick_d[1].valid && pick_d[0].thread == pick_d[1].thread
      |-> pick_pair_d && pick_d[0].window == offer_first[pick_d[0].thread].window
          && pick_d[1].window == offer_second[pick_d[0].thread].window)
  else $error("one thread's windows out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win_a) && $onehot0(win_b))
  else $error("two winners for one slot");

  class_e class_a;
  class_e class_b;

  assign class_a = thread_pick_a ? cand_class[thread_a]
                 : win_a[FillCand] ? cand_class[FillCand] : CLASS_NORMAL;
  assign class_b = thread_pick_b ? cand_class[thread_b]
                 : win_b[FillCand] ? cand_class[FillCand] : CLASS_NORMAL;

  for (genvar t = 0; t < Threads; t++) begin : g_assert_thread
    // The free count arrives in both forms
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        align_free_hot_i[t] == AlignFreeHotW'(1) << align_free_i[t])
    else $error("thread %0d: one-hot free count does not match %0d", t, align_free_i[t]);

    // The registered order matches the classes and counts on the ports
    for (genvar u = 0; u < Threads; u++) begin : g_assert_order
      if (u != t) begin : g_other
        logic above;

        logic [1:0] class_t;
        logic [1:0] class_u;

        assign class_t = wait_urgent_i[t] ? 2'd3 : restart_fetch_i[t] ? 2'd2 : wait_aged_i[t] ? 2'd1
                                                                                              : 2'd0;
        assign class_u = wait_urgent_i[u] ? 2'd3 : restart_fetch_i[u] ? 2'd2 : wait_aged_i[u] ? 2'd1
                                                                                              : 2'd0;
        assign above = class_t != class_u ? class_t > class_u
                     : class_t == 2'd2 ? restart_older_i[t][u]
                     : class_t != 2'd0 ? wait_count_i[t] > wait_count_i[u]
                     : policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];

        assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_above_i[t][u] == above)
        else $error("threads %0d and %0d: fetch order does not match the ports", t, u);

        logic [1:0] plain_t;
        logic [1:0] plain_u;
        logic plain;

        assign plain_t = restart_fetch_i[t] ? 2'd2 : wait_aged_i[t] ? 2'd1 : 2'd0;
        assign plain_u = restart_fetch_i[u] ? 2'd2 : wait_aged_i[u] ? 2'd1 : 2'd0;
        assign plain = plain_t != plain_u ? plain_t > plain_u
                     : plain_t == 2'd2 ? restart_older_i[t][u]
                     : plain_t != 2'd0 ? wait_count_i[t] > wait_count_i[u]
                     : policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];

        assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_plain_above_i[t][u] == plain)
        else $error("threads %0d and %0d: order without urgency does not match the ports", t, u);
      end
    end

    // Never overrun the aligner
    assert property (@(posedge clk_i) disable iff (!rst_ni) RoomW'(count[t]) <= room[t])
    else $error("thread %0d overruns its aligner", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni) count[t] != '0 |-> fetchable[t])
    else $error("thread %0d picked without being fetchable", t);

    // Issues come from the pick of the last cycle or from the squash bus
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issued[t] != '0 |-> squashed[t] ? restart_taken[t] && issued[t] == (bus_pair[t] ? 2 : 1)
                                        : pick_count_q[t] >= issued[t] && !kill_q[t])
    else $error("thread %0d issued %0d windows it did not pick", t, issued[t]);

    // Restart grants follow an issued window
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restart_fetch_grant_o[t] |-> restart_fetch_i[t] && issue_o[t] != '0)
    else $error("restart grant of thread %0d without its window", t);

    // A restart loses its pick only to a higher class or an older restart
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetchable[t] && cand_class[t] == CLASS_RESTART && !chosen[t]
        |-> class_a >= CLASS_RESTART
            && (first_bank[t] == bank_a || (second_a && pair[thread_a]) || class_b >= CLASS_RESTART))
    else $error("restart of thread %0d passed over", t);

    // Squashed threads get a new epoch
    assert property (@(posedge clk_i) disable iff (!rst_ni) squashed[t] |=> epoch_q[t] == $past(
        epoch_q[t]
    ) + 1'b1)
    else $error("squash of thread %0d kept its epoch", t);

    // An urgent thread is picked unless urgent threads take both slots or its bank
    logic behind_backend;

    always_comb begin
      behind_backend = 1'b0;
      for (int r = 0; r < Threads; r++) begin
        if (r != t && squashed[r] && squash_i[r].backend && restart_valid[r] && restart_fetch_i[r]
            && !expect_taken[r] && first_bank[r] == first_bank[t]) begin
          behind_backend = 1'b1;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetchable[t] && wait_count_i[t] >= UrgentCount && !squashed[t] && !pick_live[t]
        && !chosen[t] && !(behind_backend && !insistent_q[t] && !restart_fetch_i[t])
        |-> thread_pick_a && cand_class[thread_a] == CLASS_URGENT
            && (!thread_pick_b || cand_class[thread_b] == CLASS_URGENT
                || first_bank[t] == bank_a))
    else $error("urgent thread %0d passed over", t);

    // A thread yields only to a back-end restart whose bus claim lost in its bank, and once
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        yielding[t] |-> behind_backend && !insistent_q[t] && !restart_fetch_i[t] && !chosen[t])
    else $error("urgent thread %0d yields to no back-end restart", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        yielding[t] && fetch_waiting_o[t] |=> insistent_q[t])
    else $error("urgent thread %0d yielded and is not insistent", t);

    // A back-end claim lost to a lead pick is lost in the assumed case, and the only loss of a lone one
    assert property (@(posedge clk_i) disable iff (!rst_ni) backend_lost[t] |-> !expect_taken[t])
    else $error("back-end restart of thread %0d lost to a lead pick and issued", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restart_valid[t] && restart_backend[t] && restart_fetch_i[t] && !expect_taken[t]
        && $onehot(
        restart_valid & restart_backend
    ) |-> backend_lost[t])
    else $error("back-end restart of thread %0d lost to no lead pick", t);
  end
`endif

endmodule
