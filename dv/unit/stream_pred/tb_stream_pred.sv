// Stream predictor and training unit test

module tb_stream_pred;
  import mnu_pkg::*;
  import tb_util_pkg::*;
  import tb_stream_pred_model_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int RandomPrograms = 6;
  localparam int Programs = 3 + RandomPrograms;
  localparam int ProgLoop = 0;
  localparam int ProgHistory = 1;
  localparam int ProgJoin = 2;
  localparam int ProgRandom = 3;
  localparam int MaxEntries = 8;
  localparam int ReportLimit = 40;

  // Directed addresses
  localparam longint LoopStart = 64'h0000_0010_0000;
  localparam longint HistBase = 64'h0000_0020_0000;
  localparam longint HistA = HistBase + 64'h040;
  localparam longint HistS = HistBase + 64'h100;
  localparam longint HistX = HistBase + 64'h180;
  localparam longint HistB = HistBase + 64'h200;
  localparam longint HistY = HistBase + 64'h280;
  localparam longint JoinC = 64'h0000_0030_0000;
  localparam longint JoinD = 64'h0000_0040_0000;
  localparam longint RandomBase = 64'h0000_1000_0000;
  localparam longint RandomStride = 64'h0000_0010_0000;
  localparam longint RandomSpan = 64'h600;

  typedef enum {
    COND_ALWAYS,
    COND_NEVER,
    COND_PREV,
    COND_HASH
  } cond_mode_e;

  typedef struct {
    longint addr;
    int parcels;
    end_type_e kind;
    cond_mode_e mode;
    longint prev;
    longint target;
  } branch_s;

  typedef struct {
    bit active;
    int code;
    logic [VaW-1:0] start;
    logic [HistW-1:0] history;
    logic [VaW-1:0] prev;
    bit restart;
    logic [FtqIdxW-1:0] index;
  } thread_s;

  typedef struct {
    longint ready;
    retire_info_t info;
  } retire_item_s;

  typedef struct {
    bit valid;
    bit is_read;
    int thread;
    logic [FtqIdxW-1:0] index;
    bit restart;
    logic [VaW-1:0] start;
    logic [HistW-1:0] history;
    logic [VaW-1:0] prev;
    lookup_s expected;
    bit hazard;
    int update_id;
    logic [TrainTagW-1:0] tag;
  } stage_s;

  typedef enum {
    ARB_AUTO,
    ARB_IDLE,
    ARB_PREDICT,
    ARB_TRAIN
  } arbiter_e;

  // Clock and reset
  logic clk;
  logic rst_n;

  // Predictor ports
  pred_req_t req;
  squash_t [Threads-1:0] squash;
  logic [Threads-1:0] ras_top_valid;
  logic [Threads-1:0][VaW-1:0] ras_top_addr;
  logic [Threads-1:0] inflight;
  logic [Threads-1:0] in_p2;
  pred_result_t result;
  train_read_t train_read;

  // Training ports
  retire_info_t retire;
  train_req_t train_req;
  logic train_grant;
  logic [15:0] drops;

  mnu_stream_pred u_stream_pred (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (req),
      .squash_i       (squash),
      .ras_top_valid_i(ras_top_valid),
      .ras_top_addr_i (ras_top_addr),
      .inflight_o     (inflight),
      .in_p2_o        (in_p2),
      .result_o       (result),
      .train_read_o   (train_read)
  );

  mnu_pred_train u_pred_train (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .retire_i     (retire),
      .train_req_o  (train_req),
      .train_grant_i(train_grant),
      .train_read_i (train_read),
      .drops_o      (drops)
  );

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  // Test state
  pred_model model;
  longint cycle;
  longint unsigned rng;

  branch_s branches[Programs][$];
  longint entries[Programs][MaxEntries];
  int entry_count[Programs];
  thread_s threads[Threads];
  retire_item_s retire_queue[$];
  retire_info_t inject_queue[$];
  stage_s p1_stage;
  stage_s p2_stage;
  stage_s p3_stage;

  // Knobs
  int predict_percent;
  bit unforced_ok;
  bit forced_ok;
  bit read_ok;
  bit write_ok;
  int squash_percent;
  int trap_percent;
  int junk_percent;
  bit squash_jump;
  arbiter_e force_slot;
  int force_thread;
  logic [Threads-1:0] force_squash;

  // Observations
  pred_result_t last_result;
  logic [Threads-1:0] last_inflight;
  bit last_write_valid;
  bit last_write_l1;
  bit last_write_l2;
  int forced_with_eligible;
  int hazards_seen;
  int hazards_l2_only;
  int squash_kills;
  bit last_exact[longint];
  pred_result_t last_by_start[longint];
  pred_result_t history_last[2];
  bit history_exact[2];
  int exact_streak[Threads];

  // Random numbers
  function automatic int unsigned random_word();
    return 32'(xorshift64(rng));
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(random_word() % 100) < percent;
  endfunction

  // Programs
  function automatic void add_branch(int code, longint addr, int parcels, end_type_e kind,
                                     cond_mode_e mode, longint prev, longint target);
    branch_s b;
    int at;
    b.addr = addr;
    b.parcels = parcels;
    b.kind = kind;
    b.mode = mode;
    b.prev = prev;
    b.target = target;
    at = 0;
    while (at < branches[code].size() && branches[code][at].addr < addr) at++;
    branches[code].insert(at, b);
  endfunction

  function automatic void build_programs();
    longint offsets[$];
    longint entry_offsets[MaxEntries];
    longint base;
    longint offset;
    int parcels;
    int pick;
    end_type_e kind;
    cond_mode_e mode;

    // A loop of one conditional branch
    add_branch(ProgLoop, LoopStart + 36, 2, END_COND, COND_ALWAYS, 0, LoopStart);
    entries[ProgLoop][0]  = LoopStart;
    entry_count[ProgLoop] = 1;

    // A branch at S taken only when the previous stream started at A
    add_branch(ProgHistory, HistA + 8, 2, END_JUMP, COND_ALWAYS, 0, HistS);
    add_branch(ProgHistory, HistS + 20, 2, END_COND, COND_PREV, HistA, HistX);
    add_branch(ProgHistory, HistS + 56, 2, END_JUMP, COND_ALWAYS, 0, HistY);
    add_branch(ProgHistory, HistX + 4, 2, END_JUMP, COND_ALWAYS, 0, HistB);
    add_branch(ProgHistory, HistB + 12, 2, END_JUMP, COND_ALWAYS, 0, HistS);
    add_branch(ProgHistory, HistY, 2, END_JUMP, COND_ALWAYS, 0, HistA);
    entries[ProgHistory][0]  = HistA;
    entry_count[ProgHistory] = 1;

    // A 120-parcel stream and a 200-parcel stream, which training cuts at 128
    add_branch(ProgJoin, JoinC + 236, 2, END_COND, COND_ALWAYS, 0, JoinD);
    add_branch(ProgJoin, JoinD + 396, 2, END_COND, COND_ALWAYS, 0, JoinC);
    entries[ProgJoin][0]  = JoinC;
    entry_count[ProgJoin] = 1;

    // Random programs share one layout, so their starts meet in the same first-level rows
    for (int i = 0; i < 14; i++) begin
      offsets.push_back(longint'(random_range(8, int'(RandomSpan / 4) - 2)) * 4 + (chance(25
                        ) ? 2 : 0));
    end
    entry_offsets[0] = 0;
    for (int e = 1; e < MaxEntries; e++) begin
      entry_offsets[e] = longint'(random_range(1, int'(RandomSpan / 4) - 2)) * 4;
    end
    for (int p = ProgRandom; p < Programs; p++) begin
      base = RandomBase + 64'(p - ProgRandom) * RandomStride;
      entry_count[p] = MaxEntries;
      for (int e = 0; e < MaxEntries; e++) entries[p][e] = base + entry_offsets[e];
      foreach (offsets[i]) begin
        offset = offsets[i];
        parcels = (offset % 4 == 2) ? 1 : 2;
        pick = random_range(0, 99);
        if (pick < 45) kind = END_COND;
        else if (pick < 60) kind = END_JUMP;
        else if (pick < 70) kind = END_CALL;
        else if (pick < 80) kind = END_RET;
        else if (pick < 92) kind = END_IJUMP;
        else kind = END_ICALL;
        mode = COND_ALWAYS;
        if (kind == END_COND) begin
          pick = random_range(0, 99);
          mode = (pick < 40) ? COND_ALWAYS : (pick < 55) ? COND_NEVER : COND_HASH;
        end
        add_branch(p, base + offset, parcels, kind, mode, 0, entries[p][random_range(0, MaxEntries-1
                   )]);
      end
      add_branch(p, base + RandomSpan - 4, 2, END_JUMP, COND_ALWAYS, 0, base);
    end
  endfunction

  function automatic int mix(longint prev, longint addr);
    longint h;
    h = (prev >> 1) * 64'h9E37_79B9 + (addr >> 1) * 64'h85EB_CA6B;
    return int'((h >> 17) & 64'hFFFF);
  endfunction

  function automatic bit branch_taken(branch_s b, longint prev);
    case (b.mode)
      COND_ALWAYS: return 1'b1;
      COND_NEVER: return 1'b0;
      COND_PREV: return prev == b.prev;
      default: return mix(prev, b.addr) % 2 == 1;
    endcase
  endfunction

  function automatic longint branch_target(int code, branch_s b, longint prev);
    if (b.kind inside {END_IJUMP, END_ICALL, END_RET}) begin
      return entries[code][mix(prev, b.addr)%entry_count[code]];
    end
    return b.target;
  endfunction

  // Resolve the entry that a prediction of the given length covers
  function automatic void resolve(int code, longint start, int pred_length, longint prev,
                                  output int length, output end_type_e kind, output longint target);
    longint stop;
    stop = start + 2 * longint'(pred_length);
    for (int i = 0; i < branches[code].size(); i++) begin
      if (branches[code][i].addr >= start &&
          branches[code][i].addr + 2 * branches[code][i].parcels <= stop &&
          branch_taken(
              branches[code][i], prev
          )) begin
        length = int'((branches[code][i].addr - start) / 2) + branches[code][i].parcels;
        kind   = branches[code][i].kind;
        target = branch_target(code, branches[code][i], prev);
        return;
      end
    end
    length = pred_length;
    kind   = END_FALL;
    target = stop;
  endfunction

  function automatic void set_program(int t, int code, int entry);
    threads[t].code  = code;
    threads[t].start = VaW'(entries[code][entry]);
    threads[t].prev  = '0;
  endfunction

  // Retirements injected ahead of the program stream
  function automatic void inject(int t, longint start, logic [HistW-1:0] history, int length,
                                 end_type_e kind, longint target, int pred_length,
                                 longint pred_target, end_type_e pred_kind, pred_meta_t meta);
    retire_info_t info;
    info = '0;
    info.valid = 1'b1;
    info.thread = TidW'(t);
    info.start = VaW'(start);
    info.history = history;
    info.length = LenW'(length);
    info.end_type = kind;
    info.target = VaW'(target);
    info.pred_length = LenW'(pred_length);
    info.pred_target = VaW'(pred_target);
    info.pred_end_type = pred_kind;
    info.meta = meta;
    inject_queue.push_back(info);
  endfunction

  // Random retirements that exercise joins, filters and drops
  function automatic void inject_junk();
    int t;
    int length;
    longint start;
    end_type_e kind;
    pred_meta_t meta;
    t = random_range(0, Threads - 1);
    start = RandomBase + longint'(random_range(0, 255)) * 4;
    length = random_range(0, 9) == 0 ? 0 : random_range(1, 70);
    kind = end_type_e'(random_range(0, 7));
    meta = '0;
    if (chance(30)) begin
      meta.provider = chance(50) ? PROVIDER_L1 : PROVIDER_L2;
      meta.saturated = 1'b1;
      meta.hazard = chance(20);
      inject(t, start, HistW'(random_word()), length, kind, start + 2 * length + 8, length,
             start + 2 * length + 8, kind, meta);
    end else begin
      meta.provider  = provider_e'(random_range(0, 2));
      meta.saturated = chance(50);
      inject(t, start, HistW'(random_word()), length, kind, start + 2 * length, random_range(1, 40),
             start + 2 * length, end_type_e'(random_range(0, 6)), meta);
      // Continue the stream so that the next entry can join
      if (kind == END_FALL && chance(60)) begin
        inject(t, start + 2 * length, HistW'(random_word()), random_range(1, 80), END_COND, start,
               8, start, END_COND, meta);
      end
    end
  endfunction

  function automatic stage_s empty_stage();
    stage_s s;
    s.valid = 1'b0;
    s.is_read = 1'b0;
    s.thread = 0;
    s.index = '0;
    s.restart = 1'b0;
    s.start = '0;
    s.history = '0;
    s.prev = '0;
    s.expected.provider = PROVIDER_NONE;
    s.expected.length = 0;
    s.expected.target = '0;
    s.expected.end_type = END_FALL;
    s.expected.meta = '0;
    s.expected.l1_row = 0;
    s.expected.l2_row = 0;
    s.expected.l1_set = '0;
    s.expected.l2_set = '0;
    s.hazard = 1'b0;
    s.update_id = -1;
    s.tag = '0;
    return s;
  endfunction

  function automatic bit model_inflight(int t);
    return (p2_stage.valid && !p2_stage.is_read && p2_stage.thread == t) ||
        (p3_stage.valid && !p3_stage.is_read && p3_stage.thread == t);
  endfunction

  function automatic bit train_kind_ok(train_req_t r);
    return r.write ? write_ok : read_ok;
  endfunction

  function automatic bit rows_overlap(update_c a, update_c b);
    return a.l1_row == b.l1_row || a.l2_row == b.l2_row;
  endfunction

  // Updates that training must be able to offer now
  function automatic void expected_offer(output bit any_write, output bit any_read);
    int busy;
    bit blocked;
    any_write = 1'b0;
    any_read = 1'b0;
    busy = 0;
    foreach (model.queue[i]) begin
      if (model.queue[i].state != UPDATE_WAITING) busy++;
      if (model.queue[i].state == UPDATE_WRITING) any_write = 1'b1;
    end
    foreach (model.queue[i]) begin
      if (model.queue[i].state == UPDATE_WAITING && model.queue[i].live_from <= cycle) begin
        blocked = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (rows_overlap(model.queue[j], model.queue[i])) blocked = 1'b1;
        end
        if (!blocked && busy < 2) any_read = 1'b1;
      end
    end
  endfunction

  // Compare a P3 result with the model
  function automatic void check_result(stage_s s);
    logic [VaW-1:0] target;
    string where;
    where  = $sformatf("thread %0d start %h history %h", s.thread, s.start, s.history);
    target = s.expected.target;
    if (s.expected.end_type == END_RET && ras_top_valid[s.thread]) target = ras_top_addr[s.thread];
    check(result.valid, $sformatf("result missing for %s", where));
    if (!result.valid) return;
    check(
        result.thread == TidW'(s.thread) && result.index == s.index &&
              result.restart == s.restart && result.start == s.start &&
              result.history == s.history,
        $sformatf(
        "result identity for %s: thread %0d index %0d restart %0d start %h",
        where,
        result.thread,
        result.index,
        result.restart,
        result.start
        ));
    check(
        int'(result.length) == s.expected.length && result.end_type == s.expected.end_type &&
              result.target == target,
        $sformatf(
        "result for %s: length %0d end %s target %h, expected %0d %s %h",
        where,
        result.length,
        result.end_type.name(),
        result.target,
        s.expected.length,
        s.expected.end_type.name(),
        target
        ));
    check(
        result.meta.provider == s.expected.meta.provider &&
              result.meta.l1_hit == s.expected.meta.l1_hit &&
              result.meta.l2_hit == s.expected.meta.l2_hit &&
              (!s.expected.meta.l1_hit || result.meta.l1_way == s.expected.meta.l1_way) &&
              (!s.expected.meta.l2_hit || result.meta.l2_way == s.expected.meta.l2_way) &&
              result.meta.saturated == s.expected.meta.saturated,
        $sformatf("result meta for %s: %p, expected %p", where, result.meta, s.expected.meta));
    check(result.meta.hazard == s.hazard, $sformatf(
          "result hazard for %s: %0d, expected %0d", where, result.meta.hazard, s.hazard));
  endfunction

  // Follow the program after a prediction, and queue its retirement
  function automatic void complete_prediction(stage_s s);
    int t;
    int length;
    end_type_e kind;
    longint target;
    retire_item_s item;
    logic [VaW-1:0] predicted_target;
    bit exact;
    t = s.thread;
    predicted_target = s.expected.target;
    if (s.expected.end_type == END_RET && ras_top_valid[t]) predicted_target = ras_top_addr[t];
    resolve(threads[t].code, longint'(s.start), s.expected.length, longint'(s.prev), length, kind,
            target);
    exact = length == s.expected.length && kind == s.expected.end_type &&
        VaW'(target) == predicted_target;
    exact_streak[t] = exact ? exact_streak[t] + 1 : 0;
    last_exact[longint'(s.start)] = exact;
    last_by_start[longint'(s.start)] = result;
    if (threads[t].code == ProgHistory && longint'(s.start) == HistS) begin
      if (longint'(s.prev) == HistA) begin
        history_last[0]  = result;
        history_exact[0] = exact;
      end else if (longint'(s.prev) == HistB) begin
        history_last[1]  = result;
        history_exact[1] = exact;
      end
    end

    item.ready = cycle + longint'(random_range(1, 12));
    item.info = '0;
    item.info.valid = 1'b1;
    item.info.thread = TidW'(t);
    item.info.index = s.index;
    item.info.start = s.start;
    item.info.history = s.history;
    item.info.pred_length = LenW'(s.expected.length);
    item.info.pred_target = predicted_target;
    item.info.pred_end_type = s.expected.end_type;
    item.info.meta = s.expected.meta;
    item.info.meta.hazard = s.hazard;
    item.info.length = LenW'(length);
    item.info.end_type = kind;
    item.info.target = VaW'(target);
    if (chance(trap_percent)) begin
      item.info.length   = LenW'(random_range(0, length));
      item.info.end_type = END_TRAP;
    end else if (chance(trap_percent / 2)) begin
      item.info.length   = '0;
      item.info.end_type = end_type_e'(random_range(0, 7));
    end
    retire_queue.push_back(item);

    threads[t].prev = s.start;
    threads[t].history = hist_next(s.history, s.start);
    threads[t].start = VaW'(target);
  endfunction

  // Drive idle inputs
  task automatic drive_idle();
    req = '0;
    squash = '0;
    ras_top_valid = '0;
    ras_top_addr = '0;
    retire = '0;
    train_grant = 1'b0;
  endtask

  // One clock cycle: drive, check, then advance the model. The body runs in this one process
  // so that the cycle exists once in the compiled model, however many places ask for a step.
  bit step_request;

  always begin : cycle_process
    logic [Threads-1:0] squash_now;
    logic [Threads-1:0] eligible;
    logic [Threads-1:0] restarts;
    logic [Threads-1:0] normal;
    int normal_count;
    int choice;
    int candidates[$];
    arbiter_e slot;
    bit take_train;
    string error;
    bit write_l1;
    bit write_l2;
    int row_l1;
    int row_l2;
    bit expect_write;
    bit expect_read;
    retire_info_t retiring;

    wait (step_request);
    drive_idle();
    p1_stage = empty_stage();
    last_write_valid = 1'b0;

    // Squash threads
    squash_now = force_squash;
    for (int t = 0; t < Threads; t++) begin
      if (chance(squash_percent)) squash_now[t] = 1'b1;
    end
    for (int t = 0; t < Threads; t++) begin
      if (squash_now[t]) begin
        squash[t].valid   = 1'b1;
        squash[t].backend = chance(50);
        squash[t].index   = FtqIdxW'(random_word());
        squash[t].target  = VaW'({random_word(), random_word()});
        if (p2_stage.valid && !p2_stage.is_read && p2_stage.thread == t) begin
          p2_stage.valid = 1'b0;
          squash_kills++;
        end
        if (p3_stage.valid && !p3_stage.is_read && p3_stage.thread == t) begin
          p3_stage.valid = 1'b0;
          squash_kills++;
        end
        threads[t].restart = 1'b1;
        if (squash_jump && chance(30)) begin
          set_program(t, random_range(ProgRandom, Programs - 1), random_range(0, MaxEntries - 1));
        end
      end
    end

    // Return stack tops
    for (int t = 0; t < Threads; t++) begin
      ras_top_valid[t] = chance(50);
      ras_top_addr[t]  = VaW'({random_word(), random_word()}) & ~VaW'(1);
    end

    // Choose the P1 slot
    for (int t = 0; t < Threads; t++) begin
      eligible[t] = threads[t].active && !model_inflight(t);
    end
    for (int t = 0; t < Threads; t++) restarts[t] = eligible[t] && threads[t].restart;
    normal = eligible & ~restarts;
    normal_count = $countones(normal);
    slot = ARB_IDLE;
    choice = -1;
    take_train = 1'b0;
    if (force_slot != ARB_AUTO) begin
      slot   = force_slot;
      choice = force_thread;
    end else if (restarts != '0) begin
      slot = ARB_PREDICT;
      for (int t = Threads - 1; t >= 0; t--) if (restarts[t]) choice = t;
    end else if (train_req.valid && train_req.forced && normal_count <= 2 && forced_ok &&
                 train_kind_ok(
            train_req
        )) begin
      slot = ARB_TRAIN;
      if (normal_count > 0) forced_with_eligible++;
    end else if (normal_count > 0 && chance(predict_percent)) begin
      slot = ARB_PREDICT;
      candidates.delete();
      for (int t = 0; t < Threads; t++) if (normal[t]) candidates.push_back(t);
      choice = candidates[random_range(0, normal_count-1)];
    end else if (train_req.valid && unforced_ok && train_kind_ok(train_req)) begin
      slot = ARB_TRAIN;
    end

    if (slot == ARB_PREDICT) begin
      req.kind = SLOT_PREDICT;
      req.thread = TidW'(choice);
      req.restart = threads[choice].restart;
      req.index = threads[choice].index;
      req.start = threads[choice].start;
      req.history = threads[choice].history;
      req.l1_row = l1_index(threads[choice].start);
      req.l2_row = l2_index(threads[choice].start, threads[choice].history);
      p1_stage.valid = 1'b1;
      p1_stage.is_read = 1'b0;
      p1_stage.thread = choice;
      p1_stage.index = threads[choice].index;
      p1_stage.restart = threads[choice].restart;
      p1_stage.start = threads[choice].start;
      p1_stage.history = threads[choice].history;
      p1_stage.prev = threads[choice].prev;
      p1_stage.expected = model.lookup(threads[choice].start, threads[choice].history);
      threads[choice].restart = 1'b0;
      threads[choice].index = threads[choice].index + 1'b1;
    end else if (slot == ARB_TRAIN && train_req.valid) begin
      take_train = 1'b1;
      req.kind = train_req.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ;
      req.start = train_req.start;
      req.history = train_req.history;
      req.l1_row = train_req.l1_row;
      req.l2_row = train_req.l2_row;
      req.train = train_req;
      train_grant = 1'b1;
    end

    // Retire one entry
    retiring = '0;
    if (inject_queue.size() > 0) begin
      retiring = inject_queue.pop_front();
    end else if (retire_queue.size() > 0 && retire_queue[0].ready <= cycle) begin
      retiring = retire_queue.pop_front().info;
    end else if (chance(junk_percent)) begin
      inject_junk();
      retiring = inject_queue.pop_front();
    end
    retire = retiring;

    #1;

    // Check the outputs of this cycle
    last_inflight = inflight;
    for (int t = 0; t < Threads; t++) begin
      check(inflight[t] == model_inflight(t), $sformatf(
            "inflight of thread %0d is %0d", t, inflight[t]));
      check(in_p2[t] == (p2_stage.valid && !p2_stage.is_read && p2_stage.thread == t
                         && !squash[t].valid),
            $sformatf("P2 flag of thread %0d is %0d", t, in_p2[t]));
    end
    check(drops == 16'(model.drops), $sformatf("drops %0d, expected %0d", drops, model.drops));
    if (train_req.valid) begin
      check(train_req.forced == (model.queue.size() == QueueSlots), $sformatf(
            "forced %0d with %0d updates queued", train_req.forced, model.queue.size()));
    end
    if (model.queue.size() == 0) begin
      check(!train_req.valid, "training request with no update queued");
    end
    expected_offer(expect_write, expect_read);
    if (expect_write) begin
      check(train_req.valid && train_req.write, "an update waits to write but no write is offered");
    end else if (expect_read) begin
      check(train_req.valid && !train_req.write, "an update can read but no read is offered");
    end

    // Queue the streams closed last cycle
    model.accept_arrivals(cycle);

    // Training accesses in P1
    if (take_train && !train_req.write) begin
      p1_stage.valid = 1'b1;
      p1_stage.is_read = 1'b1;
      p1_stage.update_id = model.read_granted(train_req, cycle, error);
      p1_stage.tag = train_req.tag;
      p1_stage.expected = model.lookup(train_req.start, train_req.history);
      check(error == "", error);
    end else if (take_train) begin
      model.write_granted(train_req, error, write_l1, row_l1, write_l2, row_l2);
      check(error == "", error);
      last_write_valid = 1'b1;
      last_write_l1 = write_l1;
      last_write_l2 = write_l2;
      if (p2_stage.valid && !p2_stage.is_read &&
          ((write_l1 && row_l1 == p2_stage.expected.l1_row) ||
           (write_l2 && row_l2 == p2_stage.expected.l2_row))) begin
        p2_stage.hazard = 1'b1;
        hazards_seen++;
        if (!(write_l1 && row_l1 == p2_stage.expected.l1_row)) hazards_l2_only++;
      end
      if (p3_stage.valid && !p3_stage.is_read &&
          ((write_l1 && row_l1 == p3_stage.expected.l1_row) ||
           (write_l2 && row_l2 == p3_stage.expected.l2_row))) begin
        p3_stage.hazard = 1'b1;
        hazards_seen++;
        if (!(write_l1 && row_l1 == p3_stage.expected.l1_row)) hazards_l2_only++;
      end
    end

    // P3
    last_result = result;
    if (p3_stage.valid && !p3_stage.is_read) begin
      check_result(p3_stage);
      if (result.valid) complete_prediction(p3_stage);
    end else begin
      check(!result.valid, $sformatf("unexpected result for thread %0d", result.thread));
    end
    if (p3_stage.valid && p3_stage.is_read) begin
      check(train_read.valid && train_read.tag == p3_stage.tag, $sformatf(
            "training read data missing or tag %0d, expected %0d", train_read.tag, p3_stage.tag));
      check(train_read.l1_set == p3_stage.expected.l1_set, $sformatf(
            "training read of first-level row %0d: %h, expected %h",
            p3_stage.expected.l1_row,
            train_read.l1_set,
            p3_stage.expected.l1_set
            ));
      check(train_read.l2_set == p3_stage.expected.l2_set, $sformatf(
            "training read of second-level row %0d: %h, expected %h",
            p3_stage.expected.l2_row,
            train_read.l2_set,
            p3_stage.expected.l2_set
            ));
      model.read_returned(p3_stage.update_id);
    end else begin
      check(!train_read.valid, "unexpected training read data");
    end

    // Assemble this cycle's retirement
    if (retiring.valid) model.retire(retiring);

    // Advance the pipeline
    p3_stage = p2_stage;
    p2_stage = p1_stage;
    force_slot = ARB_AUTO;
    force_squash = '0;

    @(posedge clk);
    #1;
    cycle++;
    step_request = 1'b0;
  end

  task automatic step();
    step_request = 1'b1;
    wait (!step_request);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Reset in the middle of traffic, then leave the first cycle after it to the caller
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    drive_idle();
    model.reset();
    p1_stage = empty_stage();
    p2_stage = empty_stage();
    p3_stage = empty_stage();
    retire_queue.delete();
    inject_queue.delete();
    for (int t = 0; t < Threads; t++) threads[t].restart = 1'b0;
    repeat (cycles) begin
      #1;
      check(!train_req.valid && !result.valid && !train_read.valid && inflight == '0 && drops == '0,
            "outputs active in reset");
      @(posedge clk);
      #1;
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  function automatic bit training_idle();
    return model.queue.size() == 0 && model.incoming.size() == 0 && retire_queue.size() == 0 &&
        inject_queue.size() == 0 && !p1_stage.valid && !p2_stage.valid && !p3_stage.valid;
  endfunction

  // Stop predictions and let training finish
  task automatic quiesce(string why);
    int waited;
    for (int t = 0; t < Threads; t++) threads[t].active = 1'b0;
    unforced_ok = 1'b1;
    forced_ok = 1'b1;
    read_ok = 1'b1;
    write_ok = 1'b1;
    squash_percent = 0;
    junk_percent = 0;
    waited = 0;
    while (!training_idle() && waited < 2000) begin
      step();
      waited++;
    end
    check(training_idle(), $sformatf("training did not drain (%s)", why));
    check(!train_req.valid, $sformatf("training request left after draining (%s)", why));
  endtask

  // Close every stream still open in assembly
  task automatic flush_open(string why);
    quiesce(why);
    for (int t = 0; t < Threads; t++) begin
      if (model.open_valid[t]) inject(t, 64'h7F_0000, '0, 0, END_TRAP, 0, 0, 0, END_FALL, '0);
    end
    quiesce(why);
  endtask

  task automatic wait_for_write(longint start, string why);
    int waited;
    bit ready;
    waited = 0;
    ready  = 1'b0;
    while (!ready && waited < 200) begin
      step();
      waited++;
      foreach (model.queue[i]) begin
        if (model.queue[i].state == UPDATE_WRITING && model.queue[i].stream.start == VaW'(start)) begin
          ready = 1'b1;
        end
      end
    end
    check(ready, $sformatf("no write became ready (%s)", why));
  endtask

  task automatic predict_now(int t);
    force_slot   = ARB_PREDICT;
    force_thread = t;
  endtask

  task automatic train_now(longint start);
    check(train_req.valid && train_req.write && train_req.start == VaW'(start),
          "directed write not offered");
    force_slot = ARB_TRAIN;
  endtask

  task automatic report_phase(string name, int passed_before, int failed_before);
    $display("[%0d] %s: %0d checks passed, %0d failed", cycle, name, passed - passed_before,
             failed - failed_before);
  endtask

  // Phase: access in the first cycle after reset
  task automatic test_first_cycle();
    int p0;
    int f0;
    p0 = passed;
    f0 = failed;
    set_program(0, ProgLoop, 0);
    predict_now(0);
    inject(1, LoopStart + 64'h400, '0, 12, END_JUMP, LoopStart, 0, 0, END_FALL, '0);
    step();
    run(3);
    check(last_by_start.exists(LoopStart
          ) && last_by_start[LoopStart].meta.provider == PROVIDER_NONE,
          "first prediction after reset is not a fall-through");
    quiesce("first cycle");
    report_phase("first cycle after reset", p0, f0);
  endtask

  // Phase: a loop stream becomes an exact first-level hit
  task automatic test_loop();
    int p0;
    int f0;
    p0 = passed;
    f0 = failed;
    set_program(0, ProgLoop, 0);
    threads[0].active = 1'b1;
    predict_percent   = 50;
    run(300);
    check(
        last_by_start[LoopStart].meta.provider == PROVIDER_L1 &&
              last_by_start[LoopStart].meta.l1_hit && !last_by_start[LoopStart].meta.l2_hit,
        "loop stream is not a first-level hit");
    check(
        last_by_start[LoopStart].length == 20 && last_by_start[LoopStart].end_type == END_COND &&
              last_by_start[LoopStart].target == VaW'(LoopStart) && last_exact[LoopStart],
        "loop stream is not predicted exactly");
    check(last_by_start[LoopStart].meta.saturated, "loop stream counter is not saturated");
    check(exact_streak[0] >= 20, $sformatf(
          "only %0d exact loop predictions in a row", exact_streak[0]));
    quiesce("loop");
    report_phase("loop stream learns", p0, f0);
  endtask

  // Phase: a stream whose end depends on the path becomes a second-level hit
  task automatic test_history();
    int p0;
    int f0;
    p0 = passed;
    f0 = failed;
    set_program(1, ProgHistory, 0);
    threads[1].history = '0;
    threads[1].active = 1'b1;
    predict_percent = 50;
    run(1500);
    for (int c = 0; c < 2; c++) begin
      check(history_last[c].meta.provider == PROVIDER_L2 && history_exact[c], $sformatf(
            "path-dependent stream in context %0d: provider %s exact %0d",
            c,
            history_last[c].meta.provider.name(),
            history_exact[c]
            ));
    end
    check(
        history_last[0].end_type == END_COND && history_last[0].length == 12 &&
              history_last[1].end_type == END_JUMP && history_last[1].length == 30,
        "path-dependent stream learned the wrong ends");
    quiesce("history");
    report_phase("path-dependent stream learns", p0, f0);
  endtask

  // Phase: fall-through pieces join into one stream, cut at 128 parcels
  task automatic test_join();
    int p0;
    int f0;
    p0 = passed;
    f0 = failed;
    set_program(2, ProgJoin, 0);
    threads[2].active = 1'b1;
    predict_percent   = 50;
    run(1500);
    check(last_by_start.exists(JoinC
          ) && last_by_start[JoinC].length == 120 && last_by_start[JoinC].end_type == END_COND &&
              last_exact[JoinC],
          "joined 120-parcel stream not learned");
    check(last_by_start.exists(JoinD
          ) && last_by_start[JoinD].length == 128 && last_by_start[JoinD].end_type == END_FALL &&
              last_exact[JoinD],
          "200-parcel stream not cut at 128 parcels");
    check(last_by_start.exists(JoinD + 256
          ) && last_by_start[JoinD+256].length == 72 &&
              last_by_start[JoinD+256].end_type == END_COND && last_exact[JoinD+256],
          "rest of the 200-parcel stream not learned");
    quiesce("join");
    report_phase("joined streams learn", p0, f0);
  endtask

  // Phase: squash in every stage
  task automatic test_squash();
    int p0;
    int f0;
    p0 = passed;
    f0 = failed;
    for (int stage = 0; stage < 5; stage++) begin
      set_program(0, ProgLoop, 0);
      predict_now(0);
      if (stage == 0) force_squash[0] = 1'b1;
      step();
      if (stage == 1) force_squash[0] = 1'b1;
      if (stage == 4) force_squash[1] = 1'b1;
      step();
      check(last_inflight[0] == (stage != 1), $sformatf(
            "inflight after a squash at stage %0d", stage));
      if (stage == 2) force_squash[0] = 1'b1;
      step();
      check(last_result.valid == (stage != 1 && stage != 2), $sformatf(
            "result after a squash at stage %0d", stage));
      if (stage == 3) force_squash[0] = 1'b1;
      step();
      run(3);
      quiesce("squash");
    end
    report_phase("squash in P1, P2, P3, after P3 and of another thread", p0, f0);
  endtask

  // Phase: a training write to a row that a prediction in P2 or P3 has read
  task automatic test_hazard();
    int p0;
    int f0;
    int accepted;
    pred_meta_t meta;
    logic [HistW-1:0] hist_one;
    logic [HistW-1:0] hist_two;
    longint other;
    p0 = passed;
    f0 = failed;
    flush_open("hazard");

    // First-level writes in P2, in P3, and in P3 with a squash of the thread
    for (int variant = 0; variant < 3; variant++) begin
      accepted = model.count_accepted;
      write_ok = 1'b0;
      inject(3, LoopStart, HistW'(variant), 10, END_JUMP, LoopStart + 64'h80, 0, 0, END_FALL, '0);
      wait_for_write(LoopStart, "first-level hazard");
      set_program(0, ProgLoop, 0);
      predict_now(0);
      step();
      if (variant == 0) train_now(LoopStart);
      step();
      if (variant == 0) begin
        check(last_write_valid && last_write_l1, "directed first-level write did not happen");
      end else begin
        train_now(LoopStart);
        if (variant == 2) force_squash[0] = 1'b1;
      end
      step();
      if (variant != 0) begin
        check(last_write_valid && last_write_l1, "directed first-level write did not happen");
      end
      if (variant == 2) begin
        check(!last_result.valid, "squashed prediction written despite the write");
      end else begin
        check(last_result.valid && last_result.meta.hazard && last_result.meta.l1_hit, $sformatf(
              "hazard not flagged for a write in P%0d", variant + 2));
      end
      flush_open("hazard");
      check(model.count_accepted - accepted == ((variant == 2) ? 1 : 2), $sformatf(
            "hazard-flagged stream filtered (variant %0d)", variant));
    end

    // Second-level write only
    hist_one = 20'h12345;
    hist_two = 20'h5A5A1;
    meta = '0;
    inject(3, JoinC + 64'h800, hist_one, 8, END_JUMP, JoinC, 0, 0, END_FALL, meta);
    meta.provider = PROVIDER_L1;
    inject(3, JoinC + 64'h800, hist_one, 8, END_JUMP, JoinC, 0, 0, END_FALL, meta);
    inject(3, JoinC + 64'h800, hist_one, 8, END_JUMP, JoinC, 0, 0, END_FALL, meta);
    flush_open("second-level setup");
    meta.provider = PROVIDER_L2;
    write_ok = 1'b0;
    inject(3, JoinC + 64'h800, hist_two, 8, END_JUMP, JoinC, 0, 0, END_FALL, meta);
    wait_for_write(JoinC + 64'h800, "second-level hazard");
    threads[3].code = ProgJoin;
    threads[3].start = VaW'(JoinC + 64'h800);
    threads[3].history = hist_two;
    predict_now(3);
    step();
    train_now(JoinC + 64'h800);
    step();
    check(last_write_valid && !last_write_l1 && last_write_l2,
          "directed write is not second-level only");
    step();
    check(last_result.valid && last_result.meta.hazard && last_result.meta.provider == PROVIDER_L1,
          "hazard not flagged for a second-level write");
    flush_open("second-level hazard");

    // A write to other rows leaves the prediction alone
    other = LoopStart + 64'h100;
    write_ok = 1'b0;
    inject(3, other, '0, 6, END_JUMP, other + 64'h40, 0, 0, END_FALL, '0);
    wait_for_write(other, "unrelated write");
    set_program(0, ProgLoop, 0);
    predict_now(0);
    step();
    train_now(other);
    step();
    step();
    check(last_result.valid && !last_result.meta.hazard, "hazard flagged for an unrelated row");
    quiesce("unrelated write");
    report_phase("training write against predictions in P2 and P3", p0, f0);
  endtask

  // Train one stream, then predict an aliased start on another thread
  task automatic alias_case(string name, longint trained, logic [HistW-1:0] trained_history,
                            provider_e trained_provider, int length, end_type_e kind,
                            longint target, longint aliased, logic [HistW-1:0] aliased_history,
                            provider_e provider, longint expected_target);
    pred_meta_t meta;
    flush_open(name);
    meta = '0;
    meta.provider = trained_provider;
    inject(1, trained, trained_history, length, kind, target, 0, 0, END_FALL, meta);
    flush_open(name);

    threads[3].code = ProgLoop;
    threads[3].start = VaW'(aliased);
    threads[3].history = aliased_history;
    threads[3].prev = '0;
    predict_now(3);
    run(3);
    check(last_result.valid && last_result.start == VaW'(aliased), $sformatf(
          "%s: no result for the aliased start %h", name, aliased));
    check(last_result.meta.provider == provider && int'(last_result.length) == length &&
              last_result.end_type == kind && last_result.target == VaW'(expected_target),
          $sformatf(
          "%s: provider %s length %0d end %s target %h, expected %s %0d %s %h",
          name,
          last_result.meta.provider.name(),
          last_result.length,
          last_result.end_type.name(),
          last_result.target,
          provider.name(),
          length,
          kind.name(),
          VaW'(expected_target)
          ));
    quiesce(name);
  endtask

  // Phase: predictions from rows that another stream trained
  task automatic test_alias();
    int p0;
    int f0;
    longint first_a;
    longint first_b;
    longint second_a;
    longint second_b;
    longint jump_a;
    longint jump_b;
    logic [HistW-1:0] history_a;
    logic [HistW-1:0] history_b;
    p0 = passed;
    f0 = failed;

    // Pick starts that alias in the first level, or in the second level alone
    first_a = 64'h0000_0050_01F0;
    first_b = first_a + 64'h0000_0100_0000;
    second_a = 64'h0000_0060_0100;
    second_b = second_a ^ 64'h0000_0020_1000;
    history_a = 20'h0_1234;
    history_b = history_a ^ 20'h0_2004;
    jump_a = 64'h0000_0070_0080;
    jump_b = jump_a + 64'h0000_4000_0000;

    // Check the aliases
    check(l1_index(VaW'(first_a)) == l1_index(VaW'(first_b)) &&
              l1_tag(VaW'(first_a)) == l1_tag(VaW'(first_b)) &&
              l1_index(VaW'(jump_a)) == l1_index(VaW'(jump_b)) &&
              l1_tag(VaW'(jump_a)) == l1_tag(VaW'(jump_b)),
          "first-level alias: starts differ in row or tag");
    check(l2_index(VaW'(second_a), history_a) == l2_index(VaW'(second_b), history_b) &&
              l2_tag(VaW'(second_a), history_a) == l2_tag(VaW'(second_b), history_b) &&
              l1_index(VaW'(second_a)) == l1_index(VaW'(second_b)) &&
              l1_tag(VaW'(second_a)) != l1_tag(VaW'(second_b)),
          "second-level alias: starts do not alias in the second level alone");

    // Fall-through ends follow the predicting start, across a 512-byte carry
    alias_case("first-level fall-through alias", first_a, 20'h0_0077, PROVIDER_NONE, 100, END_FALL,
               first_a + 200, first_b, 20'h0_0555, PROVIDER_L1, first_b + 200);
    alias_case("second-level fall-through alias", second_a, history_a, PROVIDER_L2, 40, END_FALL,
               second_a + 80, second_b, history_b, PROVIDER_L2, second_b + 80);

    // A taken end keeps the stored target
    alias_case("first-level jump alias", jump_a, 20'h0_0099, PROVIDER_NONE, 6, END_JUMP,
               64'h0000_0070_0400, jump_b, 20'h0_0AAA, PROVIDER_L1, 64'h0000_0070_0400);
    report_phase("aliased rows", p0, f0);
  endtask

  // Phase: full queue, forced requests and drops
  task automatic test_queue_full();
    int p0;
    int f0;
    int drops_before;
    int forced_before;
    int double_before;
    int waited;
    p0 = passed;
    f0 = failed;
    flush_open("queue full");
    drops_before = model.drops;
    read_ok = 1'b0;
    write_ok = 1'b0;
    for (int k = 0; k < 10; k++) begin
      inject(3, 64'h70_0000 + k * 64'h44, HistW'(k), 8, END_JUMP, 64'h70_0000, 0, 0, END_FALL, '0);
    end
    run(14);
    check(int'(drops) == drops_before + 2, $sformatf("drops %0d after ten updates", drops));
    check(train_req.valid && train_req.forced, "full queue does not force its request");

    // Two streams closed by one retirement into a full queue
    inject(3, 64'h71_0000, '0, 10, END_FALL, 64'h71_0014, 0, 0, END_FALL, '0);
    inject(3, 64'h72_0000, '0, 6, END_JUMP, 64'h71_0000, 0, 0, END_FALL, '0);
    run(4);
    check(int'(drops) == drops_before + 4,
          "a retirement that closes two streams is not dropped twice");

    // Let one update finish, then close two streams into the one free slot
    double_before = model.count_double_one_free;
    read_ok = 1'b1;
    write_ok = 1'b1;
    waited = 0;
    while (model.queue.size() == QueueSlots && waited < 100) begin
      step();
      waited++;
    end
    read_ok  = 1'b0;
    write_ok = 1'b0;
    check(model.queue.size() == QueueSlots - 1, "queue did not reach one free slot");
    inject(3, 64'h73_0000, '0, 10, END_FALL, 64'h73_0014, 0, 0, END_FALL, '0);
    inject(3, 64'h74_0000, '0, 6, END_JUMP, 64'h73_0000, 0, 0, END_FALL, '0);
    run(4);
    check(model.count_double_one_free > double_before, "two streams did not meet one free slot");
    check(int'(drops) == drops_before + 5, $sformatf("drops %0d with one free slot", drops));

    // Forced training beside threads that want every slot
    forced_before = forced_with_eligible;
    read_ok = 1'b1;
    write_ok = 1'b1;
    unforced_ok = 1'b0;
    predict_percent = 100;
    for (int t = 0; t < Threads; t++) begin
      set_program(t, ProgRandom + t, 0);
      threads[t].active = 1'b1;
    end
    run(400);
    check(forced_with_eligible > forced_before, "forced training never took a slot");

    // Forced requests stop once the queue has room again
    for (int t = 0; t < Threads; t++) threads[t].active = 1'b0;
    waited = 0;
    while ((retire_queue.size() > 0 || model.incoming.size() > 0 ||
            model.queue.size() == QueueSlots) && waited < 1000) begin
      step();
      waited++;
    end
    run(20);
    check(model.queue.size() < QueueSlots && !train_req.forced, $sformatf(
          "%0d updates left once forcing stopped", model.queue.size()));
    quiesce("queue full");
    report_phase("queue full, forced requests and drops", p0, f0);
  endtask

  // Phase: random traffic with resets
  task automatic test_random(int segments, int segment_cycles);
    int p0;
    int f0;
    int reset_at;
    p0 = passed;
    f0 = failed;
    for (int t = 0; t < Threads; t++) set_program(t, ProgRandom + t, 0);
    for (int seg = 0; seg < segments; seg++) begin
      predict_percent = random_range(3, 10) * 10;
      unforced_ok = chance(90);
      forced_ok = chance(95);
      read_ok = chance(85);
      write_ok = chance(85);
      squash_percent = random_range(0, 6);
      trap_percent = random_range(0, 6);
      junk_percent = (random_range(0, 2) == 0) ? 0 : random_range(5, 30);
      squash_jump = 1'b1;
      for (int t = 0; t < Threads; t++) threads[t].active = chance(85);
      reset_at = (seg % 6 == 5) ? random_range(50, segment_cycles - 50) : -1;
      for (int c = 0; c < segment_cycles; c++) begin
        if (c == reset_at) begin
          $display("[%0d] reset in mid-traffic (%0d updates queued)", cycle, model.queue.size());
          apply_reset(random_range(1, 4));
          set_program(0, ProgRandom, 0);
          threads[0].active = 1'b1;
          predict_now(0);
          inject(2, RandomBase, '0, 9, END_COND, RandomBase + 64'h40, 0, 0, END_FALL, '0);
        end
        step();
      end
      $display("[%0d] random segment %0d: %0d updates accepted, %0d dropped, %0d writes", cycle,
               seg, model.count_accepted, model.count_dropped, model.count_writes);
    end
    squash_jump  = 1'b0;
    trap_percent = 0;
    quiesce("random");
    report_phase("random traffic", p0, f0);
  endtask

  // Phase: the drop counter saturates
  task automatic test_drop_saturation();
    int p0;
    int f0;
    int k;
    p0 = passed;
    f0 = failed;
    flush_open("drop counter");
    read_ok = 1'b0;
    write_ok = 1'b0;
    k = 0;
    while (drops != 16'hFFFF && k < 70000) begin
      inject(k % Threads, 64'h75_0000 + 64'(k % 64) * 4, '0, 4, END_JUMP, 64'h75_0000, 0, 0,
             END_FALL, '0);
      step();
      if (k % 16384 == 0) $display("[%0d] drop counter at %0d", cycle, drops);
      k++;
    end
    run(10);
    check(drops == 16'hFFFF && model.drops == DropMax, $sformatf("drop counter %0d", drops));
    quiesce("drop counter");
    check(drops == 16'hFFFF, "saturated drop counter moved");
    report_phase("drop counter saturates", p0, f0);
  endtask

  initial begin
    int unsigned seed;
    // Take the simulator's seed unless the run names its own
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    rng = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'hBF58_476D_1CE4_E5B9;
    model = new();
    cycle = 0;
    report_limit = ReportLimit;
    predict_percent = 50;
    unforced_ok = 1'b1;
    forced_ok = 1'b1;
    read_ok = 1'b1;
    write_ok = 1'b1;
    squash_percent = 0;
    trap_percent = 0;
    junk_percent = 0;
    squash_jump = 1'b0;
    force_slot = ARB_AUTO;
    force_thread = 0;
    force_squash = '0;
    forced_with_eligible = 0;
    hazards_seen = 0;
    hazards_l2_only = 0;
    squash_kills = 0;
    for (int t = 0; t < Threads; t++) begin
      threads[t] = '{default: 0};
      exact_streak[t] = 0;
    end
    history_last[0] = '0;
    history_last[1] = '0;
    history_exact[0] = 1'b0;
    history_exact[1] = 1'b0;
    last_result = '0;
    build_programs();
    $display("stream predictor unit test, seed %0d", seed);

    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);
    #1;
    apply_reset(2);

    test_first_cycle();
    test_loop();
    test_history();
    test_join();
    test_squash();
    test_hazard();
    test_alias();
    test_queue_full();
    test_random(60, 1000);
    test_drop_saturation();

    $display("coverage: %0d streams closed, %0d filtered, %0d joins, %0d accepted, %0d dropped",
             model.count_closed, model.count_filtered, model.count_joined, model.count_accepted,
             model.count_dropped);
    $display("coverage: %0d reads, %0d writes (%0d first level, %0d second level), %0d unchanged",
             model.count_reads, model.count_writes, model.count_l1_writes, model.count_l2_writes,
             model.count_no_change);
    $display("coverage: %0d allocations, %0d replacements, %0d hazards (%0d second level only)",
             model.count_allocated, model.count_replaced, hazards_seen, hazards_l2_only);
    $display(
        "coverage: %0d squash kills, %0d forced grants beside eligible threads, %0d double arrivals at one free slot",
        squash_kills, forced_with_eligible, model.count_double_one_free);
    finish_test("stream predictor unit test");
  end

endmodule
