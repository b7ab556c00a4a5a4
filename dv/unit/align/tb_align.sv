// Aligner unit testbench

module tb_align;
  import mnu_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int Windows = MnuDefaultCfg.align_windows;
  localparam int MaxReports = 30;
  localparam int Lookahead = 6;
  localparam int DrainCycles = 150;
  localparam int StallLimit = 300;

  // Kinds of expected instruction
  localparam int KindPlain = 0;
  localparam int KindExtend = 1;
  localparam int KindStaleFall = 2;
  localparam int KindStaleInside = 3;
  localparam int KindCutShort = 4;
  localparam int KindOverdue = 5;

  typedef logic [VaW-1:0] addr_t;
  typedef logic [VaW-1:5] window_t;

  // Expected instruction
  typedef struct {
    addr_t pc;
    logic [31:0] raw;
    int index;
    int offset;
    fault_e fault;
    bit fault_upper;
    bit entry_last;
    end_type_e pred_end_type;
    addr_t pred_target;
    bit stale;
    bit self_redirect;
    bit extend;
    bit restart;
    int size;
    int kind;
  } exp_t;

  // FTQ entry as planned by the testbench
  typedef struct {
    int index;
    addr_t start;
    int length;
    end_type_e end_type;
    addr_t target;
    bit restart;
    int taken;
  } plan_t;

  // Window on its way through F0, F1 and F2
  typedef struct {
    bit valid;
    bit live;
    int thread;
    int index;
    window_t window;
    bit spec;
    bit restart;
    logic [EpochW-1:0] epoch;
    bit deliver;
    fault_e fault;
  } fly_t;

  typedef struct {
    int thread;
    int index;
    window_t window;
    bit spec;
    bit restart;
  } fetch_t;

  // Scripted entry for directed cases
  typedef struct {
    int length;
    end_type_e end_type;
    addr_t target;
    int taken;
  } script_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  fetch_resp_t [FetchPorts-1:0] resp;
  logic [Threads-1:0][EpochW-1:0] epoch_in;
  squash_t [Threads-1:0] squash;
  pred_result_t result;
  ftq_rd_req_t [FtqRdPorts-1:0] rd_req;
  ftq_rd_resp_t [FtqRdPorts-1:0] rd_resp;
  ftq_extend_t [FetchPorts-1:0] extend;
  logic [Threads-1:0][AlignFreeW-1:0] free;
  logic [Threads-1:0][AlignFreeHotW-1:0] free_hot;
  align_group_t [Threads-1:0] group;
  logic [Threads-1:0][TakeW-1:0] take;
  logic [Threads-1:0][HeldW-1:0] held;
  pd_redirect_t [Threads-1:0] raise;
  pd_redirect_t [Threads-1:0] raise_port;
  pd_redirect_t [Threads-1:0] raise_last;

  mnu_align u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .resp_i   (resp),
    .epoch_i  (epoch_in),
    .squash_i (squash),
    .result_i (result),
    .rd_req_o (rd_req),
    .rd_resp_i(rd_resp),
    .extend_o (extend),
    .free_o   (free),
    .free_hot_o(free_hot),
    .group_o  (group),
    .take_i   (take),
    .held_o   (held),
    .pd_redirect_o(raise_port)
  );

  // Follow each thread's raise in its own cycle, as the aligner registers it for thread control
  for (genvar t = 0; t < Threads; t++) begin : g_raise
    assign raise[t] = u_dut.g_thread[t].u_thread.u_cut.raise;
  end

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  // The real predecode watches each group, to check that it takes a stale end as stale
  be_slot_t [Threads-1:0][Lanes-1:0] watch_slot;
  logic [Threads-1:0][TakeW-1:0] watch_take;
  pd_redirect_t [Threads-1:0] watch_redirect;

  for (genvar t = 0; t < Threads; t++) begin : g_watch
    mnu_pd_check u_pd_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .group_i(group[t]),
      .slot_o (watch_slot[t]),
      .take_o (watch_take[t])
    );

    // Read the redirect that the stored checks of the accepted prefix carry
    always_comb begin
      logic open;
      open = 1'b1;
      watch_redirect[t] = '0;
      for (int k = 0; k < Lanes; k++) begin
        if (open && group[t].valid && group[t].inst[k].valid
            && (group[t].inst[k].end_check.overlong
                || (group[t].inst[k].end_check.redirect && !group[t].inst[k].end_check.hold))) begin
          watch_redirect[t].valid = 1'b1;
          watch_redirect[t].thread = TidW'(t);
          watch_redirect[t].index = group[t].inst[k].index;
          watch_redirect[t].length = group[t].inst[k].end_check.length;
          watch_redirect[t].end_type = group[t].inst[k].end_check.end_type;
          watch_redirect[t].target = group[t].inst[k].end_check.target;
        end
        open = open && group[t].valid && group[t].inst[k].valid && !group[t].inst[k].end_check.hold
            && !group[t].inst[k].end_check.overlong && !group[t].inst[k].end_check.stop;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // The model is a class so that the Verilator build keeps its functions out of line.
  class align_model;

    // Squash bus as driven in the current cycle
    squash_t squash_now[Threads];

    // ---------------------------------------------------------------------------
    // Checking and random numbers
    // ---------------------------------------------------------------------------
    int passed;
    int failed;
    int reports;
    int cycle;
    longint unsigned rng_state;

    function void fail(string what);
      failed++;
      if (reports < MaxReports) begin
        $display("FAIL (cycle %0d): %s", cycle, what);
        reports++;
      end
    endfunction

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        fail(what);
      end
    endfunction

    function int unsigned rnd();
      return 32'(tb_util_pkg::xorshift64(rng_state));
    endfunction

    function int rnd_range(int low, int high);
      return low + int'(rnd() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return (rnd() % 100) < percent;
    endfunction

    function longint unsigned mix(longint unsigned value);
      value ^= value >> 33;
      value *= 64'hff51afd7ed558ccd;
      value ^= value >> 33;
      value *= 64'hc4ceb9fe1a85ec53;
      value ^= value >> 33;
      return value;
    endfunction

    // ---------------------------------------------------------------------------
    // Program image and faults
    // ---------------------------------------------------------------------------
    longint unsigned image_seed;
    int long_percent;
    int fault_permille;
    logic [15:0] overlay[logic [VaW+7:0]];
    fault_e fault_map[logic [VaW+7:0]];

    function logic [VaW+7:0] key_of(int t, addr_t address);
      return {8'(t), address};
    endfunction

    function logic [15:0] parcel_at(int t, addr_t address);
      longint unsigned hash;
      logic [15:0] value;
      if (overlay.exists(key_of(t, address))) begin
        return overlay[key_of(t, address)];
      end
      hash = mix(image_seed ^ (longint'(t) << 56) ^ longint'(address[VaW-1:1]));
      value = hash[15:0];
      if ((int'(hash[47:32]) % 100) < long_percent) begin
        value[1:0] = 2'b11;
      end else if (value[1:0] == 2'b11) begin
        value[1:0] = 2'b01;
      end
      return value;
    endfunction

    function fault_e window_fault(int t, window_t window);
      longint unsigned hash;
      addr_t base;
      base = {window, 5'b0};
      if (fault_map.exists(key_of(t, base))) begin
        return fault_map[key_of(t, base)];
      end
      if (fault_permille != 0) begin
        hash = mix(image_seed ^ 64'h5a5a_0000_0000 ^ (longint'(t) << 50) ^ longint'(window));
        if ((hash % 1000) < longint'(fault_permille)) begin
          return hash[20] ? FAULT_PAGE : FAULT_ACCESS;
        end
      end
      return FAULT_NONE;
    endfunction

    function bit faulty(int t, addr_t address);
      return window_fault(t, address[VaW-1:5]) != FAULT_NONE;
    endfunction

    function bit is32_at(int t, addr_t address);
      return parcel_at(t, address)[1:0] == 2'b11;
    endfunction

    function logic [WindowBits-1:0] window_data(int t, window_t window);
      logic [WindowBits-1:0] data;
      for (int j = 0; j < WindowParcels; j++) begin
        data[16*j+:16] = parcel_at(t, {window, 4'(j), 1'b0});
      end
      return data;
    endfunction

    // ---------------------------------------------------------------------------
    // FTQ model
    // ---------------------------------------------------------------------------
    bit ftq_valid[Threads][FtqDepth];
    bit ftq_known[Threads][FtqDepth];
    addr_t ftq_start[Threads][FtqDepth];
    int ftq_length[Threads][FtqDepth];
    addr_t ftq_target[Threads][FtqDepth];
    end_type_e ftq_end[Threads][FtqDepth];

    function void ftq_publish(int t, plan_t entry, bit known);
      ftq_valid[t][entry.index] = 1'b1;
      ftq_known[t][entry.index] = known;
      ftq_start[t][entry.index] = entry.start;
      ftq_length[t][entry.index] = known ? entry.length : 0;
      ftq_target[t][entry.index] = known ? entry.target : '0;
      ftq_end[t][entry.index] = known ? entry.end_type : END_FALL;
    endfunction

    function void ftq_read(ftq_rd_req_t [FtqRdPorts-1:0] request,
                           output ftq_rd_resp_t [FtqRdPorts-1:0] result);
      result = '0;
      for (int p = 0; p < FtqRdPorts; p++) begin
        int t;
        int i;
        t = int'(request[p].thread);
        i = int'(request[p].index);
        result[p].valid = ftq_valid[t][i];
        result[p].length_known = ftq_known[t][i];
        result[p].start = ftq_start[t][i];
        result[p].length = LenW'(ftq_length[t][i]);
        result[p].target = ftq_target[t][i];
        result[p].end_type = ftq_end[t][i];
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Per-thread model state
    // ---------------------------------------------------------------------------
    bit running[Threads];
    plan_t plan_q[Threads][$];
    plan_t unpublished[Threads][$];
    plan_t last_plan[Threads];
    bit have_last[Threads];
    exp_t exp_q[Threads][$];
    bit walk_stop[Threads];
    bit overlong_stop[Threads];
    int overlong_index[Threads];
    bit walk_adjust[Threads];
    addr_t adjust_start[Threads];
    bit adjust_moved[Threads];
    bit reveal_pending[Threads];
    pred_result_t result_next;
    bit publish_late[Threads];
    plan_t publish_entry[Threads];
    int reveal_at[Threads];
    plan_t restart_plan[Threads];
    bit extend_allowed[Threads][FtqDepth];
    bit extend_seen[Threads][FtqDepth];
    script_t script_q[Threads][$];
    bit gen_on;
    bit auto_start;
    int consumed_total[Threads];
    int consumed_known0[Threads];
    int idle_cycles[Threads];

    // Scenario counters
    int seen_straddle_window;
    int seen_straddle_line;
    int seen_straddle_page;
    int seen_fault_lower;
    int seen_fault_upper;
    int seen_extend;
    int seen_stale_fall;
    int seen_stale_taken_inside;
    int seen_stale_cut_short;
    int seen_overdue;
    int seen_early_end;
    int seen_overlong;
    int seen_self_redirect;
    int seen_raise_pairs;
    int seen_raise_dropped;
    int seen_raise_beside_squash;
    int seen_kept;
    int seen_spec_beyond;
    int seen_unknown_take;
    int seen_recut_offers;
    int seen_first_cut_direct;
    int seen_recut_full;
    int seen_p3_in_squash;
    int seen_redirect_flags;
    int seen_p3_raise;
    int seen_zombie;
    int direct_lengths;
    int read_lengths;
    int extend_events;
    int predecode_stale;
    int release_checks;
    logic [VaW+7:0] consumed_pc[$];

    // Predecode view of what was taken, for directed cases
    bit follow_predecode;
    bit p3_in_squash;
    bit p3_empty[Threads];
    bit taken_pred[logic [VaW+7:0]];
    pd_redirect_t redirect_log[$];
    int raise_cycle[Threads];  // first raise since it was cleared
    addr_t resteer_target[Threads];
    bit resteer_known[Threads];

    // Squash at every F3 redirect as thread control does. Without it the model squashes, as a
    // back end would, only after taking a stale, fault-clearing or closing end, so that random
    // code with an unplanned jump runs on as planned.
    bit follow_f3;

    // Back-end squashes placed in a given cycle, for directed cases
    int backend_at[Threads];
    int backend_index[Threads];
    addr_t backend_target[Threads];

    // Fetch model
    fetch_t fetch_q[Threads][$];
    fetch_t held_spec[Threads][$];
    bit fault_stop[Threads];
    logic [EpochW-1:0] epoch[Threads];
    fly_t stage1[FetchPorts];
    fly_t stage2[FetchPorts];
    int issue_percent;
    int miss_permille;
    int drop_percent;
    int zombie_percent;
    bit late_spec;

    // Windows the aligner holds, oldest first
    int held_index[Threads][$];
    window_t held_window[Threads][$];
    bit held_spec_win[Threads][$];
    bit release_skip[Threads];
    int reveal_cycle[Threads];

    // Squash requests for the next cycle
    squash_t squash_next[Threads];
    int trap_at[Threads];
    int trap_index[Threads];

    // Consumer
    int take_percent;
    int redirect_permille;
    int backend_permille;
    int stop_permille;
    int restart_delay_min;
    int restart_delay_max;
    int early_end_percent;
    int last_taken_index[Threads];
    bit taken_since_squash[Threads];

    // ---------------------------------------------------------------------------
    // Planning entries
    // ---------------------------------------------------------------------------
    function addr_t random_target(int t);
      addr_t target;
      target = '0;
      target[VaW-1:32] = 16'h0;
      target[31:28] = 4'(t + 1);
      target[27:1] = 27'(rnd());
      target[27:20] = 8'(rnd() % 4);
      target[0] = 1'b0;
      // Aim at a window end now and then, where straddles happen
      if (chance(20)) begin
        target[4:1] = 4'hf;
      end
      if (chance(5)) begin
        target[11:1] = 11'h7ff;
      end
      return target;
    endfunction

    function plan_t plan_after(int t, plan_t previous);
      plan_t entry;
      entry.index = (previous.index + 1) % FtqDepth;
      entry.start = (previous.end_type == END_FALL)
          ? previous.start + addr_t'(2 * previous.length) : previous.target;
      entry.restart = 1'b0;
      entry.taken = 0;
      if (script_q[t].size() != 0) begin
        script_t step;
        step = script_q[t].pop_front();
        entry.length = step.length;
        entry.end_type = step.end_type;
        entry.target = (step.end_type == END_FALL) ? entry.start + addr_t'(2 * step.length)
            : step.target;
        return entry;
      end
      case (rnd() % 10)
        0: entry.length = 1;
        1, 2, 3: entry.length = rnd_range(2, 8);
        4, 5, 6: entry.length = rnd_range(9, 24);
        7, 8: entry.length = rnd_range(25, 48);
        default: entry.length = rnd_range(49, 128);
      endcase
      case (rnd() % 8)
        0, 1, 2: entry.end_type = END_FALL;
        3, 4: entry.end_type = END_COND;
        5: entry.end_type = END_JUMP;
        6: entry.end_type = END_RET;
        default: entry.end_type = END_CALL;
      endcase
      entry.target = (entry.end_type == END_FALL) ? entry.start + addr_t'(2 * entry.length)
          : random_target(t);
      // Jump to the window after the end now and then, so an upper half can sit there
      if ((entry.end_type != END_FALL) && chance(10)) begin
        entry.target = addr_t'({window_t'((entry.start + addr_t'(2 * entry.length - 2)) >> 5)
            + 1'b1, 5'b0}) + addr_t'(2 * rnd_range(0, 3));
      end
      return entry;
    endfunction

    // A one-parcel taken entry on a window's last parcel also fetches the next window
    function bit short_taken(plan_t entry);
      return (entry.length == 1) && (entry.end_type != END_FALL) && (entry.start[4:1] == 4'hf);
    endfunction

    function window_t last_window(plan_t entry);
      return window_t'((entry.start + addr_t'(2 * entry.length - 1)) >> 5) + window_t'(short_taken(entry));
    endfunction

    function void queue_windows(int t, plan_t entry, int first);
      window_t base;
      window_t last;
      base = entry.start[VaW-1:5];
      last = last_window(entry);
      for (window_t w = base + window_t'(first); w <= last; w++) begin
        fetch_t item;
        item.thread = t;
        item.index = entry.index;
        item.window = w;
        item.spec = 1'b0;
        item.restart = entry.restart;
        fetch_q[t].push_back(item);
      end
    endfunction

    function int live_entries(int t);
      int head;
      if (exp_q[t].size() != 0) begin
        head = exp_q[t][0].index;
      end else if (plan_q[t].size() != 0) begin
        head = plan_q[t][0].index;
      end else begin
        return 0;
      end
      return (last_plan[t].index - head + FtqDepth) % FtqDepth + 1;
    endfunction

    // Plan one more entry and walk what it completes
    function void plan_next(int t);
      plan_t entry;
      entry = plan_after(t, last_plan[t]);
      last_plan[t] = entry;
      plan_q[t].push_back(entry);
      if (reveal_pending[t]) begin
        unpublished[t].push_back(entry);
      end else begin
        ftq_publish(t, entry, 1'b1);
        queue_windows(t, entry, 0);
      end
      walk(t);
    endfunction

    function exp_t blank_exp();
      exp_t x;
      x.pc = '0;
      x.raw = '0;
      x.index = 0;
      x.offset = 0;
      x.fault = FAULT_NONE;
      x.fault_upper = 1'b0;
      x.entry_last = 1'b0;
      x.pred_end_type = END_FALL;
      x.pred_target = '0;
      x.stale = 1'b0;
      x.self_redirect = 1'b0;
      x.extend = 1'b0;
      x.restart = 1'b0;
      x.size = 1;
      x.kind = KindPlain;
      return x;
    endfunction

    function fly_t blank_fly();
      fly_t w;
      w.valid = 1'b0;
      w.live = 1'b0;
      w.thread = 0;
      w.index = 0;
      w.window = '0;
      w.spec = 1'b0;
      w.restart = 1'b0;
      w.epoch = '0;
      w.deliver = 1'b0;
      w.fault = FAULT_NONE;
      return w;
    endfunction

    // ---------------------------------------------------------------------------
    // Reference walk: cut the planned entries into expected instructions
    // ---------------------------------------------------------------------------
    function void walk(int t);
      while (plan_q[t].size() >= 2 && !walk_stop[t]) begin
        plan_t entry;
        plan_t next;
        addr_t start;
        addr_t end_pc;
        addr_t pc;
        entry = plan_q[t][0];
        next = plan_q[t][1];
        // Resume behind a straddling instruction of the entry before
        // An extension moves the entry's start, so its offsets and length count from there. After
        // a stale straddling end the entry keeps its start and the aligner goes on one parcel in.
        start = (walk_adjust[t] && adjust_moved[t]) ? adjust_start[t] : entry.start;
        pc = walk_adjust[t] ? adjust_start[t] : entry.start;
        walk_adjust[t] = 1'b0;
        end_pc = entry.start + addr_t'(2 * entry.length);
        while ((pc < end_pc || entry.taken > 0) && !walk_stop[t]) begin
          exp_t x;
          addr_t next_pc;
          x = blank_exp();
          x.pc = pc;
          x.index = entry.index;
          x.offset = int'((pc - start) >> 1);
          x.restart = entry.restart;
          x.pred_end_type = entry.end_type;
          x.pred_target = entry.target;
          x.size = is32_at(t, pc) ? 2 : 1;
          next_pc = pc + addr_t'(2 * x.size);

          // Faults go to the first instruction that touches the window
          if (faulty(t, pc)) begin
            x.fault = window_fault(t, pc[VaW-1:5]);
            x.raw = '0;
            x.size = 1;
            exp_q[t].push_back(x);
            walk_stop[t] = 1'b1;
            break;
          end
          if ((x.size == 2) && faulty(t, pc + 2)) begin
            x.fault = window_fault(t, window_t'((pc + 2) >> 5));
            x.fault_upper = 1'b1;
            x.raw = {16'h0, parcel_at(t, pc)};
            exp_q[t].push_back(x);
            walk_stop[t] = 1'b1;
            break;
          end
          x.raw = (x.size == 2) ? {parcel_at(t, pc + 2), parcel_at(t, pc)}
              : {16'h0, parcel_at(t, pc)};

          // Close an end among the instructions taken before the length showed at the next one
          if (entry.taken > 0) begin
            if (x.offset >= entry.taken) begin
              x.entry_last = 1'b1;
              x.stale = 1'b1;
              x.kind = KindOverdue;
              x.pred_end_type = END_FALL;
              x.pred_target = end_pc;
              exp_q[t].push_back(x);
              break;
            end
            exp_q[t].push_back(x);
            pc = next_pc;
            continue;
          end

          if (next_pc <= end_pc) begin
            // A taken end on the last parcel of a window inside a 32-bit instruction moves
            // back to the instruction start_passed it
            if ((entry.end_type != END_FALL) && (next_pc == end_pc - 2) && is32_at(t, next_pc)
                && (next_pc[4:1] == 4'hf) && !faulty(t, next_pc)) begin
              x.entry_last = 1'b1;
              x.stale = 1'b1;
              x.kind = KindCutShort;
              x.pred_end_type = END_FALL;
              x.pred_target = end_pc;
              exp_q[t].push_back(x);
              break;
            end
            x.entry_last = next_pc == end_pc;
            x.self_redirect = short_taken(entry) && faulty(t, pc + 2);
            exp_q[t].push_back(x);
            pc = next_pc;
            continue;
          end

          // The instruction runs past the end
          // Predecode closes a 128-parcel entry in front of it and restarts there, so nothing
          // after it is walked. An entry whose start moved up a parcel is a parcel shorter, so
          // its length is counted from the start it is walked from.
          x.entry_last = 1'b1;
          if (entry.end_type == END_FALL && int'((end_pc - start) >> 1) >= MaxStreamParcels) begin
            x.stale = 1'b1;
            x.kind = KindStaleFall;
            x.pred_target = end_pc;
            walk_stop[t] = 1'b1;
            overlong_stop[t] = 1'b1;
            overlong_index[t] = entry.index;
          end else if (entry.end_type == END_FALL) begin
            if ((next.length > 1) && !((next.length == 2) && (next.end_type != END_FALL)
                && (next.start[4:1] == 4'he))) begin
              x.extend = 1'b1;
              x.kind = KindExtend;
              x.pred_target = pc + 4;
              walk_adjust[t] = 1'b1;
              adjust_start[t] = pc + 4;
              adjust_moved[t] = 1'b1;
              extend_allowed[t][entry.index] = 1'b1;
            end else begin
              x.stale = 1'b1;
              x.kind = KindStaleFall;
              x.pred_target = end_pc;
              walk_adjust[t] = 1'b1;
              adjust_start[t] = pc + 4;
              adjust_moved[t] = 1'b0;
            end
          end else begin
            x.stale = 1'b1;
            x.kind = KindStaleInside;
            x.pred_end_type = END_FALL;
            x.pred_target = end_pc;
          end
          exp_q[t].push_back(x);
          break;
        end
        void'(plan_q[t].pop_front());
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Thread start, stop and redirects
    // ---------------------------------------------------------------------------
    function void clear_thread(int t);
      exp_q[t].delete();
      plan_q[t].delete();
      unpublished[t].delete();
      fetch_q[t].delete();
      held_spec[t].delete();
      script_q[t].delete();
      walk_stop[t] = 1'b0;
      overlong_stop[t] = 1'b0;
      walk_adjust[t] = 1'b0;
      reveal_pending[t] = 1'b0;
      publish_late[t] = 1'b0;
      fault_stop[t] = 1'b0;
      trap_at[t] = -1;
      have_last[t] = 1'b0;
      held_index[t].delete();
      held_window[t].delete();
      held_spec_win[t].delete();
      release_skip[t] = 1'b0;
      taken_since_squash[t] = 1'b0;
      idle_cycles[t] = 0;
      for (int i = 0; i < FtqDepth; i++) begin
        ftq_valid[t][i] = 1'b0;
        extend_allowed[t][i] = 1'b0;
        extend_seen[t][i] = 1'b0;
      end
    endfunction

    function plan_t restart_entry(int t, int index, addr_t target);
      plan_t entry;
      entry.index = index;
      entry.start = target;
      entry.restart = 1'b1;
      entry.taken = 0;
      if (script_q[t].size() != 0) begin
        script_t step;
        step = script_q[t].pop_front();
        entry.taken = step.taken;
        entry.length = step.length;
        entry.end_type = step.end_type;
        entry.target = (step.end_type == END_FALL) ? target + addr_t'(2 * step.length)
            : step.target;
      end else begin
        plan_t dummy;
        dummy.index = index - 1;
        dummy.start = target;
        dummy.length = 0;
        dummy.end_type = END_FALL;
        dummy.target = target;
        dummy.taken = 0;
        entry = plan_after(t, dummy);
        entry.index = index;
        entry.start = target;
        entry.restart = 1'b1;
        entry.taken = 0;
        // A restart of one parcel could need bytes that only a lost speculative window holds
        if (entry.length < 2) begin
          entry.length = 2;
        end
        if (entry.end_type == END_FALL) begin
          entry.target = target + addr_t'(2 * entry.length);
        end
      end
      return entry;
    endfunction

    // Apply a squash to the fetch side in its own cycle and to the model at the edge
    function void squash_fetch(int t, squash_t request);
      for (int p = 0; p < FetchPorts; p++) begin
        if (stage1[p].valid && (stage1[p].thread == t)) begin
          stage1[p].live = 1'b0;
        end
      end
      fetch_q[t].delete();
      held_spec[t].delete();
      fault_stop[t] = 1'b0;
    endfunction

    function void squash_model(int t, squash_t request, int delay);
      plan_t entry;
      fetch_t first;
      fetch_t second;
      script_t saved[$];
      exp_t kept[$];
      bit kept_allowed[FtqDepth];
      bit kept_seen[FtqDepth];

      // Keep the queued instructions up to a predecode redirect
      if (!request.backend) begin
        int count;
        count = kept_count(t, request, 1'b0);
        for (int i = 0; i < count; i++) kept.push_back(exp_q[t][i]);
        if ((count < exp_q[t].size()) && (exp_q[t][count].offset == int'(request.length))) begin
          seen_overlong++;
        end
        seen_kept += count;
      end

      saved = script_q[t];
      for (int i = 0; i < FtqDepth; i++) begin
        kept_allowed[i] = extend_allowed[t][i];
        kept_seen[i] = extend_seen[t][i];
      end
      clear_thread(t);
      script_q[t] = saved;
      foreach (kept[i]) begin
        extend_allowed[t][kept[i].index] = kept_allowed[kept[i].index];
        extend_seen[t][kept[i].index] = kept_seen[kept[i].index];
      end
      running[t] = !request.stop;
      if (request.stop) begin
        return;
      end
      entry = restart_entry(t, request.flush ? 0 : (int'(request.index) + 1) % FtqDepth,
                            request.target);
      restart_plan[t] = entry;
      last_plan[t] = entry;
      have_last[t] = 1'b1;
      plan_q[t].push_back(entry);
      ftq_publish(t, entry, 1'b0);
      reveal_pending[t] = 1'b1;
      reveal_at[t] = cycle + delay;

      // Offer the first window and the speculative one after it
      first.thread = t;
      first.index = entry.index;
      first.window = entry.start[VaW-1:5];
      first.spec = 1'b0;
      first.restart = 1'b1;
      second = first;
      second.window = first.window + 1'b1;
      second.spec = 1'b1;
      fetch_q[t].push_back(first);
      fetch_q[t].push_back(second);

      // Plan ahead so the restart entry can be walked start_passed its length shows
      while (live_entries(t) < Lookahead && gen_on) begin
        plan_next(t);
      end
      if (!gen_on) begin
        plan_next(t);
      end
      for (int i = kept.size() - 1; i >= 0; i--) begin
        exp_q[t].push_front(kept[i]);
      end
    endfunction

    // Show the restart entry's length, as its prediction reaches the FTQ
    function void reveal(int t);
      plan_t entry;
      int windows;
      bit spec_waiting;
      entry = restart_plan[t];
      reveal_pending[t] = 1'b0;
      reveal_cycle[t] = cycle;

      // Drive the length as P3 writes it, and show it in the FTQ from the next cycle
      // P3 writes one entry a cycle, so a second length in the same cycle reaches the aligner
      // only through its FTQ read.
      if (!result_next.valid) begin
        result_next.valid = 1'b1;
        result_next.restart = 1'b1;
        result_next.thread = TidW'(t);
        result_next.index = FtqIdxW'(entry.index);
        result_next.start = entry.start;
        result_next.length = LenW'(entry.length);
        result_next.target = entry.target;
        result_next.end_type = entry.end_type;
        publish_late[t] = 1'b1;
        publish_entry[t] = entry;
        direct_lengths++;
      end else begin
        ftq_publish(t, entry, 1'b1);
        read_lengths++;
      end
      windows = int'(last_window(entry) - entry.start[VaW-1:5]) + 1;

      // The speculative window is no longer offered, and a dropped one comes back when it
      // lies inside the entry
      spec_waiting = held_spec[t].size() != 0;
      for (int i = fetch_q[t].size() - 1; i >= 0; i--) begin
        if (fetch_q[t][i].spec && !late_spec) begin
          spec_waiting = 1'b1;
          fetch_q[t].delete(i);
        end
      end
      held_spec[t].delete();
      if (spec_waiting && windows >= 2) begin
        fetch_t second;
        int at;
        second.thread = t;
        second.index = entry.index;
        second.window = entry.start[VaW-1:5] + 1'b1;
        second.spec = 1'b0;
        second.restart = 1'b1;
        at = 0;
        if ((fetch_q[t].size() != 0) && (fetch_q[t][0].window == entry.start[VaW-1:5])
            && (fetch_q[t][0].index == entry.index)) begin
          at = 1;
        end
        fetch_q[t].insert(at, second);
      end
      if (windows > 2) begin
        queue_windows(t, entry, 2);
      end
      for (int i = 0; i < unpublished[t].size(); i++) begin
        ftq_publish(t, unpublished[t][i], 1'b1);
        queue_windows(t, unpublished[t][i], 0);
      end
      unpublished[t].delete();
    endfunction

    // ---------------------------------------------------------------------------
    // Fetch pipeline: F1 outcome, F0 issue
    // ---------------------------------------------------------------------------
    function void requeue_front(int t, fly_t window);
      fetch_t item;
      item.thread = t;
      item.index = window.index;
      item.window = window.window;
      item.spec = window.spec;
      item.restart = window.restart;
      fetch_q[t].push_front(item);
    endfunction

    function void f1_step(output bit stalled[Threads]);
      for (int t = 0; t < Threads; t++) begin
        stalled[t] = 1'b0;
      end
      for (int p = 0; p < FetchPorts; p++) begin
        fly_t w;
        w = stage1[p];
        stage1[p].deliver = 1'b0;
        if (!w.valid) begin
          continue;
        end
        if ((w.epoch != epoch[w.thread]) || squash_now[w.thread].valid) begin
          // The cache drops windows of an old epoch or a squashed thread; some are let
          // through to check that the aligner drops them too
          stage1[p].live = 1'b0;
          stage1[p].deliver = chance(zombie_percent);
          continue;
        end
        if (!w.live) begin
          continue;
        end
        if (stalled[w.thread]) begin
          continue;
        end
        w.fault = w.spec ? FAULT_NONE : window_fault(w.thread, w.window);
        if (w.spec && ((window_fault(w.thread, w.window) != FAULT_NONE) || chance(drop_percent))) begin
          // Drop the speculative window and everything younger
          stalled[w.thread] = 1'b1;
          begin
            fetch_t item;
            item.thread = w.thread;
            item.index = w.index;
            item.window = w.window;
            item.spec = 1'b1;
            item.restart = w.restart;
            held_spec[w.thread].push_back(item);
          end
          for (int q = FetchPorts - 1; q > p; q--) begin
            if (stage1[q].valid && stage1[q].thread == w.thread && stage1[q].live) begin
              stage1[q].live = 1'b0;
              requeue_front(w.thread, stage1[q]);
            end
          end
          if (!reveal_pending[w.thread]) begin
            reveal_respill(w.thread);
          end
          continue;
        end
        if (w.fault == FAULT_NONE && (rnd() % 1000) < miss_permille) begin
          // A miss rewinds to this window
          stalled[w.thread] = 1'b1;
          for (int q = FetchPorts - 1; q > p; q--) begin
            if (stage1[q].valid && stage1[q].thread == w.thread && stage1[q].live) begin
              stage1[q].live = 1'b0;
              requeue_front(w.thread, stage1[q]);
            end
          end
          requeue_front(w.thread, w);
          continue;
        end
        stage1[p].fault = w.fault;
        stage1[p].deliver = 1'b1;
        if (w.fault != FAULT_NONE) begin
          stalled[w.thread] = 1'b1;
          fault_stop[w.thread] = 1'b1;
          for (int q = p + 1; q < FetchPorts; q++) begin
            if (stage1[q].valid && stage1[q].thread == w.thread) begin
              stage1[q].live = 1'b0;
            end
          end
          fetch_q[w.thread].delete();
        end
      end
    endfunction

    // A speculative window dropped after the length showed comes back if the entry needs it
    function void reveal_respill(int t);
      plan_t entry;
      entry = restart_plan[t];
      for (int i = 0; i < held_spec[t].size(); i++) begin
        if ((held_spec[t][i].index == entry.index)
            && (held_spec[t][i].window <= last_window(entry))) begin
          fetch_t item;
          item = held_spec[t][i];
          item.spec = 1'b0;
          fetch_q[t].push_front(item);
        end
      end
      held_spec[t].delete();
    endfunction

    function int alive_in_flight(int t);
      int count;
      count = 0;
      for (int p = 0; p < FetchPorts; p++) begin
        if (stage1[p].valid && stage1[p].live && stage1[p].thread == t) count++;
        if (stage2[p].valid && stage2[p].deliver && stage2[p].live && stage2[p].thread == t) count++;
      end
      return count;
    endfunction

    function void f0_step(bit stalled[Threads], logic [Threads-1:0][AlignFreeW-1:0] free_in,
                         output fly_t issued[FetchPorts]);
      int used;
      int order[Threads];
      int start;
      for (int p = 0; p < FetchPorts; p++) begin
        issued[p] = blank_fly();
      end
      used = 0;
      start = rnd_range(0, Threads - 1);
      for (int i = 0; i < Threads; i++) begin
        order[i] = (start + i) % Threads;
      end
      for (int i = 0; i < Threads && used < FetchPorts; i++) begin
        int t;
        int budget;
        t = order[i];
        if (!running[t] || fault_stop[t] || !chance(issue_percent) || fetch_q[t].size() == 0) begin
          continue;
        end
        // Keep a speculative window back, as if it were still in flight when the length showed
        if (late_spec && reveal_pending[t] && fetch_q[t][0].spec) begin
          continue;
        end
        if (stalled[t]) begin
          // A window chosen as its thread stalls leaves with the old epoch and dies in F1
          if (chance(30)) begin
            fetch_t item;
            item = fetch_q[t][0];
            issued[used].valid = 1'b1;
            issued[used].live = 1'b0;
            issued[used].thread = t;
            issued[used].index = item.index;
            issued[used].window = item.window;
            issued[used].spec = item.spec;
            issued[used].restart = item.restart;
            issued[used].epoch = epoch[t];
            used++;
          end
          continue;
        end
        // A squashed thread has an empty buffer from the next cycle on
        budget = squash_now[t].valid ? Windows : int'(free_in[t]) - alive_in_flight(t);
        while (used < FetchPorts && budget > 0 && fetch_q[t].size() != 0
               && !(late_spec && reveal_pending[t] && fetch_q[t][0].spec)) begin
          fetch_t item;
          item = fetch_q[t].pop_front();
          issued[used].valid = 1'b1;
          issued[used].live = 1'b1;
          issued[used].thread = t;
          issued[used].index = item.index;
          issued[used].window = item.window;
          issued[used].spec = item.spec;
          issued[used].restart = item.restart;
          issued[used].epoch = epoch[t] + EpochW'(squash_now[t].valid);
          used++;
          budget--;
          if (!chance(60)) break;
        end
      end
    endfunction

    function void make_resp(output fetch_resp_t [FetchPorts-1:0] result);
      for (int p = 0; p < FetchPorts; p++) begin
        fly_t w;
        w = stage2[p];
        result[p] = '0;
        if (w.valid && w.deliver) begin
          result[p].req.valid = 1'b1;
          result[p].req.thread = TidW'(w.thread);
          result[p].req.index = FtqIdxW'(w.index);
          result[p].req.epoch = w.epoch;
          result[p].req.window = w.window;
          result[p].req.restart = w.restart;
          result[p].req.speculative = w.spec;
          result[p].fault = w.fault;
          if (!w.live) begin
            result[p].data = {8{32'hdead_beef}};
            seen_zombie++;
          end else if (w.fault != FAULT_NONE) begin
            result[p].data = {8{32'hffff_ffff}};
          end else begin
            result[p].data = window_data(w.thread, w.window);
          end
          if (w.live && running[w.thread] && !squash_now[w.thread].valid) begin
            held_index[w.thread].push_back(w.index);
            held_window[w.thread].push_back(w.window);
            held_spec_win[w.thread].push_back(w.spec);
            if (w.fault != FAULT_NONE) release_skip[w.thread] = 1'b1;
          end
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Consumer and group checks
    // ---------------------------------------------------------------------------
    function string describe(align_inst_t inst);
      return $sformatf(
          "pc %h raw %h instr %h idx %0d off %0d fault %0d/%0d known %0d last %0d end %0d tgt %h",
          inst.pc, inst.raw, inst.decoded.instr, inst.index, inst.offset, inst.fault,
          inst.fault_upper, inst.length_known, inst.entry_last, inst.pred_end_type,
          inst.pred_target);
    endfunction

    function string describe_exp(exp_t x);
      return $sformatf("pc %h raw %h idx %0d off %0d fault %0d/%0d last %0d end %0d tgt %h",
                       x.pc, x.raw, x.index, x.offset, x.fault, x.fault_upper, x.entry_last,
                       x.pred_end_type, x.pred_target);
    endfunction

    // The cut rebuilds the compressed bit and the 32-bit form from the parcels
    function bit same_decode(align_inst_t inst, exp_t x);
      if (x.fault != FAULT_NONE) begin
        return 1'b1;
      end
      if (x.size == 1) begin
        return inst.decoded.compressed;
      end
      return !inst.decoded.compressed && (inst.decoded.instr == x.raw);
    endfunction

    function bit same_identity(align_inst_t inst, exp_t x);
      return (inst.pc == x.pc) && (inst.raw == x.raw) && (int'(inst.index) == x.index)
          && (int'(inst.offset) == x.offset) && (inst.fault == x.fault)
          && (inst.fault_upper == x.fault_upper) && same_decode(inst, x);
    endfunction

    function bit same_end(align_inst_t inst, exp_t x);
      return (inst.entry_last == x.entry_last) && (inst.pred_end_type == x.pred_end_type)
          && (inst.pred_target == x.pred_target) && (inst.self_redirect == x.self_redirect);
    endfunction

    // Check that F3 closed the entry in front of an instruction that would end past parcel 128
    function void close_before(int t, exp_t x);
      bit found;
      found = 1'b0;
      foreach (redirect_log[i]) begin
        found |= (int'(redirect_log[i].thread) == t) && (int'(redirect_log[i].index) == x.index)
            && (int'(redirect_log[i].length) == x.offset) && (redirect_log[i].end_type == END_FALL)
            && (redirect_log[i].target == x.pc);
      end
      check(!follow_f3 || found, $sformatf("thread %0d entry %0d not closed in front of %h at parcel %0d",
                                           t, x.index, x.pc, x.offset + 1));
      seen_overlong++;
      if (!follow_f3) begin
        squash_t request;
        request = '0;
        request.valid = 1'b1;
        request.backend = 1'b1;
        request.index = FtqIdxW'(x.index);
        request.length = LenW'(x.offset);
        request.target = x.pc;
        squash_next[t] = request;
      end
    endfunction

    // Count the queued instructions that a predecode squash keeps, up to its redirect
    // The walk may lag the aligner by an entry, also while a drain plans nothing new, so it is
    // first taken past the redirect.
    function int kept_count(int t, squash_t request, bit walk_on);
      bit reached;
      bit beyond;
      beyond = !walk_on;
      for (int guard = 0; guard < FtqDepth && !beyond; guard++) begin
        foreach (exp_q[t][i]) begin
          if ((exp_q[t][i].index == int'(request.index))
              ? (exp_q[t][i].offset + exp_q[t][i].size > int'(request.length))
              : ((exp_q[t][i].index - int'(request.index) + FtqDepth) % FtqDepth < FtqDepth / 2)) begin
            beyond = 1'b1;
          end
        end
        if (!beyond) begin
          if (walk_stop[t] || !have_last[t] || (live_entries(t) >= FtqDepth - 2)) break;
          plan_next(t);
        end
      end
      reached = 1'b0;
      for (int i = 0; i < exp_q[t].size(); i++) begin
        exp_t x;
        x = exp_q[t][i];
        if (x.index == int'(request.index)) begin
          reached = 1'b1;
          if (x.offset + x.size > int'(request.length)) return i;
        end else if (reached || ((x.index - int'(request.index) + FtqDepth) % FtqDepth < FtqDepth / 2)) begin
          return i;
        end
      end
      return exp_q[t].size();
    endfunction

    // Allow an extension of an entry behind a 128-parcel entry's stale end
    // The aligner cuts on until predecode closes that entry, and its squash drops the
    // extended entry again.
    function bit beyond_overlong(int t, int index);
      int distance;
      distance = (index - overlong_index[t] + FtqDepth) % FtqDepth;
      return overlong_stop[t] && (distance > 0) && (distance < FtqDepth / 2);
    endfunction

    // Find an F3 redirect through an instruction
    function bit raised_at(int t, exp_t x);
      foreach (redirect_log[i]) begin
        if ((int'(redirect_log[i].thread) == t) && (int'(redirect_log[i].index) == x.index)
            && (int'(redirect_log[i].length) == x.offset + x.size)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Check the group against the expected stream and choose how much to take
    function int consume(int t, align_group_t g, logic [HeldW-1:0] held_t,
                        logic [TakeW-1:0] seen_take, pd_redirect_t seen_redirect);
      int lanes;
      int can_take;
      int choice;
      int overlong_at;
      bit stop_here;
      resteer_known[t] = 1'b0;
      if (!g.valid || (squash_now[t].valid && squash_now[t].backend)) begin
        return 0;
      end
      check(int'(g.thread) == t, $sformatf("thread %0d group carries thread %0d", t, g.thread));
      lanes = 0;
      for (int k = 0; k < Lanes; k++) begin
        if (g.inst[k].valid) lanes = k + 1;
      end
      for (int k = 0; k < lanes; k++) begin
        check(g.inst[k].valid, $sformatf("thread %0d lane %0d hole in group", t, k));
      end
      if (squash_now[t].valid) begin
        // Predecode squash cycle: only the instructions up to the redirect are shown
        int kept;
        kept = kept_count(t, squash_now[t], 1'b0);
        check((lanes == ((kept > Lanes) ? Lanes : kept)) || (kept == exp_q[t].size()),
              $sformatf("thread %0d shows %0d lanes in its predecode squash cycle, keeps %0d", t,
                        lanes, kept));
      end else if (lanes < ((int'(held_t) > Lanes) ? Lanes : int'(held_t))) begin
        // Re-cut cycle: only lanes ending two parcels or more before the restart end are shown
        for (int k = 0; k < lanes && k < exp_q[t].size(); k++) begin
          check(!g.inst[k].length_known && (int'(g.inst[k].index) == restart_plan[t].index)
                && (exp_q[t][k].offset + exp_q[t][k].size + 2 <= restart_plan[t].length),
                $sformatf("thread %0d shows %0d of %0d lanes, lane %0d at %h not clear of the end",
                          t, lanes, held_t, k, g.inst[k].pc));
        end
        if (lanes < exp_q[t].size()) begin
          check(exp_q[t][lanes].offset + exp_q[t][lanes].size + 2 > restart_plan[t].length,
                $sformatf("thread %0d shows %0d of %0d lanes, hiding %h clear of the end", t, lanes,
                          held_t, exp_q[t][lanes].pc));
        end
        seen_recut_offers++;
      end

      // Compare up to the first stale end or fault
      can_take = 0;
      stop_here = 1'b0;
      overlong_at = -1;
      for (int k = 0; k < lanes; k++) begin
        align_inst_t inst;
        exp_t x;
        inst = g.inst[k];
        if (k >= exp_q[t].size()) begin
          // Not planned far enough yet, or a restart entry cut past its unknown end
          if (!inst.length_known && exp_q[t].size() != 0) begin
            check(int'(inst.index) == restart_plan[t].index,
                  $sformatf("thread %0d lane %0d unknown length outside the restart entry", t, k));
          end
          break;
        end
        x = exp_q[t][k];
        if (!inst.length_known) begin
          if (!(x.restart && x.index == restart_plan[t].index)) begin
            check(int'(inst.index) == restart_plan[t].index,
                  $sformatf("thread %0d lane %0d unknown length outside the restart entry", t, k));
            break;
          end
          check(same_identity(inst, x) && !inst.entry_last,
                $sformatf("thread %0d lane %0d (length unknown): got %s want %s", t, k,
                          describe(inst), describe_exp(x)));
          // Take a fall-through end on an instruction boundary now and then, so the length ends the
          // entry exactly where the taken instructions end and none of them may be closed again
          if (!stop_here && x.entry_last && !x.stale && !x.extend && !x.self_redirect
              && x.fault == FAULT_NONE && x.pred_end_type == END_FALL && chance(early_end_percent)) begin
            can_take = k + 1;
          end
          if (x.entry_last || x.stale || stop_here) begin
            stop_here = 1'b1;
          end else begin
            can_take = k + 1;
          end
          if (x.fault != FAULT_NONE) begin
            check(k + 1 >= lanes, $sformatf("thread %0d lane after a fault", t));
            break;
          end
          continue;
        end
        check(same_identity(inst, x) && same_end(inst, x),
              $sformatf("thread %0d lane %0d: got %s want %s", t, k, describe(inst),
                        describe_exp(x)));
        if (x.fault == FAULT_NONE && x.offset + x.size > MaxStreamParcels) begin
          // Predecode closes the entry in front of an instruction past parcel 128
          check(int'(seen_take) <= k, $sformatf("thread %0d predecode took %h at parcel %0d", t,
                                                x.pc, x.offset + 1));
          if (!stop_here && int'(seen_take) == k) begin
            check(seen_redirect.valid && int'(seen_redirect.index) == x.index
                  && int'(seen_redirect.length) == x.offset,
                  $sformatf("thread %0d predecode passed %h at parcel %0d without closing the entry",
                            t, x.pc, x.offset + 1));
          end
          if (!stop_here) overlong_at = k;
          break;
        end
        if (!stop_here) can_take = k + 1;
        // A squash at the extended instruction itself drops the extension, and closes the entry
        if (x.extend) begin
          check(extend_seen[t][x.index] || (follow_f3 && raised_at(t, x)),
                $sformatf("thread %0d entry %0d shown without its extension", t, x.index));

        end
        if (x.fault != FAULT_NONE) begin
          check(k + 1 >= lanes, $sformatf("thread %0d lane after a fault", t));
          break;
        end
        if (x.stale) begin
          // Predecode redirects at a stale end it reaches
          if (int'(seen_take) == k + 1) begin
            check(seen_redirect.valid && int'(seen_redirect.index) == x.index,
                  $sformatf("thread %0d predecode took the stale end at %h without a redirect", t,
                            x.pc));
            predecode_stale++;
          end
          break;
        end
        if (x.self_redirect) begin
          // Predecode redirects with the predicted end, which clears the fault stop
          if (int'(seen_take) == k + 1) begin
            check(seen_redirect.valid && int'(seen_redirect.index) == x.index,
                  $sformatf("thread %0d predecode took the end at %h without a redirect", t, x.pc));
            resteer_target[t] = seen_redirect.target;
            resteer_known[t] = 1'b1;
          end else if (!stop_here && (int'(seen_take) <= k)) begin
            // Leave it for a later group
            // Predecode stopped this group at an older end that the script did not make a jump,
            // so the redirect target of this end shows only once it leads a group.
            can_take = k;
          end
          break;
        end
      end

      // Choose how many to take
      if (overlong_at == 0) begin
        close_before(t, exp_q[t][0]);
        return 0;
      end
      if (can_take == 0) begin
        return 0;
      end
      if (chance(take_percent)) begin
        choice = chance(60) ? can_take : rnd_range(1, can_take);
      end else begin
        choice = 0;
      end
      if (choice == 0) begin
        return 0;
      end

      // Take no more than predecode accepts, as F4 does
      if ((follow_predecode || follow_f3 || squash_now[t].valid) && (choice > int'(seen_take))) begin
        choice = int'(seen_take);
        if (choice == 0) return 0;
      end

      // A predecode redirect on a taken instruction now and then
      if (((rnd() % 1000) < redirect_permille) && exp_q[t][choice-1].fault == FAULT_NONE
          && g.inst[choice-1].length_known) begin
        squash_t request;
        request = '0;
        request.valid = 1'b1;
        request.backend = 1'b1;
        request.index = FtqIdxW'(exp_q[t][choice-1].index);
        request.target = random_target(t);
        squash_next[t] = request;
      end

      if (choice == overlong_at) begin
        close_before(t, exp_q[t][choice]);
      end

      for (int k = 0; k < choice; k++) begin
        exp_t x;
        x = exp_q[t].pop_front();
        consumed_total[t]++;
        consumed_pc.push_back({8'(x.index), x.pc});
        last_taken_index[t] = x.index;
        taken_since_squash[t] = 1'b1;
        if (!g.inst[k].length_known) begin
          consumed_known0[t]++;
          seen_unknown_take++;
          if (x.entry_last && !x.stale) seen_early_end++;
        end
        if (x.size == 2 && x.fault == FAULT_NONE) begin
          if (x.pc[4:1] == 4'hf) seen_straddle_window++;
          if (x.pc[5:1] == 5'h1f) seen_straddle_line++;
          if (x.pc[11:1] == 11'h7ff) seen_straddle_page++;
        end
        if (x.fault != FAULT_NONE) begin
          if (x.fault_upper) seen_fault_upper++;
          else seen_fault_lower++;
          trap_at[t] = cycle + rnd_range(1, 8);
          trap_index[t] = x.index;
        end
        if (x.extend) begin
          seen_extend++;
          extend_allowed[t][x.index] = 1'b0;
          extend_seen[t][x.index] = 1'b0;
        end
        // F3 raised the redirect of a stale or fault-clearing end when it was cut
        if (x.stale) begin
          if (x.kind == KindStaleFall) seen_stale_fall++;
          if (x.kind == KindStaleInside) seen_stale_taken_inside++;
          if (x.kind == KindCutShort) seen_stale_cut_short++;
          if (x.kind == KindOverdue) seen_overdue++;
          // Without following, an older redirect of the same cut may have been raised instead
          check(!follow_f3 || raised_at(t, x),
                $sformatf("thread %0d stale end at %h taken without a raise", t, x.pc));
          if (!follow_f3) begin
            squash_t request;
            request = '0;
            request.valid = 1'b1;
            request.backend = 1'b1;
            request.index = FtqIdxW'(x.index);
            request.target = x.pc + addr_t'(2 * x.size);
            squash_next[t] = request;
          end
        end
        if (x.self_redirect) begin
          seen_self_redirect++;
          check(!follow_f3 || raised_at(t, x),
                $sformatf("thread %0d fault-clearing end at %h taken without a raise", t, x.pc));
          if (!follow_f3) begin
            squash_t request;
            request = '0;
            request.valid = 1'b1;
            request.backend = 1'b1;
            request.index = FtqIdxW'(x.index);
            request.target = resteer_known[t] ? resteer_target[t] : x.pc + addr_t'(2 * x.size);
            squash_next[t] = request;
          end
        end
      end

      // Follow a predecode redirect on the last lane taken
      if (!follow_f3 && follow_predecode && seen_redirect.valid && (choice == int'(seen_take))
          && !squash_next[t].valid) begin
        squash_t request;
        request = '0;
        request.valid = 1'b1;
        request.backend = 1'b1;
        request.index = seen_redirect.index;
        request.target = seen_redirect.target;
        squash_next[t] = request;
      end
      return choice;
    endfunction

    // ---------------------------------------------------------------------------
    // Window release
    // ---------------------------------------------------------------------------
    // Check after each edge that the aligner holds exactly the windows from the one that holds
    // the next instruction to cut onwards. A window that none of the cut instructions came from
    // (a speculative one beyond its entry's end, one of an entry skipped by a stale end, or the
    // window below a start moved up a parcel) may linger at the head until the next cut, and the
    // windows behind it with it. An entry with unknown length keeps its windows, and a fault
    // stops the check until the next squash.
    function void check_release(int t, logic [AlignFreeW-1:0] free_t, logic [HeldW-1:0] held_t);
      int count;
      int done;
      int first_idle;
      int last_index;
      int lower;
      int upper;
      count = Windows - int'(free_t);
      if (running[t] && !squash_now[t].valid && !squash_next[t].valid && !release_skip[t]
          && !reveal_pending[t]
          && (cycle > reveal_cycle[t] + 4) && (exp_q[t].size() > int'(held_t))) begin
        exp_t x;
        x = exp_q[t][held_t];
        last_index = (held_t != '0) ? exp_q[t][held_t - 1].index : x.index;
        done = held_index[t].size();
        for (int i = 0; i < held_index[t].size(); i++) begin
          if ((held_index[t][i] == x.index) && (held_window[t][i] >= x.pc[VaW-1:5])) begin
            done = i;
            break;
          end
        end
        first_idle = -1;
        for (int i = 0; i < done; i++) begin
          if (held_spec_win[t][i] || ((held_index[t][i] != x.index) && (held_index[t][i] != last_index))
              || ((held_index[t][i] == x.index) && (x.offset == 0))) begin
            first_idle = i;
            break;
          end
        end
        lower = held_index[t].size() - done;
        upper = lower + ((first_idle >= 0) ? done - first_idle : 0);
        release_checks++;
        if (!((count >= lower) && (count <= upper)) && (reports < MaxReports)) begin
          for (int i = 0; i < held_index[t].size(); i++)
            $display("  held %0d: idx %0d win %h spec %0d", i, held_index[t][i], held_window[t][i], held_spec_win[t][i]);
          for (int i = 0; i <= int'(held_t) && i < exp_q[t].size(); i++)
            $display("  exp %0d: %s kind %0d", i, describe_exp(exp_q[t][i]), exp_q[t][i].kind);
        end
        check((count >= lower) && (count <= upper),
              $sformatf("thread %0d holds %0d windows, want %0d to %0d (next pc %h, %0d queued)",
                        t, count, lower, upper, x.pc, held_t));
      end

      // Follow the aligner from the head
      while (held_index[t].size() > count) begin
        void'(held_index[t].pop_front());
        void'(held_window[t].pop_front());
        void'(held_spec_win[t].pop_front());
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Random redirects, stops and directed-case helpers
    // ---------------------------------------------------------------------------
    function void random_squashes();
      for (int t = 0; t < Threads; t++) begin
        if (backend_at[t] == cycle) begin
          squash_t request;
          request = '0;
          request.valid = 1'b1;
          request.backend = 1'b1;
          request.index = FtqIdxW'(backend_index[t]);
          request.target = backend_target[t];
          squash_next[t] = request;
          backend_at[t] = -1;
        end
        if (squash_next[t].valid) continue;
        if (!running[t]) begin
          if (chance(10) && gen_on && auto_start) begin
            squash_t request;
            request = '0;
            request.valid = 1'b1;
            request.backend = 1'b1;
            request.flush = 1'b1;
            request.target = random_target(t);
            squash_next[t] = request;
          end
          continue;
        end
        if (trap_at[t] >= 0 && cycle >= trap_at[t]) begin
          squash_t request;
          request = '0;
          request.valid = 1'b1;
          request.backend = 1'b1;
          request.index = FtqIdxW'(trap_index[t]);
          request.target = random_target(t);
          squash_next[t] = request;
          continue;
        end
        if (taken_since_squash[t] && (rnd() % 1000) < backend_permille) begin
          squash_t request;
          request = '0;
          request.valid = 1'b1;
          request.backend = 1'b1;
          request.index = FtqIdxW'(last_taken_index[t]);
          request.target = random_target(t);
          squash_next[t] = request;
          continue;
        end
        if ((rnd() % 1000) < stop_permille) begin
          squash_t request;
          request = '0;
          request.valid = 1'b1;
          request.backend = 1'b1;
          request.flush = 1'b1;
          request.stop = 1'b1;
          squash_next[t] = request;
        end
      end
    endfunction

    function void start_thread(int t, addr_t target);
      squash_next[t] = '0;
      squash_next[t].valid = 1'b1;
      squash_next[t].backend = 1'b1;
      squash_next[t].flush = 1'b1;
      squash_next[t].target = target;
    endfunction

    function void quiet_settings();
      issue_percent = 100;
      miss_permille = 0;
      drop_percent = 0;
      zombie_percent = 0;
      late_spec = 1'b0;
      follow_predecode = 1'b0;
      follow_f3 = 1'b0;
      p3_in_squash = 1'b0;
      take_percent = 100;
      redirect_permille = 0;
      backend_permille = 0;
      stop_permille = 0;
      fault_permille = 0;
      restart_delay_min = 1;
      restart_delay_max = 2;
      early_end_percent = 0;
      auto_start = 1'b0;
    endfunction

    function bit consumed(addr_t pc);
      foreach (consumed_pc[i]) begin
        if (consumed_pc[i][VaW-1:0] == pc) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit consumed_in(addr_t pc, int index);
      foreach (consumed_pc[i]) begin
        if (consumed_pc[i] == {8'(index), pc}) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void script(int t, int length, end_type_e end_type, addr_t target);
      script_t step;
      step.length = length;
      step.end_type = end_type;
      step.target = target;
      step.taken = 0;
      script_q[t].push_back(step);
    endfunction

    function void script_taken(int t, int length, end_type_e end_type, addr_t target, int taken);
      script_t step;
      step.length = length;
      step.end_type = end_type;
      step.target = target;
      step.taken = taken;
      script_q[t].push_back(step);
    endfunction

    // Hold the length of a restart entry until every instruction taken ahead of its end is taken
    function bit taken_ahead(int t);
      if (restart_plan[t].taken == 0) return 1'b1;
      if ((exp_q[t].size() != 0) && (exp_q[t][0].kind == KindOverdue)) return 1'b1;
      if ((idle_cycles[t] >= 8) && (exp_q[t].size() != 0)
          && (exp_q[t][0].index == restart_plan[t].index)) begin
        close_overdue_here(t);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Close the restart entry at the oldest instruction not yet taken
    // The aligner keeps back an instruction whose successor it does not hold while the length is
    // unknown, so an end among the taken ones closes there.
    function void close_overdue_here(int t);
      exp_t x;
      plan_t entry;
      entry = restart_plan[t];
      x = exp_q[t][0];
      check((entry.length < x.offset) || ((entry.length == x.offset) && (entry.end_type != END_FALL)),
            $sformatf("thread %0d restart end at %0d parcels is not among the %0d taken", t,
                      entry.length, x.offset));
      x.entry_last = 1'b1;
      x.stale = 1'b1;
      x.kind = KindOverdue;
      x.pred_end_type = END_FALL;
      x.pred_target = entry.start + addr_t'(2 * entry.length);
      exp_q[t][0] = x;
      while ((exp_q[t].size() > 1) && (exp_q[t][1].index == x.index)) begin
        exp_q[t].delete(1);
      end
    endfunction

    // Write a 32-bit beq x0, x0, 0
    function void put_branch(int t, addr_t pc);
      put(t, pc, 16'h0063);
      put(t, pc + 2, 16'h0000);
    endfunction

    function void put(int t, addr_t pc, logic [15:0] value);
      overlay[key_of(t, pc)] = value;
    endfunction

    // Write a run of instructions: 1 for 16 bits, 2 for 32 bits
    function void put_sizes(int t, addr_t pc, int sizes[]);
      foreach (sizes[i]) begin
        if (sizes[i] == 2) begin
          put(t, pc, 16'h0013 | 16'(i << 7) | 16'h0003);
          put(t, pc + 2, 16'(16'h1000 + i));
          pc += 4;
        end else begin
          put(t, pc, 16'h4001 | 16'(i << 2));
          pc += 2;
        end
      end
    endfunction


  endclass

  align_model env;

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  task automatic step();
    bit stalled[Threads];
    fly_t issued[FetchPorts];
    int delays[Threads];
    ftq_extend_t [FetchPorts-1:0] extend_seen_now;

    // Drive this cycle's inputs
    for (int t = 0; t < Threads; t++) begin
      squash[t] = env.squash_next[t];
      env.squash_now[t] = squash[t];
      env.squash_next[t] = '0;
      epoch_in[t] = env.epoch[t];
      take[t] = '0;
      delays[t] = env.rnd_range(env.restart_delay_min, env.restart_delay_max);
      if (squash[t].valid) begin
        env.squash_fetch(t, squash[t]);
      end
    end
    result = env.result_next;
    env.result_next = '0;
    if (result.valid && squash[result.thread].valid) begin
      // P3 drops a squashed thread's write, but a directed case drives it to the aligner anyway
      if (env.p3_in_squash) begin
        env.seen_p3_in_squash++;
      end else begin
        result.valid = 1'b0;
      end
    end

    // Note a P3 length that meets an empty queue, and one that meets more than a cut's worth
    for (int t = 0; t < Threads; t++) begin
      bit p3_here;
      p3_here = result.valid && (int'(result.thread) == t) && !squash[t].valid;
      env.p3_empty[t] = p3_here && (held[t] == '0);
      if (p3_here && (int'(held[t]) > Lanes)) env.seen_recut_full++;
    end
    env.make_resp(resp);
    #1;
    env.ftq_read(rd_req, rd_resp);
    #1;

    // Check extensions
    extend_seen_now = extend;
    for (int p = 0; p < FetchPorts; p++) begin
      if (extend[p].valid) begin
        int t;
        int i;
        t = int'(extend[p].thread);
        i = int'(extend[p].index);
        env.extend_events++;
        env.check((env.extend_allowed[t][i] && !env.extend_seen[t][i]) || env.beyond_overlong(t, i),
              $sformatf("thread %0d unexpected extension of entry %0d", t, i));
        env.check(env.ftq_valid[t][(i + 1) % FtqDepth] && env.ftq_length[t][(i + 1) % FtqDepth] > 1,
              $sformatf("thread %0d extension of entry %0d without a long next entry (%0d %0d %0d)",
                        t, i, env.ftq_valid[t][(i + 1) % FtqDepth], env.ftq_known[t][(i + 1) % FtqDepth],
                        env.ftq_length[t][(i + 1) % FtqDepth]));
        env.extend_seen[t][i] = 1'b1;
      end
    end

    // Consume and check
    for (int t = 0; t < Threads; t++) begin
      int n;
      n = env.consume(t, group[t], held[t], watch_take[t], watch_redirect[t]);
      take[t] = TakeW'(n);
      for (int k = 0; k < n && k < int'(watch_take[t]); k++) begin
        if (!env.taken_pred.exists(env.key_of(t, watch_slot[t][k].pc))) begin
          env.taken_pred[env.key_of(t, watch_slot[t][k].pc)] = watch_slot[t][k].pred_taken;
        end

        // A redirecting instruction ends its entry with the new end, so its flag follows that end
        if (group[t].inst[k].end_check.redirect) begin
          env.check(watch_slot[t][k].pred_taken == (group[t].inst[k].end_check.end_type != END_FALL),
                    $sformatf("thread %0d redirecting instruction at %h delivered with pred_taken %0b, end type %s",
                              t, watch_slot[t][k].pc, watch_slot[t][k].pred_taken,
                              group[t].inst[k].end_check.end_type.name()));
          env.seen_redirect_flags++;
        end
        if ((k + 1 < Lanes) && group[t].inst[k+1].valid && group[t].inst[k+1].end_check.overlong) begin
          env.check(!watch_slot[t][k].pred_taken,
                    $sformatf("thread %0d instruction at %h in front of an overlong one predicted taken", t,
                              watch_slot[t][k].pc));
        end
      end
      if (env.running[t] && n == 0 && !squash[t].valid && env.exp_q[t].size() != 0) begin
        env.idle_cycles[t]++;
      end else begin
        env.idle_cycles[t] = 0;
      end
      if (env.idle_cycles[t] == StallLimit) begin
        env.fail($sformatf("thread %0d made no progress for %0d cycles (next pc %h)", t, StallLimit,
                       env.exp_q[t][0].pc));
      end
      env.check(int'(free[t]) <= Windows, $sformatf("thread %0d free count %0d", t, free[t]));
      env.check(free_hot[t] == AlignFreeHotW'(1) << free[t],
                $sformatf("thread %0d one-hot free count %b, count %0d", t, free_hot[t], free[t]));
    end

    // Follow the F3 redirects as thread control does, unless a back-end squash goes first
    begin
      int raised;
      raised = 0;
      for (int t = 0; t < Threads; t++) begin
        env.check(raise_port[t].valid == raise_last[t].valid && (!raise_last[t].valid
                  || raise_port[t] == raise_last[t]),
                  $sformatf("thread %0d predecode redirect port %p, raised last cycle %p", t,
                            raise_port[t], raise_last[t]));
        if (!raise[t].valid) continue;
        raised++;
        env.check(!squash[t].valid && env.running[t],
                  $sformatf("thread %0d raises a predecode redirect in its squash cycle", t));
        env.check(int'(raise[t].thread) == t, $sformatf("thread %0d raise names thread %0d", t,
                                                        raise[t].thread));
        env.redirect_log.push_back(raise[t]);
        if (env.raise_cycle[t] < 0) env.raise_cycle[t] = env.cycle;
        if (env.p3_empty[t]) env.seen_p3_raise++;
        if (!env.follow_f3) continue;
        if (env.squash_next[t].valid) begin
          env.seen_raise_dropped++;
        end else begin
          squash_t request;
          request = '0;
          request.valid = 1'b1;
          request.index = raise[t].index;
          request.length = raise[t].length;
          request.end_type = raise[t].end_type;
          request.target = raise[t].target;
          env.squash_next[t] = request;
        end
        for (int u = 0; u < Threads; u++) begin
          if ((u != t) && squash[u].valid && squash[u].backend) env.seen_raise_beside_squash++;
        end
      end
      if (raised >= 2) env.seen_raise_pairs++;
    end
    #1;

    // F1 outcome and F0 choice
    env.f1_step(stalled);
    env.f0_step(stalled, free, issued);

    raise_last = raise;
    @(posedge clk);
    #1;
    env.cycle++;

    // Check the window release of this edge
    for (int t = 0; t < Threads; t++) begin
      env.check_release(t, free[t], held[t]);
    end

    // Count a first cut made with the length P3 wrote in that cycle
    for (int t = 0; t < Threads; t++) begin
      if (env.p3_empty[t] && group[t].valid && group[t].inst[0].length_known) begin
        env.seen_first_cut_direct++;
      end
    end

    // Apply extensions as the FTQ does
    for (int p = 0; p < FetchPorts; p++) begin
      if (extend_seen_now[p].valid) begin
        int t;
        int i;
        int n;
        t = int'(extend_seen_now[p].thread);
        i = int'(extend_seen_now[p].index);
        n = (i + 1) % FtqDepth;
        env.ftq_length[t][i]++;
        if (env.ftq_end[t][i] == END_FALL) env.ftq_target[t][i] += 2;
        env.ftq_start[t][n] += 2;
        env.ftq_length[t][n]--;
      end
    end

    // Advance the pipeline
    for (int p = 0; p < FetchPorts; p++) begin
      env.stage2[p] = env.stage1[p];
      env.stage1[p] = issued[p];
    end
    for (int t = 0; t < Threads; t++) begin
      if (squash[t].valid || stalled[t]) begin
        env.epoch[t] = env.epoch[t] + 1'b1;
      end
    end

    // Model the squashes at the edge
    for (int t = 0; t < Threads; t++) begin
      if (squash[t].valid) begin
        int kept;
        kept = squash[t].backend ? 0 : env.kept_count(t, squash[t], 1'b1);
        env.squash_model(t, squash[t], delays[t]);
        env.check(int'(held[t]) == kept, $sformatf("thread %0d holds %0d after its squash, keeps %0d",
                                                   t, held[t], kept));
      end
    end

    // Show last cycle's P3 lengths in the FTQ
    for (int t = 0; t < Threads; t++) begin
      if (env.publish_late[t]) begin
        env.publish_late[t] = 1'b0;
        env.ftq_publish(t, env.publish_entry[t], 1'b1);
      end
    end

    // Reveal restart lengths and plan ahead
    for (int t = 0; t < Threads; t++) begin
      if (env.reveal_pending[t] && env.cycle >= env.reveal_at[t] && env.taken_ahead(t)) begin
        env.reveal(t);
        if (env.held_spec[t].size() != 0) env.reveal_respill(t);
      end
      while (env.running[t] && !env.reveal_pending[t] && env.gen_on && env.have_last[t]
             && env.live_entries(t) < Lookahead) begin
        env.plan_next(t);
      end
    end
    env.random_squashes();
  endtask

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) begin
      step();
    end
  endtask

  // Wait until every thread has drained what it can
  // Redirects are not followed here, because random code behind each restart could raise the next
  // one and the drain would not end.
  task automatic drain(string name);
    bit saved_follow;
    int saved_take;
    int saved_redirect;
    int saved_backend;
    int saved_stop;
    int saved_miss;
    saved_take = env.take_percent;
    saved_redirect = env.redirect_permille;
    saved_backend = env.backend_permille;
    saved_stop = env.stop_permille;
    saved_miss = env.miss_permille;
    saved_follow = env.follow_f3;
    env.follow_f3 = 1'b0;
    env.gen_on = 1'b0;
    env.take_percent = 100;
    env.redirect_permille = 0;
    env.backend_permille = 0;
    env.stop_permille = 0;
    env.miss_permille = 0;
    for (int t = 0; t < Threads; t++) begin
      if (env.running[t] && env.have_last[t] && !env.reveal_pending[t]) env.plan_next(t);
    end
    run(DrainCycles);
    for (int t = 0; t < Threads; t++) begin
      bit blocked;
      blocked = env.squash_next[t].valid || (env.trap_at[t] >= 0);
      env.check(!env.running[t] || blocked || env.exp_q[t].size() == 0,
            $sformatf("%s: thread %0d left %0d expected instructions (next pc %h)", name, t,
                      env.exp_q[t].size(), (env.exp_q[t].size() != 0) ? env.exp_q[t][0].pc : '0));
    end
    env.take_percent = saved_take;
    env.redirect_permille = saved_redirect;
    env.backend_permille = saved_backend;
    env.stop_permille = saved_stop;
    env.miss_permille = saved_miss;
    env.follow_f3 = saved_follow;
  endtask

  // Stop every thread and check that nothing is left behind
  task automatic stop_all(string name);
    for (int t = 0; t < Threads; t++) begin
      env.squash_next[t] = '0;
      env.squash_next[t].valid = 1'b1;
      env.squash_next[t].backend = 1'b1;
      env.squash_next[t].flush = 1'b1;
      env.squash_next[t].stop = 1'b1;
      env.trap_at[t] = -1;
    end
    run(4);
    for (int t = 0; t < Threads; t++) begin
      env.check(int'(free[t]) == Windows && held[t] == '0 && !group[t].valid,
            $sformatf("%s: thread %0d keeps %0d windows and %0d instructions after stop", name, t,
                      Windows - int'(free[t]), held[t]));
    end
  endtask


  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic directed_straddles();
    addr_t base;
    int start_passed;
    $display("case: straddles across window, line and page");
    env.quiet_settings();
    env.gen_on = 1'b1;
    start_passed = env.passed;
    base = 48'h0000_2000_0ffa;
    // 16-bit at ffa, ffc, then 32-bit at ffe straddling the page; window-straddle at 101e,
    // line-straddle at 103e
    env.put_sizes(0, base, '{1, 1, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2});
    env.put_sizes(0, 48'h0000_2000_103a, '{1, 1, 2, 1, 1, 1, 1, 1, 1, 1});
    env.script(0, 20, END_JUMP, 48'h0000_2000_103a);
    env.script(0, 10, END_RET, 48'h0000_2300_0000);
    env.start_thread(0, base);
    run(40);
    drain("straddles");
    env.check(env.consumed(48'h0000_2000_0ffe), "page straddle at 0x20000ffe delivered");
    env.check(env.consumed(48'h0000_2000_101e), "window straddle at 0x2000101e delivered");
    env.check(env.consumed(48'h0000_2000_103e), "line straddle at 0x2000103e delivered");
    stop_all("straddles");
    $display("case: straddles: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_faults();
    int start_passed;
    $display("case: fault attribution");
    env.quiet_settings();
    env.gen_on = 1'b1;
    start_passed = env.passed;

    // Thread 1: a 32-bit instruction at the page end whose upper half faults
    env.put_sizes(1, 48'h0000_3000_0ff8, '{1, 1, 1, 2});
    env.fault_map[env.key_of(1, 48'h0000_3000_1000)] = FAULT_PAGE;
    env.script(1, 40, END_JUMP, 48'h0000_3100_0000);
    env.start_thread(1, 48'h0000_3000_0ff8);

    // Thread 2: the window itself faults, first touch is a 16-bit instruction
    env.put_sizes(2, 48'h0000_4000_0ff0, '{1, 1, 1, 1, 1, 1, 1, 1});
    env.fault_map[env.key_of(2, 48'h0000_4000_1000)] = FAULT_ACCESS;
    env.script(2, 30, END_JUMP, 48'h0000_4100_0000);
    env.start_thread(2, 48'h0000_4000_0ff0);

    run(30);
    env.check(env.seen_fault_upper >= 1, "fault_upper slot delivered for a straddle into a faulting page");
    env.check(env.seen_fault_lower >= 1, "fault slot delivered for the first instruction in a faulting window");
    stop_all("faults");
    env.fault_map.delete();
    $display("case: fault attribution: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_fall_inside();
    int start_passed;
    int extends_before;
    int stale_before;
    $display("case: fall-through end inside a 32-bit instruction");
    env.quiet_settings();
    env.gen_on = 1'b1;
    start_passed = env.passed;
    extends_before = env.seen_extend;
    stale_before = env.seen_stale_fall;

    // Entry 0 falls through at 0x5000103e+2 inside the 32-bit instruction at 0x5000103e.
    // Entry 1 is long, so entry 0 is extended and entry 1 starts one parcel later.
    env.put_sizes(0, 48'h0000_5000_1020, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 1, 1, 2, 1});
    env.script(0, 16, END_FALL, '0);
    env.script(0, 8, END_JUMP, 48'h0000_5000_2000);
    env.script(0, 20, END_RET, 48'h0000_5100_0000);
    env.start_thread(0, 48'h0000_5000_1020);

    // Thread 3: the next entry would be left empty, so the end is reported stale
    env.put_sizes(3, 48'h0000_6000_1030, '{1, 1, 1, 1, 1, 1, 1, 2, 1, 1});
    env.script(3, 8, END_FALL, '0);
    env.script(3, 1, END_JUMP, 48'h0000_6000_3000);
    env.script(3, 20, END_RET, 48'h0000_6100_0000);
    env.start_thread(3, 48'h0000_6000_1030);

    // Thread 1: the next entry would be left one taken parcel on a window's last parcel. The
    // aligner still cuts that parcel's instruction behind the stale end, and the entry after it
    // starts on a window's last parcel. Nothing is taken at first, so the extra instruction fills
    // the queue and the release check sees it while the next entry's first one waits.
    env.put_sizes(1, 48'h0000_5200_0ffe, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 1, 1, 1});
    env.put_sizes(1, 48'h0000_5200_301e, '{1, 1, 1, 1, 1, 1, 1, 1});
    env.script(1, 3, END_FALL, '0);
    env.script(1, 12, END_FALL, '0);
    env.script(1, 2, END_JUMP, 48'h0000_5200_301e);
    env.script(1, 8, END_RET, 48'h0000_5300_0000);
    env.start_thread(1, 48'h0000_5200_0ffe);

    env.take_percent = 0;
    run(20);
    env.take_percent = 100;
    run(30);
    drain("fall-inside");
    env.check(env.seen_extend > extends_before, "entry extended for a fall-through end inside an instruction");
    env.check(env.seen_stale_fall >= stale_before + 2, "stale end reported when the next entry would be empty or short");
    env.check(env.consumed_in(48'h0000_5200_101a, 1), "stale straddling instruction closes its entry");
    env.check(env.consumed(48'h0000_5200_101e), "stream resumes behind the stale straddling instruction");
    env.check(env.consumed(48'h0000_5000_1042), "next entry starts one parcel after the extension");
    stop_all("fall-inside");
    $display("case: fall-through end inside: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_fall_inside_full();
    int start_passed;
    int overlong_before;
    int extends_before;
    addr_t base;
    addr_t moved_base;
    addr_t straddle;
    int sizes[];
    $display("case: fall-through end inside a 32-bit instruction of a 128-parcel entry");
    env.quiet_settings();
    env.gen_on = 1'b1;
    env.follow_f3 = 1'b1;
    start_passed = env.passed;
    overlong_before = env.seen_overlong;

    // Entry 0 holds 127 compressed instructions and ends inside the 32-bit one after them.
    // Extending it would give 129 parcels, so it closes in front of that instruction.
    base = 48'h0000_c000_1000;
    straddle = base + 254;
    sizes = new[140];
    foreach (sizes[i]) sizes[i] = (i == 127) ? 2 : 1;
    env.put_sizes(0, base, sizes);
    env.script(0, 128, END_FALL, '0);
    env.script(0, 12, END_RET, 48'h0000_c100_0000);
    env.script(0, 10, END_JUMP, 48'h0000_c200_0000);
    env.start_thread(0, base);

    // Thread 1: an extension moves a 128-parcel entry up a parcel, so extending it again for its
    // own straddling end gives 128 parcels, which is allowed
    extends_before = env.seen_extend;
    moved_base = 48'h0000_c300_1000;
    sizes = new[150];
    foreach (sizes[i]) sizes[i] = ((i == 3) || (i == 130)) ? 2 : 1;
    env.put_sizes(1, moved_base, sizes);
    env.script(1, 4, END_FALL, '0);
    env.script(1, 128, END_FALL, '0);
    env.script(1, 12, END_RET, 48'h0000_c400_0000);
    env.script(1, 10, END_JUMP, 48'h0000_c500_0000);
    env.start_thread(1, moved_base);

    run(120);
    drain("fall-inside-full");
    env.check(env.seen_overlong > overlong_before, "128-parcel entry closed in front of the straddle");
    env.check(!env.consumed_in(straddle, 0), "straddling instruction not delivered in the full entry");
    env.check(env.consumed_in(straddle, 1), "straddling instruction refetched as the next entry");
    env.check(env.seen_extend >= extends_before + 2, "moved 128-parcel entry extended to 128 parcels");
    env.check(env.consumed_in(moved_base + 262, 1), "straddling instruction closes the moved entry");
    env.check(env.consumed_in(moved_base + 266, 2), "entry after it starts one parcel later");
    stop_all("fall-inside-full");
    $display("case: fall-through end inside a full entry: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_taken_inside();
    int start_passed;
    int stale_before;
    int short_before;
    $display("case: taken end inside a 32-bit instruction");
    env.quiet_settings();
    env.gen_on = 1'b1;
    start_passed = env.passed;
    stale_before = env.seen_stale_taken_inside;
    short_before = env.seen_stale_cut_short;

    // Mid-window: the instruction itself is passed on as a stale end
    env.put_sizes(1, 48'h0000_7000_1000, '{1, 1, 2, 1, 1});
    env.script(1, 3, END_COND, 48'h0000_7000_4000);
    env.start_thread(1, 48'h0000_7000_1000);

    // Window end: the upper half was never fetched, the instruction start_passed carries the end
    env.put_sizes(2, 48'h0000_8000_101a, '{1, 1, 2, 1});
    env.script(2, 3, END_JUMP, 48'h0000_8000_5000);
    env.start_thread(2, 48'h0000_8000_101a);

    run(40);
    env.check(env.seen_stale_taken_inside > stale_before, "stale taken end inside an instruction");
    env.check(env.seen_stale_cut_short > short_before, "stale taken end moved to the instruction start_passed");
    env.check(!env.consumed_in(48'h0000_8000_101e, 0),
          "straddling instruction after a cut-short end not delivered in its entry");
    env.check(env.consumed_in(48'h0000_8000_101e, 1), "straddling instruction refetched as the next entry");
    stop_all("taken-inside");
    $display("case: taken end inside: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_short_taken();
    int start_passed;
    int redirects_before;
    $display("case: one-parcel taken entry on a window's last parcel");
    env.quiet_settings();
    env.gen_on = 1'b1;
    start_passed = env.passed;
    redirects_before = env.seen_self_redirect;

    // Thread 3: a 32-bit instruction there gets its upper half from the next window
    env.put_sizes(3, 48'h0000_7600_1000, '{1, 1, 1, 1});
    env.put_sizes(3, 48'h0000_7600_201e, '{2});
    env.script(3, 4, END_JUMP, 48'h0000_7600_201e);
    env.script(3, 1, END_COND, 48'h0000_7600_5000);
    env.start_thread(3, 48'h0000_7600_1000);

    // Thread 0: the same with the next window faulting
    env.put_sizes(0, 48'h0000_7700_1000, '{1, 1, 1, 1});
    env.put_sizes(0, 48'h0000_7700_201e, '{2});
    env.fault_map[env.key_of(0, 48'h0000_7700_2020)] = FAULT_PAGE;
    env.script(0, 4, END_JUMP, 48'h0000_7700_201e);
    env.script(0, 1, END_COND, 48'h0000_7700_5000);
    env.start_thread(0, 48'h0000_7700_1000);

    // Thread 1: a c.j there needs no upper half, but its next window faults
    env.put_sizes(1, 48'h0000_7800_1000, '{1, 1, 1, 1});
    env.put(1, 48'h0000_7800_201e, 16'ha081);
    env.fault_map[env.key_of(1, 48'h0000_7800_2020)] = FAULT_ACCESS;
    env.script(1, 4, END_JUMP, 48'h0000_7800_201e);
    env.script(1, 1, END_JUMP, 48'h0000_7800_205e);
    env.start_thread(1, 48'h0000_7800_1000);

    run(80);
    env.check(env.consumed_in(48'h0000_7600_201e, 1), "32-bit instruction of a one-parcel taken entry delivered");
    env.check(env.consumed_in(48'h0000_7600_2022, 2), "stream continues after it");
    env.check(!env.consumed(48'h0000_7600_5000), "stale target of a one-parcel taken entry not fetched");
    env.check(env.seen_fault_upper > 0, "upper-half fault of a one-parcel taken entry delivered");
    env.check(env.consumed_in(48'h0000_7800_201e, 1), "16-bit end before a faulting window delivered");
    env.check(env.seen_self_redirect > redirects_before, "redirect at that end clears the fault");
    env.check(env.consumed(48'h0000_7800_205e), "stream continues at the jump target");
    stop_all("short taken");
    env.fault_map.delete();
    $display("case: one-parcel taken entry: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_speculative();
    int start_passed;
    $display("case: speculative second window beyond the entry end");
    env.quiet_settings();
    env.gen_on = 1'b1;
    start_passed = env.passed;
    env.restart_delay_max = 1;

    // The restart entry ends in its first window; the speculative window holds instructions
    // that must not show up
    env.put_sizes(0, 48'h0000_9000_1010, '{1, 1, 1, 1});
    env.put_sizes(0, 48'h0000_9000_1020, '{1, 1, 1, 1, 1, 1, 1, 1});
    env.script(0, 4, END_JUMP, 48'h0000_9000_2000);
    env.start_thread(0, 48'h0000_9000_1010);
    env.issue_percent = 100;
    run(30);
    env.check(!env.consumed(48'h0000_9000_1020), "instruction of a dropped speculative window not delivered");
    env.check(env.consumed(48'h0000_9000_2000), "stream continues at the restart entry's target");

    // Same with a slow length: instructions start_passed the end are cut while it is unknown
    env.restart_delay_min = 8;
    env.restart_delay_max = 8;
    env.put_sizes(1, 48'h0000_9100_1010, '{1, 1, 1, 1, 1, 1});
    env.put_sizes(1, 48'h0000_9100_1020, '{1, 1, 1, 1});
    env.script(1, 6, END_JUMP, 48'h0000_9100_2000);
    env.start_thread(1, 48'h0000_9100_1010);
    run(40);
    env.check(!env.consumed(48'h0000_9100_1020), "speculative window beyond a slow end not delivered");
    env.check(env.consumed_known0[1] > 0, "instructions taken while the length was unknown");
    stop_all("speculative");
    $display("case: speculative window: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_overdue();
    int start_passed;
    int overdue_before;
    int redirect_before;
    $display("case: restart end among instructions taken before the length showed");
    env.quiet_settings();
    env.gen_on = 1'b1;
    env.follow_f3 = 1'b1;
    start_passed = env.passed;
    overdue_before = env.seen_overdue;
    redirect_before = env.predecode_stale;

    // Thread 0: the end falls after the 16-bit instruction at 0x72000004 and a branch is held
    // at 0x7200000c
    env.put_sizes(0, 48'h0000_7200_0002, '{1, 1, 2, 1});
    env.put_branch(0, 48'h0000_7200_000c);
    env.put_sizes(0, 48'h0000_7200_0010, '{1, 1, 1, 1});
    env.script_taken(0, 2, END_JUMP, 48'h0000_7210_0000, 5);
    env.start_thread(0, 48'h0000_7200_0002);

    // Thread 1: the end falls inside the 32-bit instruction at 0x73000004
    env.put_sizes(1, 48'h0000_7300_0002, '{1, 2, 1, 1, 1, 1});
    env.put_branch(1, 48'h0000_7300_0010);
    env.put_sizes(1, 48'h0000_7300_0014, '{1, 1, 1, 1});
    env.script_taken(1, 2, END_COND, 48'h0000_4000_0002, 7);
    env.start_thread(1, 48'h0000_7300_0002);

    run(40);
    env.check(env.seen_overdue >= overdue_before + 2, "overdue restart ends closed as stale");
    env.check(env.predecode_stale >= redirect_before + 2, "predecode redirects at overdue ends");
    env.check(env.consumed_in(48'h0000_7200_000c, 0), "held branch closes the entry on a non-transfer end");
    env.check(!env.consumed_in(48'h0000_7200_0010, 0), "nothing after the held branch in the entry");
    env.check(!env.consumed(48'h0000_7210_0000), "stale target of a non-transfer end not fetched");
    env.check(env.consumed_in(48'h0000_7300_0010, 0), "held branch closes the entry on an inside end");
    env.check(!env.consumed_in(48'h0000_7300_0014, 0), "nothing after the held branch in the entry");
    env.check(!env.consumed(48'h0000_4000_0002), "stale target of an inside end not fetched");
    env.check(env.consumed_in(48'h0000_7200_0010, 1), "stream resumes after the held branch");
    stop_all("overdue");

    // Thread 2: every instruction of the first window is taken, and the held branch sits in the
    // speculative window, which arrives after the length
    env.quiet_settings();
    env.gen_on = 1'b1;
    env.late_spec = 1'b1;
    overdue_before = env.seen_overdue;
    env.put_sizes(2, 48'h0000_7400_0010, '{1, 1, 2, 1, 1, 2});
    env.put_branch(2, 48'h0000_7400_0020);
    env.put_sizes(2, 48'h0000_7400_0024, '{1, 1, 1, 1});
    env.script_taken(2, 3, END_RET, 48'h0000_7410_0000, 8);
    env.start_thread(2, 48'h0000_7400_0010);
    run(40);
    env.check(env.seen_overdue > overdue_before, "overdue end closed before the late window");
    env.check(env.consumed_in(48'h0000_7400_001c, 0), "instruction before the late window closes the entry");
    env.check(!env.consumed_in(48'h0000_7400_0020, 0), "nothing of the late window in the entry");
    env.check(env.consumed_in(48'h0000_7400_0020, 1), "stream resumes at the late window");
    env.check(!env.consumed(48'h0000_7410_0000), "stale target after a late window not fetched");
    env.late_spec = 1'b0;
    stop_all("overdue late");

    // Thread 3: the speculative window is dropped, and the length shows only after the first
    // window's instructions are taken, so the one after them lies in the dropped window
    env.quiet_settings();
    env.gen_on = 1'b1;
    env.drop_percent = 100;
    overdue_before = env.seen_overdue;
    env.put_sizes(3, 48'h0000_7500_0010, '{1, 1, 1, 1, 1, 1, 1, 1});
    env.put_sizes(3, 48'h0000_7500_0020, '{1, 1, 1, 1});
    env.script_taken(3, 2, END_JUMP, 48'h0000_7510_0000, 8);
    env.start_thread(3, 48'h0000_7500_0010);
    run(60);
    env.check(env.seen_overdue > overdue_before, "overdue end closed with the speculative window dropped");
    env.check(env.consumed_in(48'h0000_7500_001e, 0), "last instruction of the first window closes the entry");
    env.check(env.consumed_in(48'h0000_7500_0020, 1), "stream resumes at the dropped window");
    env.check(!env.consumed(48'h0000_7510_0000), "stale target with a dropped window not fetched");
    env.drop_percent = 0;
    stop_all("overdue dropped");
    $display("case: overdue restart end: %0d checks passed", env.passed - start_passed);
  endtask

  task automatic directed_last_parcel_restart();
    int start_passed;
    $display("case: restart on a window's last parcel with its second window dropped");
    start_passed = env.passed;

    // Thread 0: the length is known before the first window arrives
    env.quiet_settings();
    env.gen_on = 1'b1;
    env.drop_percent = 100;
    env.restart_delay_max = 1;
    env.put_sizes(0, 48'h0000_7900_101e, '{2, 1, 1, 1, 1});
    env.script(0, 6, END_JUMP, 48'h0000_7900_3000);
    env.start_thread(0, 48'h0000_7900_101e);
    run(40);
    env.check(env.consumed_in(48'h0000_7900_101e, 0), "32-bit restart target on the last parcel delivered");
    env.check(env.consumed_in(48'h0000_7900_1022, 0), "entry continues in the refetched window");
    env.check(env.consumed(48'h0000_7900_3000), "stream continues at the entry's target");
    stop_all("last parcel known");

    // Thread 1: the length shows only after the first window is in
    env.quiet_settings();
    env.gen_on = 1'b1;
    env.drop_percent = 100;
    env.restart_delay_min = 8;
    env.restart_delay_max = 8;
    env.put_sizes(1, 48'h0000_7a00_101e, '{2, 1, 1, 1, 1});
    env.script(1, 6, END_JUMP, 48'h0000_7a00_3000);
    env.start_thread(1, 48'h0000_7a00_101e);
    run(50);
    env.check(env.consumed_in(48'h0000_7a00_101e, 0), "32-bit restart target delivered after a slow length");
    env.check(env.consumed_in(48'h0000_7a00_1022, 0), "entry continues in the refetched window");
    env.check(env.consumed(48'h0000_7a00_3000), "stream continues at the entry's target");
    env.drop_percent = 0;
    stop_all("last parcel slow");
    $display("case: restart on a last parcel: %0d checks passed", env.passed - start_passed);
  endtask

  // Restart length, end type and target from P3 in the cycle of the first cut
  task automatic directed_first_cut_payload();
    int start_passed;
    int direct_before;
    int redirects_before;
    addr_t base;
    addr_t branch;
    addr_t end_pc;
    addr_t target;
    squash_t request;
    $display("case: restart payload from P3 in the cycle of the first cut");
    start_passed = env.passed;
    direct_before = env.seen_first_cut_direct;
    for (int delay = 1; delay <= 6; delay++) begin
      int ri;
      env.quiet_settings();
      env.gen_on = 1'b1;
      env.restart_delay_min = delay;
      env.restart_delay_max = delay;
      env.redirect_log.delete();
      env.taken_pred.delete();
      foreach (env.script_q[t]) env.script_q[t].delete();

      // Use entry 1 first with a fall-through end, then reopen it with a back-end redirect
      base = 48'h0000_7c00_0000 + addr_t'(delay << 12);
      env.script(1, 4, END_FALL, '0);
      env.script(1, 6, END_FALL, '0);
      env.start_thread(1, base);
      run(20);

      // The restart stream is c.li, beq at parcels 1 and 2, ending taken at the beq
      base = base + 48'h800;
      branch = base + 2;
      env.put_sizes(1, base, '{1});
      env.put_branch(1, branch);
      env.script_q[1].delete();
      env.script(1, 3, END_COND, branch);
      for (int i = 0; i < 30; i++) env.script(1, 2, END_COND, branch);
      request = '0;
      request.valid = 1'b1;
      request.backend = 1'b1;
      request.index = '0;
      request.target = base;
      env.squash_next[1] = request;
      ri = 1;
      run(25);
      env.check(env.consumed_in(branch, ri), $sformatf("delay %0d: beq closes the restart entry", delay));
      env.check(env.taken_pred.exists(env.key_of(1, branch)) && env.taken_pred[env.key_of(1, branch)],
                $sformatf("delay %0d: beq delivered predicted taken", delay));
      foreach (env.redirect_log[i]) begin
        env.check(!((int'(env.redirect_log[i].thread) == 1) && (int'(env.redirect_log[i].index) == ri)
                    && (env.redirect_log[i].length == LenW'(3))),
                  $sformatf("delay %0d: predecode redirects at a correctly predicted beq", delay));
      end
      stop_all("first cut payload");

      // A one-parcel ret restart on a window's last parcel, with the next window faulting
      // The redirect that clears the fault takes the predicted target, which only the payload
      // holds.
      env.quiet_settings();
      env.gen_on = 1'b1;
      env.restart_delay_min = delay;
      env.restart_delay_max = delay;
      env.redirect_log.delete();
      foreach (env.script_q[t]) env.script_q[t].delete();
      redirects_before = env.seen_self_redirect;
      end_pc = 48'h0000_7d00_101e + addr_t'(delay << 12);
      target = 48'h0000_7d80_0040 + addr_t'(delay << 12);
      env.put(2, end_pc, 16'h8082);
      env.fault_map[env.key_of(2, end_pc + 2)] = FAULT_PAGE;
      env.put_sizes(2, target, '{1, 1, 1, 1});
      env.script(2, 1, END_RET, target);
      env.script(2, 4, END_JUMP, target + 48'h100);
      env.start_thread(2, end_pc);
      run(30);
      env.check(env.seen_self_redirect > redirects_before,
                $sformatf("delay %0d: redirect at a one-parcel end before a faulting window", delay));
      env.check(env.redirect_log.size() != 0 && env.redirect_log[0].target == target,
                $sformatf("delay %0d: that redirect goes to the predicted target", delay));
      env.check(env.consumed_in(target, 1), $sformatf("delay %0d: stream continues at the target", delay));
      stop_all("first cut short end");
      env.fault_map.delete();
    end
    env.check(env.seen_first_cut_direct > direct_before, "a first cut used the length P3 wrote in its cycle");
    $display("case: restart payload from P3: %0d checks passed, %0d first cuts with the P3 length",
             env.passed - start_passed, env.seen_first_cut_direct - direct_before);
  endtask

  // Checks of instructions cut before the length are made again in the re-cut
  task automatic directed_recut_checks();
    int start_passed;
    int offers_before;
    bit found;
    addr_t base;
    addr_t jal_pc;
    addr_t end_branch;
    $display("case: re-cut turns a held jal into a redirect and a held branch into a clear one");
    start_passed = env.passed;
    offers_before = env.seen_recut_offers;
    for (int delay = 4; delay <= 6; delay++) begin
      env.quiet_settings();
      env.gen_on = 1'b1;
      env.follow_predecode = 1'b1;
      env.restart_delay_min = delay;
      env.restart_delay_max = delay;
      env.redirect_log.delete();
      env.taken_pred.delete();
      foreach (env.script_q[t]) env.script_q[t].delete();

      // Thread 0: c.li, c.li, jal +0x100 at parcels 2 and 3, entry predicted 12 parcels to a beq
      base = 48'h0000_7e00_0000 + addr_t'(delay << 12);
      jal_pc = base + 4;
      end_branch = base + 20;
      env.put_sizes(0, base, '{1, 1});
      env.put(0, jal_pc, 16'h006f);
      env.put(0, jal_pc + 2, 16'h1000);
      env.put_sizes(0, base + 8, '{1, 1, 1, 1, 1, 1});
      env.put_branch(0, end_branch);
      env.script(0, 12, END_COND, end_branch);
      env.start_thread(0, base);

      // Thread 1: c.li, beq at parcels 1 and 2 not predicted, the same end
      base = 48'h0000_7f00_0000 + addr_t'(delay << 12);
      env.put_sizes(1, base, '{1});
      env.put_branch(1, base + 2);
      env.put_sizes(1, base + 6, '{1, 1, 1, 1, 1, 1, 1});
      env.put_branch(1, base + 20);
      env.script(1, 12, END_COND, base + 20);
      env.start_thread(1, base);

      run(30);
      found = 1'b0;
      foreach (env.redirect_log[i]) begin
        if ((env.redirect_log[i].thread == TidW'(0)) && (env.redirect_log[i].index == '0)
            && (env.redirect_log[i].length == LenW'(4))) begin
          found = 1'b1;
          env.check(env.redirect_log[i].target == jal_pc + 48'h100
                    && env.redirect_log[i].end_type == END_JUMP,
                    $sformatf("delay %0d: jal redirect carries its own target", delay));
        end
        env.check(!((env.redirect_log[i].thread == TidW'(1)) && (env.redirect_log[i].index == '0)
                    && (env.redirect_log[i].length == LenW'(3))),
                  $sformatf("delay %0d: unpredicted beq in mid-entry redirects", delay));
      end
      env.check(found, $sformatf("delay %0d: jal cut before the length redirects after the re-cut", delay));
      env.check(env.consumed_in(jal_pc, 0) && !env.consumed_in(jal_pc + 4, 0),
                $sformatf("delay %0d: entry taken up to the jal only", delay));
      env.check(env.consumed(jal_pc + 48'h100), $sformatf("delay %0d: stream goes on at the jal target", delay));
      env.check(env.taken_pred.exists(env.key_of(1, base + 2)) && !env.taken_pred[env.key_of(1, base + 2)],
                $sformatf("delay %0d: mid-entry beq delivered not taken", delay));
      env.check(env.consumed_in(base + 6, 0) && env.consumed_in(base + 20, 0),
                $sformatf("delay %0d: entry goes on past the mid-entry beq to its end", delay));
      stop_all("re-cut checks");
    end
    env.check(env.seen_recut_offers > offers_before, "re-cut cycles offered the instructions clear of the end");
    $display("case: re-cut checks: %0d checks passed", env.passed - start_passed);
  endtask

  // A second back-end redirect of the same entry while the first one's P3 is due
  task automatic directed_squash_same_entry();
    int start_passed;
    int p3_before;
    addr_t base;
    addr_t first;
    addr_t second;
    squash_t request;
    $display("case: two back-end redirects of one entry around the first one's P3 write");
    start_passed = env.passed;
    p3_before = env.seen_p3_in_squash;
    for (int delay = 2; delay <= 4; delay++) begin
      for (int gap = 0; gap <= 2; gap++) begin
        env.quiet_settings();
        env.gen_on = 1'b1;
        env.p3_in_squash = 1'b1;
        foreach (env.script_q[t]) env.script_q[t].delete();
        base = 48'h0000_8000_0000 + addr_t'(delay << 16) + addr_t'(gap << 12);
        first = base + 48'h804;
        second = base + 48'hc02;
        env.put_sizes(2, first, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
        env.put_sizes(2, second, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
        env.start_thread(2, base);
        run(12);

        // The first redirect reopens entry 1 with a short taken end
        env.script_q[2].delete();
        env.script(2, 3, END_JUMP, base + 48'h2000);
        env.restart_delay_min = delay;
        env.restart_delay_max = delay;
        request = '0;
        request.valid = 1'b1;
        request.backend = 1'b1;
        request.index = '0;
        request.target = first;
        env.squash_next[2] = request;
        step();
        run(delay + gap);

        // The second one reopens it again, with P1 late, and a longer fall-through end
        env.script_q[2].delete();
        env.script(2, 10, END_FALL, '0);
        env.restart_delay_min = 5;
        env.restart_delay_max = 5;
        request.target = second;
        env.squash_next[2] = request;
        run(40);
        env.check(env.consumed_in(second + 18, 1),
                  $sformatf("delay %0d gap %0d: second restart's entry delivered to its own end", delay, gap));
        env.check(!env.consumed(base + 48'h2000),
                  $sformatf("delay %0d gap %0d: first restart's target never reached", delay, gap));
        stop_all("same entry");
      end
    end
    env.check(env.seen_p3_in_squash > p3_before, "a P3 write met the squash of its thread");
    $display("case: same entry redirected twice: %0d checks passed", env.passed - start_passed);
  endtask

  // Back end not ready around the length's arrival, with two cuts queued
  task automatic directed_recut_backpressure();
    int start_passed;
    int full_before;
    int extend_before;
    int inside_before;
    $display("case: re-cut with the back end not ready and two cuts queued");
    start_passed = env.passed;
    full_before = env.seen_recut_full;
    extend_before = env.seen_extend;
    inside_before = env.seen_stale_taken_inside;
    for (int delay = 4; delay <= 7; delay++) begin
      for (int wait_cycles = 2; wait_cycles <= 3; wait_cycles++) begin
        addr_t base[Threads];
        env.quiet_settings();
        env.gen_on = 1'b1;
        env.restart_delay_min = delay;
        env.restart_delay_max = delay;
        foreach (env.script_q[t]) env.script_q[t].delete();
        for (int t = 0; t < Threads; t++) begin
          base[t] = 48'h0000_9000_0000 + addr_t'(t << 20) + addr_t'(delay << 12) + addr_t'(wait_cycles << 8);
        end

        // Thread 0 ends taken and thread 1 falls through at parcel 12
        env.put_sizes(0, base[0], '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
        env.script(0, 12, END_JUMP, base[0] + 48'h4000);
        env.put_sizes(1, base[1], '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
        env.script(1, 12, END_FALL, '0);
        env.script(1, 8, END_JUMP, base[1] + 48'h4000);

        // Threads 2 and 3 end inside a 32-bit instruction at parcels 11 and 12
        env.put_sizes(2, base[2], '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 1, 1, 1, 1, 1});
        env.script(2, 12, END_JUMP, base[2] + 48'h4000);
        env.put_sizes(3, base[3], '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 1, 1, 1, 1, 1});
        env.script(3, 12, END_FALL, '0);
        env.script(3, 8, END_RET, base[3] + 48'h4000);
        for (int t = 0; t < Threads; t++) env.start_thread(t, base[t]);

        // Hold the back end until the length has come
        env.take_percent = 0;
        run(delay + 2 + wait_cycles);
        env.take_percent = 100;
        run(30);
        drain("re-cut backpressure");
        env.check(env.consumed_in(base[0] + 22, 0) && !env.consumed_in(base[0] + 24, 0),
                  $sformatf("delay %0d: taken end at parcel 12 closes the entry", delay));
        env.check(env.consumed_in(base[1] + 22, 0) && env.consumed_in(base[1] + 24, 1),
                  $sformatf("delay %0d: fall-through end at parcel 12 goes on in entry 1", delay));
        env.check(env.consumed_in(base[2] + 22, 0) && !env.consumed_in(base[2] + 26, 0),
                  $sformatf("delay %0d: taken end inside an instruction closes the entry there", delay));
        env.check(env.consumed_in(base[3] + 22, 0) && env.consumed_in(base[3] + 26, 1),
                  $sformatf("delay %0d: fall-through end inside an instruction extends the entry", delay));
        stop_all("re-cut backpressure");
      end
    end
    env.check(env.seen_recut_full > full_before, "a length met more than one cut's worth of instructions");
    env.check(env.seen_extend > extend_before && env.seen_stale_taken_inside > inside_before,
              "ends inside an instruction reached");
    $display("case: re-cut backpressure: %0d checks passed", env.passed - start_passed);
  endtask

  // A restart's fall-through end inside a 32-bit instruction before a one-parcel entry
  task automatic directed_restart_fall_inside();
    int start_passed;
    int stale_before;
    int direct_before;
    $display("case: restart end inside a 32-bit instruction before a one-parcel entry");
    start_passed = env.passed;
    stale_before = env.seen_stale_fall;
    direct_before = env.seen_first_cut_direct;
    for (int delay = 1; delay <= 6; delay++) begin
      addr_t base;
      env.quiet_settings();
      env.gen_on = 1'b1;
      env.restart_delay_min = delay;
      env.restart_delay_max = delay;
      foreach (env.script_q[t]) env.script_q[t].delete();
      base = 48'h0000_a000_1000 + addr_t'(delay << 12);
      env.put_sizes(3, base, '{1, 1, 1, 1, 1, 1, 1, 2, 1, 1, 1, 1});
      env.script(3, 8, END_FALL, '0);
      env.script(3, 1, END_JUMP, base + 48'h800);
      env.script(3, 12, END_RET, base + 48'h1000);
      env.start_thread(3, base);
      run(40);
      env.check(env.seen_stale_fall > stale_before,
                $sformatf("delay %0d: stale end reported before a one-parcel entry", delay));
      env.check(env.consumed_in(base + 14, 0) && env.consumed(base + 18),
                $sformatf("delay %0d: straddling instruction closes the entry and the stream resumes", delay));
      env.check(!env.consumed(base + 48'h800), $sformatf("delay %0d: one-parcel entry's target not fetched", delay));
      stale_before = env.seen_stale_fall;
      stop_all("restart fall inside");
    end
    env.check(env.seen_first_cut_direct > direct_before, "a first cut used the length P3 wrote in its cycle");
    $display("case: restart end inside before a one-parcel entry: %0d checks passed", env.passed - start_passed);
  endtask

  // ---------------------------------------------------------------------------
  // Random phases
  // ---------------------------------------------------------------------------
  task automatic random_phase(string name, int cycles, int take_pct, int redirect_pm,
                              int backend_pm, int stop_pm, int miss_pm, int drop_pct,
                              int faults_pm, int long_pct, int zombie_pct);
    int start_passed;
    $display("phase: %s (%0d cycles)", name, cycles);
    start_passed = env.passed;
    env.issue_percent = 85;
    env.take_percent = take_pct;
    env.redirect_permille = redirect_pm;
    env.backend_permille = backend_pm;
    env.stop_permille = stop_pm;
    env.miss_permille = miss_pm;
    env.drop_percent = drop_pct;
    env.fault_permille = faults_pm;
    env.long_percent = long_pct;
    env.zombie_percent = zombie_pct;
    env.restart_delay_min = 1;
    env.restart_delay_max = 6;
    env.early_end_percent = 50;
    env.gen_on = 1'b1;
    env.auto_start = 1'b1;
    env.follow_f3 = 1'b1;
    for (int t = 0; t < Threads; t++) begin
      if (!env.running[t] && !env.squash_next[t].valid) env.start_thread(t, env.random_target(t));
    end
    for (int i = 0; i < cycles; i += 500) begin
      run(500);
      $display("  %s: cycle %0d, taken %0d/%0d/%0d/%0d, failures %0d", name, env.cycle,
               env.consumed_total[0], env.consumed_total[1], env.consumed_total[2], env.consumed_total[3], env.failed);
    end
    drain(name);
    stop_all(name);
    $display("phase: %s: %0d checks passed", name, env.passed - start_passed);
  endtask

  task automatic reset_in_traffic();
    int start_passed;
    $display("phase: reset in mid-traffic");
    start_passed = env.passed;
    env.follow_f3 = 1'b1;
    env.issue_percent = 85;
    env.take_percent = 70;
    env.redirect_permille = 5;
    env.backend_permille = 3;
    env.miss_permille = 20;
    env.drop_percent = 20;
    env.fault_permille = 0;
    env.long_percent = 45;
    env.gen_on = 1'b1;
    env.auto_start = 1'b1;
    for (int t = 0; t < Threads; t++) env.start_thread(t, env.random_target(t));
    run(300);

    // Pull reset with windows, reads and instructions in flight
    @(negedge clk);
    rst_n = 1'b0;
    raise_last = '0;
    for (int t = 0; t < Threads; t++) begin
      env.clear_thread(t);
      env.running[t] = 1'b0;
      env.epoch[t] = '0;
      env.squash_next[t] = '0;
      env.squash_now[t] = '0;
      squash[t] = '0;
      take[t] = '0;
    end
    for (int p = 0; p < FetchPorts; p++) begin
      env.stage1[p] = env.blank_fly();
      env.stage2[p] = env.blank_fly();
      resp[p] = '0;
    end
    repeat (3) @(posedge clk);
    #1;
    for (int t = 0; t < Threads; t++) begin
      env.check(int'(free[t]) == Windows && !group[t].valid && held[t] == '0,
            $sformatf("thread %0d not empty in reset", t));
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Start every thread in the first cycle after reset
    for (int t = 0; t < Threads; t++) env.start_thread(t, env.random_target(t));
    #1;
    env.check(extend == '0, "no extension in the first cycle after reset");
    for (int t = 0; t < Threads; t++) begin
      env.check(int'(free[t]) == Windows && !group[t].valid,
            $sformatf("thread %0d not empty after reset", t));
    end
    run(1500);
    drain("reset");
    stop_all("reset");
    $display("phase: reset in mid-traffic: %0d checks passed", env.passed - start_passed);
  endtask

  // ---------------------------------------------------------------------------
  // Count cuts that would raise a redirect in their thread's squash cycle
  int seen_cut_raise_in_squash = 0;
  always @(posedge clk) begin
    if (rst_n && squash[0].valid && (u_dut.g_thread[0].u_thread.u_cut.u_redirect.first != '0)) begin
      seen_cut_raise_in_squash++;
    end
  end

  // Find an F3 redirect of a thread with the given fields
  function automatic bit raised(int t, int index, int length, end_type_e end_type, addr_t target);
    foreach (env.redirect_log[i]) begin
      if ((int'(env.redirect_log[i].thread) == t) && (int'(env.redirect_log[i].index) == index)
          && (int'(env.redirect_log[i].length) == length)
          && (env.redirect_log[i].end_type == end_type) && (env.redirect_log[i].target == target)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Lay out a 12-parcel entry of 16-bit instructions with a 32-bit one at the given parcel
  function automatic void lay_entry(int t, addr_t base, int at, logic [31:0] special);
    for (int parcel = 0; parcel < 12; parcel++) begin
      if (parcel == at) begin
        env.put(t, base + addr_t'(2 * parcel), special[15:0]);
        env.put(t, base + addr_t'(2 * parcel + 2), special[31:16]);
        parcel++;
      end else begin
        env.put(t, base + addr_t'(2 * parcel), 16'h4001 | 16'(parcel << 2));
      end
    end
  endfunction

  // Every cause of the F3 redirect in four threads at once
  task automatic directed_f3_causes();
    int start_passed;
    int pairs_before;
    int kept_before;
    addr_t base[Threads];
    $display("case: F3 redirects of every cause, four threads at once");
    start_passed = env.passed;
    pairs_before = env.seen_raise_pairs;
    kept_before = env.seen_kept;
    for (int delay = 1; delay <= 6; delay += 5) begin
      env.quiet_settings();
      env.gen_on = 1'b1;
      env.follow_f3 = 1'b1;
      env.restart_delay_min = delay;
      env.restart_delay_max = delay;
      env.redirect_log.delete();
      foreach (env.script_q[t]) env.script_q[t].delete();
      for (int t = 0; t < Threads; t++) begin
        base[t] = 48'h0000_6000_0000 + addr_t'(t << 24) + addr_t'(delay << 12);
      end

      // Thread 0: jal +0x100 at parcel 4 of an entry predicted to fall through at parcel 12
      lay_entry(0, base[0], 4, 32'h1000_006f);
      env.script(0, 12, END_FALL, '0);
      // Thread 1: jal +0x100 at the end, predicted as a jump to another target
      lay_entry(1, base[1], 10, 32'h1000_006f);
      env.script(1, 12, END_JUMP, base[1] + 48'h2000);
      // Thread 2: beq at the end, predicted as a jump
      lay_entry(2, base[2], 10, 32'h0000_0063);
      env.script(2, 12, END_JUMP, base[2] + 48'h2000);
      // Thread 3: addi at the end, predicted as a taken branch
      lay_entry(3, base[3], 10, 32'h0000_0013);
      env.script(3, 12, END_COND, base[3] + 48'h2000);
      for (int t = 0; t < Threads; t++) env.start_thread(t, base[t]);

      run(40);
      env.check(raised(0, 0, 6, END_JUMP, base[0] + 8 + 48'h100),
                $sformatf("delay %0d: jal before the end redirects to its target", delay));
      env.check(raised(1, 0, 12, END_JUMP, base[1] + 20 + 48'h100),
                $sformatf("delay %0d: jump end with a wrong target redirects", delay));
      env.check(raised(2, 0, 12, END_FALL, base[2] + 24),
                $sformatf("delay %0d: branch predicted as a jump falls through", delay));
      env.check(raised(3, 0, 12, END_FALL, base[3] + 24),
                $sformatf("delay %0d: non-transfer end predicted taken falls through", delay));
      env.check(env.consumed_in(base[0] + 8, 0) && !env.consumed_in(base[0] + 12, 0),
                $sformatf("delay %0d: kept jal delivered, nothing after it", delay));
      env.check(env.consumed_in(base[0] + 8 + 48'h100, 1),
                $sformatf("delay %0d: stream goes on at the jal target", delay));
      env.check(env.consumed_in(base[1] + 20, 0) && env.consumed_in(base[1] + 20 + 48'h100, 1),
                $sformatf("delay %0d: jump end delivered, then its own target", delay));
      env.check(env.consumed_in(base[2] + 20, 0) && env.consumed_in(base[2] + 24, 1),
                $sformatf("delay %0d: branch delivered, then the next PC", delay));
      env.check(env.consumed_in(base[3] + 20, 0) && env.consumed_in(base[3] + 24, 1),
                $sformatf("delay %0d: addi delivered, then the next PC", delay));
      stop_all("f3 causes");
    end
    env.check(env.seen_raise_pairs > pairs_before, "two threads raised a redirect in one cycle");
    env.check(env.seen_kept > kept_before, "a predecode squash kept queued instructions");
    $display("case: F3 causes: %0d checks passed", env.passed - start_passed);
  endtask

  // Back end not ready while the restart after an F3 redirect gets its length
  task automatic directed_f3_held();
    int start_passed;
    addr_t base;
    $display("case: F3 redirect with the kept instructions held by the back end");
    start_passed = env.passed;
    for (int hold = 2; hold <= 6; hold += 2) begin
      env.quiet_settings();
      env.gen_on = 1'b1;
      env.follow_f3 = 1'b1;
      env.redirect_log.delete();
      foreach (env.script_q[t]) env.script_q[t].delete();
      base = 48'h0000_6800_0000 + addr_t'(hold << 12);
      lay_entry(1, base, 2, 32'h1000_006f);
      env.script(1, 12, END_FALL, '0);
      env.script(1, 6, END_FALL, '0);
      env.start_thread(1, base);
      env.take_percent = 0;
      for (int i = 0; i < 40 && !raised(1, 0, 4, END_JUMP, base + 4 + 48'h100); i++) run(1);
      env.check(raised(1, 0, 4, END_JUMP, base + 4 + 48'h100),
                $sformatf("hold %0d: jal raised with the back end not ready", hold));
      run(hold + 4);
      env.take_percent = 100;
      run(30);
      env.check(env.consumed_in(base + 4, 0) && !env.consumed_in(base + 8, 0),
                $sformatf("hold %0d: held instructions up to the jal delivered", hold));
      env.check(env.consumed_in(base + 4 + 48'h100, 1),
                $sformatf("hold %0d: restart entry cut after the kept instructions left", hold));
      stop_all("f3 held");
    end
    $display("case: F3 held restart: %0d checks passed", env.passed - start_passed);
  endtask

  // F3 redirect at a restart entry's first cut, made with the length that P3 writes in its cycle
  task automatic directed_f3_first_cut();
    int start_passed;
    int p3_raise_before;
    addr_t base;
    addr_t restart;
    squash_t request;
    $display("case: F3 redirect at the first cut in the cycle of the P3 write");
    start_passed = env.passed;
    p3_raise_before = env.seen_p3_raise;
    for (int delay = 1; delay <= 6; delay++) begin
      env.quiet_settings();
      env.gen_on = 1'b1;
      env.follow_f3 = 1'b1;
      env.restart_delay_min = delay;
      env.restart_delay_max = delay;
      env.redirect_log.delete();
      foreach (env.script_q[t]) env.script_q[t].delete();

      // Run entry 0, then reopen entry 1 with a back-end redirect
      base = 48'h0000_7e00_0000 + addr_t'(delay << 12);
      env.script(1, 4, END_FALL, '0);
      env.script(1, 6, END_FALL, '0);
      env.start_thread(1, base);
      run(20);

      // The restart entry holds a jal +0x100 at parcel 2 and is predicted to fall through
      restart = base + 48'h800;
      lay_entry(1, restart, 2, 32'h1000_006f);
      env.script_q[1].delete();
      for (int i = 0; i < 30; i++) env.script(1, 12, END_FALL, '0);
      request = '0;
      request.valid = 1'b1;
      request.backend = 1'b1;
      request.index = '0;
      request.target = restart;
      env.squash_next[1] = request;
      run(30);
      env.check(raised(1, 1, 4, END_JUMP, restart + 4 + 48'h100),
                $sformatf("delay %0d: jal at the restart's first cut redirects", delay));
      env.check(env.consumed_in(restart + 4, 1) && !env.consumed_in(restart + 8, 1),
                $sformatf("delay %0d: jal delivered, nothing after it", delay));
      stop_all("f3 first cut");
    end
    env.check(env.seen_p3_raise > p3_raise_before,
              "a first cut raised in the cycle that P3 wrote its length");
    $display("case: F3 first cut with the P3 length: %0d checks passed, %0d raises in that cycle",
             env.passed - start_passed, env.seen_p3_raise - p3_raise_before);
  endtask

  // Back-end squashes in the cycle of an F3 redirect, of the same thread and of another one
  task automatic directed_f3_meets_squash();
    int start_passed;
    int beside_before;
    int first_cycle;
    int raise_after;
    int in_squash_before;
    addr_t base;
    $display("case: F3 redirect in the cycle of a back-end squash");
    start_passed = env.passed;
    in_squash_before = seen_cut_raise_in_squash;
    beside_before = env.seen_raise_beside_squash;

    // Find the cycle of the raise on its own
    env.quiet_settings();
    env.gen_on = 1'b1;
    env.follow_f3 = 1'b1;
    env.redirect_log.delete();
    foreach (env.script_q[t]) env.script_q[t].delete();
    base = 48'h0000_6c00_0000;
    lay_entry(0, base, 4, 32'h1000_006f);
    env.script(0, 12, END_FALL, '0);
    env.start_thread(0, base);
    first_cycle = env.cycle;
    env.raise_cycle[0] = -1;
    run(30);
    raise_after = env.raise_cycle[0] - first_cycle;
    env.check(env.raise_cycle[0] >= 0, "jal raises on its own");
    stop_all("f3 alone");

    // Same thread: the squash drops the cut, so no redirect is raised for it
    env.redirect_log.delete();
    base = 48'h0000_6c00_4000;
    lay_entry(0, base, 4, 32'h1000_006f);
    env.script(0, 12, END_FALL, '0);
    env.start_thread(0, base);
    env.backend_at[0] = env.cycle + raise_after;
    env.backend_index[0] = 0;
    env.backend_target[0] = 48'h0000_6c10_0000;
    run(30);
    env.check(!raised(0, 0, 6, END_JUMP, base + 8 + 48'h100),
              "no redirect raised in the back-end squash cycle of the same thread");
    env.check(seen_cut_raise_in_squash > in_squash_before,
              "the cut of the squash cycle held the redirecting instruction");
    env.check(env.consumed_in(48'h0000_6c10_0000, 1), "back-end target delivered");
    stop_all("f3 same thread");

    // Another thread: both go on
    // Thread 2 is squashed in every cycle around the raise, so one of its squashes meets it
    // whatever the fetch contention between the two threads does to its cycle.
    env.redirect_log.delete();
    base = 48'h0000_6c00_8000;
    lay_entry(0, base, 4, 32'h1000_006f);
    env.script(0, 12, END_FALL, '0);
    env.start_thread(0, base);
    env.start_thread(2, 48'h0000_6c20_0000);
    for (int c = 0; c < 30; c++) begin
      if ((c >= raise_after - 3) && (c <= raise_after + 3)) begin
        env.squash_next[2] = '0;
        env.squash_next[2].valid = 1'b1;
        env.squash_next[2].backend = 1'b1;
        env.squash_next[2].target = 48'h0000_6c30_0000;
      end
      step();
    end
    env.check(raised(0, 0, 6, END_JUMP, base + 8 + 48'h100),
              "redirect raised beside a back-end squash of another thread");
    env.check(env.seen_raise_beside_squash > beside_before,
              "the raise and the other thread's squash met in one cycle");
    env.check(env.consumed_in(base + 8 + 48'h100, 1) && env.consumed_in(48'h0000_6c30_0000, 1),
              "both threads go on at their targets");
    stop_all("f3 other thread");
    $display("case: F3 redirect beside back-end squashes: %0d checks passed",
             env.passed - start_passed);
  endtask

  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    env = new();
    // Derive the stream from the simulator's seed
    seed = env.mix({32'($urandom()), 32'($urandom())} ^ 64'h1234_5678_9abc_def1);
    env.rng_state = seed | 1;
    env.image_seed = env.mix(seed ^ 64'h77);
    env.passed = 0;
    env.failed = 0;
    env.reports = 0;
    env.cycle = 0;
    env.long_percent = 40;
    env.quiet_settings();
    env.gen_on = 1'b1;
    for (int t = 0; t < Threads; t++) begin
      env.clear_thread(t);
      env.running[t] = 1'b0;
      env.epoch[t] = '0;
      env.squash_next[t] = '0;
      env.squash_now[t] = '0;
      env.consumed_total[t] = 0;
      env.consumed_known0[t] = 0;
      env.last_taken_index[t] = 0;
      env.backend_at[t] = -1;
      env.raise_cycle[t] = -1;
    end
    for (int p = 0; p < FetchPorts; p++) begin
      env.stage1[p] = env.blank_fly();
      env.stage2[p] = env.blank_fly();
    end
    resp = '0;
    squash = '0;
    take = '0;
    epoch_in = '0;
    rd_resp = '0;

    rst_n = 1'b0;
    raise_last = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Access in the first cycle after reset: thread 0 starts at once
    env.start_thread(0, 48'h0000_1000_0000);
    run(30);
    env.check(env.consumed_total[0] > 0, "thread started in the first cycle after reset delivers");
    drain("first cycle");
    stop_all("first cycle");

    directed_straddles();
    directed_faults();
    directed_fall_inside();
    directed_fall_inside_full();
    directed_taken_inside();
    directed_short_taken();
    directed_speculative();
    directed_overdue();
    directed_last_parcel_restart();
    directed_first_cut_payload();
    directed_recut_checks();
    directed_squash_same_entry();
    directed_recut_backpressure();
    directed_restart_fall_inside();
    directed_f3_causes();
    directed_f3_held();
    directed_f3_meets_squash();
    directed_f3_first_cut();

    random_phase("mixed", 6000, 80, 3, 2, 1, 15, 20, 0, 40, 10);
    random_phase("backpressure", 4000, 25, 2, 2, 1, 10, 20, 0, 50, 10);
    random_phase("compressed", 3000, 90, 3, 2, 1, 10, 20, 0, 5, 0);
    random_phase("wide", 3000, 90, 3, 2, 1, 10, 20, 0, 95, 0);
    random_phase("faults", 4000, 80, 2, 2, 1, 10, 20, 6, 45, 10);
    reset_in_traffic();

    $display("coverage: straddles window %0d line %0d page %0d, faults %0d upper %0d",
             env.seen_straddle_window, env.seen_straddle_line, env.seen_straddle_page, env.seen_fault_lower,
             env.seen_fault_upper);
    $display("coverage: extensions %0d (events %0d), stale fall %0d, stale taken %0d, cut short %0d",
             env.seen_extend, env.extend_events, env.seen_stale_fall, env.seen_stale_taken_inside,
             env.seen_stale_cut_short);
    $display("coverage: taken with unknown length %0d, dropped stale windows %0d",
             env.seen_unknown_take, env.seen_zombie);
    $display("coverage: groups cut short in the re-cut cycle %0d", env.seen_recut_offers);
    $display("coverage: first cuts with the P3 length %0d, lengths meeting two cuts %0d",
             env.seen_first_cut_direct, env.seen_recut_full);
    $display("coverage: stale ends seen by predecode %0d, overdue restart ends %0d, early restart ends %0d",
             env.predecode_stale, env.seen_overdue, env.seen_early_end);
    $display("coverage: entries closed in front of parcel 128 %0d", env.seen_overlong);
    $display("coverage: restart lengths from P3 %0d, from the FTQ read only %0d", env.direct_lengths,
             env.read_lengths);
    $display("coverage: window release checked in %0d thread cycles, self redirects %0d",
             env.release_checks, env.seen_self_redirect);
    $display("coverage: F3 raises in one cycle with another %0d, beside a back-end squash %0d",
             env.seen_raise_pairs, env.seen_raise_beside_squash);
    $display("coverage: instructions kept by predecode squashes %0d, raises overtaken %0d",
             env.seen_kept, env.seen_raise_dropped);
    $display("coverage: redirecting instructions delivered with their end flag checked %0d",
             env.seen_redirect_flags);
    env.check(env.seen_redirect_flags > 0, "delivered redirecting instructions were checked");
    env.check(env.seen_straddle_page > 0 && env.seen_straddle_line > 0 && env.seen_extend > 0
          && env.seen_unknown_take > 0 && env.seen_recut_offers > 0 && env.seen_zombie > 0
          && env.predecode_stale > 0 && env.seen_early_end > 0
          && env.release_checks > 0 && env.direct_lengths > 0 && env.read_lengths > 0,
          "random phases reached the corner cases");

    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0) begin
      $fatal(1, "aligner test failed");
    end
    $finish;
  end

endmodule

