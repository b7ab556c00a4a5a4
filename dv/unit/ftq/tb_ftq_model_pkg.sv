// FTQ reference model

package tb_ftq_model_pkg;
  import mnu_pkg::*;

  localparam int Depth = FtqDepth;
  localparam int WindowParcelCount = WindowParcels;
  localparam int MaxWindowOffset = MaxStreamParcels / WindowParcels + 1;

  // One queued stream, kept in age order
  typedef struct {
    int idx;
    logic [VaW-1:0] start;
    bit moved;
    int length;
    logic [VaW-1:0] target;
    end_type_e end_type;
    int pred_length;
    logic [VaW-1:0] pred_target;
    end_type_e pred_end_type;
    pred_meta_t meta;
    logic [HistW-1:0] hist;
    ras_ptr_t top;
    bit known;
    bit restart;
  } entry_t;

  // Inputs of one cycle
  typedef struct {
    squash_t [Threads-1:0] squash;
    pred_result_t result;
    ras_ptr_t [Threads-1:0] live_top;
    ras_rewrite_t rewrite;
    logic [Threads-1:0][1:0] issue;
    fetch_stall_t [FetchPorts-1:0] stall;
    fetch_stall_t [Threads-1:0] lost;
    fetch_req_t [FetchPorts-1:0] pick;
    logic [Threads-1:0] lost_port;
    ftq_extend_t [FetchPorts-1:0] extend;
    retire_t retire;
  } stim_t;

  // Combinational outputs of one cycle
  typedef struct {
    logic [Threads-1:0][VaW-1:0] pred_start;
    logic [Threads-1:0][FtqIdxW-1:0] pred_index;
    logic [Threads-1:0] free;
    logic [Threads-1:0][FtqCountW-1:0] entries;
    logic [Threads-1:0][FtqParcelW-1:0] parcels;
    fetch_offer_t [Threads-1:0] offer;
    squash_ckpt_t [Threads-1:0] squash_ckpt;
  } expect_t;

  // Outputs of the design in one cycle
  typedef struct {
    squash_ckpt_t [Threads-1:0] squash_ckpt;
    logic [Threads-1:0][VaW-1:0] pred_start;
    logic [Threads-1:0][FtqIdxW-1:0] pred_index;
    logic [Threads-1:0] free;
    logic [Threads-1:0][FtqCountW-1:0] entries;
    logic [Threads-1:0][FtqParcelW-1:0] parcels;
    fetch_offer_t [Threads-1:0] offer;
    ftq_rd_req_t [FtqRdPorts-1:0] rd_req;
    ftq_rd_resp_t [FtqRdPorts-1:0] rd_resp;
    retire_info_t retire_info;
  } observed_t;

  class ftq_model;
    entry_t q[Threads][$];
    int head[Threads];
    bit open_r[Threads];
    bit waiting[Threads];
    bit released[Threads];
    int fk[Threads];
    int foff[Threads];
    bit fdrop[Threads];
    logic [VaW-1:0] next_start[Threads];
    logic [HistW-1:0] rhist[Threads];
    int parcels_r[Threads];
    retire_info_t info;
    string problems[$];
    int hits[string];

    function new();
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < Threads; t++) begin
        q[t].delete();
        head[t] = 0;
        open_r[t] = 0;
        waiting[t] = 0;
        released[t] = 0;
        fk[t] = 0;
        foff[t] = 0;
        fdrop[t] = 0;
        next_start[t] = '0;
        rhist[t] = '0;
        parcels_r[t] = 0;
      end
      info = '0;
    endfunction

    // Windows of an entry: a stream of unknown length has two, the second speculative, and a
    // one-parcel taken stream on a window's last parcel has two as well
    static function int num_windows(entry_t e);
      if (!e.known) return 2;
      if (e.length == 0) return 0;
      if (e.length == 1 && e.end_type != END_FALL && e.start[4:1] == 4'hf) return 2;
      return (int'(e.start[4:1]) + e.length - 1) / WindowParcelCount + 1;
    endfunction

    function int size(int t);
      return q[t].size();
    endfunction

    function int pred_idx(int t);
      if (open_r[t]) return q[t][q[t].size()-1].idx;
      return (head[t] + q[t].size()) % Depth;
    endfunction

    function int pos_of(int t, int idx);
      for (int k = 0; k < q[t].size(); k++) begin
        if (q[t][k].idx == idx) return k;
      end
      return -1;
    endfunction

    function bit blocked(int t, int k);
      return q[t].size() == Depth && k == Depth - 1 && !q[t][k].restart;
    endfunction

    static function ras_ptr_t rewrite(ras_ptr_t p, ras_rewrite_t rw, int t);
      ras_ptr_t r;
      r = p;
      if (rw.valid && int'(rw.thread) == t && p.node && int'(p.index) == int'(rw.node)) begin
        r.node = 1'b0;
        r.index = rw.slot;
      end
      return r;
    endfunction

    static function logic [VaW-1:0] orig_start(entry_t e);
      return e.moved ? e.start - 2 : e.start;
    endfunction

    function int parcels(int t);
      int sum = 0;
      for (int k = 0; k < q[t].size(); k++) if (q[t][k].known) sum += q[t][k].length;
      return sum;
    endfunction

    // Whether a squash opens its restart entry in the same cycle
    // A retirement in the squash cycle is not counted.
    function bit squash_room(int t, stim_t s);
      if (s.squash[t].stop) return 0;
      if (s.squash[t].flush) return 1;
      return pos_of(t, int'(s.squash[t].index)) + 1 < Depth;
    endfunction

    static function fetch_req_t make_req(int t, int idx, logic [VaW-1:5] window, bit restart,
                                         bit speculative);
      fetch_req_t r;
      r = '0;
      r.valid = 1'b1;
      r.thread = TidW'(t);
      r.index = FtqIdxW'(idx);
      r.window = window;
      r.restart = restart;
      r.speculative = speculative;
      return r;
    endfunction

    function fetch_offer_t offers(int t, stim_t s);
      fetch_offer_t o;
      int k;
      o = '0;
      if (s.squash[t].valid) begin
        int ri;
        if (!squash_room(t, s)) return o;
        ri = s.squash[t].flush ? 0 : (int'(s.squash[t].index) + 1) % Depth;
        o.first = make_req(t, ri, s.squash[t].target[VaW-1:5], 1, 0);
        o.second = make_req(t, ri, s.squash[t].target[VaW-1:5] + 1, 1, 1);
        return o;
      end
      // A released restart is offered in the cycle it opens
      if (released[t]) begin
        int ri;
        ri = (head[t] + q[t].size()) % Depth;
        o.first = make_req(t, ri, next_start[t][VaW-1:5], 1, 0);
        o.second = make_req(t, ri, next_start[t][VaW-1:5] + 1, 1, 1);
        return o;
      end
      k = fk[t];
      if (k < q[t].size() && !blocked(t, k)) begin
        entry_t e;
        int n;
        bit ok;
        int off;
        e = q[t][k];
        n = num_windows(e);
        off = foff[t];
        ok = e.known ? off < n : (!fdrop[t] && off < n);
        if (ok) begin
          o.first = make_req(t, e.idx, e.start[VaW-1:5] + off, e.restart && off <= 1,
                             !e.known && off == 1);
          if (off + 1 < n) begin
            o.second = make_req(t, e.idx, e.start[VaW-1:5] + off + 1, e.restart && off + 1 <= 1,
                                !e.known && off + 1 == 1);
          end else if (e.known && k + 1 < q[t].size() && !blocked(t, k + 1)
                       && num_windows(q[t][k+1]) > 0) begin
            o.second = make_req(t, q[t][k+1].idx, q[t][k+1].start[VaW-1:5], q[t][k+1].restart, 0);
          end
        end
      end
      return o;
    endfunction

    function expect_t outputs(stim_t s);
      expect_t x;
      x = '{default: '0};
      for (int t = 0; t < Threads; t++) begin
        squash_t sq;
        sq = s.squash[t];
        if (sq.valid) begin
          x.pred_start[t] = sq.target;
          x.pred_index[t] = sq.flush ? '0 : FtqIdxW'(sq.index + 1);
          x.free[t] = squash_room(t, s);
        end else begin
          x.pred_start[t] = next_start[t];
          x.pred_index[t] = FtqIdxW'(pred_idx(t));
          x.free[t] = !waiting[t] && (open_r[t] || q[t].size() < Depth);
        end
        x.entries[t] = FtqCountW'(q[t].size());
        x.parcels[t] = FtqParcelW'(parcels_r[t]);
        x.offer[t] = offers(t, s);
        if (sq.valid && !sq.flush) begin
          int k;
          k = pos_of(t, int'(sq.index));
          if (k >= 0) begin
            logic [VaW-1:0] orig;
            orig = orig_start(q[t][k]);
            x.squash_ckpt[t].start = {orig[VaW-1:1], q[t][k].moved};
            x.squash_ckpt[t].ckpt.history = q[t][k].hist;
            x.squash_ckpt[t].ckpt.top = q[t][k].top;
          end
        end
      end
      return x;
    endfunction

    function ftq_rd_resp_t read(int t, int idx);
      ftq_rd_resp_t r;
      int k;
      r = '0;
      k = pos_of(t, idx);
      if (k < 0) return r;
      // A held restart hides the entry it will replace
      if (waiting[t] && idx == (head[t] + q[t].size()) % Depth) return r;
      r.valid = 1'b1;
      r.length_known = q[t][k].known;
      r.start = q[t][k].start;
      r.length = LenW'(q[t][k].length);
      r.target = q[t][k].target;
      r.end_type = q[t][k].end_type;
      return r;
    endfunction

    // Move the fetch position one window on
    function void step(int t);
      entry_t e;
      e = q[t][fk[t]];
      if (e.known && foff[t] + 1 >= num_windows(e)) begin
        fk[t]++;
        foff[t] = 0;
      end else begin
        foff[t]++;
      end
    endfunction

    function entry_t restart_entry(int idx, logic [VaW-1:0] start, logic [HistW-1:0] hist,
                                   ras_ptr_t top);
      entry_t e;
      e.idx = idx;
      e.start = start;
      e.moved = 0;
      e.length = 0;
      e.target = start;
      e.end_type = END_FALL;
      e.pred_length = 0;
      e.pred_target = '0;
      e.pred_end_type = END_FALL;
      e.meta = '0;
      e.hist = hist;
      e.top = top;
      e.known = 0;
      e.restart = 1;
      return e;
    endfunction

    function void squash_edge(int t, stim_t s);
      squash_t sq;
      bit ret;
      bit opens;
      int k;
      logic [HistW-1:0] h;
      ras_ptr_t top;
      sq = s.squash[t];
      ret = s.retire.valid && int'(s.retire.thread) == t;
      opens = squash_room(t, s);
      k = -1;
      if (sq.flush) begin
        h = '0;
        top = '0;
      end else begin
        k = pos_of(t, int'(sq.index));
        if (k < 0) begin
          problems.push_back($sformatf("thread %0d: squash of free entry %0d", t, sq.index));
          return;
        end
        h = hist_next(q[t][k].hist, orig_start(q[t][k]));
        if (sq.end_type == END_CALL || sq.end_type == END_ICALL) begin
          top.node = 1'b1;
          top.index = RasIdxW'(sq.index);
        end else begin
          top = rewrite(q[t][k].top, s.rewrite, t);
        end
      end
      for (int j = 0; j < q[t].size(); j++) q[t][j].top = rewrite(q[t][j].top, s.rewrite, t);
      if (open_r[t]) q[t][q[t].size()-1].top = rewrite(s.live_top[t], s.rewrite, t);
      if (sq.flush) begin
        q[t].delete();
        head[t] = 0;
      end else begin
        while (q[t].size() > k + 1) void'(q[t].pop_back());
        if (!q[t][k].known) begin
          q[t][k].pred_length = 0;
          q[t][k].pred_target = '0;
          q[t][k].pred_end_type = END_FALL;
          q[t][k].meta = '0;
        end
        q[t][k].known = 1;
        q[t][k].length = int'(sq.length);
        q[t][k].end_type = sq.end_type;
        q[t][k].target = sq.target;
        if (ret) begin
          void'(q[t].pop_front());
          head[t] = (head[t] + 1) % Depth;
        end
      end
      rhist[t] = h;
      if (!sq.flush && !q[t][k].known) hits["squash of an unpredicted restart"]++;
      if (!sq.flush && ret) hits["squash and retirement together"]++;
      if (opens && s.issue[t] != 0) hits["restart issued in its squash cycle"]++;
      if (!opens && !sq.stop) hits["restart held by a full queue"]++;
      if (!opens && !sq.stop && ret) hits["held restart released in its squash cycle"]++;
      if (opens) begin
        q[t].push_back(restart_entry(sq.flush ? 0 : (int'(sq.index) + 1) % Depth, sq.target, h,
                                     top));
        open_r[t] = 1;
        waiting[t] = 0;
        released[t] = 0;
        fk[t] = q[t].size() - 1;
        foff[t] = int'(s.issue[t]);
      end else begin
        open_r[t] = 0;
        waiting[t] = !sq.stop && !ret;
        released[t] = !sq.stop && ret;
        fk[t] = q[t].size();
        foff[t] = 0;
      end
      fdrop[t] = 0;
      next_start[t] = sq.target;
    endfunction

    function void normal_edge(int t, stim_t s);
      bit ret;
      int pidx;
      int st_port;
      bit grow[];
      bit move[];
      bit crossing[];
      int n;
      ret = s.retire.valid && int'(s.retire.thread) == t;
      pidx = pred_idx(t);
      n = q[t].size();
      grow = new[n + 1];
      move = new[n + 1];
      crossing = new[n + 1];

      // Fetch position from the state before this edge
      st_port = -1;
      for (int p = FetchPorts - 1; p >= 0; p--) begin
        if (s.stall[p].valid && int'(s.stall[p].thread) == t) st_port = p;
      end
      if (st_port >= 0) begin
        int k;
        int off;
        k = pos_of(t, int'(s.stall[st_port].index));
        if (k < 0) begin
          problems.push_back($sformatf("thread %0d: stall of free entry %0d", t,
                                       s.stall[st_port].index));
        end else begin
          off = int'(4'(s.stall[st_port].window[8:5] - q[t][k].start[8:5]));
          if (off > MaxWindowOffset) off = 0;
          fk[t] = k;
          foff[t] = off;
          fdrop[t] = s.stall[st_port].kind == STALL_DROP;
          hits[fdrop[t] ? "dropped speculative window" : "stall rewind"]++;
          if (s.stall[FetchPorts-1-st_port].valid && st_port == 0
              && int'(s.stall[FetchPorts-1].thread) == t) hits["two stalls of one thread"]++;
        end
      end else if (s.lost[t].valid) begin
        int k;
        k = pos_of(t, int'(s.lost[t].index));
        if (k < 0) begin
          problems.push_back($sformatf("thread %0d: lost pick of free entry %0d", t,
                                       s.lost[t].index));
        end else begin
          foff[t] = int'(4'(s.lost[t].window[8:5] - q[t][k].start[8:5]));
          if (foff[t] > MaxWindowOffset) foff[t] = 0;
          fk[t] = k;
          fdrop[t] = 0;
          hits["lost pick rewind"]++;
          if (s.lost_port[t]) hits["lost pick of port 1 rewind"]++;
        end
      end else if (released[t]) begin
        fk[t] = n;
        foff[t] = int'(s.issue[t]);
        fdrop[t] = 0;
      end else if (s.issue[t] != 0) begin
        for (int i = 0; i < int'(s.issue[t]); i++) step(t);
        fdrop[t] = 0;
      end else if (fk[t] < n && q[t][fk[t]].known && foff[t] >= num_windows(q[t][fk[t]])) begin
        hits[fdrop[t] ? "dropped window passed over" : "fetch pointer passes a finished entry"]++;
        fk[t]++;
        foff[t] = 0;
        fdrop[t] = 0;
      end

      // Entry updates
      for (int j = 0; j < q[t].size(); j++) q[t][j].top = rewrite(q[t][j].top, s.rewrite, t);
      if (open_r[t]) q[t][n-1].top = rewrite(s.live_top[t], s.rewrite, t);
      for (int p = 0; p < FetchPorts; p++) begin
        if (s.extend[p].valid && int'(s.extend[p].thread) == t) begin
          int ka;
          ka = pos_of(t, int'(s.extend[p].index));
          if (ka < 0) begin
            problems.push_back($sformatf("thread %0d: extension of free entry", t));
            continue;
          end
          grow[ka] = 1;
          if (ka + 1 < n && q[t][ka+1].known && !q[t][ka+1].moved) move[ka+1] = 1;
          else problems.push_back($sformatf("thread %0d: extension, next entry not movable", t));
        end
      end
      for (int k = 0; k < n; k++) begin
        if (grow[k]) q[t][k].length++;
        if (move[k]) begin
          crossing[k] = q[t][k].start[4:1] == 4'hf;
          q[t][k].start += 2;
          q[t][k].moved = 1;
          q[t][k].length--;
        end
      end

      // Open a released restart
      if (released[t]) begin
        hits["held restart opened by retirement"]++;
        q[t].push_back(restart_entry((head[t] + n) % Depth, next_start[t], rhist[t],
                                     rewrite(s.live_top[t], s.rewrite, t)));
        open_r[t] = 1;
        released[t] = 0;
      end

      // Prediction write
      if (s.result.valid && int'(s.result.thread) == t) begin
        entry_t e;
        if (int'(s.result.index) != pidx) begin
          problems.push_back($sformatf("thread %0d: prediction for %0d, pointer %0d", t,
                                       s.result.index, pidx));
        end
        e.idx = int'(s.result.index);
        e.start = s.result.start;
        e.moved = 0;
        e.length = int'(s.result.length);
        e.target = s.result.target;
        e.end_type = s.result.end_type;
        e.pred_length = e.length;
        e.pred_target = s.result.target;
        e.pred_end_type = s.result.end_type;
        e.meta = s.result.meta;
        e.hist = s.result.history;
        e.top = rewrite(s.live_top[t], s.rewrite, t);
        e.known = 1;
        e.restart = open_r[t];
        if (open_r[t]) q[t][n-1] = e;
        else q[t].push_back(e);
        open_r[t] = 0;
        next_start[t] = s.result.target;
      end

      // Follow a moved entry into its next window
      if (fk[t] < n && move[fk[t]] && foff[t] != 0 && crossing[fk[t]]) begin
        hits["fetch pointer follows a moved entry"]++;
        foff[t]--;
      end
      for (int k = 0; k < n; k++) if (move[k]) hits["extension moves the next entry"]++;
      if (n == Depth && fk[t] == Depth - 1) begin
        if (q[t][Depth-1].restart) hits["redirect-opened youngest offered"]++;
        else hits["youngest of a full queue held"]++;
      end

      // Retirement and a held restart
      if (ret) begin
        void'(q[t].pop_front());
        head[t] = (head[t] + 1) % Depth;
        fk[t]--;
        if (fk[t] < 0) begin
          problems.push_back($sformatf("thread %0d: retirement passes the fetch pointer", t));
          fk[t] = 0;
        end
        if (waiting[t]) begin
          released[t] = 1;
          waiting[t] = 0;
        end
      end
    endfunction

    function void clock(stim_t s);
      // The parcel sum is registered from the queue before this edge
      for (int t = 0; t < Threads; t++) parcels_r[t] = parcels(t);
      info = '0;
      if (s.retire.valid) begin
        int t;
        t = int'(s.retire.thread);
        if (q[t].size() == 0 || q[t][0].idx != int'(s.retire.ftq_index)) begin
          problems.push_back($sformatf("thread %0d: retirement of %0d out of order", t,
                                       s.retire.ftq_index));
        end else begin
          info.valid = 1'b1;
          if (q[t][0].length == 0) hits["retirement of a length-0 entry"]++;
          info.thread = s.retire.thread;
          info.index = s.retire.ftq_index;
          info.start = q[t][0].start;
          info.history = q[t][0].hist;
          info.pred_length = LenW'(q[t][0].pred_length);
          info.pred_target = q[t][0].pred_target;
          info.pred_end_type = q[t][0].pred_end_type;
          info.meta = q[t][0].meta;
          info.length = s.retire.length;
          info.target = s.retire.target;
          info.end_type = s.retire.end_type;
        end
      end
      for (int t = 0; t < Threads; t++) begin
        if (s.squash[t].valid) squash_edge(t, s);
        else normal_edge(t, s);
      end
    endfunction
  endclass

  // Compares the design with the model
  class ftq_scoreboard;
    int passed;
    int failed;
    int max_report;

    function new();
      passed = 0;
      failed = 0;
      max_report = 30;
    endfunction

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= max_report) $display("[%0t] FAIL %s", $time, what);
      end
    endfunction

    static function bit same_req(fetch_req_t got, fetch_req_t want);
      if (got.valid != want.valid) return 0;
      if (!want.valid) return 1;
      return got == want;
    endfunction

    static function string req_text(fetch_req_t r);
      return $sformatf("{v%0d i%0d w%h r%0d s%0d}", r.valid, r.index, r.window, r.restart,
                       r.speculative);
    endfunction

    function void compare(ftq_model model, stim_t stim, observed_t o);
      bit ok;
      expect_t x;
      x = model.outputs(stim);
      for (int t = 0; t < Threads; t++) begin
        ok = o.pred_start[t] == x.pred_start[t] && o.pred_index[t] == x.pred_index[t]
             && o.free[t] == x.free[t];
        check(ok, $sformatf("thread %0d next stream: %h %0d free %0d, want %h %0d %0d",
                            t, o.pred_start[t], o.pred_index[t], o.free[t], x.pred_start[t],
                            x.pred_index[t], x.free[t]));
        ok = o.entries[t] == x.entries[t] && o.parcels[t] == x.parcels[t];
        check(ok, $sformatf("thread %0d occupancy: %0d entries %0d parcels, want %0d %0d", t,
                            o.entries[t], o.parcels[t], x.entries[t], x.parcels[t]));
        ok = same_req(o.offer[t].first, x.offer[t].first)
             && same_req(o.offer[t].second, x.offer[t].second);
        check(ok, $sformatf("thread %0d offer: %s %s, want %s %s", t, req_text(o.offer[t].first),
                            req_text(o.offer[t].second), req_text(x.offer[t].first),
                            req_text(x.offer[t].second)));
        if (stim.squash[t].valid && !stim.squash[t].flush) begin
          check(o.squash_ckpt[t] == x.squash_ckpt[t],
                $sformatf("thread %0d squash checkpoint %h, want %h", t, o.squash_ckpt[t],
                          x.squash_ckpt[t]));
        end
      end
      for (int p = 0; p < FtqRdPorts; p++) begin
        ftq_rd_resp_t want;
        want = model.read(int'(o.rd_req[p].thread), int'(o.rd_req[p].index));
        ok = o.rd_resp[p].valid == want.valid && (!want.valid || o.rd_resp[p] == want);
        check(ok, $sformatf("read port %0d thread %0d entry %0d: %h, want %h", p,
                            o.rd_req[p].thread, o.rd_req[p].index, o.rd_resp[p], want));
      end
      ok = o.retire_info.valid == model.info.valid
           && (!model.info.valid || o.retire_info == model.info);
      check(ok, $sformatf("retire info %h, want %h", o.retire_info, model.info));
    endfunction
  endclass

endpackage
