// Path history and return stacks

module mnu_path_ras
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type result_t = pred_result_t,
  parameter type retire_resp_t = retire_info_t
) (
  input  logic                          clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                          rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Squash and the checkpoint of the closed entry
  input  squash_t [Threads-1:0]         squash_i,
  input  squash_ckpt_t [Threads-1:0]    squash_ckpt_i,

  // verilator lint_off UNUSEDSIGNAL
  // Only the fields that move the history and the stacks are read.
  input  result_t                       result_i,
  input  retire_resp_t                  retire_i,
  // verilator lint_on UNUSEDSIGNAL

  // Prediction side
  output logic [Threads-1:0][HistW-1:0] pred_history_o,
  output logic [Threads-1:0][HistW-1:0] next_history_o,
  output ras_ptr_t [Threads-1:0]        live_top_o,
  output logic [Threads-1:0]            ras_top_valid_o,
  output logic [Threads-1:0][VaW-1:0]   ras_top_addr_o,

  // Node rewrite for the FTQ checkpoints
  output ras_rewrite_t                  rewrite_o,
  output ckpt_t [Threads-1:0]           obs_restore_o
);

  localparam int unsigned NumThreads = Cfg.threads;
  localparam int unsigned Depth = Cfg.ftq_depth;
  localparam int unsigned StackDepth = Cfg.ras_depth;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned SlotW = $clog2(StackDepth);
  localparam int unsigned AddrW = VaW - 1;

  // Check the build against the package widths
  if (NumThreads != Threads || Depth != FtqDepth || StackDepth != RasDepth) begin : g_cfg_check
    $error("mnu_path_ras: Cfg does not match the package widths");
  end

  typedef logic [AddrW-1:0] addr_t;

  function automatic logic is_call(end_type_e end_type);
    return end_type == END_CALL || end_type == END_ICALL;
  endfunction

  // Find a pointer to the call node that retires
  function automatic logic rewrite_hit(ras_ptr_t ptr, logic valid, logic [FtqIdxW-1:0] node);
    return valid && ptr.node && ptr.index == RasIdxW'(node);
  endfunction

  // Redirect a pointer from a retired call node to its committed slot
  function automatic ras_ptr_t apply_rewrite(ras_ptr_t ptr, ras_rewrite_t rewrite,
                                             logic [TidW-1:0] thread);
    ras_ptr_t result;
    result = ptr;
    if (rewrite_hit(ptr, rewrite.valid && rewrite.thread == thread, rewrite.node)) begin
      result.node = 1'b0;
      result.index = rewrite.slot;
    end
    return result;
  endfunction

  // Pop a pointer to its node's link or the slot below
  function automatic ras_ptr_t pop(ras_ptr_t ptr, ras_ptr_t links[Depth], ras_rewrite_t rewrite,
                                   logic [TidW-1:0] thread);
    ras_ptr_t result;
    if (ptr.node) begin
      result = apply_rewrite(links[ptr.index[IdxW-1:0]], rewrite, thread);
    end else begin
      result.node = 1'b0;
      result.index = RasIdxW'(SlotW'(ptr.index) - 1'b1);
    end
    return result;
  endfunction

  // Expose committed tops for the rewrite
  logic [NumThreads-1:0][SlotW-1:0] stack_top_view;

  // Rewrite the node of a retiring call
  assign rewrite_o.valid = retire_i.valid && is_call(retire_i.end_type);
  assign rewrite_o.thread = retire_i.thread;
  assign rewrite_o.node = retire_i.index;
  assign rewrite_o.slot = RasIdxW'(stack_top_view[retire_i.thread] + 1'b1);

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    localparam logic [TidW-1:0] Thread = TidW'(t);

    logic [HistW-1:0] hist_q;
    logic [HistW-1:0] hist_d;
    ras_ptr_t top_q;
    ras_ptr_t top_d;
    logic [SlotW-1:0] stack_top_q;
    logic [SlotW-1:0] stack_top_d;
    logic [StackDepth-1:0] slot_valid_q;
    logic [StackDepth-1:0] slot_valid_d;
    addr_t slot_addr_q[StackDepth];
    addr_t slot_addr_d[StackDepth];
    addr_t node_addr_q[Depth];
    addr_t node_addr_d[Depth];
    ras_ptr_t node_link_q[Depth];
    ras_ptr_t node_link_d[Depth];

    // verilator lint_off UNUSEDSIGNAL
    // The squash source and target play no part in the restore.
    squash_t squash;
    // verilator lint_on UNUSEDSIGNAL
    squash_ckpt_t ckpt;
    logic predict;
    logic retire;
    ras_rewrite_t rewrite;
    ras_ptr_t live_top;

    assign squash = squash_i[t];
    assign ckpt = squash_ckpt_i[t];
    assign predict = result_i.valid && result_i.thread == Thread && !squash.valid;
    assign retire = retire_i.valid && retire_i.thread == Thread;

    // Take the rewrite slot from this thread's own stack top
    // The thread's pointers are rewritten only by its own calls, so the slot
    // needs no pick by the retiring thread. That keeps retire_i off the slot
    // mux ahead of the pointer compares.
    always_comb begin
      rewrite = rewrite_o;
      rewrite.valid = rewrite_o.valid && rewrite_o.thread == Thread;
      rewrite.slot = RasIdxW'(stack_top_q + 1'b1);
    end

    assign live_top = apply_rewrite(top_q, rewrite, Thread);

    // Restore from the closed entry
    // Bit 0 of the checkpoint start marks an entry that moved up a parcel. Its
    // history uses the original start, its return address the real one.
    ras_ptr_t restore_base;
    ras_ptr_t restore_pop;
    ras_ptr_t restore_top;
    logic [HistW-1:0] restore_hist;
    addr_t restore_addr;

    assign restore_base = apply_rewrite(ckpt.ckpt.top, rewrite, Thread);
    assign restore_hist = squash.flush ? '0 : hist_next(ckpt.ckpt.history, ckpt.start);
    assign restore_addr = ckpt.start[VaW-1:1] + AddrW'(squash.length) + AddrW'(ckpt.start[0]);

    // Pop the checkpoint top
    // The link is read with the checkpoint's own pointer, and a top that the
    // retiring call rewrites pops to the slot below the new one. The retire
    // compare then only steers the result.
    always_comb begin
      if (rewrite_hit(ckpt.ckpt.top, rewrite.valid, rewrite.node)) begin
        restore_pop =
            pop(ras_ptr_t'{node: 1'b0, index: rewrite.slot}, node_link_q, rewrite, Thread);
      end else begin
        restore_pop = pop(ckpt.ckpt.top, node_link_q, rewrite, Thread);
      end
    end

    always_comb begin
      restore_top = restore_base;
      if (squash.flush) begin
        restore_top = '0;
      end else if (is_call(squash.end_type)) begin
        restore_top.node = 1'b1;
        restore_top.index = RasIdxW'(squash.index);
      end else if (squash.end_type == END_RET) begin
        restore_top = restore_pop;
      end
    end

    // Move the live history and top
    always_comb begin
      hist_d = hist_q;
      top_d = live_top;
      node_addr_d = node_addr_q;
      for (int n = 0; n < Depth; n++) begin
        node_link_d[n] = apply_rewrite(node_link_q[n], rewrite, Thread);
      end

      if (squash.valid) begin
        hist_d = restore_hist;
        top_d = restore_top;
        if (!squash.flush && is_call(squash.end_type)) begin
          node_addr_d[squash.index] = restore_addr;
          node_link_d[squash.index] = restore_base;
        end
      end else if (predict) begin
        hist_d = hist_next(result_i.history, result_i.start);
        if (is_call(result_i.end_type)) begin
          node_addr_d[result_i.index] = result_i.start[VaW-1:1] + AddrW'(result_i.length);
          node_link_d[result_i.index] = live_top;
          top_d.node = 1'b1;
          top_d.index = RasIdxW'(result_i.index);
        end else if (result_i.end_type == END_RET) begin
          top_d = pop(live_top, node_link_q, rewrite, Thread);
        end
      end
    end

    // Push and pop the committed stack
    always_comb begin
      stack_top_d = stack_top_q;
      slot_valid_d = slot_valid_q;
      slot_addr_d = slot_addr_q;
      if (squash.valid && squash.flush) begin
        stack_top_d = '0;
        slot_valid_d = '0;
      end else if (retire && is_call(retire_i.end_type)) begin
        stack_top_d = stack_top_q + 1'b1;
        slot_valid_d[stack_top_d] = 1'b1;
        slot_addr_d[stack_top_d] = retire_i.start[VaW-1:1] + AddrW'(retire_i.length);
      end else if (retire && retire_i.end_type == END_RET) begin
        stack_top_d = stack_top_q - 1'b1;
        slot_valid_d[stack_top_q] = 1'b0;
      end
    end

    // Read the value at the live top
    always_comb begin
      if (top_q.node) begin
        ras_top_valid_o[t] = 1'b1;
        ras_top_addr_o[t] = {node_addr_q[top_q.index[IdxW-1:0]], 1'b0};
      end else begin
        ras_top_valid_o[t] = slot_valid_q[SlotW'(top_q.index)];
        ras_top_addr_o[t] = {slot_addr_q[SlotW'(top_q.index)], 1'b0};
      end
    end

    assign pred_history_o[t] = squash.valid ? restore_hist : hist_q;
    assign next_history_o[t] = hist_d;
    assign live_top_o[t] = live_top;
    assign obs_restore_o[t].history = restore_hist;
    assign obs_restore_o[t].top = restore_top;
    assign stack_top_view[t] = stack_top_q;

    // Register control state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hist_q <= '0;
        top_q <= '0;
        stack_top_q <= '0;
        slot_valid_q <= '0;
      end else begin
        hist_q <= hist_d;
        top_q <= top_d;
        stack_top_q <= stack_top_d;
        slot_valid_q <= slot_valid_d;
      end
    end

    // Store stack and node contents
    always_ff @(posedge clk_i) begin
      slot_addr_q <= slot_addr_d;
      node_addr_q <= node_addr_d;
      node_link_q <= node_link_d;
    end

`ifndef SYNTHESIS
    // Track live and written nodes
    logic [Depth-1:0] node_live_q;
    logic [Depth-1:0] node_written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        node_live_q <= '0;
        node_written_q <= '0;
      end else begin
        if (squash.valid && !squash.flush && is_call(squash.end_type)) begin
          node_written_q[squash.index] <= 1'b1;
        end else if (predict && is_call(result_i.end_type)) begin
          node_written_q[result_i.index] <= 1'b1;
        end
        if (retire) begin
          node_live_q[retire_i.index] <= 1'b0;
        end
        if (squash.valid && squash.flush) begin
          node_live_q <= '0;
        end else if (squash.valid) begin
          node_live_q[squash.index] <= is_call(squash.end_type);
        end else if (predict) begin
          node_live_q[result_i.index] <= is_call(result_i.end_type);
        end
      end
    end

    // Check that no pointer to a freed node survives
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        top_q.node |-> node_live_q[top_q.index[IdxW-1:0]])
    else $error("thread %0d: live top names freed node %0d", t, top_q.index);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rewrite_o.valid && rewrite_o.thread == Thread
        |=> top_q != {1'b1, RasIdxW'($past(
        rewrite_o.node
    ))})
    else $error("thread %0d: live top still names retired node", t);

    for (genvar n = 0; n < Depth; n++) begin : g_link_check
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rewrite_o.valid && rewrite_o.thread == Thread && node_written_q[n]
          |=> node_link_q[n] != {1'b1, RasIdxW'($past(
          rewrite_o.node
      ))})
      else $error("thread %0d: node %0d still links to retired node", t, n);
    end

    // Check that a reused node is no longer named
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        predict |-> live_top != {1'b1, RasIdxW'(result_i.index)})
    else $error("thread %0d: prediction reuses node %0d under the live top", t, result_i.index);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        squash.valid && !squash.flush
        |-> restore_base != {1'b1, RasIdxW'(squash.index)}
            && (!restore_base.node || node_live_q[restore_base.index[IdxW-1:0]]))
    else $error("thread %0d: restore of entry %0d names a freed node", t, squash.index);
`endif
  end

endmodule
