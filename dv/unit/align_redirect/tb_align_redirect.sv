// Aligner predecode redirect testbench

module tb_align_redirect;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int Windows = MnuDefaultCfg.align_windows;
  localparam int MaxEntries = 4;
  localparam int CaseLimit = 700;
  localparam int TailCycles = 12;

  typedef logic [VaW-1:0] addr_t;
  typedef logic [VaW-1:5] window_t;
  typedef logic [FtqIdxW+VaW-6:0] window_key_t;

  // Predicted FTQ entry
  typedef struct {
    addr_t start;
    int length;
    end_type_e end_type;
    addr_t target;
  } pred_t;

  // Entries that follow one restart, with the timing of its P3 write and first window
  typedef struct {
    pred_t entry[MaxEntries];
    int count;
    int p3_delay;
    int window_delay;
    bit tight;
    bit early;
    bit recut;
    bit gate;
  } stream_t;

  // Instruction expected on the slot port
  typedef struct {
    addr_t pc;
    logic [31:0] raw;
    int index;
    int size;
    bit flag;
    bit required;
    bit redirecting;
  } inst_t;

  // Predecode redirect expected from the aligner
  typedef struct {
    int index;
    int length;
    end_type_e end_type;
    addr_t target;
    addr_t pc;
    window_t window;
    bit overlong;
    bit tight;
    bit recut;
  } raise_t;

  // Window waiting for a fetch port
  typedef struct {
    int index;
    window_t window;
    bit restart;
    bit spec;
    int earliest;
    int gate;
  } fetch_t;

  // Back-end squash placed on the squash bus in a given cycle, with the streams that follow it
  typedef struct {
    int thread;
    int cycle;
    int index;
    addr_t target;
    bit flush;
    bit stop;
    stream_t plan[2];
    int plans;
  } backend_t;

  // ---------------------------------------------------------------------------
  // Design under test and the F4 accept logic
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
  be_slot_t [Threads-1:0][Lanes-1:0] slot;
  logic [Threads-1:0][TakeW-1:0] accept;

  mnu_align u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .resp_i       (resp),
    .epoch_i      (epoch_in),
    .squash_i     (squash),
    .result_i     (result),
    .rd_req_o     (rd_req),
    .rd_resp_i    (rd_resp),
    .extend_o     (extend),
    .free_o       (free),
    .free_hot_o   (free_hot),
    .group_o      (group),
    .take_i       (take),
    .held_o       (held),
    .pd_redirect_o(raise)
  );

  for (genvar t = 0; t < Threads; t++) begin : g_accept
    mnu_pd_check u_pd_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .group_i(group[t]),
      .slot_o (slot[t]),
      .take_o (accept[t])
    );
  end

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  int cycle = 0;
  longint unsigned rng_state;
  logic [15:0] memory[logic [VaW+1:0]];
  addr_t region_next;

  bit running[Threads];
  bit broken[Threads];
  stream_t plan_q[Threads][$];
  inst_t exp_q[Threads][$];
  raise_t raise_q[Threads][$];
  fetch_t fetch_q[Threads][$];
  int arrival[Threads][window_key_t];
  int taken_total[Threads];
  int last_taken_index[Threads];
  logic [EpochW-1:0] epoch[Threads];
  int ready_percent[Threads];
  int hold_until[Threads];
  squash_t squash_next[Threads];
  backend_t backend_q[$];
  bit p3_busy[int];

  // FTQ model
  bit ftq_valid[Threads][FtqDepth];
  bit ftq_known[Threads][FtqDepth];
  addr_t ftq_start[Threads][FtqDepth];
  int ftq_length[Threads][FtqDepth];
  addr_t ftq_target[Threads][FtqDepth];
  end_type_e ftq_end[Threads][FtqDepth];

  // Restart waiting for its P3 write
  bit pending_valid[Threads];
  stream_t pending_stream[Threads];
  int pending_base[Threads];
  int pending_gate[Threads];
  int p3_cycle[Threads];
  bit p3_now[Threads];
  int p3_written[Threads];
  int last_squash[Threads];

  // Redirecting instruction due on the group in the squash cycle
  bit seen_armed[Threads];
  addr_t seen_pc[Threads];
  int seen_index[Threads];
  int seen_cycle[Threads];

  // Old-epoch windows still in flight after a squash
  bit zombie_armed[Threads];
  window_t zombie_window[Threads];
  int zombie_index[Threads];
  int zombie_cycle[Threads];
  logic [EpochW-1:0] zombie_epoch[Threads];
  int zombie_percent;

  // Events
  int raises_total;
  int raise_pairs;
  int raise_quads;
  int raises_dropped;
  int raises_beside_squash;
  int raises_at_p3;
  int flags_checked;
  int zombies_sent;
  int unknown_lanes;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  function automatic int unsigned rnd();
    return xorshift64(rng_state);
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Program image
  // ---------------------------------------------------------------------------
  function automatic logic [VaW+1:0] key_of(int t, addr_t address);
    return {2'(t), address};
  endfunction

  // Fill a parcel nobody wrote with a 16-bit instruction that transfers no control
  // c.addiw is there on purpose: its encoding is c.jal in RV32 and must not be taken for a call.
  function automatic logic [15:0] filler_at(addr_t address);
    logic [4:0] imm;
    imm = address[5:1] ^ address[10:6];
    case (address[8:7])
      2'd0: return 16'h4001 | {3'b0, address[6], 5'b0, imm, 2'b0};
      2'd1: return 16'h2001 | {6'b0, 2'b01, address[3:1], imm, 2'b0};
      2'd2: return 16'h0001 | {3'b0, 1'b0, 5'b0, imm, 2'b0};
      default: return 16'h4001 | {3'b0, 1'b1, 5'b0, imm, 2'b0};
    endcase
  endfunction

  function automatic logic [15:0] parcel_at(int t, addr_t address);
    if (memory.exists(key_of(t, address))) return memory[key_of(t, address)];
    return filler_at(address);
  endfunction

  function automatic void put16(int t, addr_t pc, logic [15:0] value);
    memory[key_of(t, pc)] = value;
  endfunction

  function automatic void put32(int t, addr_t pc, logic [31:0] value);
    memory[key_of(t, pc)] = value[15:0];
    memory[key_of(t, pc + 2)] = value[31:16];
  endfunction

  function automatic bit is32_at(int t, addr_t pc);
    return parcel_at(t, pc)[1:0] == 2'b11;
  endfunction

  function automatic logic [31:0] raw_at(int t, addr_t pc);
    if (is32_at(t, pc)) return {parcel_at(t, pc + 2), parcel_at(t, pc)};
    return {16'h0, parcel_at(t, pc)};
  endfunction

  function automatic logic [WindowBits-1:0] window_data(int t, window_t window);
    logic [WindowBits-1:0] data;
    for (int j = 0; j < WindowParcels; j++) data[16*j+:16] = parcel_at(t, {window, 4'(j), 1'b0});
    return data;
  endfunction

  // Encodings
  function automatic logic [31:0] enc_jal(int rd, int offset);
    logic [20:0] imm;
    imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'(rd), 7'h6f};
  endfunction

  function automatic logic [31:0] enc_beq(int offset);
    logic [12:0] imm;
    imm = 13'(offset);
    return {imm[12], imm[10:5], 5'd0, 5'd0, 3'b000, imm[4:1], imm[11], 7'h63};
  endfunction

  function automatic logic [15:0] enc_cj(int offset);
    logic [11:0] imm;
    imm = 12'(offset);
    return {3'b101, imm[11], imm[4], imm[9:8], imm[10], imm[6], imm[7], imm[3:1], imm[5], 2'b01};
  endfunction

  function automatic logic [31:0] enc_addi(addr_t pc);
    return {pc[12:1], 5'd0, 3'b000, 5'(8 + pc[3:1]), 7'h13};
  endfunction

  // Classify an instruction as the RISC-V specification defines it
  function automatic void classify(logic [31:0] raw, addr_t pc, output end_type_e kind,
                                   output addr_t direct);
    kind = END_FALL;
    direct = pc + ((raw[1:0] == 2'b11) ? 4 : 2);
    if (raw[1:0] == 2'b11) begin
      case (raw[6:0])
        7'h6f: begin
          kind = ((raw[11:7] == 5'd1) || (raw[11:7] == 5'd5)) ? END_CALL : END_JUMP;
          direct = pc + addr_t'({{27{raw[31]}}, raw[31], raw[19:12], raw[20], raw[30:21], 1'b0});
        end
        7'h63: begin
          kind = END_COND;
          direct = pc + addr_t'({{35{raw[31]}}, raw[31], raw[7], raw[30:25], raw[11:8], 1'b0});
        end
        7'h67: kind = END_IJUMP;
        default: kind = END_FALL;
      endcase
    end else if ((raw[1:0] == 2'b01) && (raw[15:13] == 3'b101)) begin
      kind = END_JUMP;
      direct = pc + addr_t'({{36{raw[12]}}, raw[12], raw[8], raw[10:9], raw[6], raw[7], raw[2],
                             raw[11], raw[5:3], 1'b0});
    end else if ((raw[1:0] == 2'b01) && (raw[15:14] == 2'b11)) begin
      kind = END_COND;
    end else if ((raw[1:0] == 2'b10) && (raw[15:13] == 3'b100) && (raw[6:2] == 5'd0)
                 && (raw[11:7] != 5'd0)) begin
      kind = END_IJUMP;
    end
  endfunction

  // Take a fresh address range of 64 KB for a thread
  function automatic addr_t fresh_region(int t);
    region_next += 48'h1_0000;
    return region_next + addr_t'(t) * 48'h100_0000;
  endfunction

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  function automatic stream_t blank_stream();
    stream_t s;
    for (int k = 0; k < MaxEntries; k++) begin
      s.entry[k].start = '0;
      s.entry[k].length = 0;
      s.entry[k].end_type = END_FALL;
      s.entry[k].target = '0;
    end
    s.count = 0;
    s.p3_delay = 2;
    s.window_delay = 2;
    s.tight = 1'b0;
    s.early = 1'b0;
    s.recut = 1'b0;
    s.gate = 1'b0;
    return s;
  endfunction

  // Length in parcels of whole instructions from pc, at least the given amount
  function automatic int whole_length(int t, addr_t pc, int parcels);
    int length;
    length = 0;
    while (length < parcels) length += is32_at(t, pc + addr_t'(2 * length)) ? 2 : 1;
    return length;
  endfunction

  function automatic void add_entry(ref stream_t s, input addr_t start, input int length,
                                    input end_type_e end_type,
                                    input addr_t target);
    s.entry[s.count].start = start;
    s.entry[s.count].length = length;
    s.entry[s.count].end_type = end_type;
    s.entry[s.count].target = (end_type == END_FALL) ? start + addr_t'(2 * length) : target;
    s.count++;
  endfunction

  // Fall-through entries from pc over whatever the image holds
  function automatic stream_t plain_stream(int t, addr_t pc, int entries);
    stream_t s;
    s = blank_stream();
    for (int k = 0; k < entries; k++) begin
      int length;
      length = whole_length(t, pc, 4 + int'(rnd() % 8));
      add_entry(s, pc, length, END_FALL, '0);
      pc += addr_t'(2 * length);
    end
    return s;
  endfunction

  // Continue a stream with fall-through entries after its last one
  function automatic void extend_stream(int t, ref stream_t s, input int entries);
    addr_t pc;
    pred_t last;
    last = s.entry[s.count-1];
    pc = (last.end_type == END_FALL) ? last.start + addr_t'(2 * last.length) : last.target;
    for (int k = 0; k < entries && s.count < MaxEntries; k++) begin
      int length;
      length = whole_length(t, pc, 6);
      add_entry(s, pc, length, END_FALL, '0);
      pc += addr_t'(2 * length);
    end
  endfunction

  // Walk a stream as the interface specification defines delivery and predecode redirects
  function automatic void expect_stream(int t, stream_t s, int base, output int gate);
    int ahead;
    int kept;
    bit stop;
    ahead = exp_q[t].size();
    kept = 0;
    stop = 1'b0;
    gate = -1;
    for (int k = 0; k < s.count && !stop; k++) begin
      pred_t e;
      int index;
      int offset;
      addr_t pc;
      e = s.entry[k];
      index = (base + k) % FtqDepth;
      offset = 0;
      pc = e.start;
      while (offset < e.length) begin
        inst_t x;
        raise_t r;
        end_type_e kind;
        addr_t direct;
        bit last;
        bit redirect;
        x.pc = pc;
        x.raw = raw_at(t, pc);
        x.index = index;
        x.size = is32_at(t, pc) ? 2 : 1;
        x.flag = 1'b0;
        x.required = k < s.count - 1;
        x.redirecting = 1'b0;
        r.index = index;
        r.pc = pc;
        r.tight = s.tight;
        r.recut = s.recut && (k == 0);
        r.overlong = 1'b0;

        // Close the entry in front of a 32-bit instruction on its 128th parcel
        if ((x.size == 2) && (offset == MaxStreamParcels - 1)) begin
          r.length = offset;
          r.end_type = END_FALL;
          r.target = pc;
          r.window = pc[VaW-1:5];
          r.overlong = 1'b1;
          raise_q[t].push_back(r);
          // Hold the window back until every kept instruction before it is taken
          if (s.gate) begin
            gate = taken_total[t] + ahead;
            for (int i = ahead; i < exp_q[t].size(); i++) begin
              if (window_t'((exp_q[t][i].pc + addr_t'(2 * exp_q[t][i].size - 2)) >> 5) < r.window) gate++;
            end
          end
          stop = 1'b1;
          break;
        end

        classify(x.raw, pc, kind, direct);
        last = offset + x.size >= e.length;
        redirect = 1'b0;
        r.end_type = END_FALL;
        r.target = pc + addr_t'(2 * x.size);
        if (!last) begin
          if ((kind == END_JUMP) || (kind == END_CALL)) begin
            redirect = 1'b1;
            r.end_type = kind;
            r.target = direct;
          end
        end else if (offset + x.size > e.length) begin
          if (e.end_type == END_FALL) $fatal(1, "testbench: fall-through end inside %h", pc);
          redirect = 1'b1;
        end else if ((kind == END_JUMP) || (kind == END_CALL)) begin
          redirect = (e.end_type != kind) || (e.target != direct);
          r.end_type = kind;
          r.target = direct;
        end else if (kind == END_COND) begin
          redirect = (e.end_type != END_COND) && (e.end_type != END_FALL);
        end else if (kind == END_FALL) begin
          redirect = e.end_type != END_FALL;
        end

        if (redirect) begin
          x.flag = r.end_type != END_FALL;
          x.redirecting = 1'b1;
          r.length = offset + x.size;
          r.window = window_t'((pc + addr_t'(2 * x.size - 2)) >> 5);
          raise_q[t].push_back(r);
          stop = 1'b1;
        end else begin
          x.flag = last && (e.end_type != END_FALL);
        end
        exp_q[t].push_back(x);
        kept++;
        if (stop) break;
        offset += x.size;
        pc += addr_t'(2 * x.size);
      end
    end

    // Everything up to a redirect must arrive
    if (stop) begin
      for (int i = ahead; i < exp_q[t].size(); i++) exp_q[t][i].required = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FTQ, P3 and fetch models
  // ---------------------------------------------------------------------------
  function automatic void ftq_read();
    for (int p = 0; p < FtqRdPorts; p++) begin
      int t;
      int i;
      t = int'(rd_req[p].thread);
      i = int'(rd_req[p].index);
      rd_resp[p] = '0;
      rd_resp[p].valid = ftq_valid[t][i];
      rd_resp[p].length_known = ftq_known[t][i];
      rd_resp[p].start = ftq_start[t][i];
      rd_resp[p].length = ftq_known[t][i] ? LenW'(ftq_length[t][i]) : '0;
      rd_resp[p].target = ftq_known[t][i] ? ftq_target[t][i] : '0;
      rd_resp[p].end_type = ftq_known[t][i] ? ftq_end[t][i] : END_FALL;
    end
  endfunction

  function automatic void queue_windows(int t, int index, pred_t e, int first, int earliest,
                                        bit restart, int gate, window_t gate_window);
    window_t low;
    window_t high;
    low = e.start[VaW-1:5];
    high = window_t'((e.start + addr_t'(2 * e.length - 1)) >> 5);
    for (window_t w = low + window_t'(first); w <= high; w++) begin
      fetch_t f;
      f.index = index;
      f.window = w;
      f.restart = restart;
      f.spec = 1'b0;
      f.earliest = earliest;
      f.gate = ((gate >= 0) && (w == gate_window)) ? gate : -1;
      fetch_q[t].push_back(f);
    end
  endfunction

  // Open the restart entry of a squash at the edge that ends its cycle
  function automatic void restart(int t, squash_t request, int squash_cycle);
    stream_t s;
    int base;
    int p3;
    int gate;
    fetch_t f;
    base = request.flush ? 0 : (int'(request.index) + 1) % FtqDepth;
    for (int i = 0; i < FtqDepth; i++) begin
      if (request.flush || (((i - int'(request.index) + FtqDepth) % FtqDepth) != 0)) begin
        ftq_valid[t][i] = 1'b0;
      end
    end
    if (!request.flush) begin
      ftq_known[t][request.index] = 1'b1;
      if (!request.backend) begin
        ftq_length[t][request.index] = int'(request.length);
        ftq_end[t][request.index] = request.end_type;
        ftq_target[t][request.index] = request.target;
      end
    end
    fetch_q[t].delete();
    if (plan_q[t].size() != 0) begin
      s = plan_q[t].pop_front();
    end else begin
      s = plain_stream(t, request.target, 3);
    end
    if (s.entry[0].start != request.target) begin
      fail($sformatf("thread %0d restarts at %h, planned %h", t, request.target, s.entry[0].start));
      s = plain_stream(t, request.target, 3);
    end
    expect_stream(t, s, base, gate);

    ftq_valid[t][base] = 1'b1;
    ftq_known[t][base] = 1'b0;
    ftq_start[t][base] = request.target;

    // Reserve the single P3 port in claim order
    p3 = squash_cycle + s.p3_delay;
    while (p3_busy.exists(p3)) p3++;
    p3_busy[p3] = 1'b1;
    p3_cycle[t] = p3;
    pending_valid[t] = 1'b1;
    pending_stream[t] = s;
    pending_base[t] = base;
    pending_gate[t] = gate;

    // First window and the speculative one after it
    f.index = base;
    f.window = request.target[VaW-1:5];
    f.restart = 1'b1;
    f.spec = 1'b0;
    f.earliest = (s.early || (squash_cycle + s.window_delay > p3 - 1)) ? squash_cycle + s.window_delay
        : p3 - 1;
    f.gate = -1;
    if ((gate >= 0) && (raise_q[t].size() != 0) && (raise_q[t][$].window == f.window)) f.gate = gate;
    fetch_q[t].push_back(f);
    f.window = f.window + 1'b1;
    f.spec = 1'b1;
    f.earliest++;
    f.gate = -1;
    fetch_q[t].push_back(f);
  endfunction

  // Show a written restart entry and the entries after it, and fetch the rest of their windows
  function automatic void publish(int t);
    stream_t s;
    window_t gate_window;
    s = pending_stream[t];
    pending_valid[t] = 1'b0;
    gate_window = (raise_q[t].size() != 0) ? raise_q[t][$].window : '0;
    for (int k = 0; k < s.count; k++) begin
      int i;
      i = (pending_base[t] + k) % FtqDepth;
      ftq_valid[t][i] = 1'b1;
      ftq_known[t][i] = 1'b1;
      ftq_start[t][i] = s.entry[k].start;
      ftq_length[t][i] = s.entry[k].length;
      ftq_target[t][i] = s.entry[k].target;
      ftq_end[t][i] = s.entry[k].end_type;
      queue_windows(t, i, s.entry[k], (k == 0) ? 2 : 0, cycle, k == 0,
                    (k == 0) ? pending_gate[t] : -1, gate_window);
    end
  endfunction

  // Clear what a squash removes, at the start of its cycle
  function automatic void squash_start(int t, squash_t request);
    if ((zombie_percent != 0) && running[t] && chance(zombie_percent)) begin
      zombie_armed[t] = 1'b1;
      zombie_window[t] = (fetch_q[t].size() != 0) ? fetch_q[t][0].window : window_t'(rnd());
      zombie_index[t] = (fetch_q[t].size() != 0) ? fetch_q[t][0].index : int'(rnd() % FtqDepth);
      zombie_cycle[t] = cycle + int'(rnd() % 2);
      zombie_epoch[t] = epoch[t];
    end
    fetch_q[t].delete();
    arrival[t].delete();
    pending_valid[t] = 1'b0;
    if (request.backend || request.stop) begin
      exp_q[t].delete();
      raise_q[t].delete();
      seen_armed[t] = 1'b0;
      broken[t] = 1'b0;
    end
  endfunction

  // Send up to two windows, within each thread's free buffers
  task automatic send_windows();
    int used;
    int first;
    int sent_to[Threads];
    resp = '0;
    foreach (sent_to[t]) sent_to[t] = 0;
    used = 0;
    first = int'(rnd() % Threads);
    for (int n = 0; n < Threads; n++) begin
      int t;
      int budget;
      int sent;
      t = (first + n) % Threads;
      if (squash[t].valid) continue;
      budget = int'(free[t]);
      sent = 0;
      while ((used < FetchPorts) && (budget > 0) && (sent < 2) && (fetch_q[t].size() != 0)) begin
        fetch_t f;
        f = fetch_q[t][0];
        if (f.earliest > cycle) break;
        if ((f.gate >= 0) && (taken_total[t] < f.gate)) break;
        void'(fetch_q[t].pop_front());
        resp[used].req.valid = 1'b1;
        resp[used].req.thread = TidW'(t);
        resp[used].req.index = FtqIdxW'(f.index);
        resp[used].req.epoch = epoch[t];
        resp[used].req.window = f.window;
        resp[used].req.restart = f.restart;
        resp[used].req.speculative = f.spec;
        resp[used].data = window_data(t, f.window);
        resp[used].fault = FAULT_NONE;
        arrival[t][{FtqIdxW'(f.index), f.window}] = cycle;
        used++;
        budget--;
        sent++;
        sent_to[t]++;
      end
    end

    // A window fetched before a squash arrives in its cycle or after it, and must be dropped
    for (int t = 0; t < Threads; t++) begin
      if (!zombie_armed[t] || (cycle < zombie_cycle[t])) continue;
      zombie_armed[t] = 1'b0;

      // Drop it when no port is free, because the epoch wraps after four squashes
      if ((cycle > zombie_cycle[t]) || (used >= FetchPorts)) continue;
      if (int'(free[t]) <= sent_to[t]) continue;
      resp[used].req.valid = 1'b1;
      resp[used].req.thread = TidW'(t);
      resp[used].req.index = FtqIdxW'(zombie_index[t]);
      resp[used].req.epoch = zombie_epoch[t];
      resp[used].req.window = zombie_window[t];
      resp[used].data = window_data(t, zombie_window[t]);
      resp[used].fault = FAULT_NONE;
      zombies_sent++;
      used++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // F4 and the slot checks
  // ---------------------------------------------------------------------------
  function automatic string show_inst(align_inst_t inst);
    return $sformatf("pc %h raw %h entry %0d", inst.pc, inst.raw, inst.index);
  endfunction

  function automatic string show_exp(inst_t x);
    return $sformatf("pc %h raw %h entry %0d", x.pc, x.raw, x.index);
  endfunction

  // Find an instruction on the group, cut with its entry's length known
  function automatic bit on_group(int t, addr_t pc, int index);
    if (!group[t].valid) return 1'b0;
    for (int k = 0; k < Lanes; k++) begin
      if (group[t].inst[k].valid && group[t].inst[k].length_known && (group[t].inst[k].pc == pc)
          && (int'(group[t].inst[k].index) == index)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int consume(int t);
    int matched;
    int count;
    bit ready;

    // A thread squashed by the back end offers nothing that may be taken
    if (squash[t].valid && squash[t].backend) return 0;
    if (!running[t] && !squash[t].valid) begin
      if (group[t].valid) begin
        fail($sformatf("thread %0d offers a group while stopped", t));
      end
      return 0;
    end

    // The redirecting instruction is cut in the cycle of its raise, never before
    if ((raise_q[t].size() != 0) && !raise_q[t][0].overlong
        && on_group(t, raise_q[t][0].pc, raise_q[t][0].index)) begin
      fail($sformatf("thread %0d offers %h before its predecode redirect was raised", t,
                     raise_q[t][0].pc));
      void'(raise_q[t].pop_front());
    end
    if (seen_armed[t] && (cycle == seen_cycle[t])) begin
      int position;
      seen_armed[t] = 1'b0;
      position = -1;
      for (int i = 0; i < exp_q[t].size(); i++) if ((position < 0) && (exp_q[t][i].pc == seen_pc[t])) position = i;
      if ((position >= 0) && (position < Lanes)) begin
        check(on_group(t, seen_pc[t], seen_index[t]),
              $sformatf("thread %0d redirecting instruction %h not offered in the squash cycle", t,
                        seen_pc[t]));
      end
    end
    if (!group[t].valid || broken[t]) return 0;

    // Every lane offered is the next expected instruction
    check(int'(group[t].thread) == t, $sformatf("thread %0d group names thread %0d", t,
                                                group[t].thread));
    matched = 0;
    for (int k = 0; k < Lanes; k++) begin
      align_inst_t inst;
      inst = group[t].inst[k];
      if (!inst.valid) break;
      if (!inst.length_known) unknown_lanes++;
      if (k >= exp_q[t].size()) begin
        // A restart entry cut before its length goes on along the sequential path
        if ((k > 0) && !inst.length_known && (inst.index == group[t].inst[k-1].index)
            && (inst.pc == group[t].inst[k-1].pc + (group[t].inst[k-1].decoded.compressed ? 2 : 4))
            && (inst.raw == raw_at(t, inst.pc))) begin
          continue;
        end
        fail($sformatf("thread %0d lane %0d offers %s past the expected stream", t, k,
                       show_inst(inst)));
        broken[t] = 1'b1;
        break;
      end
      if ((inst.pc != exp_q[t][k].pc) || (inst.raw != exp_q[t][k].raw)
          || (int'(inst.index) != exp_q[t][k].index)) begin
        fail($sformatf("thread %0d lane %0d offers %s, expected %s", t, k, show_inst(inst),
                       show_exp(exp_q[t][k])));
        broken[t] = 1'b1;
        break;
      end
      matched++;
    end
    if (broken[t]) return 0;

    // Take what F4 accepts when the back end is ready
    ready = (cycle >= hold_until[t]) && chance(ready_percent[t]);
    count = ready ? matched : 0;
    if (count > int'(accept[t])) count = int'(accept[t]);
    for (int k = 0; k < count; k++) begin
      inst_t x;
      x = exp_q[t].pop_front();
      check((slot[t][k].pc == x.pc) && (int'(slot[t][k].ftq_index) == x.index)
            && (int'(slot[t][k].thread) == t) && (slot[t][k].compressed == (x.size == 1)),
            $sformatf("thread %0d slot %0d is pc %h entry %0d, expected %s", t, k, slot[t][k].pc,
                      slot[t][k].ftq_index, show_exp(x)));
      check(slot[t][k].pred_taken == x.flag,
            $sformatf("thread %0d %s delivered with pred_taken %0d, expected %0d%s", t, show_exp(x),
                      slot[t][k].pred_taken, x.flag, x.redirecting ? " (redirecting instruction)" : ""));
      flags_checked++;
      taken_total[t]++;
      last_taken_index[t] = x.index;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Thread control: raises, back-end squashes
  // ---------------------------------------------------------------------------
  // The raise is registered, so the cut of cycle r shows in cycle r + 1, when thread control squashes
  function automatic void observe_raises();
    int count;
    count = 0;
    for (int t = 0; t < Threads; t++) begin
      raise_t r;
      int cut;
      if (!raise[t].valid) continue;
      count++;
      raises_total++;
      cut = cycle - 1;
      if (last_squash[t] == cut) begin
        fail($sformatf("thread %0d raises a predecode redirect for the cut of its squash cycle", t));
        continue;
      end
      if (!running[t]) begin
        fail($sformatf("thread %0d raises a predecode redirect while stopped", t));
        continue;
      end
      check(int'(raise[t].thread) == t, $sformatf("thread %0d raise names thread %0d", t,
                                                  raise[t].thread));
      if (raise_q[t].size() == 0) begin
        fail($sformatf("thread %0d unexpected predecode redirect: entry %0d length %0d end %0d target %h",
                       t, raise[t].index, raise[t].length, raise[t].end_type, raise[t].target));
        continue;
      end
      r = raise_q[t].pop_front();
      check((int'(raise[t].index) == r.index) && (int'(raise[t].length) == r.length)
            && (raise[t].end_type == r.end_type) && (raise[t].target == r.target),
            $sformatf("thread %0d redirect at %h: entry %0d length %0d end %0d target %h, expected entry %0d length %0d end %0d target %h",
                      t, r.pc, raise[t].index, raise[t].length, raise[t].end_type, raise[t].target,
                      r.index, r.length, r.end_type, r.target));

      // Cut in F3, the cycle after its window was buffered
      if (!arrival[t].exists({FtqIdxW'(r.index), r.window})) begin
        fail($sformatf("thread %0d redirect at %h raised before its window arrived", t, r.pc));
      end else begin
        int due;
        due = arrival[t][{FtqIdxW'(r.index), r.window}] + 1;
        check(cut >= due, $sformatf("thread %0d redirect at %h shown in cycle %0d, its window arrived in %0d",
                                    t, r.pc, cycle, due - 1));
        if (r.tight) begin
          check(cut == due, $sformatf("thread %0d redirect at %h shown in cycle %0d, expected %0d (F3 in %0d)",
                                      t, r.pc, cycle, due + 1, due));
        end
      end
      if (p3_written[t] == cut) raises_at_p3++;

      // A restart entry cut before its length is cut again in the cycle after the P3 write
      if (r.recut) begin
        check(cut == p3_written[t] + 1,
              $sformatf("thread %0d redirect at %h shown in cycle %0d, P3 wrote its length in %0d", t,
                        r.pc, cycle, p3_written[t]));
      end
      if (!r.overlong) begin
        seen_armed[t] = 1'b1;
        seen_pc[t] = r.pc;
        seen_index[t] = r.index;
        seen_cycle[t] = cycle;
      end
      for (int u = 0; u < Threads; u++) begin
        if ((u != t) && ((squash[u].valid && squash[u].backend) || (last_squash[u] == cut))) begin
          raises_beside_squash++;
        end
      end

      // A back-end squash already on the bus wins
      if (squash[t].valid) begin
        raises_dropped++;
      end else begin
        squash[t] = '0;
        squash[t].valid = 1'b1;
        squash[t].index = raise[t].index;
        squash[t].length = raise[t].length;
        squash[t].end_type = raise[t].end_type;
        squash[t].target = raise[t].target;
      end
    end
    if (count >= 2) raise_pairs++;
    if (count == Threads) raise_quads++;
  endfunction

  // Print the ports of one cycle, for cycles chosen by +trace_from and +trace_to
  int trace_from = -1;
  int trace_to = -1;

  function automatic void trace_cycle();
    for (int p = 0; p < FetchPorts; p++) begin
      if (resp[p].req.valid) begin
        $display("  [%0d] window t%0d entry %0d %h epoch %0d/%0d restart %0d spec %0d", cycle,
                 resp[p].req.thread, resp[p].req.index, {resp[p].req.window, 5'b0}, resp[p].req.epoch,
                 epoch_in[resp[p].req.thread], resp[p].req.restart, resp[p].req.speculative);
      end
    end
    if (result.valid) begin
      $display("  [%0d] P3 t%0d entry %0d start %h length %0d end %s target %h", cycle, result.thread,
               result.index, result.start, result.length, result.end_type.name(), result.target);
    end
    for (int t = 0; t < Threads; t++) begin
      string lanes;
      if (squash[t].valid) begin
        $display("  [%0d] squash t%0d backend %0d flush %0d stop %0d entry %0d length %0d end %s target %h",
                 cycle, t, squash[t].backend, squash[t].flush, squash[t].stop, squash[t].index,
                 squash[t].length, squash[t].end_type.name(), squash[t].target);
      end
      lanes = "";
      for (int k = 0; k < Lanes; k++) begin
        if (group[t].valid && group[t].inst[k].valid) begin
          lanes = {lanes, $sformatf(" %h%s", group[t].inst[k].pc[15:0],
                                    group[t].inst[k].length_known ? "" : "?")};
        end
      end
      if (lanes != "") $display("  [%0d] group t%0d take %0d of %0d:%s", cycle, t, take[t], accept[t], lanes);
    end
  endfunction

  function automatic void trace_raises();
    for (int t = 0; t < Threads; t++) begin
      if (raise[t].valid) begin
        $display("  [%0d] raise t%0d entry %0d length %0d end %s target %h", cycle, t, raise[t].index,
                 raise[t].length, raise[t].end_type.name(), raise[t].target);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  task automatic step();
    // Drive the squash bus: back-end squashes, then the predecode squashes of this cycle's raises
    for (int t = 0; t < Threads; t++) begin
      squash[t] = squash_next[t];
      squash_next[t] = '0;
      epoch_in[t] = epoch[t];
      take[t] = '0;
      p3_now[t] = 1'b0;
    end
    for (int i = backend_q.size() - 1; i >= 0; i--) begin
      if (backend_q[i].cycle == cycle) begin
        int t;
        t = backend_q[i].thread;
        squash[t] = '0;
        squash[t].valid = 1'b1;
        squash[t].backend = 1'b1;
        squash[t].flush = backend_q[i].flush;
        squash[t].stop = backend_q[i].stop;
        squash[t].index = FtqIdxW'(backend_q[i].index);
        squash[t].target = backend_q[i].target;
        plan_q[t].delete();
        for (int k = 0; k < backend_q[i].plans; k++) plan_q[t].push_back(backend_q[i].plan[k]);
        backend_q.delete(i);
      end
    end
    if ((cycle >= trace_from) && (cycle <= trace_to)) trace_raises();
    observe_raises();
    for (int t = 0; t < Threads; t++) begin
      if (!squash[t].valid) continue;
      last_squash[t] = cycle;
      squash_start(t, squash[t]);
    end

    // Drive P3 and the windows
    result = '0;
    for (int t = 0; t < Threads; t++) begin
      if (pending_valid[t] && (p3_cycle[t] == cycle) && !squash[t].valid) begin
        pred_t e;
        e = pending_stream[t].entry[0];
        result.valid = 1'b1;
        result.restart = 1'b1;
        result.thread = TidW'(t);
        result.index = FtqIdxW'(pending_base[t]);
        result.start = e.start;
        result.length = LenW'(e.length);
        result.target = e.target;
        result.end_type = e.end_type;
        p3_now[t] = 1'b1;
        p3_written[t] = cycle;
      end
    end
    send_windows();
    #1;
    ftq_read();
    #1;

    // F4
    for (int t = 0; t < Threads; t++) take[t] = TakeW'(consume(t));
    #1;

    // Extensions of this cycle
    if ((cycle >= trace_from) && (cycle <= trace_to)) trace_cycle();
    for (int p = 0; p < FetchPorts; p++) begin
      if (extend[p].valid) begin
        fail($sformatf("thread %0d entry %0d extended, but no fall-through end lies inside an instruction",
                       extend[p].thread, extend[p].index));
      end
    end

    @(posedge clk);
    #1;
    cycle++;

    // Apply the edge: P3 writes, then squashes back end first and by thread
    for (int t = 0; t < Threads; t++) begin
      if (p3_now[t]) begin
        p3_cycle[t] = cycle - 1;
        publish(t);
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int t = 0; t < Threads; t++) begin
        if (!squash[t].valid || (squash[t].backend != (pass == 0))) continue;
        epoch[t] = epoch[t] + 1'b1;
        if (squash[t].stop) begin
          running[t] = 1'b0;
          for (int i = 0; i < FtqDepth; i++) ftq_valid[t][i] = 1'b0;
          plan_q[t].delete();
        end else begin
          running[t] = 1'b1;
          restart(t, squash[t], cycle - 1);
        end
      end
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // ---------------------------------------------------------------------------
  // Case control
  // ---------------------------------------------------------------------------
  int case_passed;
  int case_failed;
  string case_name;

  function automatic void clear_thread(int t);
    running[t] = 1'b0;
    broken[t] = 1'b0;
    plan_q[t].delete();
    exp_q[t].delete();
    raise_q[t].delete();
    fetch_q[t].delete();
    arrival[t].delete();
    pending_valid[t] = 1'b0;
    seen_armed[t] = 1'b0;
    zombie_armed[t] = 1'b0;
    squash_next[t] = '0;
    ready_percent[t] = 100;
    hold_until[t] = 0;
    last_squash[t] = -10;
    p3_written[t] = -10;
    for (int i = 0; i < FtqDepth; i++) ftq_valid[t][i] = 1'b0;
  endfunction

  function automatic bit backend_pending(int t);
    foreach (backend_q[i]) if (backend_q[i].thread == t) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit thread_done(int t);
    if (squash_next[t].valid || (raise_q[t].size() != 0) || pending_valid[t]) return 1'b0;
    foreach (backend_q[i]) if (backend_q[i].thread == t) return 1'b0;
    for (int i = 0; i < exp_q[t].size(); i++) if (exp_q[t][i].required) return 1'b0;
    return 1'b1;
  endfunction

  task automatic begin_case(string name);
    case_name = name;
    case_passed = passed;
    case_failed = failed;
    memory.delete();
    for (int t = 0; t < Threads; t++) begin
      ready_percent[t] = 100;
      hold_until[t] = 0;
    end
    $display("case %s: cycle %0d", name, cycle);
  endtask

  function automatic void start_thread(int t, stream_t s);
    plan_q[t].push_front(s);
    squash_next[t] = '0;
    squash_next[t].valid = 1'b1;
    squash_next[t].backend = 1'b1;
    squash_next[t].flush = 1'b1;
    squash_next[t].target = s.entry[0].start;
  endfunction

  task automatic finish_case();
    finish_case_part();
    $display("case %s: %0d passed, %0d failed", case_name, passed - case_passed,
             failed - case_failed);
  endtask

  task automatic stop_all();
    backend_q.delete();
    for (int t = 0; t < Threads; t++) begin
      if (!running[t]) continue;
      squash_next[t] = '0;
      squash_next[t].valid = 1'b1;
      squash_next[t].backend = 1'b1;
      squash_next[t].flush = 1'b1;
      squash_next[t].stop = 1'b1;
    end
    run(4);
    for (int t = 0; t < Threads; t++) begin
      check((int'(free[t]) == Windows) && !group[t].valid && !raise[t].valid,
            $sformatf("%s: thread %0d keeps %0d windows or a group after its stop", case_name, t,
                      Windows - int'(free[t])));
      clear_thread(t);
    end
  endtask

  // Pull reset with traffic in flight and check that every output is quiet
  task automatic pulse_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      clear_thread(t);
      epoch[t] = '0;
      squash[t] = '0;
      take[t] = '0;
    end
    backend_q.delete();
    p3_busy.delete();
    resp = '0;
    result = '0;
    rd_resp = '0;
    repeat (cycles) begin
      #1;
      for (int t = 0; t < Threads; t++) begin
        check(!raise[t].valid && !group[t].valid && (int'(free[t]) == Windows),
              $sformatf("thread %0d not quiet in reset", t));
      end
      @(posedge clk);
      cycle++;
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Layouts
  // ---------------------------------------------------------------------------
  // Fill whole parcels with 16-bit instructions, over an old layout
  function automatic void clear_range(int t, addr_t base, int parcels);
    for (int j = 0; j < parcels; j++) put16(t, base + addr_t'(2 * j), filler_at(base + addr_t'(2 * j)));
  endfunction

  localparam int KindJal = 0;
  localparam int KindCj = 1;
  localparam int KindCall = 2;
  localparam int KindStale = 3;
  localparam int KindStaleWide = 4;
  localparam int KindBeqAsJump = 5;
  localparam int KindWrongTarget = 6;
  localparam int KindOverlong = 7;
  localparam int KindPlain = 8;
  localparam int KindTakenInside = 9;
  localparam int KindJumpAtFallEnd = 10;
  localparam int KindTwoJumps = 11;

  // Plan a stream whose first entry redirects in the given way, and the stream of its target
  // The special instruction sits at the given parcel of an entry of at least 12 parcels from base.
  function automatic stream_t layout(int t, int kind, addr_t base, int at, end_type_e predicted,
                                     output stream_t after);
    stream_t s;
    addr_t pc;
    addr_t target;
    int length;
    s = blank_stream();
    clear_range(t, base, at + 48);
    pc = base + addr_t'(2 * at);
    length = (at + 8 > 12) ? at + 8 : 12;
    case (kind)
      KindJal: begin
        target = pc + 48'h400 + addr_t'(4 * (rnd() % 64));
        put32(t, pc, enc_jal(0, int'(target - pc)));
        add_entry(s, base, length, predicted, base + 48'h4000);
      end
      KindCj: begin
        target = pc + 48'h200 + addr_t'(2 * (rnd() % 64));
        put16(t, pc, enc_cj(int'(target - pc)));
        add_entry(s, base, length, predicted, base + 48'h4000);
      end
      KindCall: begin
        target = pc + 48'h800 + addr_t'(4 * (rnd() % 64));
        put32(t, pc, enc_jal(1, int'(target - pc)));
        add_entry(s, base, length, predicted, base + 48'h4000);
      end
      KindStale, KindStaleWide: begin
        // A taken end predicted at an instruction that transfers no control
        if (kind == KindStaleWide) begin
          put32(t, pc, enc_addi(pc));
          length = at + 2;
        end else begin
          length = at + 1;
        end
        target = base + addr_t'(2 * length);
        add_entry(s, base, length, predicted, base + 48'h4000);
      end
      KindBeqAsJump: begin
        put32(t, pc, enc_beq(64));
        length = at + 2;
        target = base + addr_t'(2 * length);
        add_entry(s, base, length, END_JUMP, pc + 64);
      end
      KindTakenInside: begin
        // The end lies on the first parcel of a 32-bit instruction, inside one window
        if (pc[4:1] == 4'hf) pc += 2;
        put32(t, pc, enc_addi(pc));
        length = int'((pc - base) >> 1) + 1;
        target = pc + 4;
        add_entry(s, base, length, predicted, base + 48'h4000);
      end
      KindTwoJumps: begin
        // A c.j three parcels behind the jal is cut with it and dropped
        target = pc + 48'h300;
        put32(t, pc, enc_jal(0, int'(target - pc)));
        put16(t, pc + 48'h6, enc_cj(48'h100));
        add_entry(s, base, length, predicted, base + 48'h4000);
      end
      KindJumpAtFallEnd: begin
        target = pc + 48'h500;
        put32(t, pc, enc_jal(0, int'(target - pc)));
        length = at + 2;
        add_entry(s, base, length, END_FALL, '0);
      end
      KindWrongTarget: begin
        target = pc + 48'h600;
        put32(t, pc, enc_jal(0, int'(target - pc)));
        length = at + 2;
        add_entry(s, base, length, END_JUMP, pc + 48'h700);
      end
      default: begin
        target = '0;
        add_entry(s, base, length, END_FALL, '0);
      end
    endcase
    extend_stream(t, s, 2);
    after = plain_stream(t, target, 3);
    return s;
  endfunction

  // An entry of 128 parcels with a 32-bit instruction on its last parcel
  function automatic stream_t layout_overlong(int t, addr_t base, end_type_e predicted,
                                              output stream_t after);
    stream_t s;
    addr_t pc;
    int offset;
    s = blank_stream();
    clear_range(t, base, 140);
    offset = 0;
    pc = base;
    while (offset < MaxStreamParcels - 1) begin
      if ((offset < MaxStreamParcels - 2) && chance(50)) begin
        put32(t, pc, enc_addi(pc));
        offset += 2;
        pc += 4;
      end else begin
        offset += 1;
        pc += 2;
      end
    end
    put32(t, pc, enc_addi(pc) | 32'h0010_0000);
    add_entry(s, base, MaxStreamParcels, predicted, base + 48'h8000);
    extend_stream(t, s, 1);
    s.gate = 1'b1;
    after = blank_stream();
    add_entry(after, pc, whole_length(t, pc, 8), END_FALL, '0);
    extend_stream(t, after, 2);
    return s;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      KindJal: return "jal x0";
      KindCj: return "c.j";
      KindCall: return "jal ra";
      KindStale: return "16-bit stale end";
      KindStaleWide: return "32-bit stale end";
      KindBeqAsJump: return "beq predicted as a jump";
      KindWrongTarget: return "jal with a wrong predicted target";
      KindOverlong: return "overlong instruction";
      KindTakenInside: return "taken end inside a 32-bit instruction";
      KindJumpAtFallEnd: return "jal at a fall-through end";
      KindTwoJumps: return "jal with a c.j behind it in the same cut";
      default: return "plain entry";
    endcase
  endfunction

  function automatic end_type_e random_taken();
    case (rnd() % 4)
      0: return END_COND;
      1: return END_JUMP;
      2: return END_RET;
      default: return END_CALL;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // Each cause alone, raised in F3 of its instruction
  task automatic case_causes();
    int kinds[8] = '{KindJal, KindCj, KindCall, KindStale, KindStaleWide, KindTakenInside,
                     KindJumpAtFallEnd, KindTwoJumps};
    begin_case("causes");
    foreach (kinds[i]) begin
      for (int at = 0; at < 6; at += 2) begin
        for (int variant = 0; variant < 2; variant++) begin
          int t;
          stream_t s;
          stream_t after;
          addr_t base;
          end_type_e predicted;
          t = (i + at + variant) % Threads;
          base = fresh_region(t) + addr_t'(2 * variant);
          if ((kinds[i] == KindStale) || (kinds[i] == KindStaleWide) || (kinds[i] == KindTakenInside)) begin
            predicted = (variant == 0) ? END_COND : random_taken();
          end else begin
            predicted = (variant == 0) ? END_FALL : END_JUMP;
          end
          s = layout(t, kinds[i], base, at + 1, predicted, after);
          s.tight = 1'b1;
          plan_q[t].push_back(after);
          start_thread(t, s);
          $display("  causes: thread %0d, %s at parcel %0d of an entry at %h predicted %s", t,
                   kind_name(kinds[i]), at + 1, base, predicted.name());
          finish_case_part();
        end
      end
    end
    // Close in front of an overlong instruction, whatever the predicted end
    for (int variant = 0; variant < 6; variant++) begin
      int t;
      stream_t s;
      stream_t after;
      addr_t base;
      t = variant % Threads;
      base = fresh_region(t) + addr_t'(2 * (1 + 2 * (variant % 3)));
      s = layout_overlong(t, base, (variant < 3) ? END_FALL : random_taken(), after);
      s.tight = 1'b1;
      plan_q[t].push_back(after);
      start_thread(t, s);
      $display("  causes: thread %0d, overlong instruction at %h predicted %s", t,
               base + addr_t'(2 * (MaxStreamParcels - 1)), s.entry[0].end_type.name());
      finish_case_part();
    end
    // Entry that starts on a window so that the overlong instruction straddles into the next one
    begin
      stream_t s;
      stream_t after;
      s = layout_overlong(2, fresh_region(2), END_FALL, after);
      s.gate = 1'b0;
      plan_q[2].push_back(after);
      start_thread(2, s);
      finish_case_part();
    end
    finish_case();
  endtask

  // Wait until every thread has delivered what it must, then stop all and check they are empty
  task automatic finish_case_part();
    int waited;
    bit done;
    waited = 0;
    done = 1'b0;
    while (!done && (waited < CaseLimit)) begin
      step();
      waited++;
      done = 1'b1;
      for (int t = 0; t < Threads; t++) done &= thread_done(t);
    end
    run(TailCycles);
    for (int t = 0; t < Threads; t++) begin
      int left;
      left = 0;
      for (int i = 0; i < exp_q[t].size(); i++) if (exp_q[t][i].required) left++;
      check(left == 0, $sformatf("%s: thread %0d left %0d instructions undelivered (next %h)", case_name,
                                 t, left, (exp_q[t].size() != 0) ? exp_q[t][0].pc : '0));
      check(raise_q[t].size() == 0,
            $sformatf("%s: thread %0d never raised its predecode redirect at %h", case_name, t,
                      (raise_q[t].size() != 0) ? raise_q[t][0].pc : '0));
    end
    stop_all();
  endtask

  // Two threads raise in one cycle, then all four
  task automatic case_same_cycle();
    int pairs[4][2] = '{'{0, 1}, '{2, 3}, '{0, 3}, '{1, 2}};
    int quads_before;
    begin_case("same cycle");
    foreach (pairs[i]) begin
      int pairs_before;
      pairs_before = raise_pairs;
      for (int j = 0; j < 2; j++) begin
        int t;
        stream_t s;
        stream_t after;
        t = pairs[i][j];
        s = layout(t, (j == 0) ? KindJal : ((i % 2 == 0) ? KindStale : KindCall), fresh_region(t),
                   2 + j, (j == 0) ? END_FALL : END_COND, after);
        s.tight = 1'b1;
        s.window_delay = 3;
        plan_q[t].push_back(after);
        start_thread(t, s);
      end
      finish_case_part();
      check(raise_pairs > pairs_before, $sformatf("threads %0d and %0d raised in one cycle", pairs[i][0],
                                             pairs[i][1]));
    end

    // Four threads held at a full queue, released together
    quads_before = raise_quads;
    for (int t = 0; t < Threads; t++) begin
      stream_t s;
      stream_t after;
      s = layout(t, (t % 2 == 0) ? KindJal : KindCj, fresh_region(t), 30, END_FALL, after);
      plan_q[t].push_back(after);
      start_thread(t, s);
      hold_until[t] = cycle + 24;
    end
    finish_case_part();
    check(raise_quads > quads_before, "four threads raised in one cycle");
    finish_case();
  endtask

  // A back-end squash meets the raise, of the same thread and of another one
  task automatic case_meets_backend();
    begin_case("meets back-end squash");
    zombie_percent = 100;

    // Same thread on the bus from one cycle before the F3 cycle of the jal to two cycles after it
    for (int offset = -1; offset <= 2; offset++) begin
      for (int t = 0; t < Threads; t += 3) begin
        stream_t s;
        stream_t after;
        stream_t back;
        backend_t b;
        int start;
        int dropped_before;
        addr_t target;
        s = layout(t, (offset == 0) ? KindJal : KindStale, fresh_region(t), 2, END_COND, after);
        s.tight = 1'b1;
        target = fresh_region(t);
        back = plain_stream(t, target, 3);
        if (offset == 2) plan_q[t].push_back(after);
        start_thread(t, s);
        start = cycle;
        dropped_before = raises_dropped;
        // The jal is cut in the cycle after its window arrives, three cycles after the thread start
        b.thread = t;
        b.cycle = start + 3 + offset;
        b.index = 0;
        b.target = target;
        b.flush = 1'b0;
        b.stop = 1'b0;
        b.plan[0] = back;
        b.plans = 1;
        backend_q.push_back(b);
        // Thread 0 holds the kept instructions until the back-end squash has cleared them
        if ((offset == 2) && (t == 0)) hold_until[t] = start + 7;
        finish_case_part();
        if (offset == 1) begin
          check(raises_dropped > dropped_before,
                $sformatf("thread %0d raise met a back-end redirect of its cycle", t));
        end
      end
    end

    zombie_percent = 0;

    // Other thread squashed in every cycle around the raise
    for (int t = 0; t < Threads; t++) begin
      stream_t s;
      stream_t after;
      int other;
      int start;
      int beside_before;
      addr_t target;
      other = (t + 1 + int'(rnd() % 3)) % Threads;
      s = layout(t, KindJal, fresh_region(t), 3, END_FALL, after);
      s.tight = 1'b1;
      start_thread(other, plain_stream(other, fresh_region(other), 3));
      step();
      plan_q[t].push_back(after);
      start_thread(t, s);
      start = cycle;
      beside_before = raises_beside_squash;
      for (int c = 1; c <= 5; c++) begin
        backend_t b;
        target = fresh_region(other);
        b.thread = other;
        b.cycle = start + 1 + c;
        b.index = 0;
        b.target = target;
        b.flush = 1'b0;
        b.stop = 1'b0;
        b.plan[0] = plain_stream(other, target, 3);
        b.plans = 1;
        backend_q.push_back(b);
      end
      finish_case_part();
      check(raises_beside_squash > beside_before,
            $sformatf("thread %0d raised beside a back-end squash of thread %0d", t, other));
    end
    finish_case();
  endtask

  // Kept instructions held by the back end, the redirecting one with the flag of its new end
  task automatic case_held();
    int kinds[5] = '{KindStale, KindBeqAsJump, KindJal, KindWrongTarget, KindCall};
    begin_case("held back end");
    foreach (kinds[i]) begin
      for (int hold = 1; hold <= 10; hold += 3) begin
        int t;
        stream_t s;
        stream_t after;
        t = (i + hold) % Threads;
        s = layout(t, kinds[i], fresh_region(t), 3, (kinds[i] == KindStale) ? END_COND : END_FALL,
                   after);
        s.tight = 1'b1;
        plan_q[t].push_back(after);
        start_thread(t, s);
        // The raise shows four cycles after the thread start, in the squash cycle
        hold_until[t] = cycle + 4 + hold;
        finish_case_part();
      end
    end

    // Overlong close with full queues, released after the raise could have come
    for (int variant = 0; variant < 2; variant++) begin
      int t;
      stream_t s;
      stream_t after;
      t = 3 - variant;
      s = layout_overlong(t, fresh_region(t) + 48'h6, (variant == 0) ? END_FALL : END_COND, after);
      s.gate = 1'b0;
      plan_q[t].push_back(after);
      start_thread(t, s);
      hold_until[t] = cycle + 30;
      finish_case_part();
    end
    finish_case();
  endtask

  // The restart length from P3 arrives in the cycle of the first cut
  task automatic case_first_cut_p3();
    int kinds[4] = '{KindJal, KindCj, KindCall, KindStale};
    int at_p3_before;
    begin_case("first cut in the P3 cycle");
    at_p3_before = raises_at_p3;
    foreach (kinds[i]) begin
      for (int late = 0; late < 2; late++) begin
        int t;
        stream_t s;
        stream_t after;
        t = (i + 2 * late) % Threads;
        s = layout(t, kinds[i], fresh_region(t), 1 + late, (kinds[i] == KindStale) ? END_COND : END_FALL,
                   after);
        s.tight = 1'b1;
        s.window_delay = 2 + late;
        s.p3_delay = 3 + late;
        plan_q[t].push_back(after);
        start_thread(t, s);
        finish_case_part();
      end
    end

    // Windows before the length, so the first cut holds and the cut after the P3 write redirects
    // The back end waits for the length, so no instruction past the end is taken before it.
    foreach (kinds[i]) begin
      for (int late = 2; late <= 3; late++) begin
        int t;
        stream_t s;
        stream_t after;
        t = (i + late) % Threads;
        s = layout(t, kinds[i], fresh_region(t), 1 + late, (kinds[i] == KindStale) ? END_COND : END_FALL,
                   after);
        s.early = 1'b1;
        s.recut = 1'b1;
        s.window_delay = 2;
        s.p3_delay = 2 + late;
        plan_q[t].push_back(after);
        start_thread(t, s);
        hold_until[t] = cycle + 3 + late;
        $display("  first cut: cycle %0d, thread %0d, %s, P3 %0d cycles after the first window", cycle,
                 t, kind_name(kinds[i]), late);
        finish_case_part();
      end
    end

    // The restart of a predecode redirect, with another jump in its first cut
    for (int t = 0; t < Threads; t++) begin
      stream_t s;
      stream_t after;
      stream_t second;
      stream_t last;
      s = layout(t, KindJal, fresh_region(t), 2, END_FALL, after);
      s.tight = 1'b1;
      second = layout(t, (t % 2 == 0) ? KindCj : KindStale, after.entry[0].start, 1,
                      (t % 2 == 0) ? END_FALL : END_COND, last);
      second.tight = 1'b1;
      second.p3_delay = 3;
      plan_q[t].push_back(second);
      plan_q[t].push_back(last);
      start_thread(t, s);
      finish_case_part();
    end
    check(raises_at_p3 >= at_p3_before + 12, $sformatf("%0d raises met the P3 write of their entry",
                                                      raises_at_p3 - at_p3_before));
    finish_case();
  endtask

  // Thread start in the first cycle after reset
  task automatic case_after_reset(string name);
    stream_t s;
    stream_t after;
    begin_case(name);
    s = layout(1, KindJal, fresh_region(1), 2, END_FALL, after);
    s.tight = 1'b1;
    plan_q[1].push_back(after);
    start_thread(1, s);
    s = layout(2, KindStale, fresh_region(2), 4, END_COND, after);
    s.tight = 1'b1;
    plan_q[2].push_back(after);
    start_thread(2, s);
    finish_case();
  endtask

  // ---------------------------------------------------------------------------
  // Random phase
  // ---------------------------------------------------------------------------
  function automatic void random_job(int t);
    stream_t s;
    stream_t after;
    addr_t base;
    int kind;
    int draw;
    base = fresh_region(t) + addr_t'(2 * (rnd() % 16));
    draw = int'(rnd() % 20);
    kind = (draw < 2) ? KindOverlong : (draw < 4) ? KindPlain : (draw < 6) ? KindTakenInside
        : (draw < 7) ? KindJumpAtFallEnd : (draw % 7);
    if (kind == KindOverlong) begin
      s = layout_overlong(t, base | 48'h2, chance(50) ? END_FALL : random_taken(), after);
    end else begin
      s = layout(t, kind, base, 1 + int'(rnd() % 9),
                 ((kind == KindStale) || (kind == KindStaleWide) || (kind == KindTakenInside)) ? random_taken()
                 : (chance(60) ? END_FALL : END_COND), after);
    end
    s.p3_delay = rnd_range(2, 4);
    s.window_delay = rnd_range(2, 3);

    // Let the windows of a jump layout come before the length now and then
    // Nothing past an unresolved transfer is accepted, so no instruction past the end is taken.
    s.early = ((kind == KindJal) || (kind == KindCj) || (kind == KindCall)) && chance(30);
    after.p3_delay = rnd_range(2, 4);
    ready_percent[t] = chance(30) ? 100 : rnd_range(20, 100);
    if (!running[t]) begin
      plan_q[t].delete();
      plan_q[t].push_back(s);
      if (kind != KindPlain) plan_q[t].push_back(after);
      squash_next[t] = '0;
      squash_next[t].valid = 1'b1;
      squash_next[t].backend = 1'b1;
      squash_next[t].flush = 1'b1;
      squash_next[t].target = s.entry[0].start;
    end else begin
      backend_t b;
      b.thread = t;
      b.cycle = cycle + 1;
      b.index = last_taken_index[t];
      b.target = s.entry[0].start;
      b.flush = 1'b0;
      b.stop = 1'b0;
      b.plan[0] = s;
      b.plan[1] = after;
      b.plans = (kind != KindPlain) ? 2 : 1;
      backend_q.push_back(b);
    end
  endfunction

  task automatic random_phase(int cycles, int reset_at);
    int idle[Threads];
    int last_print;
    begin_case("random");
    zombie_percent = 30;
    foreach (idle[t]) idle[t] = 0;
    last_print = 0;
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("  random: reset in mid-traffic at cycle %0d", cycle);
        pulse_reset(3);
        // Access in the first cycle after reset
        for (int t = 0; t < Threads; t++) random_job(t);
      end
      for (int t = 0; t < Threads; t++) begin
        if (backend_pending(t) || squash_next[t].valid) continue;
        idle[t] = (!running[t] || thread_done(t)) ? idle[t] + 1 : 0;
        if (idle[t] > rnd_range(0, 12)) begin
          idle[t] = 0;
          random_job(t);
        end else if (running[t] && !thread_done(t) && (rnd() % 1000 < 4)) begin
          backend_t b;
          b.thread = t;
          b.cycle = cycle + 1;
          b.index = last_taken_index[t];
          b.target = fresh_region(t);
          b.flush = 1'b0;
          b.stop = 1'b0;
          b.plan[0] = plain_stream(t, b.target, 3);
          b.plans = 1;
          backend_q.push_back(b);
        end else if (running[t] && (rnd() % 1000 < 2)) begin
          backend_t b;
          b.thread = t;
          b.cycle = cycle + 1;
          b.index = 0;
          b.target = '0;
          b.flush = 1'b1;
          b.stop = 1'b1;
          b.plans = 0;
          backend_q.push_back(b);
        end
      end
      step();
      if (cycle - last_print >= 1000) begin
        last_print = cycle;
        $display("  random: cycle %0d, raises %0d, delivered %0d/%0d/%0d/%0d, failures %0d", cycle,
                 raises_total, taken_total[0], taken_total[1], taken_total[2], taken_total[3], failed);
      end
    end
    zombie_percent = 0;
    finish_case();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    report_limit = 60;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    rng_state = 64'h2545_f491_4f6c_dd1d ^ seed_offset() ^ {32'($urandom()), 32'($urandom())};
    if (rng_state == 0) rng_state = 1;
    region_next = 48'h0000_1000_0000;
    zombie_percent = 0;
    raises_total = 0;
    raise_pairs = 0;
    raise_quads = 0;
    raises_dropped = 0;
    raises_beside_squash = 0;
    raises_at_p3 = 0;
    flags_checked = 0;
    zombies_sent = 0;
    unknown_lanes = 0;
    for (int t = 0; t < Threads; t++) begin
      clear_thread(t);
      epoch[t] = '0;
      taken_total[t] = 0;
      last_taken_index[t] = 0;
    end
    resp = '0;
    squash = '0;
    result = '0;
    take = '0;
    epoch_in = '0;
    rd_resp = '0;
    rst_n = 1'b0;

    // Reset from the random start, then start two threads in the first cycle after it
    pulse_reset(3);
    case_after_reset("first cycle after reset");

    case_causes();
    case_same_cycle();
    case_meets_backend();
    case_held();
    case_first_cut_p3();
    random_phase(6000, 3000);
    pulse_reset(2);
    case_after_reset("first cycle after a second reset");

    $display("events: raises %0d, in pairs %0d, four at once %0d, dropped for a back-end redirect %0d",
             raises_total, raise_pairs, raise_quads, raises_dropped);
    $display("events: raises beside another thread's back-end squash %0d, in the P3 cycle %0d",
             raises_beside_squash, raises_at_p3);
    $display("events: flags checked %0d, old-epoch windows sent %0d, lanes offered before the length %0d",
             flags_checked, zombies_sent, unknown_lanes);
    finish_test("align_redirect");
  end

endmodule
