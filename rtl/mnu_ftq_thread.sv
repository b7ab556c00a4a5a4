// Fetch target queue of one thread

module mnu_ftq_thread
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter logic [TidW-1:0] Thread = '0,
  parameter type result_t = pred_result_t,
  parameter type retire_req_t = retire_t,
  parameter type retire_resp_t = retire_info_t,
  localparam int unsigned Depth = Cfg.ftq_depth
) (
  input  logic                            clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                            rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Squash and checkpoint read
  // verilator lint_off UNUSEDSIGNAL
  // Only the squash's effect on the queue matters here, not its source.
  input  squash_t                         squash_i,
  // verilator lint_on UNUSEDSIGNAL
  output squash_ckpt_t                    squash_ckpt_o,

  // Prediction side
  // verilator lint_off UNUSEDSIGNAL
  // The queue tracks its own restart entries, so result_i.restart is not needed.
  input  result_t                         result_i,
  // verilator lint_on UNUSEDSIGNAL
  input  ras_ptr_t                        live_top_i,
  input  ras_rewrite_t                    rewrite_i,
  output logic [VaW-1:0]                  pred_start_o,
  output logic [FtqIdxW-1:0]              pred_index_o,
  output logic                            free_o,
  output logic [VaW-1:0]                  next_start_o,
  output logic                            next_free_o,
  output logic [FtqCountW-1:0]            entries_o,
  output logic [FtqParcelW-1:0]           parcels_o,

  // Fetch side
  output fetch_offer_t                    offer_o,
  output logic                            restart_open_o,
  input  logic [1:0]                      issue_i,
  input  fetch_stall_t [FetchPorts-1:0]   stall_i,
  input  fetch_stall_t                    lost_i,
  input  fetch_req_t [FetchPorts-1:0]     pick_i,
  input  logic                            lost_port_i,
  input  ftq_extend_t [FetchPorts-1:0]    extend_i,

  // Entries for the read ports
  output logic [Depth-1:0]                view_valid_o,
  output logic [Depth-1:0]                view_known_o,
  output logic [Depth-1:0][VaW-1:0]       view_start_o,
  output logic [Depth-1:0]                view_moved_o,
  output logic [Depth-1:0][LenW-1:0]      view_length_o,
  output logic [Depth-1:0][VaW-1:0]       view_target_o,
  output end_type_e [Depth-1:0]           view_end_type_o,

  // Retirement
  // verilator lint_off UNUSEDSIGNAL
  // The resolved length, target and end type pass the queue by, and the registered
  // retirement feeds only the checks.
  input  retire_req_t                     retire_i,
  input  retire_resp_t                    retire_info_i,
  // verilator lint_on UNUSEDSIGNAL
  output retire_resp_t                    retired_o,
  output logic                            retired_moved_o
);

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned PtrW = IdxW + 1;
  // The fetch side adds window offsets below this bit of the start
  localparam int unsigned UpperLsb = 10;

  // An entry moved up a parcel keeps its original start and sets moved
  typedef struct packed {
    logic [VaW-1:0] start;
    logic [VaW-1:UpperLsb] upper_plus_one;
    logic moved;
    logic [LenW-1:0] length;
    logic [VaW-1:0] target;
    end_type_e end_type;
    logic [LenW-1:0] pred_length;
    logic [VaW-1:0] pred_target;
    end_type_e pred_end_type;
    pred_meta_t meta;
    ckpt_t ckpt;
  } entry_t;

  // Redirect a pointer from a retired call node to its committed slot
  function automatic ras_ptr_t apply_rewrite(ras_ptr_t ptr, ras_rewrite_t rewrite,
                                             logic [TidW-1:0] thread);
    ras_ptr_t result;
    result = ptr;
    if (rewrite.valid && rewrite.thread == thread && ptr.node
        && ptr.index == RasIdxW'(rewrite.node)) begin
      result.node = 1'b0;
      result.index = rewrite.slot;
    end
    return result;
  endfunction

  entry_t entry_q[Depth];
  entry_t entry_d[Depth];
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] valid_d;
  logic [Depth-1:0] known_q;
  logic [Depth-1:0] known_d;
  logic [Depth-1:0] restart_q;
  logic [Depth-1:0] restart_d;

  logic [PtrW-1:0] retire_ptr_q;
  logic [PtrW-1:0] retire_ptr_d;
  logic [PtrW-1:0] alloc_ptr_q;
  logic [PtrW-1:0] alloc_ptr_d;
  logic open_q;
  logic open_d;
  logic wait_q;
  logic wait_d;
  logic release_q;
  logic release_d;
  logic [VaW-1:0] next_start_q;
  logic [VaW-1:0] next_start_d;
  logic [HistW-1:0] restart_hist_q;
  logic [HistW-1:0] restart_hist_d;

  logic write_now;
  logic retire_now;
  logic [PtrW-1:0] count;
  logic [PtrW-1:0] pred_ptr;
  logic [IdxW-1:0] pred_idx;
  logic [IdxW-1:0] retire_idx;
  logic [IdxW-1:0] youngest_idx;
  logic full;
  ras_ptr_t live_top;

  // Measure occupancy
  assign count = alloc_ptr_q - retire_ptr_q;
  assign pred_ptr = alloc_ptr_q - PtrW'(open_q);
  assign pred_idx = pred_ptr[IdxW-1:0];
  assign retire_idx = retire_ptr_q[IdxW-1:0];
  assign youngest_idx = alloc_ptr_q[IdxW-1:0] - 1'b1;
  assign full = count == PtrW'(Depth);

  // Qualify this thread's events
  // A squash kills the thread's prediction and extensions of the same cycle.
  assign live_top = apply_rewrite(live_top_i, rewrite_i, Thread);
  assign write_now = result_i.valid && result_i.thread == Thread && !squash_i.valid;
  assign retire_now = retire_i.valid && retire_i.thread == Thread;

  // Decode extensions
  // The aligner extends an entry only when the next one is predicted and at
  // least two parcels long, so that entry moves up a parcel at once.
  logic [Depth-1:0] grow;
  logic [Depth-1:0] move;

  always_comb begin
    grow = '0;
    move = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      if (extend_i[p].valid && extend_i[p].thread == Thread && !squash_i.valid) begin
        grow[IdxW'(extend_i[p].index)] = 1'b1;
        move[IdxW'(extend_i[p].index) + 1'b1] = 1'b1;
      end
    end
  end

  // Read the squashed entry
  logic [VaW-1:1] squashed_start;
  logic squashed_moved;
  ckpt_t squashed_ckpt;
  logic [IdxW-1:0] squash_rel;
  logic [PtrW-1:0] squash_ptr;
  logic squash_room;
  logic [IdxW-1:0] restart_idx;
  ras_ptr_t squash_top;

  assign squashed_start = entry_q[squash_i.index].start[VaW-1:1];
  assign squashed_moved = entry_q[squash_i.index].moved;
  assign squashed_ckpt = entry_q[squash_i.index].ckpt;
  assign squash_rel = squash_i.index - retire_idx;
  // Take the index with the retire pointer's wrap, turned over below the oldest entry
  assign squash_ptr = {retire_ptr_q[IdxW] ^ (IdxW'(squash_i.index) < retire_idx),
                       IdxW'(squash_i.index)};
  assign restart_idx = squash_i.flush ? '0 : squash_i.index + 1'b1;

  // The restart opens at once unless the closed entry is the sixteenth live one
  // A retirement in the squash cycle is not counted, so the port stays off the offer and the
  // bank address. The restart then opens from registered room in the next cycle. The sixteenth
  // entry is the one just behind the oldest, so its index is compared with a registered one and
  // not through the subtraction.
  assign squash_room = !squash_i.stop
      && (squash_i.flush || IdxW'(squash_i.index) != IdxW'(retire_idx - 1'b1));

  // Bit 0 of a parcel address is free, so it carries the moved flag to the
  // restore, which needs the entry's real start for a call's return address.
  assign squash_ckpt_o.start = {squashed_start, squashed_moved};
  assign squash_ckpt_o.ckpt = squashed_ckpt;

  // Seed the restart checkpoint
  // Its top follows the live top until the restart is predicted, so only the
  // first cycle uses this estimate (exact except after a return).
  always_comb begin
    squash_top = apply_rewrite(squashed_ckpt.top, rewrite_i, Thread);
    if (squash_i.flush) begin
      squash_top = '0;
    end else if (squash_i.end_type == END_CALL || squash_i.end_type == END_ICALL) begin
      squash_top.node = 1'b1;
      squash_top.index = RasIdxW'(squash_i.index);
    end
  end

  assign restart_hist_d = !squash_i.valid ? restart_hist_q : squash_i.flush ? '0 : hist_next(
      squashed_ckpt.history, {squashed_start, 1'b0}
  );

  // Open a restart entry
  logic open_now;
  logic [IdxW-1:0] open_idx;
  logic [VaW-1:0] open_start;
  ras_ptr_t open_top;

  assign open_now = squash_i.valid ? squash_room : release_q;
  assign restart_open_o = squash_i.valid && squash_room;
  assign open_idx = squash_i.valid ? restart_idx : alloc_ptr_q[IdxW-1:0];
  assign open_start = squash_i.valid ? squash_i.target : next_start_q;
  assign open_top = squash_i.valid ? squash_top : live_top;

  // Precompute grown and moved lengths
  // Extensions arrive late in the cycle, so they only select.
  logic [LenW-1:0] length_up[Depth];
  logic [LenW-1:0] length_down[Depth];

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      length_up[e] = entry_q[e].length + 1'b1;
      length_down[e] = entry_q[e].length - 1'b1;
    end
  end

  // Order entries by age for the squash
  logic [Depth-1:0] younger;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      younger[e] = valid_q[e] && IdxW'(IdxW'(e) - retire_idx) > squash_rel;
    end
  end

  // Update entries
  always_comb begin
    entry_d = entry_q;
    valid_d = valid_q;
    known_d = known_q;
    restart_d = restart_q;

    // Rewrite checkpoints and extend entries
    for (int e = 0; e < Depth; e++) begin
      entry_d[e].ckpt.top = apply_rewrite(entry_q[e].ckpt.top, rewrite_i, Thread);
      if (grow[e] && !move[e]) begin
        entry_d[e].length = length_up[e];
      end else if (move[e] && !grow[e]) begin
        entry_d[e].length = length_down[e];
      end
      if (move[e]) begin
        entry_d[e].moved = 1'b1;
      end
    end

    // Keep an open restart on the live top
    if (open_q) begin
      entry_d[pred_idx].ckpt.top = live_top;
    end

    // Write the prediction
    if (write_now) begin
      entry_d[result_i.index].start = result_i.start;
      entry_d[result_i.index].upper_plus_one = result_i.start[VaW-1:UpperLsb] + 1'b1;
      entry_d[result_i.index].moved = 1'b0;
      entry_d[result_i.index].length = result_i.length;
      entry_d[result_i.index].target = result_i.target;
      entry_d[result_i.index].end_type = result_i.end_type;
      entry_d[result_i.index].pred_length = result_i.length;
      entry_d[result_i.index].pred_target = result_i.target;
      entry_d[result_i.index].pred_end_type = result_i.end_type;
      entry_d[result_i.index].meta = result_i.meta;
      entry_d[result_i.index].ckpt.history = result_i.history;
      entry_d[result_i.index].ckpt.top = live_top;
      valid_d[result_i.index] = 1'b1;
      known_d[result_i.index] = 1'b1;
      restart_d[result_i.index] = open_q;
    end

    // Free younger entries and close entry i
    if (squash_i.valid) begin
      for (int e = 0; e < Depth; e++) begin
        if (squash_i.flush || younger[e]) begin
          valid_d[e] = 1'b0;
          known_d[e] = 1'b0;
          restart_d[e] = 1'b0;
        end
      end
      if (!squash_i.flush) begin
        entry_d[squash_i.index].length = squash_i.length;
        entry_d[squash_i.index].end_type = squash_i.end_type;
        entry_d[squash_i.index].target = squash_i.target;
        known_d[squash_i.index] = 1'b1;
      end
    end

    // Free the retired entry
    if (retire_now) begin
      valid_d[retire_idx] = 1'b0;
      known_d[retire_idx] = 1'b0;
      restart_d[retire_idx] = 1'b0;
    end

    // Open the restart entry
    // Its prediction fields stay zero if a squash closes it before its P3.
    if (open_now) begin
      entry_d[open_idx] = '0;
      entry_d[open_idx].start = open_start;
      entry_d[open_idx].upper_plus_one = open_start[VaW-1:UpperLsb] + 1'b1;
      entry_d[open_idx].target = open_start;
      entry_d[open_idx].ckpt.history = restart_hist_d;
      entry_d[open_idx].ckpt.top = open_top;
      valid_d[open_idx] = 1'b1;
      known_d[open_idx] = 1'b0;
      restart_d[open_idx] = 1'b1;
    end
  end

  // Update queue pointers
  always_comb begin
    retire_ptr_d = retire_ptr_q + PtrW'(retire_now);
    alloc_ptr_d = alloc_ptr_q;
    open_d = open_q;
    wait_d = wait_q;
    release_d = 1'b0;
    next_start_d = next_start_q;

    if (write_now) begin
      alloc_ptr_d = alloc_ptr_q + PtrW'(!open_q);
      open_d = 1'b0;
      next_start_d = result_i.target;
    end

    // Release a held restart a cycle after the retirement that makes room
    if (wait_q && retire_now) begin
      wait_d = 1'b0;
      release_d = 1'b1;
    end
    if (release_q) begin
      alloc_ptr_d = alloc_ptr_q + 1'b1;
      open_d = 1'b1;
    end

    if (squash_i.valid) begin
      next_start_d = squash_i.target;
      open_d = squash_room;
      wait_d = !squash_i.stop && !squash_room && !retire_now;
      release_d = !squash_i.stop && !squash_room && retire_now;
      if (squash_i.flush) begin
        retire_ptr_d = '0;
        alloc_ptr_d = PtrW'(squash_room);
      end else begin
        alloc_ptr_d = squash_ptr + 1'b1 + PtrW'(squash_room);
      end
    end
  end

  // Expose entries to the fetch side and the read ports
  logic [Depth-1:0][VaW-1:UpperLsb] upper_plus_one;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      upper_plus_one[e] = entry_q[e].upper_plus_one;
      view_start_o[e] = entry_q[e].start;
      view_moved_o[e] = entry_q[e].moved;
      view_length_o[e] = entry_q[e].length;
      view_target_o[e] = entry_q[e].target;
      view_end_type_o[e] = entry_q[e].end_type;
    end
  end

  assign view_known_o = known_q;

  // Hide the entry that a held restart will replace
  // Until a retirement frees it, the restart's index still names the oldest live entry, and the
  // aligner polls that index from the squash on.
  assign view_valid_o = valid_q & ~({{(Depth - 1) {1'b0}}, wait_q} << alloc_ptr_q[IdxW-1:0]);

  // Split entries into fetch windows
  mnu_ftq_fetch #(
    .Depth   (Depth),
    .Thread  (Thread),
    .UpperLsb(UpperLsb)
  ) u_fetch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .retire_ptr_i  (retire_ptr_q),
    .count_i       (count),
    .full_i        (full),
    .youngest_idx_i(youngest_idx),
    .known_i       (known_q),
    .restart_i     (restart_q),
    .start_i       (view_start_o),
    .upper_plus_one_i(upper_plus_one),
    .moved_i       (view_moved_o),
    .length_i      (view_length_o),
    .end_type_i    (view_end_type_o),
    .move_i        (move),
    .squash_i      (squash_i),
    .squash_ptr_i  (squash_ptr),
    .squash_room_i (squash_room),
    .release_i     (release_q),
    .open_now_i    (open_now),
    .open_idx_i    (open_idx),
    .open_window_i (open_start[VaW-1:5]),
    .offer_o       (offer_o),
    .issue_i       (issue_i),
    .stall_i       (stall_i),
    .lost_i        (lost_i),
    .pick_i        (pick_i),
    .lost_port_i   (lost_port_i)
  );

  // Sum queued parcels
  // The sum over the registered entries is registered again, so the policy sees it one cycle
  // late and the adder tree never feeds the pick.
  // Add in a balanced tree, because synthesis keeps a loop of adds as one chain.
  localparam int unsigned SumLevels = $clog2(Depth);

  logic [SumLevels:0][Depth-1:0][FtqParcelW-1:0] parcel_sum;
  logic [FtqParcelW-1:0] parcels;
  logic [FtqParcelW-1:0] parcels_q;
  logic [FtqCountW-1:0] entries_q;

  always_comb begin
    parcel_sum = '0;
    for (int e = 0; e < Depth; e++) begin
      if (valid_q[e] && known_q[e]) begin
        parcel_sum[0][e] = FtqParcelW'(entry_q[e].length);
      end
    end
    for (int level = 0; level < SumLevels; level++) begin
      for (int e = 0; e < Depth >> (level + 1); e++) begin
        parcel_sum[level+1][e] = parcel_sum[level][2*e] + parcel_sum[level][2*e+1];
      end
    end
  end

  assign parcels = parcel_sum[SumLevels][0];

  // Register the counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      parcels_q <= '0;
    end else begin
      entries_q <= FtqCountW'(PtrW'(alloc_ptr_d - retire_ptr_d));
      parcels_q <= parcels;
    end
  end

  // Drive the prediction side
  assign pred_start_o = squash_i.valid ? squash_i.target : next_start_q;
  assign pred_index_o = squash_i.valid ? restart_idx : pred_idx;
  assign free_o = squash_i.valid ? squash_room : !wait_q && (open_q || !full);

  // Tell the next cycle's start and room to the pick
  // A retirement always leaves room, so the port enters only through the last OR and stays
  // the latest input of the pick.
  logic [PtrW-1:0] next_count;
  logic next_free_kept;

  assign next_count = count + PtrW'(write_now && !open_q);
  assign next_free_kept = squash_i.valid ? squash_i.stop || squash_room
      : !wait_q && (open_q && !write_now || next_count != PtrW'(Depth));
  assign next_start_o = next_start_d;
  assign next_free_o = retire_now || next_free_kept;
  assign entries_o = entries_q;
  assign parcels_o = parcels_q;

  // Read the retiring entry
  // The parent adds the move after its register, off the path from the retirement port.
  always_comb begin
    retired_o = '0;
    retired_o.start = entry_q[retire_i.ftq_index].start;
    retired_o.history = entry_q[retire_i.ftq_index].ckpt.history;
    retired_o.pred_length = entry_q[retire_i.ftq_index].pred_length;
    retired_o.pred_target = entry_q[retire_i.ftq_index].pred_target;
    retired_o.pred_end_type = entry_q[retire_i.ftq_index].pred_end_type;
    retired_o.meta = entry_q[retire_i.ftq_index].meta;
  end

  assign retired_moved_o = entry_q[retire_i.ftq_index].moved;

  // Register control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      known_q <= '0;
      restart_q <= '0;
      retire_ptr_q <= '0;
      alloc_ptr_q <= '0;
      open_q <= 1'b0;
      wait_q <= 1'b0;
      release_q <= 1'b0;
      next_start_q <= '0;
      restart_hist_q <= '0;
    end else begin
      valid_q <= valid_d;
      known_q <= known_d;
      restart_q <= restart_d;
      retire_ptr_q <= retire_ptr_d;
      alloc_ptr_q <= alloc_ptr_d;
      open_q <= open_d;
      wait_q <= wait_d;
      release_q <= release_d;
      next_start_q <= next_start_d;
      restart_hist_q <= restart_hist_d;
    end
  end

  // Store entry payload
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

`ifndef SYNTHESIS
  // Check pointer discipline
  logic [PtrW-1:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < Depth; e++) begin
      valid_count = valid_count + PtrW'(valid_q[e]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_q == FtqCountW'(count))
  else $error("thread %0d: registered count %0d, %0d live entries", Thread, entries_q, count);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count <= PtrW'(Depth) && valid_count == count)
  else $error("thread %0d: %0d live entries, %0d valid bits", Thread, count, valid_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni) PtrW'(pred_ptr - retire_ptr_q) <= count)
  else $error("thread %0d: prediction pointer outside the queue", Thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q |-> valid_q[pred_idx] && !known_q[pred_idx] && !wait_q)
  else $error("thread %0d: open restart entry lost", Thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q |-> full && !open_q)
  else $error("thread %0d: restart waits on a queue that is not full", Thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_q |-> count == PtrW'(Depth - 1) && !open_q && !wait_q
          && !valid_q[alloc_ptr_q[IdxW-1:0]])
  else $error("thread %0d: released restart has no single free entry at its index", Thread);

  // The look-ahead start and room match the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> squash_i.valid
          || free_o == $past(
      next_free_o
  ) && pred_start_o == $past(
      next_start_o
  ))
  else $error("thread %0d: look-ahead room or start differs from the next cycle", Thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      squash_ptr == retire_ptr_q + PtrW'(squash_rel))
  else
    $error("thread %0d: squash pointer %0d is off entry %0d", Thread, squash_ptr, squash_i.index);

  // Every live entry keeps its start's upper bits plus one
  for (genvar e = 0; e < Depth; e++) begin : g_upper_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[e] |-> entry_q[e].upper_plus_one == entry_q[e].start[VaW-1:UpperLsb] + 1'b1)
    else
      $error(
          "thread %0d: entry %0d keeps upper bits %0h for start %0h",
          Thread,
          e,
          entry_q[e].upper_plus_one,
          entry_q[e].start
      );
  end

  // Check in-order retirement
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_now |-> count != '0 && retire_i.ftq_index == retire_idx && known_q[retire_idx])
  else
    $error(
        "thread %0d: retirement of entry %0d, oldest is %0d", Thread, retire_i.ftq_index, retire_idx
    );

  // Check writes at the prediction pointer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_now |-> result_i.index == pred_idx && !wait_q && (open_q || !full))
  else
    $error(
        "thread %0d: prediction for entry %0d, pointer at %0d", Thread, result_i.index, pred_idx
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      squash_i.valid && !squash_i.flush |-> valid_q[squash_i.index])
  else $error("thread %0d: squash names free entry %0d", Thread, squash_i.index);

  for (genvar p = 0; p < FetchPorts; p++) begin : g_extend_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        extend_i[p].valid && extend_i[p].thread == Thread && !squash_i.valid
        |-> valid_q[extend_i[p].index] && known_q[extend_i[p].index])
    else
      $error("thread %0d: extension of entry %0d that is not predicted", Thread, extend_i[p].index);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        extend_i[p].valid && extend_i[p].thread == Thread && !squash_i.valid
        |-> extend_i[p].index != youngest_idx && known_q[IdxW'(extend_i[p].index) + 1'b1]
            && !entry_q[IdxW'(extend_i[p].index) + 1'b1].moved
            && entry_q[IdxW'(extend_i[p].index) + 1'b1].length > LenW'(1))
    else
      $error(
          "thread %0d: extension of entry %0d without a movable next entry",
          Thread,
          extend_i[p].index
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        extend_i[p].valid && extend_i[p].thread == Thread && !squash_i.valid
        |-> entry_q[extend_i[p].index].length < LenW'(MaxStreamParcels))
    else
      $error(
          "thread %0d: extension of entry %0d beyond %0d parcels",
          Thread,
          extend_i[p].index,
          MaxStreamParcels
      );
  end

  for (genvar p = 0; p < FetchPorts; p++) begin : g_extend_pair
    for (genvar r = p + 1; r < FetchPorts; r++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          extend_i[p].valid && extend_i[r].valid && extend_i[p].thread == Thread
          && extend_i[r].thread == Thread |-> extend_i[p].index != extend_i[r].index)
      else $error("thread %0d: two extensions of entry %0d", Thread, extend_i[p].index);
    end
  end

  // Check that no checkpoint names a freed call node
  // The node retiring now is still named, because its rewrite arrives in this cycle.
  for (genvar e = 0; e < Depth; e++) begin : g_node_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[e] && entry_q[e].ckpt.top.node
        |-> valid_q[entry_q[e].ckpt.top.index[IdxW-1:0]]
            || retire_info_i.valid && retire_info_i.thread == Thread
               && retire_info_i.index == entry_q[e].ckpt.top.index[IdxW-1:0])
    else
      $error(
          "thread %0d: entry %0d checkpoint names freed node %0d",
          Thread,
          e,
          entry_q[e].ckpt.top.index
      );
  end
`endif

endmodule
