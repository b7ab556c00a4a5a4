// Fetch side of one thread's FTQ

module mnu_ftq_fetch
  import mnu_pkg::*;
#(
  parameter int unsigned Depth = FtqDepth,
  parameter logic [TidW-1:0] Thread = '0,
  parameter int unsigned UpperLsb = 10,
  localparam int unsigned IdxW = $clog2(Depth),
  localparam int unsigned PtrW = IdxW + 1
) (
  input  logic                            clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                            rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Queue state
  input  logic [PtrW-1:0]                 retire_ptr_i,
  input  logic [PtrW-1:0]                 count_i,
  input  logic                            full_i,
  input  logic [IdxW-1:0]                 youngest_idx_i,
  input  logic [Depth-1:0]                known_i,
  input  logic [Depth-1:0]                restart_i,
  // verilator lint_off UNUSEDSIGNAL
  // Bit 0 of a parcel address is always zero.
  input  logic [Depth-1:0][VaW-1:0]       start_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Depth-1:0][VaW-1:UpperLsb] upper_plus_one_i,
  input  logic [Depth-1:0]                moved_i,
  input  logic [Depth-1:0][LenW-1:0]      length_i,
  input  end_type_e [Depth-1:0]           end_type_i,
  input  logic [Depth-1:0]                move_i,

  // Squash and restart
  // verilator lint_off UNUSEDSIGNAL
  // Only the squash's valid and flush bits move the fetch pointer.
  input  squash_t                         squash_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [PtrW-1:0]                 squash_ptr_i,
  input  logic                            squash_room_i,
  input  logic                            release_i,
  input  logic                            open_now_i,
  input  logic [IdxW-1:0]                 open_idx_i,
  input  logic [VaW-1:5]                  open_window_i,

  // Fetch side
  output fetch_offer_t                    offer_o,
  input  logic [1:0]                      issue_i,
  input  fetch_stall_t [FetchPorts-1:0]   stall_i,
  // verilator lint_off UNUSEDSIGNAL
  // A lost pick rewinds like a miss to the window of its port in pick_i, so only
  // the valid bit of lost_i is read, and the checks compare its window.
  input  fetch_stall_t                    lost_i,
  // Only the index and window of each pick are read.
  input  fetch_req_t [FetchPorts-1:0]     pick_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                            lost_port_i
);

  localparam int unsigned WinW = VaW - 5;
  localparam int unsigned LowW = UpperLsb - 5;
  localparam int unsigned StepBlock = 8;
  localparam int unsigned StepBlocks = (WinW + StepBlock - 1) / StepBlock;
  localparam int unsigned OffW = 4;
  localparam int unsigned ParcelOffW = $clog2(WindowParcels);
  // A stream of 128 parcels, moved up a parcel or not, spans at most nine windows.
  localparam logic [OffW-1:0] MaxOffset = OffW'(MaxStreamParcels / WindowParcels + 1);
  localparam logic [ParcelOffW-1:0] LastParcel = '1;

  // Offset of an entry's last window from its first
  function automatic logic [OffW-1:0] last_offset(logic [ParcelOffW-1:0] first_parcel,
                                                  logic [LenW-1:0] length);
    logic [LenW-1:0] last_parcel;
    last_parcel = LenW'(first_parcel) + length - 1'b1;
    return OffW'(last_parcel >> ParcelOffW);
  endfunction

  // Add whole windows to an entry's start
  // Only the low window bits are added, and their carry takes the registered
  // upper bits plus one, so no carry runs through the upper bits of the window.
  function automatic logic [WinW-1:0] window_at(logic [VaW-1:5] base,
                                                logic [VaW-1:UpperLsb] upper_plus_one, logic step,
                                                logic [LowW-1:0] windows);
    logic [LowW:0] low;
    low = (LowW + 1)'(base[UpperLsb-1:5]) + (LowW + 1)'(step) + (LowW + 1)'(windows);
    return {low[LowW] ? upper_plus_one : base[VaW-1:UpperLsb], low[LowW-1:0]};
  endfunction

  // Step a window by one, eight bits at a time
  // Every block is stepped on its own, and a carry into it only selects the stepped block, so
  // a late window passes no carry chain through all of its bits.
  function automatic logic [WinW-1:0] window_up(logic [WinW-1:0] window);
    logic [StepBlocks*StepBlock-1:0] padded;
    // The padding above the window is dropped.
    // verilator lint_off UNUSEDSIGNAL
    logic [StepBlocks*StepBlock-1:0] stepped;
    // verilator lint_on UNUSEDSIGNAL
    logic [StepBlocks-1:0] full;
    logic [StepBlocks-1:0] below;
    padded = (StepBlocks * StepBlock)'(window);
    for (int b = 0; b < StepBlocks; b++) begin
      full[b] = &padded[b*StepBlock+:StepBlock];
    end
    for (int b = 0; b < StepBlocks; b++) begin
      below = (StepBlocks'(1) << b) - 1'b1;
      stepped[b*StepBlock+:StepBlock] = &(full | ~below) ? padded[b*StepBlock+:StepBlock] + 1'b1
          : padded[b*StepBlock+:StepBlock];
    end
    return stepped[WinW-1:0];
  endfunction

  // Step an offset back when its entry moves up into the next window
  function automatic logic [OffW-1:0] follow_off(logic [OffW-1:0] offset, logic follow);
    return follow && offset != '0 ? offset - 1'b1 : offset;
  endfunction

  logic [PtrW-1:0] fetch_ptr_q;
  logic [PtrW-1:0] fetch_ptr_d;
  logic [OffW-1:0] fetch_off_q;
  logic [OffW-1:0] fetch_off_d;
  logic drop_wait_q;
  logic drop_wait_d;

  // Check the build
  if (FetchPorts != 2) begin : g_ports_check
    $error("mnu_ftq_fetch: lost_port_i names one of two fetch ports");
  end

  // Take this thread's stall
  // A squash kills the thread's stalls of the same cycle. A pick that lost its
  // bank in this cycle rewinds like a stall, and any F1 stall of the thread names
  // an older window and goes first. Source p is the stall of port p, and source
  // FetchPorts + p the lost pick of port p.
  localparam int unsigned Sources = 2 * FetchPorts;
  localparam int unsigned LostBase = FetchPorts;

  // verilator lint_off UNUSEDSIGNAL
  // Each source is already qualified by its valid bit and thread.
  fetch_stall_t [Sources-1:0] source;
  // verilator lint_on UNUSEDSIGNAL
  logic [FetchPorts-1:0] stall_hit;

  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      source[p] = stall_i[p];
      stall_hit[p] = stall_i[p].valid && stall_i[p].thread == Thread;
    end
    for (int p = 0; p < FetchPorts; p++) begin
      source[LostBase+p] = '0;
      source[LostBase+p].valid = 1'b1;
      source[LostBase+p].kind = STALL_MISS;
      source[LostBase+p].thread = Thread;
      source[LostBase+p].index = pick_i[p].index;
      source[LostBase+p].window = pick_i[p].window;
    end
  end

  // Derive each entry's windows ahead of the fetch pointer's select
  // Only selects of these registered-state values stand between the fetch
  // pointer and the offer, because the offer feeds the pick and the pick
  // moves the pointer again in the same cycle.
  logic [Depth-1:0][ParcelOffW-1:0] entry_parcel;
  logic [Depth-1:0] entry_short;
  logic [Depth-1:0][OffW-1:0] entry_last;
  logic [Depth-1:0] entry_step;
  logic [Depth-1:0] entry_empty;
  logic [Depth-1:0] entry_follow;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      entry_parcel[e] = start_i[e][ParcelOffW:1] + ParcelOffW'(moved_i[e]);

      // Fetch the next window too for a one-parcel taken entry on a window's last parcel
      // A 32-bit instruction there has its upper half in that window, and no older instruction
      // of the entry can carry the stale end.
      entry_short[e] = length_i[e] == LenW'(1) && entry_parcel[e] == LastParcel
          && end_type_i[e] != END_FALL;
      entry_last[e] = last_offset(entry_parcel[e], length_i[e]) + OffW'(entry_short[e]);
      entry_step[e] = moved_i[e] && start_i[e][ParcelOffW:1] == LastParcel;
      entry_empty[e] = length_i[e] == '0;
      entry_follow[e] = move_i[e] && start_i[e][ParcelOffW:1] == LastParcel && !moved_i[e];
    end
  end

  // Look at the entry under the fetch pointer and the one after it
  logic [IdxW-1:0] cur_idx;
  logic [IdxW-1:0] nxt_idx;
  logic [PtrW-1:0] fetch_dist;
  logic cur_live;
  logic nxt_live;
  logic cur_known;
  logic nxt_known;
  logic cur_empty;
  logic nxt_empty;
  logic [OffW-1:0] cur_last;
  logic [OffW-1:0] nxt_last;
  logic [WinW-1:0] cur_base;
  logic [WinW-1:0] nxt_base;
  logic [VaW-1:UpperLsb] cur_upper;
  logic [VaW-1:UpperLsb] nxt_upper;
  logic cur_step;
  logic nxt_step;

  assign cur_idx = fetch_ptr_q[IdxW-1:0];
  assign nxt_idx = cur_idx + 1'b1;
  assign fetch_dist = fetch_ptr_q - retire_ptr_i;
  assign cur_known = known_i[cur_idx];
  assign nxt_known = known_i[nxt_idx];
  assign cur_empty = entry_empty[cur_idx];
  assign nxt_empty = entry_empty[nxt_idx];
  assign cur_last = entry_last[cur_idx];
  assign nxt_last = entry_last[nxt_idx];
  assign cur_base = start_i[cur_idx][VaW-1:5];
  assign nxt_base = start_i[nxt_idx][VaW-1:5];
  assign cur_upper = upper_plus_one_i[cur_idx];
  assign nxt_upper = upper_plus_one_i[nxt_idx];
  assign cur_step = entry_step[cur_idx];
  assign nxt_step = entry_step[nxt_idx];

  // Hold back the youngest entry of a full queue unless a redirect opened it
  assign cur_live = fetch_dist < count_i
      && !(full_i && cur_idx == youngest_idx_i && !restart_i[cur_idx]);
  assign nxt_live = fetch_dist + 1'b1 < count_i
      && !(full_i && nxt_idx == youngest_idx_i && !restart_i[nxt_idx]);

  // Choose the offered windows
  // An entry whose length is unknown offers its first window and a
  // speculative second one. A dropped speculative window waits for the length.
  logic first_ok;
  logic second_same;
  logic second_next;
  logic normalize;
  logic [WinW-1:0] first_window;
  logic [WinW-1:0] after_window;
  logic [WinW-1:0] next_window;

  assign first_ok = cur_live && (cur_known ? !cur_empty && fetch_off_q <= cur_last
                                           : !drop_wait_q && fetch_off_q <= OffW'(1));
  assign second_same = cur_known ? fetch_off_q < cur_last : fetch_off_q == '0;
  assign second_next = cur_known && !second_same && nxt_live && !(nxt_known && nxt_empty);
  assign normalize = fetch_dist < count_i && cur_known && (cur_empty || fetch_off_q > cur_last);
  assign first_window = window_at(cur_base, cur_upper, cur_step, LowW'(fetch_off_q));
  assign after_window = window_at(cur_base, cur_upper, cur_step, LowW'(fetch_off_q) + 1'b1);
  assign next_window = window_at(nxt_base, nxt_upper, nxt_step, '0);

  always_comb begin
    offer_o = '0;
    offer_o.first.thread = Thread;
    offer_o.second.thread = Thread;
    if (squash_i.valid || release_i) begin
      offer_o.first.valid = open_now_i;
      offer_o.first.index = open_idx_i;
      offer_o.first.window = open_window_i;
      offer_o.first.restart = 1'b1;
      offer_o.second.valid = open_now_i;
      offer_o.second.index = open_idx_i;
      offer_o.second.window = window_up(open_window_i);
      offer_o.second.restart = 1'b1;
      offer_o.second.speculative = 1'b1;
    end else begin
      offer_o.first.valid = first_ok;
      offer_o.first.index = cur_idx;
      offer_o.first.window = first_window;
      offer_o.first.restart = restart_i[cur_idx] && fetch_off_q <= OffW'(1);
      offer_o.first.speculative = !cur_known && fetch_off_q != '0;
      offer_o.second.valid = first_ok && (second_same || second_next);
      if (second_same) begin
        offer_o.second.index = cur_idx;
        offer_o.second.window = after_window;
        offer_o.second.restart = restart_i[cur_idx] && fetch_off_q == '0;
        offer_o.second.speculative = !cur_known;
      end else begin
        offer_o.second.index = nxt_idx;
        offer_o.second.window = next_window;
        offer_o.second.restart = restart_i[nxt_idx];
      end
    end
  end

  // Locate each source's stalled window
  // The window and index of a source come from registers, and only its valid bit
  // and the lost pick's port arrive late, so every source is located in full,
  // follow step included, and the late bits select. A stall can name a window just below its entry's start
  // when the entry moved up a parcel into the next window in the same cycle, so
  // that offset wraps and is taken as the first window.
  logic [Sources-1:0][OffW-1:0] source_off;
  logic [Sources-1:0][PtrW-1:0] source_ptr;
  logic [Sources-1:0] source_drop;

  always_comb begin
    for (int k = 0; k < Sources; k++) begin
      source_off[k] = source[k].window[5+OffW-1:5] - start_i[source[k].index][5+OffW-1:5]
                      - OffW'(moved_i[source[k].index]
                              && start_i[source[k].index][ParcelOffW:1] == LastParcel);
      if (source_off[k] > MaxOffset) begin
        source_off[k] = '0;
      end
      source_off[k] = follow_off(source_off[k], entry_follow[source[k].index]);
      // The pointer keeps the index and takes the wrap of the retire pointer, turned over when
      // the index lies below the oldest entry. This equals the retire pointer plus the distance,
      // without an adder that synthesis could share behind the late select.
      source_ptr[k] = {retire_ptr_i[IdxW] ^ (IdxW'(source[k].index) < retire_ptr_i[IdxW-1:0]),
                       IdxW'(source[k].index)};
      source_drop[k] = k < LostBase && source[k].kind == STALL_DROP;
    end
  end

  // Advance the fetch pointer
  // Every way the pointer can move is worked out with its follow step from
  // registered state, and the late squash, stall and issue count only select.
  logic [OffW-1:0] keep_off;
  logic [3:0][OffW-1:0] release_off;
  logic [PtrW-1:0] two_ptr;
  logic [OffW-1:0] two_off;
  logic [PtrW-1:0] one_ptr;
  logic [OffW-1:0] one_off;

  always_comb begin
    keep_off = follow_off(fetch_off_q, entry_follow[cur_idx]);
    for (int n = 0; n < 4; n++) begin
      release_off[n] = follow_off(OffW'(n), entry_follow[cur_idx]);
    end

    // Move past two windows
    if (second_same) begin
      if (cur_known && fetch_off_q + 1'b1 == cur_last) begin
        two_ptr = fetch_ptr_q + 1'b1;
        two_off = '0;
      end else begin
        two_ptr = fetch_ptr_q;
        two_off = follow_off(fetch_off_q + OffW'(2), entry_follow[cur_idx]);
      end
    end else if (nxt_known && nxt_last == '0) begin
      two_ptr = fetch_ptr_q + PtrW'(2);
      two_off = '0;
    end else begin
      two_ptr = fetch_ptr_q + 1'b1;
      two_off = follow_off(OffW'(1), entry_follow[nxt_idx]);
    end

    // Move past one window
    if (cur_known && !second_same) begin
      one_ptr = fetch_ptr_q + 1'b1;
      one_off = '0;
    end else begin
      one_ptr = fetch_ptr_q;
      one_off = follow_off(fetch_off_q + 1'b1, entry_follow[cur_idx]);
    end
  end

  // Work out the next pointer for every issue count
  logic [3:0][PtrW-1:0] next_ptr;
  logic [3:0][OffW-1:0] next_off;
  logic [3:0] next_drop;

  always_comb begin
    for (int n = 0; n < 4; n++) begin
      next_ptr[n] = fetch_ptr_q;
      next_off[n] = keep_off;
      next_drop[n] = drop_wait_q;
      if (squash_i.valid) begin
        next_ptr[n] = squash_i.flush ? '0 : squash_ptr_i + 1'b1;
        next_off[n] = squash_room_i ? OffW'(n) : '0;
        next_drop[n] = 1'b0;
      end else if (release_i) begin
        next_off[n] = release_off[n];
        next_drop[n] = 1'b0;
      end else if (n == 2) begin
        next_ptr[n] = two_ptr;
        next_off[n] = two_off;
        next_drop[n] = 1'b0;
      end else if (n == 1) begin
        next_ptr[n] = one_ptr;
        next_off[n] = one_off;
        next_drop[n] = 1'b0;
      end else if (normalize) begin
        next_ptr[n] = fetch_ptr_q + 1'b1;
        next_off[n] = '0;
        next_drop[n] = 1'b0;
      end
    end
  end

  // Select by the stalls and the issue count, which arrive last
  // A squash clears every source. The cache's stalls are decided last in the cycle, so they
  // select after the lost pick and the issue count, and port 0 goes before port 1. A lost pick
  // names one port, which selects its window ahead of the valid bit.
  logic cache_stall;
  logic [PtrW-1:0] cache_ptr;
  logic [OffW-1:0] cache_off;
  logic cache_drop;

  always_comb begin
    cache_stall = (stall_hit[0] || stall_hit[1]) && !squash_i.valid;
    cache_ptr = stall_hit[0] ? source_ptr[0] : source_ptr[1];
    cache_off = stall_hit[0] ? source_off[0] : source_off[1];
    cache_drop = stall_hit[0] ? source_drop[0] : source_drop[1];

    fetch_ptr_d = next_ptr[issue_i];
    fetch_off_d = next_off[issue_i];
    drop_wait_d = next_drop[issue_i];
    if (lost_i.valid && !squash_i.valid) begin
      fetch_ptr_d = source_ptr[LostBase+int'(lost_port_i)];
      fetch_off_d = source_off[LostBase+int'(lost_port_i)];
      drop_wait_d = source_drop[LostBase+int'(lost_port_i)];
    end
    if (cache_stall) begin
      fetch_ptr_d = cache_ptr;
      fetch_off_d = cache_off;
      drop_wait_d = cache_drop;
    end
  end

  // Register the fetch pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ptr_q <= '0;
      fetch_off_q <= '0;
      drop_wait_q <= 1'b0;
    end else begin
      fetch_ptr_q <= fetch_ptr_d;
      fetch_off_q <= fetch_off_d;
      drop_wait_q <= drop_wait_d;
    end
  end

`ifndef SYNTHESIS
  // Check the fetch pointer
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_dist <= count_i)
  else $error("thread %0d: fetch pointer outside the queue", Thread);

  // A released restart opens at the allocation pointer, which the fetch pointer has reached
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> fetch_dist == count_i)
  else $error("thread %0d: released restart is not under the fetch pointer", Thread);

  // The lost pick's port names the window that the fetch issue reports
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost_i.valid |-> lost_i.index == pick_i[lost_port_i].index
          && lost_i.window == pick_i[lost_port_i].window)
  else $error("thread %0d: lost pick is not the window of port %0d", Thread, lost_port_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i != 2'd0 |-> offer_o.first.valid
          && (issue_i == 2'd1 || offer_o.second.valid))
  else $error("thread %0d: issue of %0d windows not offered", Thread, issue_i);

  // The offered windows match a full add from the entry's start
  logic [WinW-1:0] first_sum;
  logic [WinW-1:0] next_sum;

  assign first_sum = cur_base + WinW'(cur_step) + WinW'(fetch_off_q);
  assign next_sum = nxt_base + WinW'(nxt_step);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_live |-> first_window == first_sum && after_window == first_sum + 1'b1)
  else $error("thread %0d: offered window %0h, start gives %0h", Thread, first_window, first_sum);

  assert property (@(posedge clk_i) disable iff (!rst_ni) nxt_live |-> next_window == next_sum)
  else
    $error("thread %0d: next entry's window %0h, start gives %0h", Thread, next_window, next_sum);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      squash_i.valid || release_i |-> offer_o.second.window == open_window_i + 1'b1)
  else $error("thread %0d: restart's second window does not follow %0h", Thread, open_window_i);

  for (genvar k = 0; k < Sources; k++) begin : g_source_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        source_ptr[k] == retire_ptr_i + PtrW'(IdxW'(source[k].index - retire_ptr_i[IdxW-1:0])))
    else $error("thread %0d: source %0d pointer %0d is off its index", Thread, k, source_ptr[k]);
  end
`endif

endmodule
