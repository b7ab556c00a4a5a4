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

  // Rank of a thread in the choice
  localparam int unsigned RankW = 4;
  localparam int unsigned KeyW = RankW + TidW;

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
  logic [Threads-1:0] ready_q;
  logic [Threads-1:0] restart_q;
  logic [Threads-1:0] restart_d;
  be_slot_t [Lanes-1:0] lane_q;
  be_slot_t [Lanes-1:0] lane_d;
  logic [Threads-1:0][LaneCountW-1:0] shown_q;
  logic [Threads-1:0][LaneCountW-1:0] shown_d;
  logic [TidW-1:0] turn_q;
  logic [TidW-1:0] turn_d;

  // Per-thread state after this cycle's transfers
  logic [Threads-1:0] flush;
  logic [Threads-1:0][LaneCountW-1:0] moved;
  logic [Threads-1:0][SkidIdxW-1:0] head_after;
  logic [Threads-1:0][SkidCountW-1:0] count_after;
  logic [Threads-1:0][SkidCountW-1:0] room;
  logic [Threads-1:0][SkidCountW-1:0] count_next;
  logic [Threads-1:0][SkidIdxW-1:0] tail_next;
  logic [Threads-1:0][SkidCountW-1:0] room_hint;
  logic [Threads-1:0] left_hint;
  logic [Threads-1:0] group_ok;
  logic [Threads-1:0] feedable;
  logic [Threads-1:0] aged;
  logic [Threads-1:0] eligible;
  logic [Threads-1:0][RankW-1:0] rank;

  // Thread choice
  logic [Picks-1:0] pick_valid;
  logic [Picks-1:0][TidW-1:0] pick_thread;
  logic [Picks-1:0] fed;
  logic [Picks-1:0][TakeW-1:0] pick_take;
  logic [Picks-1:0][TakeW-1:0] accepted;
  logic [Picks-1:0][SkidCountW-1:0] pick_skid;
  logic [Picks-1:0][SkidCountW-1:0] pick_avail;
  be_slot_t [Picks-1:0][Lanes-1:0] pick_item;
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
  // A back-end squash empties the skid by moving its head up to the tail.
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    assign flush[t] = squash_i[t].valid && squash_i[t].backend;
    assign moved[t] = (be_ready_i[t] && !flush[t]) ? shown_q[t] : '0;
    assign head_after[t] = flush[t] ? skid_tail_q[t] : skid_head_q[t] + SkidIdxW'(moved[t]);
    assign count_after[t] = flush[t] ? '0 : skid_count_q[t] - SkidCountW'(moved[t]);
    assign room[t] = SkidCountW'(SkidDepth) - count_after[t];
  end

  // Rank threads without this cycle's ready
  // The choice takes last cycle's ready as the likely one and counts the shown slots as gone,
  // so the back-end ready only trims the accepted count late in the cycle.
  for (genvar t = 0; t < Threads; t++) begin : g_rank
    assign room_hint[t] = SkidCountW'(SkidDepth) - skid_count_q[t] + SkidCountW'(shown_q[t]);
    assign left_hint[t] = !flush[t] && ((skid_count_q[t] != SkidCountW'(shown_q[t]))
        || ((skid_count_q[t] != '0) && !ready_q[t]));
    // The aligner withholds its group under a back-end squash and offers the kept instructions
    // under a predecode squash, so the squash bus stays off the thread choice.
    assign group_ok[t] = group_i[t].valid;
    assign feedable[t] = group_ok[t] && (room_hint[t] != '0);
    assign eligible[t] = feedable[t] || left_hint[t];
    assign aged[t] = wait_aged_i[t];
    assign rank[t] = aged[t] ? {1'b1, 1'b0, feedable[t], ready_q[t]}
                             : {1'b0, restart_q[t] && feedable[t], ready_q[t], 1'b0};
  end

  // Track threads whose restart has not reached the port yet
  // A restarting thread goes ahead of other unaged threads for the F3 slots, because its first
  // group is on the redirect latency path while the others only lose a cycle of throughput.
  always_comb begin
    restart_d = restart_q;
    for (int p = 0; p < Picks; p++) begin
      if (pick_valid[p] && accepted[p] != '0) begin
        restart_d[pick_thread[p]] = 1'b0;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (squash_i[t].valid) begin
        restart_d[t] = !squash_i[t].stop;
      end
    end
  end

  // Choose up to two threads
  // Aged threads go first, those with a group to drain from the aligner ahead of the rest.
  // Other threads whose back end is ready come next. Ties go round robin from the turn pointer,
  // and a group does not beat skid slots there, so a thread with only skid slots is not starved.
  always_comb begin
    logic [Threads-1:0] taken;
    pick_valid = '0;
    pick_thread = '0;
    taken = '0;
    for (int p = 0; p < Picks; p++) begin
      logic [KeyW-1:0] best_key;
      best_key = '0;
      for (int step = 0; step < Threads; step++) begin
        logic [TidW-1:0] t;
        logic [KeyW-1:0] key;
        t = turn_q + TidW'(step);
        key = {rank[t], TidW'(Threads - 1 - step)};
        if (eligible[t] && !taken[t] && (!pick_valid[p] || (key > best_key))) begin
          pick_valid[p] = 1'b1;
          pick_thread[p] = t;
          best_key = key;
        end
      end
      if (pick_valid[p]) begin
        taken[pick_thread[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    turn_d = turn_q;
    for (int p = 0; p < Picks; p++) begin
      if (pick_valid[p]) begin
        turn_d = pick_thread[p] + 1'b1;
      end
    end
  end

  // Take the chosen threads' groups
  for (genvar p = 0; p < Picks; p++) begin : g_feed
    assign fed[p] = pick_valid[p] && feedable[pick_thread[p]];
    assign pick_take[p] = pd_take_i[pick_thread[p]];

    // Accept what fits in the skid
    always_comb begin
      accepted[p] = '0;
      if (fed[p]) begin
        accepted[p] = (pick_take[p] > TakeW'(room[pick_thread[p]]))
            ? TakeW'(room[pick_thread[p]]) : pick_take[p];
      end
    end

    // Line up the thread's oldest slots
    assign pick_skid[p] = pick_valid[p] ? count_after[pick_thread[p]] : '0;
    assign pick_avail[p] = pick_skid[p] + SkidCountW'(accepted[p]);

    for (genvar item = 0; item < Lanes; item++) begin : g_item
      always_comb begin
        pick_item[p][item] = '0;
        if (SkidCountW'(item) < pick_skid[p]) begin
          pick_item[p][item] = skid_q[pick_thread[p]][head_after[pick_thread[p]]+SkidIdxW'(item)];
        end else begin
          for (int slot = 0; slot < Lanes; slot++) begin
            if (SkidCountW'(slot) + pick_skid[p] == SkidCountW'(item)) begin
              pick_item[p][item] = pd_slot_i[pick_thread[p]][slot];
            end
          end
        end
      end
    end
  end

  always_comb begin
    take_o = '0;
    for (int p = 0; p < Picks; p++) begin
      if (pick_valid[p]) begin
        take_o[pick_thread[p]] = accepted[p];
      end
    end
  end

  // Split the lanes between the two threads
  always_comb begin
    logic [LaneCountW-1:0] first_avail;
    logic [LaneCountW-1:0] second_avail;
    logic [LaneCountW-1:0] second_floor;
    first_avail = (pick_avail[0] > SkidCountW'(Lanes)) ? LaneCountW'(Lanes)
        : LaneCountW'(pick_avail[0]);
    second_avail = (pick_avail[Picks-1] > SkidCountW'(Lanes)) ? LaneCountW'(Lanes)
        : LaneCountW'(pick_avail[Picks-1]);
    second_floor = (second_avail > LaneCountW'(SecondShare)) ? LaneCountW'(SecondShare)
        : second_avail;
    first_lanes = (first_avail > LaneCountW'(Lanes) - second_floor)
        ? LaneCountW'(Lanes) - second_floor : first_avail;
    second_lanes = (second_avail > LaneCountW'(Lanes) - first_lanes)
        ? LaneCountW'(Lanes) - first_lanes : second_avail;
  end

  // Pack the lanes
  always_comb begin
    lane_d = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (LaneCountW'(lane) < first_lanes) begin
        lane_d[lane] = pick_item[0][lane];
        lane_d[lane].valid = 1'b1;
      end else begin
        for (int item = 0; item < Lanes; item++) begin
          if ((LaneCountW'(item) + first_lanes == LaneCountW'(lane))
              && (LaneCountW'(item) < second_lanes)) begin
            lane_d[lane] = pick_item[Picks-1][item];
            lane_d[lane].valid = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    shown_d = '0;
    if (pick_valid[0]) begin
      shown_d[pick_thread[0]] = first_lanes;
    end
    if (pick_valid[Picks-1]) begin
      shown_d[pick_thread[Picks-1]] = second_lanes;
    end
  end

  // Count the skid after new slots
  always_comb begin
    count_next = count_after;
    tail_next = skid_tail_q;
    for (int p = 0; p < Picks; p++) begin
      if (pick_valid[p]) begin
        count_next[pick_thread[p]] = count_after[pick_thread[p]] + SkidCountW'(accepted[p]);
        tail_next[pick_thread[p]] = skid_tail_q[pick_thread[p]] + SkidIdxW'(accepted[p]);
      end
    end
  end

  // Register control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_head_q <= '0;
      skid_tail_q <= '0;
      skid_count_q <= '0;
      ready_q <= '0;
      restart_q <= '0;
      lane_q <= '0;
      shown_q <= '0;
      turn_q <= '0;
    end else begin
      skid_head_q <= head_after;
      skid_tail_q <= tail_next;
      skid_count_q <= count_next;
      ready_q <= be_ready_i;
      restart_q <= restart_d;
      lane_q <= lane_d;
      shown_q <= shown_d;
      turn_q <= turn_d;
    end
  end

  // Write accepted slots at the tail, which transfers never move
  // Each entry knows from the registered tail which new slot it would take, so only the port
  // choice and the accepted count come late.
  for (genvar t = 0; t < Threads; t++) begin : g_skid
    for (genvar e = 0; e < SkidDepth; e++) begin : g_entry
      logic [SkidIdxW-1:0] slot;
      logic [Picks-1:0] hit;

      assign slot = SkidIdxW'(e) - skid_tail_q[t];
      for (genvar p = 0; p < Picks; p++) begin : g_hit
        assign hit[p] = pick_valid[p] && (pick_thread[p] == TidW'(t))
            && (TakeW'(slot) < accepted[p]);
      end

      always_ff @(posedge clk_i) begin
        for (int p = 0; p < Picks; p++) begin
          if (hit[p]) begin
            skid_q[t][e] <= pd_slot_i[t][slot];
          end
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
`endif

endmodule
