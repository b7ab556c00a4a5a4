// Deliver hold rules

module fv_deliver_hold_check
  import mnu_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input be_slot_t [Lanes-1:0]          be_slot_i,
  input logic [Threads-1:0]            be_ready_i,
  input squash_t [Threads-1:0]         squash_i,
  input logic [Threads-1:0]            wait_aged_i,
  input align_group_t [Threads-1:0]    group_i,
  input logic [Threads-1:0][TakeW-1:0] take_i
);

  localparam int unsigned ShortOffers = 8;
  localparam int unsigned CutPause = 56;
  localparam int unsigned LongPauseFactor = 7;
  localparam int unsigned LevelMax = 21;
  localparam int unsigned GapMax = 16_777_215;
  localparam int unsigned Gaps = 4;
  localparam int unsigned CountW = 32;
  localparam int unsigned LevelW = 5;
  localparam int unsigned ShownW = $clog2(Lanes + 1);
  localparam int unsigned Rules = 8;

  typedef enum int unsigned {
    RuleHolderNext,
    RuleHeldNext,
    RuleHolderOffered,
    RulePastEight,
    RulePause,
    RuleResume,
    RuleOffered,
    RuleSameSlots
  } rule_e;

  // Port view
  logic [Threads-1:0] on_port;
  logic [Threads-1:0] flushed;
  logic [Threads-1:0] refused;
  logic [Threads-1:0] transfer;
  logic [Threads-1:0][ShownW-1:0] shown;
  be_slot_t [Threads-1:0][Lanes-1:0] offer;

  // Hold model, state during the current cycle
  // The long-hold owner, the levels and the skid buffers are not on the ports. The model follows
  // them from refusals and readies, so a wrong pass or level shows as a thread offered in a pause
  // or missing from the port. slots_q marks only slots that were refused and not yet taken, the
  // one part of a thread's slots that the ports prove.
  logic [Threads-1:0][CountW-1:0] count_q, count_d;
  logic [Threads-1:0][LevelW-1:0] level_q, level_d;
  logic [Threads-1:0][23:0] gap_q;
  logic [Threads-1:0][Gaps-2:0][23:0] recent_q;
  logic [Threads-1:0][23:0] longest;
  logic [Threads-1:0][LevelW-1:0] gap_level;
  logic [Threads-1:0][CountW-1:0] pause_q, pause_d;
  logic [Threads-1:0] cut_pause_q, cut_pause_d;
  logic [Threads-1:0] resume_q, resume_d;
  logic [Threads-1:0] ask_q, ask_d;
  logic owner_valid_q, owner_valid_d;
  logic [TidW-1:0] owner_q, owner_d;
  logic [TidW-1:0] pointer_q, pointer_d;
  logic [Threads-1:0] slots_q, slots_d;
  logic [Threads-1:0] restart_q, restart_d;
  logic [Threads-1:0] fresh_q, fresh_d;

  // Outcome of the current cycle
  logic [Threads-1:0] holder;
  logic [Threads-1:0][CountW-1:0] offers;
  logic [Threads-1:0][CountW-1:0] limit;
  logic [Threads-1:0] spent;
  logic [Threads-1:0] cut;
  logic [Threads-1:0] held;
  logic [Threads-1:0] asking;
  logic [Threads-1:0] receive;
  logic [Threads-1:0] due_q, due_d;
  logic [Threads-1:0] overdue;
  logic [Threads-1:0][CountW-1:0] kept;
  logic [Threads-1:0] ran_out;
  logic [Threads-1:0] above;
  logic taken;
  logic [TidW-1:0] taker;
  logic passed;

  // Facts of the previous cycle
  logic [Threads-1:0] keep_holder_q;
  logic [Threads-1:0] keep_held_q;
  logic [Threads-1:0] above_q;
  logic [Threads-1:0] lead;
  logic [Threads-1:0] lead_q;
  logic [Threads-1:0] grouped_q;
  logic [Threads-1:0] displaced;
  logic [Threads-1:0] displaced_q;
  logic [Threads-1:0] fresh;
  logic [Threads-1:0] fresh_rank_q;
  logic [Threads-1:0][ShownW-1:0] others_lead;
  logic [Threads-1:0] holder_q;
  logic [Threads-1:0] refused_q;
  logic [Threads-1:0][ShownW-1:0] shown_q;
  be_slot_t [Threads-1:0][Lanes-1:0] offer_q;

  // Checks of the current cycle
  longint unsigned cycle;
  logic [Threads-1:0][Rules-1:0] check;
  logic [Threads-1:0][Rules-1:0] pass;
  logic [Threads-1:0][Rules-1:0] excused;
  logic [Threads-1:0][ShownW-1:0] others_on;
  logic [Threads-1:0][ShownW-1:0] others_above;

  // Collect each thread's slots in lane order
  always_comb begin
    shown = '0;
    offer = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (be_slot_i[l].valid) begin
        offer[be_slot_i[l].thread][shown[be_slot_i[l].thread]] = be_slot_i[l];
        shown[be_slot_i[l].thread] = shown[be_slot_i[l].thread] + 1'b1;
      end
    end
  end

  // Classify each thread's offer
  // A thread's lanes can be switched off in its own back-end squash cycle, so a flushed thread
  // is counted as holding a position.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      on_port[t] = shown[t] != '0;
      flushed[t] = squash_i[t].valid && squash_i[t].backend;
      refused[t] = on_port[t] && !be_ready_i[t] && !flushed[t];
      transfer[t] = on_port[t] && be_ready_i[t] && !flushed[t];
    end
  end

  // Judge each refusal by the role the thread has at the start of the cycle
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      holder[t] = owner_valid_q && owner_q == TidW'(t);
      offers[t] = count_q[t] + 1'b1;
      limit[t] = holder[t] ? CountW'(ShortOffers) << level_q[t] : CountW'(ShortOffers);
    end

    // Take a free long hold, the first refused thread after the pointer
    taken = 1'b0;
    taker = '0;
    if (!owner_valid_q) begin
      for (int i = 1; i <= Threads; i++) begin
        if (!taken && refused[TidW'(pointer_q + TidW'(i))]) begin
          taken = 1'b1;
          taker = TidW'(pointer_q + TidW'(i));
        end
      end
    end

    for (int t = 0; t < Threads; t++) begin
      spent[t] = refused[t] && holder[t] && offers[t] >= limit[t];
      cut[t] = refused[t] && !holder[t] && !(taken && taker == TidW'(t))
          && offers[t] >= CountW'(ShortOffers);
      held[t] = refused[t] && !spent[t] && !cut[t];
      asking[t] = (ask_q[t] && !transfer[t] && !flushed[t])
          || (refused[t] && !holder[t] && !(taken && taker == TidW'(t)));
    end
  end

  // Pass the long hold on, or leave it free when nobody asks
  // The pointer follows every new holder, whether it took the long hold or received it. A
  // thread that receives the long hold with a count at its hold length (due_q) uses the hold up
  // in the next cycle, unless its ready or a back-end squash clears the count in that cycle.
  always_comb begin
    owner_valid_d = owner_valid_q;
    owner_d = owner_q;
    pointer_d = pointer_q;
    receive = '0;
    passed = 1'b0;
    due_d = '0;
    overdue = '0;
    for (int t = 0; t < Threads; t++) begin
      kept[t] = (be_ready_i[t] || flushed[t]) ? '0 : refused[t] ? offers[t] : count_q[t];
      overdue[t] = holder[t] && due_q[t] && !be_ready_i[t] && !flushed[t];
    end
    if (taken) begin
      owner_valid_d = 1'b1;
      owner_d = taker;
      pointer_d = taker;
    end else if (owner_valid_q && (transfer[owner_q] || flushed[owner_q] || spent[owner_q]
        || overdue[owner_q])) begin
      owner_valid_d = 1'b0;
      for (int i = 1; i < Threads; i++) begin
        if (!passed && asking[TidW'(owner_q + TidW'(i))]) begin
          passed = 1'b1;
          owner_valid_d = 1'b1;
          owner_d = TidW'(owner_q + TidW'(i));
          pointer_d = TidW'(owner_q + TidW'(i));
          receive[TidW'(owner_q + TidW'(i))] = 1'b1;
          due_d[TidW'(owner_q + TidW'(i))] = kept[TidW'(owner_q + TidW'(i))]
              >= CountW'(ShortOffers) << level_q[TidW'(owner_q + TidW'(i))];
        end
      end
    end
    ask_d = asking & ~receive;
  end

  // Step counts, pauses and levels
  // A pause of P cycles after a refusal in cycle c covers cycles c + 1 to c + P, and a thread
  // whose pause runs out can be offered in the cycle after. An early end in cycle m keeps the
  // thread off the port in cycle m + 1 as well (resume_q).
  always_comb begin
    count_d = count_q;
    level_d = level_q;
    for (int t = 0; t < Threads; t++) begin
      // Cover the longest of the last four gaps and a short hold before the long one
      longest[t] = gap_q[t];
      for (int g = 0; g < Gaps - 1; g++) begin
        if (recent_q[t][g] > longest[t]) longest[t] = recent_q[t][g];
      end
      gap_level[t] = LevelW'(1);
      for (int l = 2; l <= LevelMax; l++) begin
        if (64'(longest[t]) + 64'(ShortOffers) > 64'(ShortOffers) << (l - 1)) begin
          gap_level[t] = LevelW'(l);
        end
      end
      if (be_ready_i[t]) level_d[t] = gap_level[t];
    end
    pause_d = pause_q;
    cut_pause_d = cut_pause_q;
    resume_d = '0;
    slots_d = slots_q;
    restart_d = restart_q;
    ran_out = '0;
    for (int t = 0; t < Threads; t++) begin
      if (pause_q[t] == CountW'(1)) begin
        pause_d[t] = '0;
        ran_out[t] = 1'b1;
      end else if (pause_q[t] != '0) begin
        if (be_ready_i[t] || flushed[t] || (cut_pause_q[t] && receive[t])) begin
          pause_d[t] = '0;
          resume_d[t] = 1'b1;
        end else begin
          pause_d[t] = pause_q[t] - 1'b1;
        end
      end

      // Count refused offers in a row
      if (be_ready_i[t] || flushed[t]) begin
        count_d[t] = '0;
      end else if (refused[t]) begin
        count_d[t] = offers[t];
      end else if (ran_out[t] && !receive[t]) begin
        count_d[t] = '0;
      end

      // Start the pause of a used-up long hold or of a cut hold
      // A thread cut in the cycle in which it receives the long hold has its pause end in that
      // cycle, so it stays off the port in the next one.
      if (spent[t] || overdue[t]) begin
        pause_d[t] = CountW'(LongPauseFactor) * (CountW'(ShortOffers) << level_q[t]);
        cut_pause_d[t] = 1'b0;
        resume_d[t] = 1'b0;
        if (level_q[t] != LevelW'(LevelMax)) level_d[t] = level_q[t] + 1'b1;
      end else if (cut[t] && receive[t]) begin
        resume_d[t] = 1'b1;
      end else if (cut[t]) begin
        pause_d[t] = CountW'(CutPause);
        cut_pause_d[t] = 1'b1;
      end

      // Track refused slots still to be taken
      if (transfer[t] || flushed[t]) begin
        slots_d[t] = 1'b0;
      end else if (refused[t]) begin
        slots_d[t] = 1'b1;
      end

      // Track a restart's first group until it is placed
      if (squash_i[t].valid) begin
        restart_d[t] = !squash_i[t].stop;
      end else if (take_i[t] != '0) begin
        restart_d[t] = 1'b0;
      end
    end
  end

  // Rank the threads that a held thread can lose its place to
  // The choice for the next cycle is made in this one, so this cycle's aged flags count. A
  // restart's first group is taken to be any group seen after a squash until a take.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      lead[t] = wait_aged_i[t]
          || ((restart_q[t] || (squash_i[t].valid && !squash_i[t].stop)) && group_i[t].valid);
      // A held thread or holder that lost its place keeps its rank until it is placed again
      fresh[t] = fresh_q[t] && holder[t] && !on_port[t] && !flushed[t];
      displaced[t] = !on_port[t] && !flushed[t]
          && (keep_held_q[t] || keep_holder_q[t] || displaced_q[t]) && !fresh[t];
      above[t] = held[t] || lead[t] || displaced[t];
    end
  end

  // Follow a holder that comes to the port anew
  // A thread that receives the long hold and is not on the port in the next cycle ranks below
  // held threads until it is placed, whether it was cut in the cycle of the receipt, in a pause
  // or had lost its place in a short hold. A receiver asked, so it holds refused slots and shows
  // them whenever it is placed.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      fresh_d[t] = receive[t] || fresh[t];
    end
  end

  // Update the model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      level_q <= {Threads{LevelW'(1)}};
      gap_q <= '{default: 24'(1)};
      recent_q <= '{default: '{default: 24'(1)}};
      pause_q <= '0;
      cut_pause_q <= '0;
      resume_q <= '0;
      ask_q <= '0;
      owner_valid_q <= 1'b0;
      owner_q <= '0;
      pointer_q <= '0;
      slots_q <= '0;
      restart_q <= '0;
      fresh_q <= '0;
      fresh_rank_q <= '0;
      due_q <= '0;
      keep_holder_q <= '0;
      keep_held_q <= '0;
      above_q <= '0;
      lead_q <= '0;
      grouped_q <= '0;
      displaced_q <= '0;
      holder_q <= '0;
      refused_q <= '0;
      shown_q <= '0;
      offer_q <= '0;
    end else begin
      count_q <= count_d;
      level_q <= level_d;
      for (int t = 0; t < Threads; t++) begin
        if (be_ready_i[t]) begin
          gap_q[t] <= 24'(1);
          recent_q[t] <= {recent_q[t][Gaps-3:0], gap_q[t]};
        end else if (gap_q[t] != 24'(GapMax)) begin
          gap_q[t] <= gap_q[t] + 1'b1;
        end
      end
      pause_q <= pause_d;
      cut_pause_q <= cut_pause_d;
      resume_q <= resume_d;
      ask_q <= ask_d;
      owner_valid_q <= owner_valid_d;
      owner_q <= owner_d;
      pointer_q <= pointer_d;
      slots_q <= slots_d;
      restart_q <= restart_d;
      fresh_q <= fresh_d;
      fresh_rank_q <= fresh;
      due_q <= due_d;
      for (int t = 0; t < Threads; t++) begin
        // A thread that receives the long hold in the cycle of its refusal ranks as a held
        // thread in that cycle's choice, and as the holder from the next.
        keep_holder_q[t] <= held[t] && owner_valid_d && owner_d == TidW'(t) && !receive[t];
        keep_held_q[t] <= held[t] && !(owner_valid_d && owner_d == TidW'(t) && !receive[t]);
      end
      above_q <= above;
      lead_q <= lead;
      for (int t = 0; t < Threads; t++) grouped_q[t] <= group_i[t].valid;
      displaced_q <= displaced;
      holder_q <= holder;
      refused_q <= refused;
      shown_q <= shown;
      offer_q <= offer;
    end
  end

  // Count the other threads that hold a position
  // A thread with a group can be chosen and take a position while the predecode accepts none of
  // it, and then it shows nothing. The ports cannot tell that from a thread left off, so every
  // thread that had a group counts as holding a position.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      others_on[t] = '0;
      others_above[t] = '0;
      others_lead[t] = '0;
      for (int u = 0; u < Threads; u++) begin
        if (u != t && (on_port[u] || flushed[u] || grouped_q[u])) begin
          others_on[t] = others_on[t] + 1'b1;
          if (above_q[u]) others_above[t] = others_above[t] + 1'b1;
          if (lead_q[u]) others_lead[t] = others_lead[t] + 1'b1;
        end
      end
    end
  end

  // Evaluate every rule for every thread
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      logic same;
      logic present;
      present = on_port[t] || flushed[t];

      // Refused holder with offers left
      // Only two aged threads or restarts' first groups rank above the holder.
      check[t][RuleHolderNext] = keep_holder_q[t];
      pass[t][RuleHolderNext] = present || others_lead[t] >= ShownW'(2);
      excused[t][RuleHolderNext] = !present && others_lead[t] >= ShownW'(2);

      // Refused thread in a short hold with offers left
      check[t][RuleHeldNext] = keep_held_q[t];
      pass[t][RuleHeldNext] = present || others_above[t] >= ShownW'(2);
      excused[t][RuleHeldNext] = !present && others_above[t] >= ShownW'(2);

      // Holder with refused slots outside a pause
      // The check starts in the second cycle of a hold, because a thread that receives the hold
      // while off the port may not be chosen in the cycle of the pass. A holder new to the port
      // ranks below held threads.
      check[t][RuleHolderOffered] = holder_q[t] && holder[t] && slots_q[t] && pause_q[t] == '0
          && !resume_q[t];
      pass[t][RuleHolderOffered] = present || others_lead[t] >= ShownW'(2)
          || (fresh_rank_q[t] && others_above[t] >= ShownW'(2));
      excused[t][RuleHolderOffered] = !present && (others_lead[t] >= ShownW'(2)
          || (fresh_rank_q[t] && others_above[t] >= ShownW'(2)));

      // Offer after the eighth refusal in a row
      check[t][RulePastEight] = on_port[t] && count_q[t] >= CountW'(ShortOffers);
      pass[t][RulePastEight] = holder[t];
      excused[t][RulePastEight] = 1'b0;

      // Offer in a pause
      check[t][RulePause] = pause_q[t] != '0;
      pass[t][RulePause] = !on_port[t];
      excused[t][RulePause] = 1'b0;

      // Offer in the cycle after an early end of a pause
      check[t][RuleResume] = resume_q[t];
      pass[t][RuleResume] = !on_port[t];
      excused[t][RuleResume] = 1'b0;

      // Refused slots left off a port with a free position
      check[t][RuleOffered] = slots_q[t] && pause_q[t] == '0 && !resume_q[t];
      pass[t][RuleOffered] = present || others_on[t] >= ShownW'(2);
      excused[t][RuleOffered] = !present && others_on[t] >= ShownW'(2);

      // Slots offered again after a refusal
      // Fewer slots are accepted only beside another thread, which may take lanes from the
      // refused thread.
      same = 1'b1;
      for (int i = 0; i < Lanes; i++) begin
        if (i < int'(shown[t]) && i < int'(shown_q[t]) && offer[t][i] != offer_q[t][i]) begin
          same = 1'b0;
        end
      end
      check[t][RuleSameSlots] = refused_q[t] && on_port[t];
      pass[t][RuleSameSlots] = same && (shown[t] >= shown_q[t] || others_on[t] != '0);
      excused[t][RuleSameSlots] = 1'b0;
    end
  end

  // Assert the rules
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    a_holder_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RuleHolderNext] || pass[t][RuleHolderNext])
    else $error("hold check: cycle %0d thread %0d refused as holder (n %0d, L %0d), now off the port",
                $sampled(cycle), t, $sampled(count_q[t]), $sampled(level_q[t]));

    a_held_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RuleHeldNext] || pass[t][RuleHeldNext])
    else $error("hold check: cycle %0d thread %0d held (n %0d) is off the port, %0d above it there",
                $sampled(cycle), t, $sampled(count_q[t]), $sampled(others_above[t]));

    a_holder_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RuleHolderOffered] || pass[t][RuleHolderOffered])
    else $error("hold check: cycle %0d thread %0d holds the long hold and slots but is off the port",
                $sampled(cycle), t);

    a_past_eight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RulePastEight] || pass[t][RulePastEight])
    else $error("hold check: cycle %0d thread %0d offered after %0d refusals, holder valid %0d thread %0d",
                $sampled(cycle), t, $sampled(count_q[t]), $sampled(owner_valid_q), $sampled(owner_q));

    a_pause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RulePause] || pass[t][RulePause])
    else $error("hold check: cycle %0d thread %0d offered with %0d cycles of its pause left (cut %0d)",
                $sampled(cycle), t, $sampled(pause_q[t]), $sampled(cut_pause_q[t]));

    a_resume :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RuleResume] || pass[t][RuleResume])
    else $error("hold check: cycle %0d thread %0d offered in the cycle after its pause ended early",
                $sampled(cycle), t);

    a_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RuleOffered] || pass[t][RuleOffered])
    else $error("hold check: cycle %0d thread %0d has refused slots and is off the port beside %0d",
                $sampled(cycle), t, $sampled(others_on[t]));

    a_same_slots :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !check[t][RuleSameSlots] || pass[t][RuleSameSlots])
    else $error("hold check: cycle %0d thread %0d offers %0d slots after %0d refused, not the same",
                $sampled(cycle), t, $sampled(shown[t]), $sampled(shown_q[t]));
  end

  // Count cycles, checks and model events
  longint unsigned checked[Rules];
  longint unsigned excuses[Rules];
  longint unsigned refusals;
  longint unsigned takes;
  longint unsigned passes;
  longint unsigned frees;
  longint unsigned cut_holds;
  longint unsigned spent_holds;
  longint unsigned spent_after_receipt;
  longint unsigned early_ends;
  longint unsigned receipts_in_pause;
  longint unsigned receipts_at_pause_end;
  longint unsigned receipts_before_pause_end;
  longint unsigned levels_lowered;
  longint unsigned fresh_holders;
  int unsigned top_level;
  logic [Rules-1:0][ShownW-1:0] checked_now;
  logic [Rules-1:0][ShownW-1:0] excused_now;
  logic [ShownW-1:0] resumed_now;
  logic [ShownW-1:0] received_now;
  logic [ShownW-1:0] received_at_end_now;
  logic [ShownW-1:0] received_before_end_now;
  logic [ShownW-1:0] lowered_now;
  logic [LevelW-1:0] level_now;

  initial begin
    cycle = 0;
    refusals = 0;
    takes = 0;
    passes = 0;
    frees = 0;
    cut_holds = 0;
    spent_holds = 0;
    spent_after_receipt = 0;
    early_ends = 0;
    receipts_in_pause = 0;
    receipts_at_pause_end = 0;
    receipts_before_pause_end = 0;
    levels_lowered = 0;
    fresh_holders = 0;
    top_level = 0;
    for (int r = 0; r < Rules; r++) begin
      checked[r] = 0;
      excuses[r] = 0;
    end
  end

  // Sum this cycle's events over the threads
  always_comb begin
    checked_now = '0;
    excused_now = '0;
    resumed_now = '0;
    received_now = '0;
    received_at_end_now = '0;
    received_before_end_now = '0;
    lowered_now = '0;
    level_now = '0;
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < Rules; r++) begin
        checked_now[r] = checked_now[r] + ShownW'(check[t][r]);
        excused_now[r] = excused_now[r] + ShownW'(check[t][r] && excused[t][r]);
      end
      resumed_now = resumed_now + ShownW'(resume_d[t]);
      received_now = received_now + ShownW'(receive[t] && cut_pause_q[t] && pause_q[t] > 1);
      // Count receipts in the last two cycles of a cut hold's pause that keep the count at 8
      if (receive[t] && cut_pause_q[t] && !be_ready_i[t] && !flushed[t]) begin
        received_at_end_now = received_at_end_now + ShownW'(pause_q[t] == CountW'(1));
        received_before_end_now = received_before_end_now + ShownW'(pause_q[t] == CountW'(2));
      end
      lowered_now = lowered_now + ShownW'(be_ready_i[t] && level_d[t] < level_q[t]);
      if (level_d[t] > level_now) level_now = level_d[t];
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni) begin
      for (int r = 0; r < Rules; r++) begin
        checked[r] <= checked[r] + 64'(checked_now[r]);
        excuses[r] <= excuses[r] + 64'(excused_now[r]);
      end
      refusals <= refusals + 64'($countones(refused));
      cut_holds <= cut_holds + 64'($countones(cut));
      spent_holds <= spent_holds + 64'($countones(spent | overdue));
      spent_after_receipt <= spent_after_receipt + 64'($countones(overdue));
      early_ends <= early_ends + 64'(resumed_now);
      receipts_in_pause <= receipts_in_pause + 64'(received_now);
      receipts_at_pause_end <= receipts_at_pause_end + 64'(received_at_end_now);
      receipts_before_pause_end <= receipts_before_pause_end + 64'(received_before_end_now);
      levels_lowered <= levels_lowered + 64'(lowered_now);
      fresh_holders <= fresh_holders + 64'($countones(fresh & ~fresh_rank_q));
      takes <= takes + 64'(taken);
      passes <= passes + 64'(passed);
      frees <= frees + 64'(owner_valid_q && !owner_valid_d);
      if (32'(level_now) > top_level) top_level <= 32'(level_now);
    end
  end

  // Report how often each rule applied
  final begin
    $display("hold check: %m over %0d cycles from time 0", cycle);
    $display("hold check: a_holder_next checked %0d, %0d by exception", checked[RuleHolderNext],
             excuses[RuleHolderNext]);
    $display("hold check: a_held_next checked %0d, %0d by exception", checked[RuleHeldNext],
             excuses[RuleHeldNext]);
    $display("hold check: a_holder_offered checked %0d, %0d by exception",
             checked[RuleHolderOffered], excuses[RuleHolderOffered]);
    $display("hold check: a_past_eight checked %0d", checked[RulePastEight]);
    $display("hold check: a_pause checked %0d", checked[RulePause]);
    $display("hold check: a_resume checked %0d", checked[RuleResume]);
    $display("hold check: a_offered checked %0d, %0d by exception", checked[RuleOffered],
             excuses[RuleOffered]);
    $display("hold check: a_same_slots checked %0d", checked[RuleSameSlots]);
    $display("hold check: %0d refusals, %0d cut holds, %0d long holds used up (%0d after receipt)",
             refusals, cut_holds, spent_holds, spent_after_receipt);
    $display("hold check: top level %0d", top_level);
    $display("hold check: long hold taken free %0d times, passed on %0d, left free %0d", takes,
             passes, frees);
    $display("hold check: %0d pauses ended early, %0d of them by the long hold", early_ends,
             receipts_in_pause);
    $display("hold check: long hold received in a cut pause's last cycle %0d times, the one before %0d",
             receipts_at_pause_end, receipts_before_pause_end);
    $display("hold check: %0d levels lowered at a ready, %0d holders new to the port",
             levels_lowered, fresh_holders);
  end

endmodule
