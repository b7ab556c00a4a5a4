// Path history and return stack reference model

package tb_path_ras_model_pkg;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int Depth = FtqDepth;
  localparam int StackDepth = RasDepth;

  // Return stack by value: the committed stack popped d times, then the pending pushes
  class stack_state;
    int d;
    logic [VaW-1:0] addr[$];
    int id[$];

    function stack_state copy();
      stack_state c;
      c = new();
      c.d = d;
      c.addr = addr;
      c.id = id;
      return c;
    endfunction

    function void push(logic [VaW-1:0] a, int node);
      addr.push_back(a);
      id.push_back(node);
    endfunction

    function void pop();
      if (addr.size() > 0) begin
        void'(addr.pop_back());
        void'(id.pop_back());
      end else begin
        d++;
      end
    endfunction
  endclass

  // One queued stream as the FTQ holds it
  class entry;
    int idx;
    logic [VaW-1:0] start;
    bit moved;
    int length;
    end_type_e end_type;
    bit known;
    logic [HistW-1:0] hist;
    ras_ptr_t ptr;
    bit ptr_set;
    stack_state state;
  endclass

  class thread_model;
    logic [VaW-1:0] slot_addr[StackDepth];
    bit slot_valid[StackDepth];
    int stack_top;
    stack_state live;
    logic [HistW-1:0] hist;
    entry q[$];
    int head;
    bit open_r;
    bit running;
    logic [VaW-1:0] next_start;

    function new();
      flush();
      running = 0;
    endfunction

    function void flush();
      foreach (slot_valid[k]) slot_valid[k] = 0;
      stack_top = 0;
      live = new();
      hist = '0;
      q.delete();
      head = 0;
      open_r = 0;
    endfunction

    function int pred_idx();
      if (open_r) return q[q.size()-1].idx;
      return (head + q.size()) % Depth;
    endfunction

    function int pos_of(int idx);
      foreach (q[k]) if (q[k].idx == idx) return k;
      return -1;
    endfunction

    // Pointer the design must hold for a state
    function ras_ptr_t pointer(stack_state s);
      ras_ptr_t p;
      if (s.addr.size() > 0) begin
        p.node = 1'b1;
        p.index = RasIdxW'(s.id[s.id.size()-1]);
      end else begin
        p.node = 1'b0;
        p.index = RasIdxW'((stack_top - s.d) & (StackDepth - 1));
      end
      return p;
    endfunction

    function void top_value(stack_state s, output bit valid, output logic [VaW-1:0] addr);
      int k;
      if (s.addr.size() > 0) begin
        valid = 1;
        addr = s.addr[s.addr.size()-1];
      end else begin
        k = (stack_top - s.d) & (StackDepth - 1);
        valid = slot_valid[k];
        addr = slot_addr[k];
      end
    endfunction

    // Rebase a state on the committed stack after the oldest entry retires
    static function void rebase(stack_state s, end_type_e end_type, int node);
      if (end_type == END_CALL || end_type == END_ICALL) begin
        if (s.id.size() > 0 && s.id[0] == node) begin
          void'(s.addr.pop_front());
          void'(s.id.pop_front());
        end else begin
          s.d++;
        end
      end else if (end_type == END_RET) begin
        s.d--;
      end
    endfunction

    // Commit a retirement: the stack and every state that follows it
    function void retire(end_type_e end_type, int node, logic [VaW-1:0] ret_addr);
      if (end_type == END_CALL || end_type == END_ICALL) begin
        stack_top = (stack_top + 1) % StackDepth;
        slot_addr[stack_top] = ret_addr;
        slot_valid[stack_top] = 1;
      end else if (end_type == END_RET) begin
        slot_valid[stack_top] = 0;
        stack_top = (stack_top + StackDepth - 1) % StackDepth;
      end
      rebase(live, end_type, node);
      foreach (q[k]) if (q[k].state != null) rebase(q[k].state, end_type, node);
    endfunction
  endclass

  // Apply an end type to a state
  function automatic void apply_end(stack_state s, end_type_e end_type, logic [VaW-1:0] ret_addr,
                                    int node);
    if (end_type == END_CALL || end_type == END_ICALL) s.push(ret_addr, node);
    else if (end_type == END_RET) s.pop();
  endfunction

  function automatic bit is_call(end_type_e e);
    return e == END_CALL || e == END_ICALL;
  endfunction

  function automatic logic [VaW-1:0] orig_start(entry e);
    return e.moved ? e.start - 2 : e.start;
  endfunction

  function automatic ras_ptr_t rewrite(ras_ptr_t p, ras_rewrite_t rw, int t);
    if (rw.valid && int'(rw.thread) == t && p.node && p.index == RasIdxW'(rw.node)) begin
      p.node = 1'b0;
      p.index = rw.slot;
    end
    return p;
  endfunction

  // Inputs of one cycle; moved marks a prediction the FTQ stores one parcel later
  typedef struct {
    squash_t [Threads-1:0] squash;
    squash_ckpt_t [Threads-1:0] squash_ckpt;
    pred_result_t result;
    retire_info_t retire;
    bit moved[Threads];
  } stim_t;

  // Outputs of the design in one cycle
  typedef struct {
    logic [Threads-1:0][HistW-1:0] pred_history;
    ras_ptr_t [Threads-1:0] live_top;
    logic [Threads-1:0] ras_top_valid;
    logic [Threads-1:0][VaW-1:0] ras_top_addr;
    ras_rewrite_t rewrite;
    ckpt_t [Threads-1:0] obs_restore;
  } observed_t;

  // Model of all threads, with the FTQ's part played as the design expects
  class ras_bench;
    thread_model th[Threads];
    int hits[string];

    function new();
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < Threads; t++) th[t] = new();
    endfunction

    function ras_rewrite_t expected_rewrite(stim_t s);
      ras_rewrite_t rw;
      rw = '0;
      if (s.retire.valid && is_call(s.retire.end_type)) begin
        rw.valid = 1'b1;
        rw.thread = s.retire.thread;
        rw.node = s.retire.index;
        rw.slot = RasIdxW'((th[s.retire.thread].stack_top + 1) % StackDepth);
      end
      return rw;
    endfunction

    // Restored state of a squash, from the closed entry's checkpoint
    function stack_state restored_state(stim_t s, int t);
      stack_state r;
      entry e;
      e = th[t].q[th[t].pos_of(int'(s.squash[t].index))];
      r = e.state.copy();
      apply_end(r, s.squash[t].end_type, e.start + {s.squash[t].length, 1'b0},
                int'(s.squash[t].index));
      return r;
    endfunction

    function logic [HistW-1:0] restored_hist(stim_t s, int t);
      entry e;
      if (s.squash[t].flush) return '0;
      e = th[t].q[th[t].pos_of(int'(s.squash[t].index))];
      return hist_next(e.hist, orig_start(e));
    endfunction

    // Compare every output with the model
    function void compare(stim_t s, observed_t o);
      ras_rewrite_t rw;
      rw = expected_rewrite(s);
      check(o.rewrite.valid == rw.valid && (!rw.valid || o.rewrite == rw),
            $sformatf("rewrite %h, want %h", o.rewrite, rw));
      for (int t = 0; t < Threads; t++) begin
        bit valid;
        logic [VaW-1:0] addr;
        logic [HistW-1:0] h;
        ras_ptr_t p;
        h = s.squash[t].valid ? restored_hist(s, t) : th[t].hist;
        check(o.pred_history[t] == h, $sformatf("thread %0d history %h, want %h", t,
                                                 o.pred_history[t], h));
        p = rewrite(th[t].pointer(th[t].live), rw, t);
        check(o.live_top[t] == p, $sformatf("thread %0d live top %h, want %h", t,
                                             o.live_top[t], p));
        th[t].top_value(th[t].live, valid, addr);
        check(o.ras_top_valid[t] == valid && (!valid || o.ras_top_addr[t] == addr),
              $sformatf("thread %0d top value %0d %h, want %0d %h", t, o.ras_top_valid[t],
                        o.ras_top_addr[t], valid, addr));
        if (s.squash[t].valid) begin
          ckpt_t want;
          want.history = h;
          want.top = s.squash[t].flush ? '0 : rewrite(th[t].pointer(restored_state(s, t)), rw, t);
          check(o.obs_restore[t] == want, $sformatf("thread %0d restore %h, want %h", t,
                                                     o.obs_restore[t], want));
        end
        // The FTQ's stored pointers must still name the right stack state
        foreach (th[t].q[k]) begin
          if (th[t].q[k].ptr_set) begin
            p = th[t].pointer(th[t].q[k].state);
            check(th[t].q[k].ptr == p, $sformatf("thread %0d entry %0d checkpoint %h, want %h",
                                                 t, th[t].q[k].idx, th[t].q[k].ptr, p));
          end
        end
      end
    endfunction

    function void squash_edge(stim_t s, int t);
      entry e;
      stack_state r;
      logic [HistW-1:0] h;
      int k;
      if (s.squash[t].flush) begin
        th[t].flush();
        th[t].running = !s.squash[t].stop;
        if (s.squash[t].stop) return;
        r = new();
        h = '0;
      end else begin
        k = th[t].pos_of(int'(s.squash[t].index));
        r = restored_state(s, t);
        h = restored_hist(s, t);
        if (!th[t].q[k].known) hits["squash of an unpredicted restart"]++;
        if (is_call(s.squash[t].end_type)) hits["restore of a call"]++;
        if (s.squash[t].end_type == END_RET) hits["restore of a return"]++;
        if (th[t].q[k].moved && is_call(s.squash[t].end_type)) hits["restore of a moved call"]++;
        while (th[t].q.size() > k + 1) void'(th[t].q.pop_back());
        th[t].q[k].known = 1;
        th[t].q[k].end_type = s.squash[t].end_type;
        th[t].q[k].length = int'(s.squash[t].length);
      end
      th[t].live = r;
      th[t].hist = h;
      e = new();
      e.idx = s.squash[t].flush ? 0 : (int'(s.squash[t].index) + 1) % Depth;
      e.start = s.squash[t].target;
      e.moved = 0;
      e.length = 0;
      e.end_type = END_FALL;
      e.known = 0;
      e.hist = h;
      e.ptr = '0;
      e.ptr_set = 0;
      e.state = r.copy();
      th[t].q.push_back(e);
      th[t].open_r = 1;
      th[t].next_start = s.squash[t].target;
    endfunction

    function void predict_edge(stim_t s, int t, ras_ptr_t seen);
      entry e;
      int n;
      e = new();
      e.idx = int'(s.result.index);
      e.moved = s.moved[t];
      e.start = s.result.start + (e.moved ? 2 : 0);
      e.length = int'(s.result.length) - (e.moved ? 1 : 0);
      e.end_type = s.result.end_type;
      e.known = 1;
      e.hist = s.result.history;
      e.ptr = seen;
      e.ptr_set = 1;
      e.state = th[t].live.copy();
      n = th[t].q.size();
      if (th[t].open_r) th[t].q[n-1] = e;
      else th[t].q.push_back(e);
      th[t].open_r = 0;
      apply_end(th[t].live, s.result.end_type, s.result.start + {s.result.length, 1'b0}, e.idx);
      if (s.result.end_type == END_RET && th[t].live.addr.size() == 0) begin
        hits["return through the committed stack"]++;
      end
      th[t].hist = hist_next(s.result.history, s.result.start);
      th[t].next_start = s.result.target;
    endfunction

    // Move the model over a clock edge; o holds the outputs seen before it
    function void clock(stim_t s, observed_t o);
      // Retirement first: it rebases every state of its thread
      if (s.retire.valid) begin
        int u;
        u = int'(s.retire.thread);
        void'(th[u].q.pop_front());
        th[u].head = (th[u].head + 1) % Depth;
        th[u].retire(s.retire.end_type, int'(s.retire.index),
                     s.retire.start + {s.retire.length, 1'b0});
        if (is_call(s.retire.end_type)) hits["call retirement"]++;
      end
      // The FTQ applies the rewrite to its stored checkpoints
      for (int t = 0; t < Threads; t++) begin
        foreach (th[t].q[k]) th[t].q[k].ptr = rewrite(th[t].q[k].ptr, o.rewrite, t);
      end
      for (int t = 0; t < Threads; t++) begin
        bit was_open;
        was_open = th[t].open_r;
        if (s.squash[t].valid) begin
          squash_edge(s, t);
        end else if (s.result.valid && int'(s.result.thread) == t) begin
          predict_edge(s, t, o.live_top[t]);
        end else if (was_open) begin
          // An open restart follows the live top until its prediction
          th[t].q[th[t].q.size()-1].ptr = o.live_top[t];
          th[t].q[th[t].q.size()-1].ptr_set = 1;
        end
      end
    endfunction
  endclass

endpackage
