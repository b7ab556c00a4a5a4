// Predictor and training reference model

package tb_stream_pred_model_pkg;
  import mnu_pkg::*;

  localparam int QueueSlots = 8;
  localparam int DropMax = 65535;
  localparam int MaxLength = 128;

  // Resolved stream as training sees it
  typedef struct {
    logic [VaW-1:0] start;
    logic [HistW-1:0] history;
    int length;
    end_type_e end_type;
    logic [VaW-1:0] target;
    int pred_length;
    logic [VaW-1:0] pred_target;
    end_type_e pred_end_type;
    pred_meta_t meta;
  } stream_s;

  // Expected lookup of one start and history
  typedef struct {
    provider_e provider;
    int length;
    logic [VaW-1:0] target;
    end_type_e end_type;
    pred_meta_t meta;
    int l1_row;
    int l2_row;
    pred_set_t l1_set;
    pred_set_t l2_set;
  } lookup_s;

  typedef enum {
    UPDATE_WAITING,
    UPDATE_READING,
    UPDATE_WRITING
  } update_state_e;

  class update_c;
    int id;
    stream_s stream;
    int l1_row;
    int l2_row;
    update_state_e state;
    int tag;
    longint live_from;
    pred_set_t l1_before;
    pred_set_t l2_before;
    pred_set_t l1_after;
    pred_set_t l2_after;
    bit l1_write;
    bit l2_write;
  endclass

  class pred_model;
    // Sets as written, and as they will be once every queued update is done
    pred_set_t l1[int];
    pred_set_t l2[int];
    pred_set_t l1_next[int];
    pred_set_t l2_next[int];

    stream_s open[Threads];
    bit open_valid[Threads];
    stream_s incoming[$];
    update_c queue[$];
    int drops;
    int next_id;

    // Event counts for the report
    int count_closed;
    int count_filtered;
    int count_joined;
    int count_accepted;
    int count_dropped;
    int count_double_one_free;
    int count_reads;
    int count_writes;
    int count_no_change;
    int count_l1_writes;
    int count_l2_writes;
    int count_replaced;
    int count_allocated;

    function new();
      reset();
    endfunction

    function void reset();
      l1.delete();
      l2.delete();
      l1_next.delete();
      l2_next.delete();
      foreach (open_valid[t]) open_valid[t] = 1'b0;
      incoming.delete();
      queue.delete();
      drops = 0;
    endfunction

    function pred_set_t read_l1(int row);
      return l1.exists(row) ? l1[row] : '0;
    endfunction

    function pred_set_t read_l2(int row);
      return l2.exists(row) ? l2[row] : '0;
    endfunction

    // Predict one stream from the written sets
    function lookup_s lookup(logic [VaW-1:0] start, logic [HistW-1:0] history);
      lookup_s r;
      int hit1;
      int hit2;
      pred_way_t way;
      r.l1_row = int'(l1_index(start));
      r.l2_row = int'(l2_index(start, history));
      r.l1_set = read_l1(r.l1_row);
      r.l2_set = read_l2(r.l2_row);
      hit1 = -1;
      hit2 = -1;
      for (int w = PredWays - 1; w >= 0; w--) begin
        if (r.l1_set[w].valid && r.l1_set[w].tag == l1_tag(start)) hit1 = w;
        if (r.l2_set[w].valid && r.l2_set[w].tag == l2_tag(start, history)) hit2 = w;
      end
      r.meta = '0;
      r.meta.l1_hit = hit1 >= 0;
      r.meta.l2_hit = hit2 >= 0;
      if (hit1 >= 0) r.meta.l1_way = PredWayW'(hit1);
      if (hit2 >= 0) r.meta.l2_way = PredWayW'(hit2);
      if (hit2 >= 0) begin
        r.provider = PROVIDER_L2;
        way = r.l2_set[hit2];
      end else if (hit1 >= 0) begin
        r.provider = PROVIDER_L1;
        way = r.l1_set[hit1];
      end else begin
        r.provider = PROVIDER_NONE;
        way = '0;
      end
      r.meta.provider = r.provider;
      if (r.provider == PROVIDER_NONE) begin
        // Fall through to the end of the window after the start's window
        r.length   = 32 - int'(start[4:1]);
        r.end_type = END_FALL;
        r.target   = ((start >> 5) + 48'd2) << 5;
      end else begin
        r.length = int'(way.length);
        r.end_type = way.end_type;
        r.target = {way.target, 1'b0};
        r.meta.saturated = way.hysteresis == 2'd3;
        // Take a fall-through target from this start, whatever stream trained the way
        if (way.end_type == END_FALL) r.target = start + VaW'(2 * r.length);
      end
      return r;
    endfunction

    // Update one set for a resolved stream
    function pred_set_t train_set(pred_set_t old_set, logic [PredTagW-1:0] tag, stream_s s,
                                  bit may_allocate, output bit hit, output bit correct);
      pred_set_t set;
      pred_way_t fresh;
      int way;
      int victim;
      set = old_set;
      fresh = '0;
      fresh.valid = 1'b1;
      fresh.tag = tag;
      fresh.length = LenW'(s.length);
      fresh.end_type = s.end_type;
      fresh.hysteresis = 2'd1;
      fresh.target = s.target[VaW-1:1];
      hit = 1'b0;
      correct = 1'b0;
      way = -1;
      for (int w = 0; w < PredWays; w++) begin
        if (way < 0 && set[w].valid && set[w].tag == tag) way = w;
      end
      if (way >= 0) begin
        hit = 1'b1;
        correct = int'(set[way].length) == s.length && set[way].end_type == s.end_type &&
            set[way].target == s.target[VaW-1:1];
        if (correct) begin
          if (set[way].hysteresis != 2'd3) set[way].hysteresis = set[way].hysteresis + 2'd1;
        end else if (set[way].hysteresis >= 2'd2) begin
          set[way].hysteresis = set[way].hysteresis - 2'd1;
        end else begin
          set[way] = fresh;
          set[way].hysteresis = 2'd0;
          count_replaced++;
        end
      end else if (may_allocate) begin
        victim = -1;
        for (int w = 0; w < PredWays; w++) begin
          if (victim < 0 && !set[w].valid) victim = w;
        end
        if (victim < 0) begin
          victim = 0;
          for (int w = 1; w < PredWays; w++) begin
            if (set[w].hysteresis < set[victim].hysteresis) victim = w;
          end
        end
        set[victim] = fresh;
        count_allocated++;
      end
      return set;
    endfunction

    function bit predicted_exactly(stream_s s);
      return s.meta.provider != PROVIDER_NONE && s.meta.saturated && !s.meta.hazard &&
          s.pred_length == s.length && s.pred_end_type == s.end_type &&
          s.pred_target == s.target;
    endfunction

    function void close_stream(stream_s s);
      count_closed++;
      if (predicted_exactly(s)) count_filtered++;
      else incoming.push_back(s);
    endfunction

    // Assemble a retirement into streams
    function void retire(retire_info_t e);
      int t;
      bit trains;
      stream_s s;
      t = int'(e.thread);
      trains = e.length != 0 && e.end_type != END_TRAP;
      if (open_valid[t]) begin
        if (trains && e.start == open[t].start + 48'(2 * open[t].length) &&
            open[t].length + int'(e.length) <= MaxLength) begin
          count_joined++;
          open[t].length += int'(e.length);
          open[t].end_type = e.end_type;
          open[t].target   = e.target;
          if (e.end_type != END_FALL) begin
            open_valid[t] = 1'b0;
            close_stream(open[t]);
          end
          return;
        end
        open_valid[t] = 1'b0;
        close_stream(open[t]);
      end
      if (!trains) return;
      s.start = e.start;
      s.history = e.history;
      s.length = int'(e.length);
      s.end_type = e.end_type;
      s.target = e.target;
      s.pred_length = int'(e.pred_length);
      s.pred_target = e.pred_target;
      s.pred_end_type = e.pred_end_type;
      s.meta = e.meta;
      if (e.end_type == END_FALL) begin
        open[t] = s;
        open_valid[t] = 1'b1;
      end else begin
        close_stream(s);
      end
    endfunction

    // Work out an update against the sets that older updates leave
    function void plan(update_c u);
      bit hit1;
      bit correct1;
      bit hit2;
      bit correct2;
      bit l2_allocate;
      u.l1_before = l1_next.exists(u.l1_row) ? l1_next[u.l1_row] : '0;
      u.l2_before = l2_next.exists(u.l2_row) ? l2_next[u.l2_row] : '0;
      u.l1_after = train_set(u.l1_before, l1_tag(u.stream.start), u.stream, 1'b1, hit1, correct1);
      l2_allocate = (hit1 && !correct1) || u.stream.meta.provider == PROVIDER_L2;
      u.l2_after = train_set(
          u.l2_before,
          l2_tag(
              u.stream.start, u.stream.history
          ),
          u.stream,
          l2_allocate,
          hit2,
          correct2
      );
      u.l1_write = u.l1_after != u.l1_before;
      u.l2_write = u.l2_after != u.l2_before;
      if (u.l1_write) l1_next[u.l1_row] = u.l1_after;
      if (u.l2_write) l2_next[u.l2_row] = u.l2_after;
    endfunction

    // Take the streams closed last cycle, against the queue as it was at the start of this cycle
    function void accept_arrivals(longint cycle);
      int free_slots;
      update_c u;
      free_slots = QueueSlots - queue.size();
      if (incoming.size() == 2 && free_slots == 1) count_double_one_free++;
      foreach (incoming[i]) begin
        if (free_slots > 0) begin
          free_slots--;
          u = new();
          u.id = next_id++;
          u.stream = incoming[i];
          u.l1_row = int'(l1_index(u.stream.start));
          u.l2_row = int'(l2_index(u.stream.start, u.stream.history));
          u.state = UPDATE_WAITING;
          u.tag = -1;
          u.live_from = cycle + 1;
          plan(u);
          queue.push_back(u);
          count_accepted++;
        end else begin
          count_dropped++;
          if (drops < DropMax) drops++;
        end
      end
      incoming.delete();
    endfunction

    function int find(int id);
      foreach (queue[i]) if (queue[i].id == id) return i;
      return -1;
    endfunction

    function update_c get(int id);
      int i;
      i = find(id);
      return (i < 0) ? null : queue[i];
    endfunction

    function void remove(int id);
      int i;
      i = find(id);
      if (i >= 0) queue.delete(i);
    endfunction

    // A training read goes to P1: return the update id, or -1 with an error
    function int read_granted(train_req_t req, longint cycle, output string error);
      int pick;
      update_c u;
      error = "";
      pick  = -1;
      foreach (queue[i]) begin
        if (pick < 0 && queue[i].state == UPDATE_WAITING && queue[i].live_from <= cycle &&
            queue[i].stream.start == req.start && queue[i].stream.history == req.history) begin
          pick = i;
        end
      end
      if (pick < 0) begin
        error = $sformatf("read of start %h history %h that no waiting update holds", req.start,
                          req.history);
        return -1;
      end
      u = queue[pick];
      for (int j = 0; j < pick; j++) begin
        if (queue[j].l1_row == u.l1_row || queue[j].l2_row == u.l2_row) begin
          error = $sformatf("read of update %0d overtakes older update %0d of a shared row", u.id,
                            queue[j].id);
        end
      end
      foreach (queue[i]) begin
        if (queue[i].state != UPDATE_WAITING && queue[i].tag == int'(req.tag)) begin
          error = $sformatf("read tag %0d already in use", req.tag);
        end
      end
      if (read_l1(u.l1_row) != u.l1_before || read_l2(u.l2_row) != u.l2_before) begin
        error = $sformatf("update %0d reads sets that an older update has not finished", u.id);
      end
      u.state = UPDATE_READING;
      u.tag   = int'(req.tag);
      count_reads++;
      return u.id;
    endfunction

    // The read is back at P3
    function void read_returned(int id);
      update_c u;
      u = get(id);
      if (u == null) return;
      if (!u.l1_write && !u.l2_write) begin
        count_no_change++;
        remove(id);
      end else begin
        u.state = UPDATE_WRITING;
      end
    endfunction

    // A training write goes to P1: check it, commit it, and give back its rows
    function void write_granted(train_req_t req, output string error, output bit l1_write,
                                output int l1_row, output bit l2_write, output int l2_row);
      update_c u;
      error = "";
      l1_write = 1'b0;
      l2_write = 1'b0;
      l1_row = -1;
      l2_row = -1;
      u = null;
      foreach (queue[i]) begin
        if (u == null && queue[i].state == UPDATE_WRITING && queue[i].tag == int'(req.tag)) begin
          u = queue[i];
        end
      end
      if (u == null) begin
        error = $sformatf("write with tag %0d that no update waits to write", req.tag);
        return;
      end
      if (req.start != u.stream.start || req.history != u.stream.history) begin
        error = $sformatf(
            "write of update %0d names start %h history %h, expected %h %h",
            u.id,
            req.start,
            req.history,
            u.stream.start,
            u.stream.history
        );
      end else if (req.l1_write != u.l1_write || req.l2_write != u.l2_write) begin
        error = $sformatf(
            "write of update %0d levels %b%b, expected %b%b",
            u.id,
            req.l1_write,
            req.l2_write,
            u.l1_write,
            u.l2_write
        );
      end else if (u.l1_write && req.l1_set != u.l1_after) begin
        error = $sformatf("write of update %0d: first-level set %h, expected %h", u.id, req.l1_set,
                          u.l1_after);
      end else if (u.l2_write && req.l2_set != u.l2_after) begin
        error = $sformatf("write of update %0d: second-level set %h, expected %h", u.id, req.l2_set,
                          u.l2_after);
      end
      l1_write = u.l1_write;
      l2_write = u.l2_write;
      l1_row   = u.l1_row;
      l2_row   = u.l2_row;
      if (u.l1_write) begin
        l1[u.l1_row] = u.l1_after;
        count_l1_writes++;
      end
      if (u.l2_write) begin
        l2[u.l2_row] = u.l2_after;
        count_l2_writes++;
      end
      count_writes++;
      remove(u.id);
    endfunction

  endclass

endpackage
