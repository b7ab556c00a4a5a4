// Fetch selection unit test

module tb_fetch_sel;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int AlignCap = MnuDefaultCfg.align_windows;
  localparam int WaitBound = 16;
  localparam int WaitSaturate = 31;
  localparam int MaxReport = 30;
  localparam int Items = 2 * Threads + 1;

  // Ranks of the reference model, best first
  localparam int RankUrgent = 6;
  // Aging limit of the directed tests, so that an aged wait stays below the urgent one
  localparam int AgedLimit = UrgentWait - 2;
  localparam int RankRestart = 5;
  localparam int RankFillAged = 4;
  localparam int RankAged = 3;
  localparam int RankFill = 2;
  localparam int RankNormal = 1;

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Inputs
  fetch_policy_e policy_i;
  logic [Threads-1:0] running_i;
  logic [Threads-1:0] enabled_i;
  logic [Threads-1:0] enabled_next_i;
  logic [Threads-1:0] squash_next_i;
  logic [Threads-1:0] restart_open_i;
  logic [Threads-1:0] be_ready_i;
  logic [Threads-1:0][IcountSumW-1:0] icount_i;
  logic [Threads-1:0][WaitW-1:0] wait_count_i;
  logic [Threads-1:0][Threads-1:0] fetch_above_i;
  logic [Threads-1:0][Threads-1:0] fetch_plain_above_i;
  logic [3:0] aging_limit_i;
  logic [Threads-1:0] wait_aged_i;
  logic [Threads-1:0] wait_urgent_i;
  logic [Threads-1:0] restart_fetch_i;
  logic [Threads-1:0][Threads-1:0] restart_older_i;
  fetch_offer_t [Threads-1:0] offer_i;
  squash_t [Threads-1:0] squash_i;
  fetch_stall_t [FetchPorts-1:0] stall_i;
  logic [Threads-1:0] fill_wait_i;
  logic [Threads-1:0] walk_wait_i;
  logic [Threads-1:0][AlignFreeW-1:0] align_free_i;
  logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot_i;
  fill_slot_t fill_req_i;

  // Outputs
  logic [Threads-1:0] restart_fetch_grant_o;
  logic [Threads-1:0][1:0] issue_o;
  logic [Threads-1:0][1:0] advance_o;
  fetch_stall_t [Threads-1:0] lost_o;
  logic fill_grant_o;
  fetch_req_t [FetchPorts-1:0] req_o;
  logic [Threads-1:0][EpochW-1:0] epoch_o;
  logic [Threads-1:0] fetch_waiting_o;
  logic [Threads-1:0] fault_stop_o;
  logic [Threads-1:0] obs_fetchable_o;

  mnu_fetch_sel u_dut (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .policy_i             (policy_i),
    .running_i            (running_i),
    .enabled_i            (enabled_i),
    .enabled_next_i       (enabled_next_i),
    .be_ready_i           (be_ready_i),
    .icount_i             (icount_i),
    .wait_count_i         (wait_count_i),
    .fetch_above_i        (fetch_above_i),
    .fetch_plain_above_i  (fetch_plain_above_i),
    .wait_aged_i          (wait_aged_i),
    .wait_urgent_i        (wait_urgent_i),
    .restart_fetch_i      (restart_fetch_i),
    .restart_older_i      (restart_older_i),
    .restart_fetch_grant_o(restart_fetch_grant_o),
    .offer_i              (offer_i),
    .restart_open_i       (restart_open_i),
    .advance_o            (advance_o),
    .lost_o               (lost_o),
    .issue_o              (issue_o),
    .squash_i             (squash_i),
    .squash_next_i        (squash_next_i),
    .stall_i              (stall_i),
    .fill_wait_i          (fill_wait_i),
    .walk_wait_i          (walk_wait_i),
    .align_free_i         (align_free_i),
    .align_free_hot_i     (align_free_hot_i),
    .fill_req_i           (fill_req_i),
    .fill_grant_o         (fill_grant_o),
    .req_o                (req_o),
    .epoch_o              (epoch_o),
    .fetch_waiting_o      (fetch_waiting_o),
    .fault_stop_o         (fault_stop_o),
    .obs_fetchable_o      (obs_fetchable_o)
  );

  int cycle;

  // ------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------

  typedef enum int {
    ITEM_FIRST,
    ITEM_SECOND,
    ITEM_FILL
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    int thread;
    int bank;
    int rank;
    longint score;
  } item_t;

  // Model state
  logic [Threads-1:0][EpochW-1:0] m_epoch;
  logic [Threads-1:0] m_fault_stop;
  logic [Threads-1:0] m_pair;
  int m_flight1[Threads];
  int m_flight2[Threads];
  int m_rr;
  int m_fill_age;
  bit m_fill_picked;
  int m_fill_pick_bank;

  // Model pick register
  fetch_req_t [FetchPorts-1:0] m_pick;
  bit m_pick_pair;
  bit m_protect[FetchPorts];
  bit m_lead[FetchPorts];
  bit m_urgent[FetchPorts];
  bit m_insistent[Threads];
  int m_pick_count[Threads];
  bit m_kill[Threads];

  // Expected outputs and model decisions of this cycle
  fetch_req_t [FetchPorts-1:0] x_req;
  fetch_req_t [FetchPorts-1:0] x_pick_req;
  bit x_pick_pair;
  bit x_protect[FetchPorts];
  bit x_lead[FetchPorts];
  bit x_urgent[FetchPorts];
  bit x_urgent_lost[Threads];
  bit x_yield[Threads];
  bit x_lead_live[FetchPorts];
  bit x_lead_lost[Threads];
  logic [Threads-1:0][1:0] x_advance;
  logic [Threads-1:0] x_lost;
  fetch_req_t [Threads-1:0] x_lost_req;
  logic [Threads-1:0] x_taken;
  logic [Threads-1:0] x_expect;
  logic [Threads-1:0] x_restart_valid;
  logic [Threads-1:0] x_served;
  bit x_fill_aged;
  bit x_fill_sure;
  bit x_fill_picked;
  logic [Threads-1:0][1:0] x_issue;
  logic [Threads-1:0] x_grant;
  logic x_fill_grant;
  logic [Threads-1:0] x_waiting;
  logic [Threads-1:0] x_shown;
  logic [Threads-1:0] x_fetchable;
  logic [Threads-1:0] x_picked_live;
  logic [Threads-1:0] x_first;
  logic [Threads-1:0] x_stalled;
  logic [Threads-1:0] x_faulted;
  int x_count[Threads];
  int x_rank[Threads];
  int x_room[Threads];
  int x_picks;
  item_t x_pick[2];
  int x_rr_next;

  function automatic int bank_of(logic [VaW-1:5] window);
    return int'(window[6:5]);
  endfunction

  function automatic int clamp_limit(logic [3:0] limit);
    if (limit < 4'd1) return 1;
    if (limit > 4'd11) return 11;
    return int'(limit);
  endfunction

  // Classify waits as thread control registers them
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      wait_aged_i[t] = int'(wait_count_i[t]) >= clamp_limit(aging_limit_i);
      wait_urgent_i[t] = int'(wait_count_i[t]) >= UrgentWait;
    end
  end

  // Open the restart entry of every squash but a stop, as the FTQ does with room
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      restart_open_i[t] = squash_i[t].valid && !squash_i[t].stop && offer_i[t].first.valid;
    end
  end

  // Decode the free count as the aligner does
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      align_free_hot_i[t] = AlignFreeHotW'(1) << align_free_i[t];
    end
  end

  // Order threads for fetch as thread control registers it
  function automatic int fetch_class(int t, bit urgency = 1'b1);
    if (urgency && wait_urgent_i[t]) return 3;
    if (restart_fetch_i[t]) return 2;
    if (wait_aged_i[t]) return 1;
    return 0;
  endfunction

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        if (t == u) begin
          fetch_above_i[t][u] = 1'b0;
        end else if (fetch_class(t) != fetch_class(u)) begin
          fetch_above_i[t][u] = fetch_class(t) > fetch_class(u);
        end else if (fetch_class(t) == 2) begin
          fetch_above_i[t][u] = restart_older_i[t][u];
        end else if (fetch_class(t) == 1 || fetch_class(t) == 3) begin
          fetch_above_i[t][u] = wait_count_i[t] > wait_count_i[u];
        end else begin
          fetch_above_i[t][u] = policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        if (t == u) begin
          fetch_plain_above_i[t][u] = 1'b0;
        end else if (fetch_class(t, 1'b0) != fetch_class(u, 1'b0)) begin
          fetch_plain_above_i[t][u] = fetch_class(t, 1'b0) > fetch_class(u, 1'b0);
        end else if (fetch_class(t, 1'b0) == 2) begin
          fetch_plain_above_i[t][u] = restart_older_i[t][u];
        end else if (fetch_class(t, 1'b0) == 1 || fetch_class(t, 1'b0) == 3) begin
          fetch_plain_above_i[t][u] = wait_count_i[t] > wait_count_i[u];
        end else begin
          fetch_plain_above_i[t][u] = policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];
        end
      end
    end
  end

  // Claim of one fetch issue candidate
  typedef struct {
    bit valid;
    bit two;
    bit [CacheBanks-1:0] banks;
    int thread;
    int order;
    fetch_req_t older;
    fetch_req_t younger;
    bit pick;
  } claim_t;

  // Issue last cycle's picks, with the restarts on the squash bus taking banks
  // Claims go in order: lead picks (restart picks, urgent picks of insistent
  // threads), the back-end bus restart, the other urgent picks, the predecode bus
  // restarts by thread, the other picks. The first valid claim is granted, then the
  // best one that fits beside it in ports and banks.
  task automatic model_issue(bit use_cancel, output fetch_req_t [FetchPorts-1:0] req,
                             output logic [Threads-1:0][1:0] issued,
                             output logic [Threads-1:0] taken, output logic [Threads-1:0] lost,
                             output fetch_req_t [Threads-1:0] lost_req, output bit fill_grant);
    claim_t claims[2 + Threads];
    int first;
    int second;
    bit [CacheBanks-1:0] used;

    for (int k = 0; k < 2; k++) begin
      int t;
      t = int'(m_pick[k].thread);
      claims[k].valid = m_pick[k].valid && !m_kill[t] && !squash_i[t].valid
          && !(use_cancel && squash_next_i[t]);
      claims[k].two = 1'b0;
      claims[k].banks = 4'(1) << bank_of(m_pick[k].window);
      claims[k].thread = t;
      claims[k].order = m_lead[k] ? k : m_protect[k] ? 20 + k : 100 + k;
      claims[k].older = m_pick[k];
      claims[k].younger = m_pick[1];
      claims[k].pick = 1'b1;
    end
    for (int t = 0; t < Threads; t++) begin
      claim_t c;
      bit pair;
      pair = squash_i[t].target[4:1] == 4'hF;
      c.thread = t;
      c.pick = 1'b0;
      c.two = pair;
      c.older = offer_i[t].first;
      c.older.epoch = m_epoch[t] + 1'b1;
      c.younger = offer_i[t].second;
      c.younger.epoch = m_epoch[t] + 1'b1;
      c.banks = 4'(1) << bank_of(offer_i[t].first.window);
      if (pair) c.banks |= 4'(1) << bank_of(offer_i[t].second.window);
      x_restart_valid[t] = squash_i[t].valid && !squash_i[t].stop && offer_i[t].first.valid
          && running_i[t] && enabled_i[t];
      c.valid = x_restart_valid[t] && !(use_cancel && squash_next_i[t]);
      c.order = squash_i[t].backend ? 10 + t : 30 + t;
      claims[2+t] = c;
    end

    // A thread's younger picked window goes only right behind its older one
    first = -1;
    foreach (claims[k]) begin
      if (claims[k].valid && !(k == 1 && m_pick_pair)
          && (first < 0 || claims[k].order < claims[first].order)) first = k;
    end
    second = -1;
    if (first >= 0 && !claims[first].two) begin
      foreach (claims[k]) begin
        if (k != first && claims[k].valid && !claims[k].two && !(k == 1 && m_pick_pair && first != 0)
            && (claims[k].banks & claims[first].banks) == '0
            && (second < 0 || claims[k].order < claims[second].order)) begin
          second = k;
        end
      end
    end

    req = '0;
    issued = '0;
    taken = '0;
    lost = '0;
    lost_req = '0;
    used = '0;
    if (first >= 0) begin
      req[0] = claims[first].older;
      if (claims[first].two) req[1] = claims[first].younger;
      issued[claims[first].thread] += claims[first].two ? 2 : 1;
      used |= claims[first].banks;
      if (!claims[first].pick) taken[claims[first].thread] = 1'b1;
    end
    if (second >= 0) begin
      req[1] = claims[second].older;
      issued[claims[second].thread] += 1;
      used |= claims[second].banks;
      if (!claims[second].pick) taken[claims[second].thread] = 1'b1;
    end
    for (int k = 1; k >= 0; k--) begin
      if (claims[k].valid && k != first && k != second) begin
        lost[claims[k].thread] = 1'b1;
        lost_req[claims[k].thread] = claims[k].older;
      end
    end
    fill_grant = fill_req_i.valid && !used[fill_req_i.bank];
  endtask

  // Rank every window and fill the two slots greedily for the next cycle
  task automatic model_eval();
    bit base[Threads];
    bit has_offer[Threads];
    bit pick_base[Threads];
    bit second_ok[Threads];
    bit pair[Threads];
    bit squashed[Threads];
    bit served_now[Threads];
    bit demoted[Threads];
    fetch_req_t first_win[Threads];
    fetch_req_t second_win[Threads];
    item_t list[Items];
    item_t firsts[Items];
    int count_firsts;
    int count_list;
    int limit;
    bit [CacheBanks-1:0] banks;
    int last_urgent;
    fetch_req_t [FetchPorts-1:0] unused_req;
    logic [Threads-1:0][1:0] unused_issue;
    logic [Threads-1:0] unused_lost;
    fetch_req_t [Threads-1:0] unused_lost_req;
    bit unused_fill;

    // Issue stage, with and without the port's cancels
    x_fill_aged = m_fill_age >= 4;
    model_issue(1'b1, x_req, x_issue, x_taken, x_lost, x_lost_req, x_fill_grant);
    model_issue(1'b0, unused_req, unused_issue, x_expect, unused_lost, unused_lost_req,
                unused_fill);

    // Leave out a fill write that held a slot of the last pick and that no bus restart can move
    x_fill_sure = m_fill_picked && int'(fill_req_i.bank) == m_fill_pick_bank;
    for (int t = 0; t < Threads; t++) begin
      if (x_restart_valid[t] && (bank_of(offer_i[t].first.window) == int'(fill_req_i.bank)
          || (squash_i[t].target[4:1] == 4'hF
              && bank_of(offer_i[t].second.window) == int'(fill_req_i.bank)))) begin
        x_fill_sure = 1'b0;
      end
    end

    limit = clamp_limit(aging_limit_i);
    for (int t = 0; t < Threads; t++) begin
      bit open;
      bit fault_stop;
      bit bus_pair;
      squashed[t] = squash_i[t].valid;
      bus_pair = squash_i[t].target[4:1] == 4'hF;
      fault_stop = m_fault_stop[t] && !squashed[t];
      open = !fault_stop && (squashed[t] || (!fill_wait_i[t] && !walk_wait_i[t]));
      base[t] = running_i[t] && enabled_i[t] && open;
      has_offer[t] = offer_i[t].first.valid;
      demoted[t] = squashed[t] && x_expect[t];
      first_win[t] = offer_i[t].first;
      second_win[t] = offer_i[t].second;
      if (demoted[t]) begin
        first_win[t] = offer_i[t].second;
        first_win[t].valid = offer_i[t].second.valid && !bus_pair;
        second_win[t] = '0;
      end
      pick_base[t] = running_i[t] && enabled_next_i[t] && first_win[t].valid && open;
      if (squashed[t]) begin
        x_room[t] = AlignCap - (!x_expect[t] ? 0 : bus_pair ? 2 : 1);
      end else begin
        x_room[t] = int'(align_free_i[t]) - m_pick_count[t] - m_flight1[t] - m_flight2[t];
        if (x_room[t] < 0) x_room[t] = 0;
      end
      x_fetchable[t] = pick_base[t] && x_room[t] > 0;
      second_ok[t] = second_win[t].valid && x_room[t] >= 2
          && bank_of(second_win[t].window) != bank_of(first_win[t].window);
      pair[t] = restart_fetch_i[t] && (squashed[t] ? !x_expect[t] && bus_pair : m_pair[t]);

      x_stalled[t] = 1'b0;
      x_faulted[t] = 1'b0;
      for (int p = FetchPorts - 1; p >= 0; p--) begin
        if (stall_i[p].valid && int'(stall_i[p].thread) == t) begin
          x_stalled[t] = 1'b1;
          x_faulted[t] = stall_i[p].kind == STALL_FAULT;
        end
      end
    end

    // Find threads whose registered pick is not dropped, which leave the urgent class
    // Such a thread also waits and shows as fetchable without an offer of its own.
    for (int t = 0; t < Threads; t++) served_now[t] = 1'b0;
    for (int k = 0; k < FetchPorts; k++) begin
      if (m_pick[k].valid && !m_kill[m_pick[k].thread]
          && !squash_i[m_pick[k].thread].valid) begin
        served_now[m_pick[k].thread] = 1'b1;
      end
    end
    for (int t = 0; t < Threads; t++) x_picked_live[t] = served_now[t];

    // Find back-end bus restarts that lose to a lead pick
    // The lead picks take the restart's bank, both ports, or a port beside a restart pair.
    for (int k = 0; k < FetchPorts; k++) begin
      x_lead_live[k] = m_pick[k].valid && m_lead[k] && !m_kill[m_pick[k].thread]
          && !squash_i[m_pick[k].thread].valid;
    end
    for (int r = 0; r < Threads; r++) begin
      bit in_bank;
      in_bank = 1'b0;
      for (int k = 0; k < FetchPorts; k++) begin
        in_bank |= x_lead_live[k]
            && bank_of(m_pick[k].window) == bank_of(squash_i[r].target[VaW-1:5]);
      end
      x_lead_lost[r] = squashed[r] && squash_i[r].backend && x_restart_valid[r] && restart_fetch_i[r]
          && (in_bank || (x_lead_live[0] && x_lead_live[1])
              || ((x_lead_live[0] || x_lead_live[1]) && squash_i[r].target[4:1] == 4'hF));
    end

    // Find urgent threads that yield to such a restart in their bank
    for (int t = 0; t < Threads; t++) begin
      x_yield[t] = 1'b0;
      if (x_fetchable[t] && int'(wait_count_i[t]) >= UrgentWait && !squashed[t] && !served_now[t]
          && !m_insistent[t] && !restart_fetch_i[t]) begin
        for (int r = 0; r < Threads; r++) begin
          if (r != t && x_lead_lost[r]
              && bank_of(offer_i[r].first.window) == bank_of(first_win[t].window)) begin
            x_yield[t] = 1'b1;
          end
        end
      end
    end

    // Score first windows and the fill write
    // A restart whose bus window issues now ranks in the class below, ahead of
    // the threads that were there already.
    count_firsts = 0;
    for (int t = 0; t < Threads; t++) begin
      int distance;
      longint primary;
      distance = (t - m_rr - 1 + 2 * Threads) % Threads;
      primary = 0;
      if (int'(wait_count_i[t]) >= UrgentWait && !squashed[t] && !served_now[t] && !x_yield[t]) begin
        x_rank[t] = RankUrgent;
        primary = int'(wait_count_i[t]);
      end else if (restart_fetch_i[t] && !demoted[t]) begin
        x_rank[t] = RankRestart;
        for (int u = 0; u < Threads; u++) begin
          if (u != t && restart_fetch_i[u] && restart_older_i[t][u]) primary++;
        end
      end else begin
        x_rank[t] = int'(wait_count_i[t]) >= limit ? RankAged : RankNormal;
      end

      // Rank a squashed, served or yielding urgent thread as any other member of its new class
      if (x_rank[t] == RankAged || x_rank[t] == RankNormal) begin
        if (demoted[t]) begin
          primary = 64'd1 << 20;
          for (int u = 0; u < Threads; u++) begin
            if (u != t && restart_fetch_i[u] && restart_older_i[t][u]) primary++;
          end
        end else if (x_rank[t] == RankAged) begin
          primary = int'(wait_count_i[t]);
        end else if (policy_i == FETCH_POLICY_ICOUNT) begin
          primary = 1023 - int'(icount_i[t]);
        end
      end
      if (x_fetchable[t]) begin
        firsts[count_firsts].kind = ITEM_FIRST;
        firsts[count_firsts].thread = t;
        firsts[count_firsts].bank = bank_of(first_win[t].window);
        firsts[count_firsts].rank = x_rank[t];
        firsts[count_firsts].score = (longint'(x_rank[t]) << 40) + primary * 16
            + longint'(Threads) - 64'd1 - longint'(distance);
        count_firsts++;
      end
    end
    if (fill_req_i.valid && !x_fill_sure) begin
      firsts[count_firsts].kind = ITEM_FILL;
      firsts[count_firsts].thread = -1;
      firsts[count_firsts].bank = int'(fill_req_i.bank);
      firsts[count_firsts].rank = m_fill_age >= 4 ? RankFillAged : RankFill;
      firsts[count_firsts].score = longint'(firsts[count_firsts].rank) << 40;
      count_firsts++;
    end

    // Sort best first
    for (int i = 1; i < count_firsts; i++) begin
      for (int j = i; j > 0 && firsts[j].score > firsts[j-1].score; j--) begin
        item_t swap;
        swap = firsts[j];
        firsts[j] = firsts[j-1];
        firsts[j-1] = swap;
      end
    end

    // Place second windows: a restart pair's right behind its first and every
    // urgent window, any other at the very end
    last_urgent = -1;
    for (int i = 0; i < count_firsts; i++) begin
      if (firsts[i].rank == RankUrgent) last_urgent = i;
    end
    count_list = 0;
    for (int i = 0; i < count_firsts; i++) begin
      list[count_list++] = firsts[i];
      for (int k = 0; k < count_firsts; k++) begin
        if (firsts[k].kind == ITEM_FIRST && pair[firsts[k].thread]
            && second_ok[firsts[k].thread] && (k > last_urgent ? k : last_urgent) == i) begin
          list[count_list].kind = ITEM_SECOND;
          list[count_list].thread = firsts[k].thread;
          list[count_list].bank = bank_of(second_win[firsts[k].thread].window);
          list[count_list].rank = 0;
          list[count_list].score = 0;
          count_list++;
        end
      end
    end
    for (int i = 0; i < count_firsts; i++) begin
      if (firsts[i].kind == ITEM_FIRST && !pair[firsts[i].thread] && second_ok[firsts[i].thread])
      begin
        list[count_list].kind = ITEM_SECOND;
        list[count_list].thread = firsts[i].thread;
        list[count_list].bank = bank_of(second_win[firsts[i].thread].window);
        list[count_list].rank = 0;
        list[count_list].score = 0;
        count_list++;
      end
    end

    // Fill two slots in distinct banks
    banks = '0;
    x_picks = 0;
    x_first = '0;
    for (int i = 0; i < count_list && x_picks < 2; i++) begin
      if (list[i].kind == ITEM_SECOND && !x_first[list[i].thread]) continue;
      if (banks[list[i].bank]) continue;
      banks[list[i].bank] = 1'b1;
      x_pick[x_picks++] = list[i];
      if (list[i].kind == ITEM_FIRST) x_first[list[i].thread] = 1'b1;
    end

    // Turn picks into ports and counts
    x_pick_req = '0;
    x_pick_pair = 1'b0;
    x_protect = '{default: 1'b0};
    x_lead = '{default: 1'b0};
    x_urgent = '{default: 1'b0};
    x_rr_next = m_rr;
    for (int t = 0; t < Threads; t++) x_count[t] = 0;
    begin
      int port;
      port = 0;
      for (int i = 0; i < x_picks; i++) begin
        if (x_pick[i].kind != ITEM_FILL) begin
          int t;
          t = x_pick[i].thread;
          x_pick_req[port] = x_pick[i].kind == ITEM_FIRST ? first_win[t] : second_win[t];
          x_pick_req[port].epoch = m_epoch[t] + EpochW'(squashed[t]);
          x_protect[port] = (x_rank[t] == RankUrgent || x_rank[t] == RankRestart)
              && (x_pick[i].kind == ITEM_FIRST || pair[t]);
          x_lead[port] = (x_rank[t] == RankRestart || (x_rank[t] == RankUrgent && m_insistent[t]))
              && (x_pick[i].kind == ITEM_FIRST || pair[t]);
          x_urgent[port] = x_rank[t] == RankUrgent && x_pick[i].kind == ITEM_FIRST;
          if (x_pick[i].kind == ITEM_SECOND) x_pick_pair = 1'b1;
          port++;
          x_count[t]++;
          if (x_pick[i].kind == ITEM_FIRST && x_rank[t] == RankNormal) x_rr_next = t;
        end
      end
    end

    for (int t = 0; t < Threads; t++) begin
      bit bus_pair;
      bus_pair = squash_i[t].target[4:1] == 4'hF;
      if (!squashed[t] || (!x_taken[t] && !x_expect[t])) begin
        x_advance[t] = 2'(x_count[t]);
      end else if (x_taken[t]) begin
        x_advance[t] = 2'((bus_pair ? 2 : 1) + (x_expect[t] ? x_count[t] : 0));
      end else begin
        x_advance[t] = '0;
      end
      x_served[t] = x_issue[t] != '0;
      x_grant[t] = restart_fetch_i[t] && x_served[t];
      x_waiting[t] = base[t] && (has_offer[t] || (x_picked_live[t] && enabled_next_i[t]))
          && be_ready_i[t] && !x_served[t] && !squashed[t] && !squash_next_i[t];
      x_urgent_lost[t] = 1'b0;
      for (int p = 0; p < FetchPorts; p++) begin
        x_urgent_lost[t] |= m_pick[p].valid && m_urgent[p] && int'(m_pick[p].thread) == t
            && x_lost[t] && !x_served[t];
      end
    end
  endtask

  task automatic model_commit();
    for (int t = 0; t < Threads; t++) begin
      if (squash_i[t].valid || x_stalled[t]) m_epoch[t] = m_epoch[t] + 1'b1;
      if (squash_i[t].valid) begin
        m_fault_stop[t] = 1'b0;
        m_pair[t] = squash_i[t].target[4:1] == 4'hF;
      end else if (x_faulted[t]) begin
        m_fault_stop[t] = 1'b1;
      end
      m_flight2[t] = squash_i[t].valid ? 0 : m_flight1[t];
      m_flight1[t] = int'(x_issue[t]);
      m_pick_count[t] = x_count[t];
      m_kill[t] = squash_i[t].valid ? x_taken[t] != x_expect[t] : x_stalled[t] || x_lost[t];
      m_insistent[t] = x_waiting[t] && (m_insistent[t] || x_urgent_lost[t] || x_yield[t]);
    end
    x_fill_picked = 1'b0;
    for (int i = 0; i < x_picks; i++) begin
      if (x_pick[i].kind == ITEM_FILL) x_fill_picked = 1'b1;
    end
    m_fill_picked = x_fill_picked;
    m_fill_pick_bank = int'(fill_req_i.bank);
    m_pick = x_pick_req;
    m_pick_pair = x_pick_pair;
    m_protect = x_protect;
    m_lead = x_lead;
    m_urgent = x_urgent;
    if (!fill_req_i.valid || x_fill_grant) begin
      m_fill_age = 0;
    end else if (m_fill_age < 4) begin
      m_fill_age++;
    end
    m_rr = x_rr_next;
  endtask

  task automatic model_reset();
    m_epoch = '0;
    m_fault_stop = '0;
    m_pair = '0;
    for (int t = 0; t < Threads; t++) begin
      m_flight1[t] = 0;
      m_flight2[t] = 0;
      m_pick_count[t] = 0;
      m_kill[t] = 1'b0;
    end
    m_pick = '0;
    m_pick_pair = 1'b0;
    m_protect = '{default: 1'b0};
    m_lead = '{default: 1'b0};
    m_urgent = '{default: 1'b0};
    m_insistent = '{default: 1'b0};
    m_fill_age = 0;
    m_fill_picked = 1'b0;
    m_fill_pick_bank = 0;
    m_rr = Threads - 1;
  endtask

  // Compare every output with the model
  task automatic compare();
    bit ok;
    for (int p = 0; p < FetchPorts; p++) begin
      ok = req_o[p].valid == x_req[p].valid && (!x_req[p].valid || req_o[p] == x_req[p]);
      check(ok, $sformatf("port %0d request %p, model %p", p, req_o[p], x_req[p]));
    end
    for (int p = 0; p < FetchPorts; p++) begin
      ok = u_dut.pick_d[p].valid == x_pick_req[p].valid
          && (!x_pick_req[p].valid || u_dut.pick_d[p] == x_pick_req[p]);
      check(ok, $sformatf("port %0d pick %p, model %p", p, u_dut.pick_d[p], x_pick_req[p]));
    end
    for (int p = 0; p < FetchPorts; p++) begin
      if (x_pick_req[p].valid) begin
        check(u_dut.pick_lead_d[p] == x_lead[p] && u_dut.pick_urgent_d[p] == x_urgent[p],
              $sformatf("port %0d pick lead %b urgent %b, model %b %b", p, u_dut.pick_lead_d[p],
                        u_dut.pick_urgent_d[p], x_lead[p], x_urgent[p]));
      end
    end
    for (int t = 0; t < Threads; t++) begin
      check(u_dut.insistent_q[t] == m_insistent[t],
            $sformatf("thread %0d insistent %b, model %b", t, u_dut.insistent_q[t], m_insistent[t]));
    end
    check(issue_o == x_issue, $sformatf("issue %h, model %h", issue_o, x_issue));
    check(advance_o == x_advance, $sformatf("advance %h, model %h", advance_o, x_advance));
    for (int t = 0; t < Threads; t++) begin
      ok = lost_o[t].valid == x_lost[t] && (!x_lost[t] || (lost_o[t].index == x_lost_req[t].index
          && lost_o[t].window == x_lost_req[t].window));
      check(ok, $sformatf("thread %0d lost pick %p, model %b %p", t, lost_o[t], x_lost[t],
                          x_lost_req[t]));
    end
    check(restart_fetch_grant_o == x_grant,
          $sformatf("restart grant %b, model %b", restart_fetch_grant_o, x_grant));
    check(fill_grant_o == x_fill_grant,
          $sformatf("fill grant %b, model %b", fill_grant_o, x_fill_grant));
    check(epoch_o == m_epoch, $sformatf("epoch %h, model %h", epoch_o, m_epoch));
    check(fault_stop_o == m_fault_stop,
          $sformatf("fault stop %b, model %b", fault_stop_o, m_fault_stop));
    check(fetch_waiting_o == x_waiting,
          $sformatf("waiting %b, model %b", fetch_waiting_o, x_waiting));
    // Drop the thread's own squash and back-end redirect cycles from the flags
    for (int t = 0; t < Threads; t++) begin
      x_shown[t] = (x_fetchable[t] || (x_picked_live[t] && running_i[t] && enabled_next_i[t]))
          && be_ready_i[t] && !squash_i[t].valid && !squash_next_i[t];
    end
    check(obs_fetchable_o == x_shown,
          $sformatf("fetchable %b, model %b", obs_fetchable_o, x_shown));

    // Rules that hold whatever the ranking
    if (req_o[0].valid && req_o[1].valid) begin
      check(bank_of(req_o[0].window) != bank_of(req_o[1].window),
            "two requests share a bank");
    end
    for (int p = 0; p < FetchPorts; p++) begin
      if (fill_grant_o && req_o[p].valid) begin
        check(bank_of(req_o[p].window) != int'(fill_req_i.bank), "fill shares a bank");
      end
    end
  endtask

  // One checked cycle
  // Check and advance the model once per cycle. Stimulus changes one time unit
  // after the rising edge, the model looks at it later in the cycle and steps
  // on the falling edge, so the model code exists once however many tests run.
  bit env_on;

  initial begin : engine
    forever begin
      @(posedge clk_i);
      #2;
      if (rst_ni) begin
        model_eval();
        compare();
      end
      @(negedge clk_i);
      if (rst_ni) begin
        model_commit();
        if (env_on) env_commit();
      end
      cycle++;
    end
  end

  // End one cycle of stimulus
  task automatic step();
    @(posedge clk_i);
    #1;
  endtask

  // ------------------------------------------------------------------
  // Directed stimulus helpers
  // ------------------------------------------------------------------

  function automatic logic [VaW-1:5] window_in(int bank, int tag);
    logic [VaW-1:5] window;
    window = '0;
    window[6:5] = 2'(bank);
    window[20:7] = 14'(tag);
    return window;
  endfunction

  task automatic idle_inputs();
    policy_i = FETCH_POLICY_ICOUNT;
    running_i = '1;
    enabled_i = '1;
    enabled_next_i = '1;
    squash_next_i = '0;
    be_ready_i = '1;
    icount_i = '0;
    wait_count_i = '0;
    aging_limit_i = AgingLimitReset;
    restart_fetch_i = '0;
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) restart_older_i[t][u] = t < u;
    end
    offer_i = '0;
    squash_i = '0;
    stall_i = '0;
    fill_wait_i = '0;
    walk_wait_i = '0;
    for (int t = 0; t < Threads; t++) align_free_i[t] = AlignFreeW'(AlignCap);
    fill_req_i = '0;
  endtask

  // Idle long enough for windows in flight to leave the count
  task automatic quiet();
    idle_inputs();
    repeat (3) step();
  endtask

  task automatic offer(int t, int bank, int tag, int second_bank = -1, int index = 0);
    offer_i[t] = '0;
    offer_i[t].first.valid = 1'b1;
    offer_i[t].first.thread = TidW'(t);
    offer_i[t].first.index = FtqIdxW'(index);
    offer_i[t].first.window = window_in(bank, tag);
    offer_i[t].second.thread = TidW'(t);
    offer_i[t].second.index = FtqIdxW'(index);
    if (second_bank >= 0) begin
      offer_i[t].second.valid = 1'b1;
      offer_i[t].second.window = window_in(second_bank, tag + 1);
    end
  endtask

  // Squash thread t with a restart to the given window and parcel
  task automatic squash(int t, logic [VaW-1:5] window, int parcel, bit stop = 1'b0);
    squash_i[t] = '0;
    squash_i[t].valid = 1'b1;
    squash_i[t].backend = 1'b1;
    squash_i[t].stop = stop;
    squash_i[t].index = FtqIdxW'(3);
    squash_i[t].target = {window, 4'(parcel), 1'b0};
    offer_i[t] = '0;
    if (!stop) begin
      offer_i[t].first.valid = 1'b1;
      offer_i[t].first.thread = TidW'(t);
      offer_i[t].first.index = FtqIdxW'(4);
      offer_i[t].first.window = window;
      offer_i[t].first.restart = 1'b1;
      offer_i[t].second = offer_i[t].first;
      offer_i[t].second.window = window + 1'b1;
      offer_i[t].second.speculative = 1'b1;
      restart_fetch_i[t] = 1'b1;
    end
  endtask

  task automatic do_reset(int cycles);
    rst_ni = 1'b0;
    idle_inputs();
    repeat (cycles) @(posedge clk_i);
    #1;
    model_reset();
    rst_ni = 1'b1;
  endtask

  // Port of a thread in the pick for the next cycle
  function automatic int port_of(int t);
    for (int p = 0; p < FetchPorts; p++) begin
      if (u_dut.pick_d[p].valid && int'(u_dut.pick_d[p].thread) == t) return p;
    end
    return -1;
  endfunction

  // Port of a thread among the windows issued in this cycle
  function automatic int issue_port(int t);
    for (int p = 0; p < FetchPorts; p++) begin
      if (req_o[p].valid && int'(req_o[p].thread) == t) return p;
    end
    return -1;
  endfunction

  function automatic int picked(int t);
    return int'(u_dut.count[t]);
  endfunction

  // ------------------------------------------------------------------
  // Directed tests
  // ------------------------------------------------------------------

  task automatic test_first_cycle();
    $display("fetch_sel: access in the first cycle after reset");
    do_reset(3);
    offer(0, 2, 10);
    #1;
    check(u_dut.pick_d[0].valid && u_dut.pick_d[0].thread == 0 && picked(0) == 1
          && advance_o[0] == 2'd1, "first cycle after reset picks thread 0");
    check(!req_o[0].valid && !req_o[1].valid, "nothing issues in the first cycle");
    step();
    check(req_o[0].valid && req_o[0].thread == 0 && issue_o[0] == 2'd1,
          "the pick issues in the second cycle");
    check(req_o[0].epoch == '0, "epoch after reset is zero");
    step();
  endtask

  task automatic test_bank_conflicts();
    $display("fetch_sel: bank conflicts");
    quiet();
    for (int t = 0; t < Threads; t++) offer(t, 1, 20 + t);
    #1;
    check(u_dut.pick_d[0].valid && !u_dut.pick_d[1].valid,
          "four threads in one bank pick one window");
    step();
    idle_inputs();
    offer(0, 1, 30);
    offer(1, 1, 31);
    offer(2, 3, 32);
    icount_i[0] = 5;
    icount_i[1] = 1;
    icount_i[2] = 9;
    #1;
    check(port_of(1) == 0 && port_of(2) == 1 && port_of(0) == -1,
          "lowest icount first, then the lowest in another bank");
    step();
  endtask

  task automatic test_two_windows();
    $display("fetch_sel: two windows of one thread");
    quiet();
    offer(2, 0, 40, 1);
    #1;
    check(u_dut.pick_d[0].thread == 2 && u_dut.pick_d[1].thread == 2
          && u_dut.pick_d[0].window == offer_i[2].first.window
          && u_dut.pick_d[1].window == offer_i[2].second.window && picked(2) == 2,
          "lone thread picks first and second windows in order");
    step();
    check(req_o[0].thread == 2 && req_o[1].thread == 2 && issue_o[2] == 2'd2,
          "both windows issue together in the next cycle");
    quiet();
    offer(2, 0, 41, 0);
    #1;
    check(picked(2) == 1 && !u_dut.pick_d[1].valid, "second window in the same bank waits");
    step();
    quiet();
    offer(2, 0, 42, 3);
    align_free_i[2] = 3'd1;
    #1;
    check(picked(2) == 1, "one free aligner buffer takes one window");
    step();
    quiet();
    offer(2, 0, 43, 3);
    offer(1, 2, 44);
    #1;
    check(picked(2) == 1 && picked(1) == 1, "another thread beats a second window");
    step();
  endtask

  task automatic test_aligner_room();
    $display("fetch_sel: aligner room against picked and issued windows");
    quiet();
    step();
    offer(3, 0, 50, 1);
    align_free_i[3] = 3'd3;
    #1;
    check(picked(3) == 2, "three free buffers take two windows");
    step();
    offer(3, 2, 52, 3);
    #1;
    check(picked(3) == 1, "two windows in the pick register leave room for one");
    step();
    offer(3, 0, 53, 1);
    #1;
    check(picked(3) == 0 && !u_dut.fetchable[3], "picked and issued windows leave no room");
    check(obs_fetchable_o[3], "a thread with a pick in the register still shows as fetchable");
    step();
    offer(3, 0, 54, 1);
    #1;
    check(picked(3) == 0, "windows issued in the last two cycles still count");
    step();
    offer(3, 0, 55, 1);
    align_free_i[3] = 3'd2;
    #1;
    check(picked(3) == 1, "a window issued two cycles ago still counts");
    step();
    idle_inputs();
    repeat (3) step();
  endtask

  task automatic test_policies();
    $display("fetch_sel: ICOUNT and round robin");
    quiet();
    for (int t = 0; t < Threads; t++) offer(t, t, 60 + t);
    icount_i[0] = 30;
    icount_i[1] = 10;
    icount_i[2] = 20;
    icount_i[3] = 5;
    #1;
    check(port_of(3) == 0 && port_of(1) == 1, "ICOUNT takes the two lowest counts");
    step();
    policy_i = FETCH_POLICY_ROUND_ROBIN;
    for (int round = 0; round < 4; round++) begin
      logic [Threads-1:0] seen;
      seen = '0;
      for (int c = 0; c < 2; c++) begin
        #1;
        for (int p = 0; p < FetchPorts; p++) begin
          if (u_dut.pick_d[p].valid) seen[u_dut.pick_d[p].thread] = 1'b1;
        end
        step();
      end
      check(seen == '1, "round robin serves every thread in two cycles");
    end
  endtask

  task automatic test_aging();
    $display("fetch_sel: aged and urgent threads");
    quiet();
    for (int t = 0; t < Threads; t++) offer(t, 0, 70 + t);
    for (int t = 0; t < Threads; t++) icount_i[t] = IcountSumW'(50);
    icount_i[2] = IcountSumW'(1);
    aging_limit_i = 4'(AgedLimit);
    wait_count_i[0] = 5'(AgedLimit);
    #1;
    check(port_of(0) == 0, "thread at the aging limit beats a lower icount");
    step();
    aging_limit_i = 4'd0;
    wait_count_i = '0;
    wait_count_i[3] = 5'd1;
    #1;
    check(port_of(3) == 0, "aging limit 0 is clamped to 1");
    step();
    aging_limit_i = 4'd15;
    wait_count_i = '0;
    wait_count_i[1] = 5'd11;
    #1;
    check(port_of(1) == 0, "aging limit 15 is clamped to 11");
    step();
    aging_limit_i = AgingLimitReset;
    wait_count_i = '0;
    aging_limit_i = 4'(AgedLimit - 2);
    wait_count_i[1] = 5'(AgedLimit - 1);
    wait_count_i[3] = 5'(AgedLimit + 1);
    #1;
    check(port_of(3) == 0, "the oldest aged thread first");
    step();
    wait_count_i = '0;
    wait_count_i[0] = 5'(UrgentWait + 1);
    wait_count_i[1] = 5'(UrgentWait);
    restart_fetch_i[2] = 1'b1;
    #1;
    check(port_of(0) == 0 && port_of(2) == -1, "the longest urgent wait beats a restart in its bank");
    check(u_dut.pick_protect_d[0], "an urgent pick is protected from the bus");
    step();
    restart_fetch_i = '0;

    // Pass a squashed urgent thread over for another urgent thread in its bank
    quiet();
    for (int t = 0; t < Threads; t++) icount_i[t] = IcountSumW'(50);
    wait_count_i[0] = 5'(UrgentWait + 2);
    wait_count_i[1] = 5'(UrgentWait);
    offer(1, 1, 200);
    squash(0, window_in(0, 210), 0);
    #1;
    check(u_dut.expect_taken[0], "the squashed thread's restart issues from the bus");
    check(port_of(1) == 0 && port_of(0) == -1,
          "an urgent thread beats a squashed one with a longer wait in its bank");
    step();
    idle_inputs();

    // Pass an urgent thread whose urgent pick issues over for another urgent thread in its bank
    // Its registered wait is still urgent and the longest in the cycle that its pick issues.
    quiet();
    for (int t = 0; t < Threads; t++) icount_i[t] = IcountSumW'(50);
    wait_count_i[2] = 5'(UrgentWait + 2);
    wait_count_i[3] = 5'(UrgentWait);
    offer(2, 3, 220);
    offer(3, 3, 221);
    #1;
    check(port_of(2) == 0 && port_of(3) == -1, "the longer urgent wait is picked first");
    step();
    offer(2, 3, 222);
    #1;
    check(issue_port(2) == 0 && u_dut.pick_live[2], "the urgent pick issues");
    check(port_of(3) == 0 && port_of(2) == -1,
          "the other urgent thread takes the bank while the first one's pick issues");
    step();
    idle_inputs();
  endtask

  task automatic test_restarts();
    $display("fetch_sel: restart priority and order");
    quiet();
    for (int t = 0; t < Threads; t++) offer(t, 1, 80 + t);
    aging_limit_i = 4'(AgedLimit);
    wait_count_i[2] = 5'(AgedLimit + 1);
    restart_fetch_i = 4'b1011;
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) restart_older_i[t][u] = 1'b0;
    end
    // Age order 3, 0, 1
    restart_older_i[3][0] = 1'b1;
    restart_older_i[3][1] = 1'b1;
    restart_older_i[3][2] = 1'b1;
    restart_older_i[0][1] = 1'b1;
    restart_older_i[0][2] = 1'b1;
    restart_older_i[1][2] = 1'b1;
    restart_older_i[2][0] = 1'b0;
    #1;
    check(port_of(3) == 0 && port_of(2) == -1,
          "the oldest restart takes the shared bank over an aged thread");
    step();
    check(issue_port(3) == 0 && restart_fetch_grant_o == 4'b1000,
          "the picked restart issues and is granted");
    restart_fetch_i = 4'b0011;
    offer(0, 2, 90);
    #1;
    check(port_of(0) == 0 && port_of(1) == 1, "two restarts in different banks are both picked");
    step();
    check(restart_fetch_grant_o == 4'b0011, "both restarts are granted as they issue");
    restart_fetch_i = '0;

    // Restart from the bus in its squash cycle despite its waits and a full aligner
    quiet();
    for (int t = 0; t < Threads; t++) offer(t, 2, 100 + t);
    offer(0, 1, 109);
    wait_count_i[1] = 5'(AgedLimit + 1);
    fill_wait_i[2] = 1'b1;
    walk_wait_i[2] = 1'b1;
    align_free_i[2] = '0;
    squash(2, window_in(2, 110), 3);
    #1;
    check(issue_port(2) == 0 && restart_fetch_grant_o == 4'b0100,
          "restart issues from the bus in its squash cycle");
    check(req_o[0].epoch == epoch_o[2] + 1'b1, "restart window carries the new epoch");
    check(issue_o[2] == 2'd1 && !req_o[1].valid && advance_o[2] == 2'(1 + picked(2)),
          "target mid-window issues one window and leaves the other port");
    check(port_of(2) >= 0 && u_dut.pick_d[port_of(2)].window == window_in(2, 110) + 1'b1,
          "the next window of the restart is picked behind it");
    step();
    idle_inputs();

    // Target on the last parcel issues both windows
    quiet();
    offer(0, 0, 120);
    offer(1, 3, 121);
    squash(3, window_in(2, 122), 15);
    #1;
    check(issue_o[3] == 2'd2 && req_o[0].thread == 3 && req_o[1].thread == 3
          && req_o[1].speculative, "last-parcel restart issues both windows");
    check(port_of(3) == -1, "nothing more of it is picked before its length");
    step();
    idle_inputs();

    // A predecode bus restart beside a protected pick in its bank waits and keeps the pair
    quiet();
    offer(0, 1, 130);
    wait_count_i[0] = 5'(UrgentWait + 3);
    #1;
    check(port_of(0) == 0, "urgent thread picked");
    step();
    squash(1, window_in(1, 131), 15);
    squash_i[1].backend = 1'b0;
    #1;
    check(issue_port(0) == 0 && issue_o[1] == '0 && !u_dut.expect_taken[1],
          "predecode pair restart loses its squash cycle to an urgent pick in its bank");
    check(advance_o[1] == 2'(picked(1)), "its fetch pointer stays at the restart window");
    step();
    squash_i = '0;
    offer_i[1].first.window = window_in(1, 131);
    offer_i[1].second.window = window_in(2, 131);
    offer_i[1].second.valid = 1'b1;
    offer_i[0].first.valid = 1'b0;
    offer(2, 3, 132);
    wait_count_i = '0;
    #1;
    check(picked(1) == 2 && picked(2) == 0, "held pair is picked together ahead of another thread");
    step();
    check(issue_o[1] == 2'd2 && restart_fetch_grant_o[1], "held pair issues together");
    idle_inputs();

    // A back-end bus restart takes the bank of an urgent pick once
    quiet();
    offer(0, 1, 135);
    wait_count_i[0] = 5'(UrgentWait + 3);
    #1;
    check(port_of(0) == 0 && !u_dut.pick_lead_d[0], "urgent thread picked, not yet insistent");
    step();
    squash(1, window_in(1, 136), 2);
    #1;
    check(issue_port(1) == 0 && issue_o[0] == '0 && lost_o[0].valid,
          "back-end restart takes the bank from the urgent pick");
    step();
    squash_i = '0;
    wait_count_i[0] = 5'(UrgentWait + 4);
    #1;
    check(u_dut.insistent_q[0], "the urgent thread is insistent after its lost pick");
    check(issue_o[0] == '0, "the pick of the lost pick's issue cycle is killed");
    check(port_of(0) == 0 && u_dut.pick_lead_d[0], "the insistent thread's urgent pick leads");
    step();
    squash(2, window_in(1, 138), 2);
    #1;
    check(issue_port(0) == 0 && issue_o[2] == '0, "the insistent pick beats a back-end restart");
    step();
    idle_inputs();
    #1;
    check(!u_dut.insistent_q[0], "the flag clears with the wait");

    // A served urgent thread below the aging limit ranks by ICOUNT among the others
    quiet();
    aging_limit_i = 4'd11;
    offer(0, 3, 145);
    wait_count_i[0] = 5'(UrgentWait);
    icount_i[0] = 5;
    #1;
    check(port_of(0) == 0 && u_dut.pick_urgent_d[0], "the urgent thread is picked");
    step();
    offer(0, 3, 146);
    offer(3, 3, 147);
    icount_i[3] = 1;
    #1;
    check(u_dut.cand_class[0] == u_dut.CLASS_NORMAL && port_of(3) == 0 && port_of(0) < 0,
          "served, it ranks below a thread of lower icount in its new class");
    step();
    idle_inputs();

    // A thread whose only window is in the pick register waits while that pick loses
    quiet();
    offer(0, 2, 140);
    #1;
    check(port_of(0) == 0, "the one-window thread is picked");
    step();
    offer_i[0] = '0;
    squash(1, window_in(2, 141), 2);
    #1;
    check(lost_o[0].valid && issue_o[0] == '0, "its pick loses bank 2 to the bus restart");
    check(fetch_waiting_o[0] && obs_fetchable_o[0],
          "the thread waits and shows as fetchable without an offer");
    step();
    idle_inputs();

    // Two bus restarts in one bank: the back end goes first, the other one is picked
    quiet();
    squash(0, window_in(3, 133), 2);
    squash(2, window_in(3, 134), 2);
    squash_i[2].backend = 1'b1;
    squash_i[0].backend = 1'b0;
    #1;
    check(issue_port(2) == 0 && issue_o[0] == '0, "back-end restart takes the shared bank");
    check(port_of(0) >= 0 && u_dut.pick_d[port_of(0)].window == window_in(3, 133),
          "the losing restart is picked from its first window at once");
    step();
    idle_inputs();

    // Thread stop issues nothing
    quiet();
    offer(2, 0, 140);
    squash(2, window_in(0, 141), 0, 1'b1);
    running_i[2] = 1'b0;
    #1;
    check(issue_o[2] == '0 && picked(2) == 0, "stopped thread issues nothing");
    step();
    idle_inputs();
  endtask

  // A pick that loses its bank to a bus restart rewinds its thread to the oldest
  // window not issued and kills the pick made behind it
  task automatic test_lost_pick();
    $display("fetch_sel: picks lost to a bus restart");
    quiet();
    offer(1, 0, 190, 1);
    #1;
    check(picked(1) == 2, "thread 1 picks two windows");
    step();
    squash(3, window_in(1, 191), 4);
    #1;
    check(issue_port(3) == 0 && issue_port(1) == 1 && issue_o[1] == 2'd1
          && req_o[1].window == window_in(0, 190),
          "the restart takes the bank of the younger window, the older one issues beside it");
    check(lost_o[1].valid && lost_o[1].window == window_in(1, 191),
          "the thread rewinds to its younger window");
    step();
    quiet();
    offer(1, 0, 192, 1);
    #1;
    step();
    squash(3, window_in(0, 193), 4);
    squash(2, window_in(2, 194), 4);
    #1;
    check(issue_o[1] == '0 && lost_o[1].valid && lost_o[1].window == window_in(0, 192),
          "two bus restarts take both ports and the thread rewinds to its older window");
    step();
    squash_i = '0;
    restart_fetch_i = '0;
    offer_i[3] = '0;
    #1;
    check(issue_o[1] == '0 && !lost_o[1].valid, "the pick made behind the lost one is killed");
    step();
    idle_inputs();
  endtask

  // A back-end redirect on the port cancels its thread's claims in its own cycle
  task automatic test_cancel();
    $display("fetch_sel: back-end redirect cancels its thread's claims");
    quiet();
    offer(0, 2, 195);
    step();
    squash(1, window_in(2, 196), 1);
    squash_i[1].backend = 1'b0;
    squash_next_i[1] = 1'b1;
    #1;
    check(issue_port(0) == 0 && issue_o[1] == '0 && !lost_o[0].valid,
          "a cancelled restart leaves its bank to another thread's pick");
    step();
    quiet();
    offer(0, 2, 197);
    step();
    squash(1, window_in(2, 198), 1);
    squash_next_i[0] = 1'b1;
    #1;
    check(issue_o[0] == '0 && issue_port(1) == 0 && !lost_o[0].valid,
          "a cancelled pick is neither issued nor rewound");
    step();
    idle_inputs();
  endtask

  task automatic test_fill();
    $display("fetch_sel: fill write slot");
    quiet();
    offer(0, 2, 150);
    offer(1, 3, 151);
    icount_i[0] = 1;
    icount_i[1] = 2;
    fill_req_i.valid = 1'b1;
    fill_req_i.bank = 2'd2;
    #1;
    check(fill_grant_o && port_of(1) == 0 && port_of(0) == -1,
          "fill takes its bank ahead of ICOUNT picks");
    step();
    aging_limit_i = 4'(AgedLimit);
    wait_count_i[0] = 5'(AgedLimit + 1);
    #1;
    check(port_of(0) == 0, "aged thread beats the fill in its bank");
    step();
    check(issue_port(0) == 0 && !fill_grant_o, "the fill waits while its bank is read");
    wait_count_i = '0;
    fill_req_i.bank = 2'd0;
    offer_i = '0;
    offer(0, 2, 152);
    #1;
    step();
    check(fill_grant_o && req_o[0].valid && !req_o[1].valid,
          "fill and one thread share the cycle");
    idle_inputs();
    fill_req_i.valid = 1'b1;
    fill_req_i.bank = 2'd1;
    step();
    check(fill_grant_o && !req_o[0].valid, "fill alone");
    idle_inputs();

    // A fill that has waited four cycles outranks every pick but an urgent or restart one
    quiet();
    for (int t = 0; t < Threads; t++) offer(t, 1, 155 + t);
    restart_fetch_i = 4'b0001;
    aging_limit_i = 4'(AgedLimit);
    wait_count_i[2] = 5'(AgedLimit + 1);
    fill_req_i.valid = 1'b1;
    fill_req_i.bank = 2'd1;
    repeat (6) step();
    check(u_dut.fill_aged, "a fill passed over for four cycles ages");
    #1;
    check(u_dut.win_a[0] && !u_dut.win_a[Threads], "a pending restart beats the aged fill");
    step();
    check(issue_port(0) == 0 && !fill_grant_o, "the aged fill waits behind the restart");
    restart_fetch_i = '0;
    #1;
    check(u_dut.win_a[Threads], "the aged fill beats an aged thread");
    step();
    check(fill_grant_o, "the aged fill writes");
    #1;
    check(!u_dut.cand[Threads] && port_of(2) == 0,
          "the fill sure of its bank is left out, and the aged thread takes the bank");
    step();
    idle_inputs();
    step();
  endtask

  task automatic test_epochs();
    logic [EpochW-1:0] old_epoch;
    $display("fetch_sel: epochs on stalls and squashes");
    quiet();
    old_epoch = epoch_o[1];
    stall_i[0].valid = 1'b1;
    stall_i[0].kind = STALL_MISS;
    stall_i[0].thread = 2'd1;
    step();
    check(epoch_o[1] == old_epoch + 1'b1, "stall bumps the epoch");
    idle_inputs();
    old_epoch = epoch_o[1];
    stall_i[1].valid = 1'b1;
    stall_i[1].kind = STALL_DROP;
    stall_i[1].thread = 2'd1;
    squash_i[1].valid = 1'b1;
    step();
    check(epoch_o[1] == old_epoch + 1'b1, "stall and squash together bump once");
    idle_inputs();
    old_epoch = epoch_o[2];
    offer(2, 0, 160);
    stall_i[0].valid = 1'b1;
    stall_i[0].kind = STALL_WALK;
    stall_i[0].thread = 2'd2;
    #1;
    check(picked(2) == 1, "thread picked in its stall cycle");
    step();
    stall_i = '0;
    offer_i[2] = '0;
    #1;
    check(issue_o[2] == '0 && issue_port(2) == -1, "a pick made in its thread's stall cycle is killed");
    check(epoch_o[2] != old_epoch, "the stall moved the epoch");
    step();
    idle_inputs();
    squash_i[0].valid = 1'b1;
    squash_i[0].stop = 1'b1;
    old_epoch = epoch_o[0];
    step();
    check(epoch_o[0] == old_epoch + 1'b1, "thread stop bumps the epoch");
    idle_inputs();
  endtask

  task automatic test_fault_stop();
    $display("fetch_sel: fault stop");
    quiet();
    offer(3, 1, 170);
    stall_i[1].valid = 1'b1;
    stall_i[1].kind = STALL_FAULT;
    stall_i[1].thread = 2'd3;
    step();
    stall_i = '0;
    #1;
    check(fault_stop_o[3] && issue_o[3] == '0 && picked(3) == 0 && !fetch_waiting_o[3],
          "fault stops the thread");
    step();
    repeat (3) step();
    check(fault_stop_o[3], "fault stop holds");
    stall_i[0].valid = 1'b1;
    stall_i[0].kind = STALL_MISS;
    stall_i[0].thread = 2'd2;
    stall_i[1].valid = 1'b1;
    stall_i[1].kind = STALL_FAULT;
    stall_i[1].thread = 2'd2;
    step();
    check(!fault_stop_o[2], "a fault behind an older stall of the thread does not stop it");
    stall_i = '0;
    squash(3, window_in(1, 171), 0);
    #1;
    check(issue_o[3] != '0, "squash lifts the stop in its own cycle");
    step();
    idle_inputs();
    check(!fault_stop_o[3], "fault stop cleared");
    step();
  endtask

  task automatic test_waiting();
    $display("fetch_sel: waiting and fetchable flags");
    quiet();
    for (int t = 0; t < Threads; t++) offer(t, 0, 180 + t);
    be_ready_i[1] = 1'b0;
    enabled_i[2] = 1'b0;
    enabled_next_i[2] = 1'b0;
    align_free_i[3] = '0;
    for (int t = 0; t < Threads; t++) icount_i[t] = IcountSumW'(20);
    icount_i[0] = IcountSumW'(1);
    #1;
    check(port_of(0) == 0, "thread 0 picked");
    check(fetch_waiting_o == 4'b1001, "thread 0 waits until its pick issues");
    check(obs_fetchable_o == 4'b0001, "fetchable needs room and a ready back end");
    step();
    check(issue_port(0) == 0 && fetch_waiting_o == 4'b1000,
          "only the thread with a full aligner waits once thread 0 issues");
    step();
    idle_inputs();
  endtask

  // ------------------------------------------------------------------
  // Random traffic against a closed-loop environment
  // ------------------------------------------------------------------

  // Environment state
  bit e_restart[Threads];
  longint e_stamp[Threads];
  int e_wait[Threads];
  int e_fill_wait[Threads];
  int e_walk_wait[Threads];
  int e_fault_timer[Threads];
  int e_occ[Threads];
  int e_free[Threads];
  int e_index[Threads];
  logic [VaW-1:5] e_first[Threads];
  logic [VaW-1:5] e_second[Threads];
  fetch_req_t [FetchPorts-1:0] e_f1;
  fetch_req_t [FetchPorts-1:0] e_f2;
  fill_slot_t e_fill;
  bit e_enabled_next[Threads];
  bit e_cancel[Threads];
  int max_wait;
  int restarts_seen;
  int restarts_first_cycle;
  int yields_seen;

  // Knobs of a phase
  int k_squash;
  int k_stall;
  int k_offer;
  int k_fill;
  int k_one_bank;
  int k_jump;

  function automatic bit chance(int percent_tenths);
    return $urandom_range(999) < percent_tenths;
  endfunction

  function automatic logic [VaW-1:5] random_window();
    return (VaW-5)'({$urandom(), $urandom()});
  endfunction

  function automatic logic [VaW-1:5] next_window(logic [VaW-1:5] window);
    logic [VaW-1:5] next;
    if (chance(k_jump)) begin
      next = random_window();
    end else begin
      next = window + 1'b1;
    end
    if (k_one_bank != 0) next[6:5] = 2'd0;
    return next;
  endfunction

  task automatic env_reset();
    for (int t = 0; t < Threads; t++) begin
      e_restart[t] = 1'b0;
      e_stamp[t] = 0;
      e_wait[t] = 0;
      e_fill_wait[t] = 0;
      e_walk_wait[t] = 0;
      e_fault_timer[t] = 0;
      e_occ[t] = 0;
      e_free[t] = AlignCap;
      e_index[t] = 0;
      e_first[t] = random_window();
      e_second[t] = next_window(e_first[t]);
      e_enabled_next[t] = 1'b1;
      e_cancel[t] = 1'b0;
    end
    e_f1 = '0;
    e_f2 = '0;
    e_fill = '0;
  endtask

  // Drive one cycle of inputs from the environment
  task automatic env_drive();
    bit [Threads-1:0] start;
    bit [Threads-1:0] stop;
    bit [Threads-1:0] restart;
    int order[Threads];

    squash_i = '0;
    start = '0;
    stop = '0;
    restart = '0;
    for (int t = 0; t < Threads; t++) begin
      if (e_fault_timer[t] == 1 || e_cancel[t]) begin
        restart[t] = 1'b1;
      end else if (running_i[t]) begin
        if (chance(2)) begin
          stop[t] = 1'b1;
        end else if (chance(k_squash)) begin
          restart[t] = 1'b1;
        end
      end else if (chance(30)) begin
        start[t] = 1'b1;
      end
    end

    // Order this cycle's restarts at random
    for (int t = 0; t < Threads; t++) order[t] = t;
    for (int t = Threads - 1; t > 0; t--) begin
      int j;
      int swap;
      j = $urandom_range(t);
      swap = order[t];
      order[t] = order[j];
      order[j] = swap;
    end

    for (int t = 0; t < Threads; t++) begin
      if (start[t] || stop[t] || restart[t]) begin
        logic [VaW-1:5] window;
        int parcel;
        window = random_window();
        if (k_one_bank != 0) window[6:5] = 2'd0;
        parcel = chance(250) ? 15 : $urandom_range(15);
        squash_i[t].valid = 1'b1;
        squash_i[t].backend = 1'($urandom_range(1));
        squash_i[t].flush = start[t] || stop[t];
        squash_i[t].stop = stop[t];
        squash_i[t].index = FtqIdxW'($urandom());
        squash_i[t].length = LenW'($urandom());
        squash_i[t].end_type = end_type_e'($urandom_range(7));
        squash_i[t].target = {window, 4'(parcel), 1'b0};
        if (start[t]) running_i[t] = 1'b1;
        if (stop[t]) running_i[t] = 1'b0;
        e_restart[t] = !stop[t];
        e_stamp[t] = longint'(cycle) * Threads + longint'(order[t]);
        e_index[t] = squash_i[t].flush ? 0 : int'(squash_i[t].index) + 1;
      end
    end

    restart_fetch_i = '0;
    for (int t = 0; t < Threads; t++) begin
      restart_fetch_i[t] = e_restart[t];
      for (int u = 0; u < Threads; u++) begin
        restart_older_i[t][u] = t != u && e_stamp[t] < e_stamp[u];
      end
    end

    // Offers, bypassed for a squash as the FTQ does
    for (int t = 0; t < Threads; t++) begin
      offer_i[t] = '0;
      offer_i[t].first.thread = TidW'(t);
      offer_i[t].second.thread = TidW'(t);
      if (squash_i[t].valid) begin
        if (!squash_i[t].stop) begin
          offer_i[t].first.valid = 1'b1;
          offer_i[t].first.index = FtqIdxW'(e_index[t]);
          offer_i[t].first.window = squash_i[t].target[VaW-1:5];
          offer_i[t].first.restart = 1'b1;
          offer_i[t].second = offer_i[t].first;
          offer_i[t].second.window = squash_i[t].target[VaW-1:5] + 1'b1;
          offer_i[t].second.speculative = 1'b1;
        end
      end else begin
        offer_i[t].first.valid = e_restart[t] || chance(k_offer);
        offer_i[t].first.index = FtqIdxW'(e_index[t]);
        offer_i[t].first.window = e_first[t];
        offer_i[t].first.restart = e_restart[t];
        offer_i[t].second.valid = offer_i[t].first.valid && chance(700);
        offer_i[t].second.index = FtqIdxW'(e_index[t] + 1);
        offer_i[t].second.window = e_second[t];
      end
    end

    // Stalls of live F1 windows, port 1 killed behind a port 0 stall of its thread
    stall_i = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      int t;
      bit live;
      t = int'(e_f1[p].thread);
      live = e_f1[p].valid && e_f1[p].epoch == m_epoch[t] && !squash_i[t].valid;
      if (p == 1 && stall_i[0].valid && int'(stall_i[0].thread) == t) live = 1'b0;
      if (live && chance(k_stall)) begin
        int pick;
        pick = $urandom_range(99);
        stall_i[p].valid = 1'b1;
        stall_i[p].kind = pick < 40 ? STALL_MISS : pick < 65 ? STALL_WALK
                        : pick < 75 ? STALL_FAULT : STALL_DROP;
        stall_i[p].thread = e_f1[p].thread;
        stall_i[p].index = e_f1[p].index;
        stall_i[p].window = e_f1[p].window;
      end
    end

    fill_req_i = e_fill;
    for (int t = 0; t < Threads; t++) begin
      fill_wait_i[t] = e_fill_wait[t] != 0;
      walk_wait_i[t] = e_walk_wait[t] != 0;
      align_free_i[t] = AlignFreeW'(e_free[t]);
      wait_count_i[t] = WaitW'(e_wait[t]);
      if (chance(200)) icount_i[t] = IcountSumW'($urandom_range(60));
      if (chance(30)) be_ready_i[t] = !be_ready_i[t];
      if (!be_ready_i[t] && chance(100)) be_ready_i[t] = 1'b1;
      enabled_i[t] = e_enabled_next[t];
      if (chance(3)) e_enabled_next[t] = !e_enabled_next[t];
      if (!e_enabled_next[t] && chance(20)) e_enabled_next[t] = 1'b1;
      enabled_next_i[t] = e_enabled_next[t];
    end

    // A back-end redirect on the port, squashing its thread in the next cycle
    squash_next_i = '0;
    begin
      int t;
      t = $urandom_range(Threads - 1);
      for (int u = 0; u < Threads; u++) e_cancel[u] = 1'b0;
      e_cancel[t] = running_i[t] && !squash_i[t].stop && chance(k_squash * 2);
      squash_next_i[t] = e_cancel[t];
    end
  endtask

  // Advance the environment after a clock edge
  task automatic env_commit();
    int arrive[Threads];
    int limit;
    int drained;
    fetch_req_t [FetchPorts-1:0] survive;

    limit = clamp_limit(aging_limit_i);

    // Restart requirement: a bus restart issues in its squash cycle unless a
    // protected pick or a restart ahead of it holds its bank or the ports
    for (int t = 0; t < Threads; t++) begin
      yields_seen += x_yield[t];
      if (x_restart_valid[t] && !squash_next_i[t]) begin
        restarts_seen++;
        if (x_taken[t]) begin
          restarts_first_cycle++;
        end else begin
          bit bank_held;
          bank_held = 1'b0;
          for (int p = 0; p < FetchPorts; p++) begin
            if (x_req[p].valid && (bank_of(x_req[p].window) == bank_of(offer_i[t].first.window)
                || (squash_i[t].target[4:1] == 4'hF
                    && bank_of(x_req[p].window) == bank_of(offer_i[t].second.window)))) begin
              bank_held = 1'b1;
            end
          end
          check(bank_held || (x_req[0].valid && x_req[1].valid)
                || (squash_i[t].target[4:1] == 4'hF && x_req[0].valid),
                $sformatf("restart of thread %0d lost its squash cycle to %p", t, x_req));
        end
      end
    end

    // Wait counters and the bound
    for (int t = 0; t < Threads; t++) begin
      e_wait[t] = x_waiting[t] ? (e_wait[t] < WaitSaturate ? e_wait[t] + 1 : e_wait[t]) : 0;
      if (e_wait[t] > max_wait) max_wait = e_wait[t];
      if (e_wait[t] > WaitBound) begin
        check(1'b0, $sformatf("thread %0d waited %0d cycles", t, e_wait[t]));
      end
    end

    // Windows reaching the aligner in F2, never more than it holds
    for (int t = 0; t < Threads; t++) arrive[t] = 0;
    for (int p = 0; p < FetchPorts; p++) begin
      if (e_f2[p].valid && !squash_i[e_f2[p].thread].valid) arrive[e_f2[p].thread]++;
    end
    for (int t = 0; t < Threads; t++) begin
      e_occ[t] += arrive[t];
      if (arrive[t] != 0) begin
        check(e_occ[t] <= AlignCap,
              $sformatf("aligner of thread %0d holds %0d windows", t, e_occ[t]));
      end
    end

    // Drain two threads, aged ones first
    drained = 0;
    for (int pass = 0; pass < 2; pass++) begin
      int first;
      first = $urandom_range(Threads - 1);
      for (int i = 0; i < Threads && drained < 2; i++) begin
        int t;
        t = (first + i) % Threads;
        if (e_occ[t] > 0 && (pass == 1 || e_wait[t] >= limit) && chance(850)) begin
          e_occ[t]--;
          drained++;
        end
      end
    end

    // Windows surviving F1
    survive = e_f1;
    for (int p = 0; p < FetchPorts; p++) begin
      int t;
      t = int'(e_f1[p].thread);
      if (!e_f1[p].valid || squash_i[t].valid
          || e_f1[p].epoch != m_epoch[t] - EpochW'(x_stalled[t])) begin
        survive[p].valid = 1'b0;
      end
      if (stall_i[p].valid && stall_i[p].kind != STALL_FAULT) survive[p].valid = 1'b0;
      if (p == 1 && stall_i[0].valid && stall_i[0].thread == e_f1[1].thread) begin
        survive[p].valid = 1'b0;
      end
    end

    for (int t = 0; t < Threads; t++) begin
      if (squash_i[t].valid) e_occ[t] = 0;
      e_free[t] = AlignCap - e_occ[t];
    end
    e_f2 = survive;
    e_f1 = x_req;

    // Waits set by stalls, cleared by squashes and time
    for (int t = 0; t < Threads; t++) begin
      if (e_fill_wait[t] > 0) e_fill_wait[t]--;
      if (e_walk_wait[t] > 0) e_walk_wait[t]--;
      if (e_fault_timer[t] > 0) e_fault_timer[t]--;
    end
    for (int p = 0; p < FetchPorts; p++) begin
      if (stall_i[p].valid && !squash_i[stall_i[p].thread].valid) begin
        int t;
        t = int'(stall_i[p].thread);
        case (stall_i[p].kind)
          STALL_MISS: e_fill_wait[t] = $urandom_range(12, 2);
          STALL_WALK: e_walk_wait[t] = $urandom_range(12, 2);
          STALL_FAULT: if (x_faulted[t]) e_fault_timer[t] = $urandom_range(8, 2);
          default: ;
        endcase
      end
    end

    // FTQ pointers
    for (int t = 0; t < Threads; t++) begin
      if (x_grant[t]) e_restart[t] = 1'b0;
      if (squash_i[t].valid) begin
        e_fill_wait[t] = 0;
        e_walk_wait[t] = 0;
        e_fault_timer[t] = 0;
        e_first[t] = squash_i[t].target[VaW-1:5] + (VaW-5)'(x_advance[t]);
        e_second[t] = next_window(e_first[t]);
      end else if (x_stalled[t]) begin
        for (int p = FetchPorts - 1; p >= 0; p--) begin
          if (stall_i[p].valid && int'(stall_i[p].thread) == t) e_first[t] = stall_i[p].window;
        end
        e_second[t] = next_window(e_first[t]);
      end else if (x_lost[t]) begin
        e_first[t] = x_lost_req[t].window;
        e_second[t] = next_window(e_first[t]);
      end else if (x_advance[t] == 2'd1) begin
        e_first[t] = offer_i[t].second.valid ? e_second[t] : e_first[t] + 1'b1;
        e_second[t] = next_window(e_first[t]);
      end else if (x_advance[t] == 2'd2) begin
        e_first[t] = next_window(e_second[t]);
        e_second[t] = next_window(e_first[t]);
      end
    end

    // Fill requests hold until granted
    if (x_fill_grant || !e_fill.valid) begin
      e_fill.valid = chance(k_fill);
      e_fill.bank = BankW'(k_one_bank != 0 ? 0 : $urandom_range(CacheBanks - 1));
    end
  endtask

  task automatic random_phase(string name, int cycles, int squash_rate, int stall_rate,
                              int offer_rate, int fill_rate, bit one_bank, int reset_at = -1,
                              int limit = -1);
    int start_failed;
    start_failed = failed;
    k_squash = squash_rate;
    k_stall = stall_rate;
    k_offer = offer_rate;
    k_fill = fill_rate;
    k_one_bank = int'(one_bank);
    k_jump = 300;
    max_wait = 0;
    idle_inputs();
    policy_i = fetch_policy_e'($urandom_range(1));
    aging_limit_i = limit < 0 ? 4'($urandom_range(15)) : 4'(limit);
    env_reset();
    env_on = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        fetch_policy_e policy;
        logic [3:0] aging_limit;
        $display("fetch_sel:   reset in mid-traffic at cycle %0d", c);
        policy = policy_i;
        aging_limit = aging_limit_i;
        do_reset(2);
        env_reset();
        running_i = '0;
        policy_i = policy;
        aging_limit_i = aging_limit;
      end
      env_drive();
      step();
    end
    env_on = 1'b0;
    $write("fetch_sel: %s: %0d cycles, policy %s, aging limit %0d,", name, cycles,
           policy_i.name(), aging_limit_i);
    $display(" longest wait %0d, %0d new failures", max_wait, failed - start_failed);
    squash_i = '0;
    stall_i = '0;
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  initial begin
    int seed;
    report_limit = MaxReport;
    cycle = 0;
    restarts_seen = 0;
    restarts_first_cycle = 0;
    yields_seen = 0;
    env_on = 1'b0;
    rst_ni = 1'b0;
    seed = 32'h0f37_5e1c;
    void'($urandom(seed));
    $display("fetch_sel: starting");

    test_first_cycle();
    test_bank_conflicts();
    test_two_windows();
    test_aligner_room();
    test_policies();
    test_aging();
    test_restarts();
    test_lost_pick();
    test_cancel();
    test_fill();
    test_epochs();
    test_fault_stop();
    test_waiting();

    random_phase("mixed traffic", 6000, 15, 60, 900, 100, 1'b0);
    random_phase("one bank, heavy restarts", 6000, 40, 30, 1000, 80, 1'b1);
    random_phase("hungry threads, no stalls", 6000, 10, 0, 1000, 150, 1'b0);
    random_phase("one bank, restarts, limit 11", 8000, 60, 10, 1000, 100, 1'b1, -1, 11);
    random_phase("one bank, restarts, limit 15", 8000, 90, 0, 1000, 50, 1'b1, -1, 15);
    random_phase("stall storm", 4000, 20, 250, 900, 100, 1'b0);
    random_phase("reset in mid-traffic", 4000, 20, 60, 900, 100, 1'b0, 1700);
    for (int run = 0; run < 4; run++) begin
      random_phase($sformatf("random knobs %0d", run), 3000, $urandom_range(50, 5),
                   $urandom_range(150), $urandom_range(1000, 600), $urandom_range(200),
                   1'($urandom_range(1)));
    end

    $display("fetch_sel: %0d bus restarts in the random phases, %0d issued in their squash cycle",
             restarts_seen, restarts_first_cycle);
    $display("fetch_sel: %0d urgent threads yielded to a back-end restart in the random phases",
             yields_seen);
    finish_test("fetch_sel unit test");
  end

  // Give up on a hang
  initial begin
    #50ms;
    $fatal(1, "fetch_sel unit test timed out");
  end

endmodule
