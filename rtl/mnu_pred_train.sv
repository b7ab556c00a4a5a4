// Predictor training

module mnu_pred_train
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type info_t = retire_info_t,
  parameter type request_t = train_req_t,
  parameter type read_data_t = train_read_t
) (
  input  logic              clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  info_t             retire_i,
  output request_t          train_req_o,
  input  logic              train_grant_i,
  input  read_data_t        train_read_i,
  output logic       [15:0] drops_o
);

  localparam int unsigned Slots = Cfg.train_queue_depth;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Ways = Cfg.pred_ways;
  localparam int unsigned DropW = 16;
  localparam int unsigned SumW = LenW + 1;
  localparam logic [1:0] HystMax = 2'd3;
  localparam logic [1:0] HystNew = 2'd1;

  // Two write buffers let one update read while another waits to write, which is the
  // most a single predictor port can serve at two slots per update.
  localparam int unsigned Buffers = 2;
  localparam int unsigned BufferW = $clog2(Buffers);

  // Check the build
  if (Ways != PredWays) begin : g_cfg_check
    $error("mnu_pred_train: Cfg does not match the package widths");
  end
  if (Slots != MnuDefaultCfg.train_queue_depth) begin : g_slots_check
    $error("mnu_pred_train: Cfg.train_queue_depth must equal the default");
  end

  typedef enum logic [1:0] {
    UPDATE_FREE  = 2'd0,
    UPDATE_WAIT  = 2'd1,
    UPDATE_READ  = 2'd2,
    UPDATE_WRITE = 2'd3
  } update_state_e;

  // Stream being assembled
  typedef struct packed {
    logic [VaW-1:0]   start;
    logic [HistW-1:0] history;
    logic [LenW-1:0]  length;
    logic [VaW-1:0]   end_addr;
    logic [VaW-1:0]   target;
    end_type_e        end_type;
    logic [LenW-1:0]  pred_length;
    logic [VaW-1:0]   pred_target;
    end_type_e        pred_end_type;
    pred_meta_t       meta;
  } stream_t;

  // Queued update
  typedef struct packed {
    logic [VaW-1:0]     start;
    logic [HistW-1:0]   history;
    logic [LenW-1:0]    length;
    end_type_e          end_type;
    logic [TargetW-1:0] target;
    provider_e          provider;
    logic [L1IdxW-1:0]  l1_row;
    logic [L2IdxW-1:0]  l2_row;
  } update_t;

  // One level after training
  typedef struct packed {
    pred_set_t set;
    logic      hit;
    logic      correct;
    logic      changed;
  } level_result_t;

  // Register the retirement
  logic entry_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The entry's own valid and FTQ index play no part in training.
  info_t entry_q;
  // verilator lint_on UNUSEDSIGNAL

  // Assembly
  logic [Threads-1:0] open_valid_q;
  stream_t [Threads-1:0] open_q;
  stream_t open_stream;
  stream_t entry_stream;
  stream_t merged_stream;
  logic open_valid;
  logic entry_trains;
  logic entry_falls;
  logic [SumW-1:0] joined_length;
  logic joinable;
  stream_t first_stream;
  stream_t second_stream;
  logic first_valid;
  logic second_valid;
  logic first_arrives;
  logic second_arrives;

  // Queue
  update_state_e [Slots-1:0] state_q;
  update_t [Slots-1:0] update_q;
  logic [Slots-1:0][Slots-1:0] older_q;
  logic [Slots-1:0][BufferW-1:0] slot_buffer_q;
  logic [Slots-1:0] live;
  logic [Slots-1:0] free_slots;
  logic [Slots-1:0] alloc_first;
  logic [Slots-1:0] alloc_second;
  update_t arrival_first;
  update_t arrival_second;
  logic arrival_first_valid;
  logic arrival_second_valid;
  logic accept_first;
  logic accept_second;
  logic [1:0] dropped;
  logic [DropW:0] drops_sum;
  logic [DropW-1:0] drops_q;

  // Issue
  logic [Slots-1:0] blocked;
  logic [Slots-1:0] read_ready;
  logic [Slots-1:0] read_pick;
  logic [Slots-1:0] write_ready;
  logic [Slots-1:0] write_pick;
  logic offer_write;
  logic offer_read;
  logic [SlotW-1:0] offer_slot;
  logic [BufferW-1:0] free_buffer;
  logic read_granted;
  logic write_granted;

  // Write buffers
  logic [Buffers-1:0] buffer_busy_q;
  logic [Buffers-1:0] buffer_l1_write_q;
  logic [Buffers-1:0] buffer_l2_write_q;
  pred_set_t [Buffers-1:0] buffer_l1_set_q;
  pred_set_t [Buffers-1:0] buffer_l2_set_q;

  // Read return
  update_t returned;
  logic [BufferW-1:0] returned_buffer;
  level_result_t l1_result;
  // verilator lint_off UNUSEDSIGNAL
  // Only the first level's hit and correctness steer the other level.
  level_result_t l2_result;
  // verilator lint_on UNUSEDSIGNAL
  logic l2_allocate;
  logic returned_changes;

  // Each helper below reads only some fields of the structs it is given.
  // verilator lint_off UNUSEDSIGNAL

  // Train one set against the resolved stream
  function automatic level_result_t train_level(pred_set_t set, logic [PredTagW-1:0] tag,
                                                update_t update, logic allocate);
    level_result_t result;
    pred_way_t fresh;
    pred_way_t way;
    logic [Ways-1:0] hits;
    logic [PredWayW-1:0] hit_way;
    logic [PredWayW-1:0] invalid_way;
    logic [PredWayW-1:0] weakest_way;
    logic [PredWayW-1:0] victim_way;
    logic any_invalid;

    result.set = set;
    result.hit = 1'b0;
    result.correct = 1'b0;
    result.changed = 1'b0;

    fresh.valid = 1'b1;
    fresh.tag = tag;
    fresh.length = update.length;
    fresh.end_type = update.end_type;
    fresh.hysteresis = HystNew;
    fresh.target = update.target;

    // Find the hit, the first invalid way and the weakest way
    hit_way = '0;
    invalid_way = '0;
    any_invalid = 1'b0;
    for (int w = Ways - 1; w >= 0; w--) begin
      hits[w] = set[w].valid && (set[w].tag == tag);
      if (hits[w]) begin
        hit_way = PredWayW'(w);
      end
      if (!set[w].valid) begin
        invalid_way = PredWayW'(w);
        any_invalid = 1'b1;
      end
    end
    weakest_way = '0;
    for (int w = 1; w < Ways; w++) begin
      if (set[w].hysteresis < set[weakest_way].hysteresis) begin
        weakest_way = PredWayW'(w);
      end
    end

    victim_way = any_invalid ? invalid_way : weakest_way;
    way = set[hit_way];
    if (|hits) begin
      result.hit = 1'b1;
      result.correct = (way.length == update.length) && (way.end_type == update.end_type) &&
          (way.target == update.target);
      if (result.correct) begin
        // Strengthen a correct way
        if (way.hysteresis != HystMax) begin
          result.set[hit_way].hysteresis = way.hysteresis + 2'd1;
          result.changed = 1'b1;
        end
      end else if (way.hysteresis > HystNew) begin
        // Weaken a wrong way
        result.set[hit_way].hysteresis = way.hysteresis - 2'd1;
        result.changed = 1'b1;
      end else begin
        // Replace a wrong way whose counter reaches zero
        result.set[hit_way] = fresh;
        result.set[hit_way].hysteresis = 2'd0;
        result.changed = 1'b1;
      end
    end else if (allocate) begin
      // Allocate an invalid way, else the weakest
      result.set[victim_way] = fresh;
      result.changed = 1'b1;
    end
    return result;
  endfunction

  // Skip a stream its provider predicted exactly with a saturated counter
  function automatic logic predicted_exactly(stream_t stream);
    return (stream.meta.provider != PROVIDER_NONE) && stream.meta.saturated && !stream.meta.hazard &&
        (stream.pred_length == stream.length) && (stream.pred_end_type == stream.end_type) &&
        (stream.pred_target == stream.target);
  endfunction

  function automatic update_t make_update(stream_t stream);
    update_t update;
    update.start = stream.start;
    update.history = stream.history;
    update.length = stream.length;
    update.end_type = stream.end_type;
    update.target = stream.target[VaW-1:1];
    update.provider = stream.meta.provider;
    update.l1_row = l1_index(stream.start);
    update.l2_row = l2_index(stream.start, stream.history);
    return update;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SlotW-1:0] slot_number(logic [Slots-1:0] onehot);
    logic [SlotW-1:0] number;
    number = '0;
    for (int i = 0; i < Slots; i++) begin
      number = number | (SlotW'(i) & {SlotW{onehot[i]}});
    end
    return number;
  endfunction

  // Register the retirement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= retire_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_i.valid) begin
      entry_q <= retire_i;
    end
  end

  // Assemble streams from sequential entries
  assign open_valid  = open_valid_q[entry_q.thread];
  assign open_stream = open_q[entry_q.thread];

  always_comb begin
    entry_stream.start = entry_q.start;
    entry_stream.history = entry_q.history;
    entry_stream.length = entry_q.length;
    entry_stream.end_addr = entry_q.start + VaW'({entry_q.length, 1'b0});
    entry_stream.target = entry_q.target;
    entry_stream.end_type = entry_q.end_type;
    entry_stream.pred_length = entry_q.pred_length;
    entry_stream.pred_target = entry_q.pred_target;
    entry_stream.pred_end_type = entry_q.pred_end_type;
    entry_stream.meta = entry_q.meta;
  end

  assign entry_trains = (entry_q.length != '0) && (entry_q.end_type != END_TRAP);
  assign entry_falls = entry_q.end_type == END_FALL;
  assign joined_length = SumW'(open_stream.length) + SumW'(entry_q.length);
  assign joinable = entry_valid_q && open_valid && entry_trains &&
      (entry_q.start == open_stream.end_addr) && (joined_length <= SumW'(MaxStreamParcels));

  // The joined stream keeps the first entry's start, history and prediction.
  always_comb begin
    merged_stream = open_stream;
    merged_stream.length = joined_length[LenW-1:0];
    merged_stream.end_addr = entry_stream.end_addr;
    merged_stream.target = entry_q.target;
    merged_stream.end_type = entry_q.end_type;
  end

  // Close at most two streams per retirement
  assign first_stream  = joinable ? merged_stream : open_stream;
  assign first_valid   = entry_valid_q && (joinable ? !entry_falls : open_valid);
  assign second_stream = entry_stream;
  assign second_valid  = entry_valid_q && !joinable && entry_trains && !entry_falls;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= '0;
    end else if (entry_valid_q) begin
      open_valid_q[entry_q.thread] <= entry_falls && entry_trains;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_q && entry_falls) begin
      open_q[entry_q.thread] <= joinable ? merged_stream : entry_stream;
    end
  end

  // Filter exact predictions
  assign first_arrives  = first_valid && !predicted_exactly(first_stream);
  assign second_arrives = second_valid && !predicted_exactly(second_stream);

  // Allocate queue slots in arrival order
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      live[i] = state_q[i] != UPDATE_FREE;
    end
  end

  assign free_slots = ~live;
  assign alloc_first = free_slots & ~(free_slots - Slots'(1));
  assign alloc_second = (free_slots & ~alloc_first) & ~((free_slots & ~alloc_first) - Slots'(1));

  assign arrival_first_valid = first_arrives || second_arrives;
  assign arrival_first = make_update(first_arrives ? first_stream : second_stream);
  assign arrival_second_valid = first_arrives && second_arrives;
  assign arrival_second = make_update(second_stream);
  assign accept_first = arrival_first_valid && (|alloc_first);
  assign accept_second = arrival_second_valid && (|alloc_second);

  // Count updates that found the queue full
  assign dropped = 2'(arrival_first_valid && !accept_first) +
      2'(arrival_second_valid && !accept_second);
  assign drops_sum = (DropW + 1)'(drops_q) + (DropW + 1)'(dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else if (dropped != '0) begin
      drops_q <= drops_sum[DropW] ? '1 : drops_sum[DropW-1:0];
    end
  end

  assign drops_o = drops_q;

  // Hold an update while an older live one shares a row with it. A read therefore stalls
  // behind a pending write of its set and sees the written data, and two updates of one set
  // are never between read and write together.
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      blocked[i] = 1'b0;
      for (int j = 0; j < Slots; j++) begin
        if ((j != i) && live[j] && older_q[j][i] &&
            ((update_q[j].l1_row == update_q[i].l1_row) ||
             (update_q[j].l2_row == update_q[i].l2_row))) begin
          blocked[i] = 1'b1;
        end
      end
    end
  end

  // Pick the oldest read and the oldest write
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      read_ready[i]  = (state_q[i] == UPDATE_WAIT) && !blocked[i];
      write_ready[i] = state_q[i] == UPDATE_WRITE;
    end
    for (int i = 0; i < Slots; i++) begin
      read_pick[i]  = read_ready[i];
      write_pick[i] = write_ready[i];
      for (int j = 0; j < Slots; j++) begin
        if (older_q[j][i] && read_ready[j]) begin
          read_pick[i] = 1'b0;
        end
        if (older_q[j][i] && write_ready[j]) begin
          write_pick[i] = 1'b0;
        end
      end
    end
  end

  // Find a free write buffer
  always_comb begin
    free_buffer = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (!buffer_busy_q[b]) begin
        free_buffer = BufferW'(b);
      end
    end
  end

  // Writes go first because they free buffers and unblock reads of their rows.
  assign offer_write = |write_ready;
  assign offer_read = !offer_write && (|read_ready) && !(&buffer_busy_q);
  assign offer_slot = offer_write ? slot_number(write_pick) : slot_number(read_pick);
  assign read_granted = offer_read && train_grant_i;
  assign write_granted = offer_write && train_grant_i;

  always_comb begin
    train_req_o = '0;
    train_req_o.valid = offer_write || offer_read;
    train_req_o.write = offer_write;
    train_req_o.forced = &live;
    train_req_o.tag = TrainTagW'(offer_slot);
    train_req_o.start = update_q[offer_slot].start;
    train_req_o.history = update_q[offer_slot].history;
    train_req_o.l1_row = update_q[offer_slot].l1_row;
    train_req_o.l2_row = update_q[offer_slot].l2_row;
    train_req_o.l1_write = offer_write && buffer_l1_write_q[slot_buffer_q[offer_slot]];
    train_req_o.l2_write = offer_write && buffer_l2_write_q[slot_buffer_q[offer_slot]];
    train_req_o.l1_set = buffer_l1_set_q[slot_buffer_q[offer_slot]];
    train_req_o.l2_set = buffer_l2_set_q[slot_buffer_q[offer_slot]];
  end

  // Train both levels on the returned sets
  assign returned = update_q[train_read_i.tag[SlotW-1:0]];
  assign returned_buffer = slot_buffer_q[train_read_i.tag[SlotW-1:0]];
  assign l1_result = train_level(train_read_i.l1_set, l1_tag(returned.start), returned, 1'b1);

  // The second level takes a stream the first level got wrong, or one it provided itself.
  assign l2_allocate = (l1_result.hit && !l1_result.correct) || (returned.provider == PROVIDER_L2);
  assign l2_result = train_level(
      train_read_i.l2_set, l2_tag(returned.start, returned.history), returned, l2_allocate
  );
  assign returned_changes = l1_result.changed || l2_result.changed;

  // Update slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: UPDATE_FREE};
      older_q <= '0;
      slot_buffer_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if ((accept_first && alloc_first[i]) || (accept_second && alloc_second[i])) begin
          state_q[i] <= UPDATE_WAIT;
        end else if (read_granted && (offer_slot == SlotW'(i))) begin
          state_q[i] <= UPDATE_READ;
          slot_buffer_q[i] <= free_buffer;
        end else if (train_read_i.valid && (train_read_i.tag[SlotW-1:0] == SlotW'(i))) begin
          state_q[i] <= returned_changes ? UPDATE_WRITE : UPDATE_FREE;
        end else if (write_granted && (offer_slot == SlotW'(i))) begin
          state_q[i] <= UPDATE_FREE;
        end
      end

      // A new slot is younger than every live slot and older than none.
      for (int i = 0; i < Slots; i++) begin
        for (int j = 0; j < Slots; j++) begin
          if ((accept_first && alloc_first[j]) || (accept_second && alloc_second[j])) begin
            older_q[i][j] <= live[i] || (accept_second && alloc_second[j] && alloc_first[i]);
          end else if ((accept_first && alloc_first[i]) || (accept_second && alloc_second[i])) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Slots; i++) begin
      if (accept_first && alloc_first[i]) begin
        update_q[i] <= arrival_first;
      end else if (accept_second && alloc_second[i]) begin
        update_q[i] <= arrival_second;
      end
    end
  end

  // Reserve and release write buffers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_busy_q <= '0;
      buffer_l1_write_q <= '0;
      buffer_l2_write_q <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (read_granted && (free_buffer == BufferW'(b))) begin
          buffer_busy_q[b] <= 1'b1;
        end else if (train_read_i.valid && !returned_changes && (returned_buffer == BufferW'(b))) begin
          buffer_busy_q[b] <= 1'b0;
        end else if (write_granted && (slot_buffer_q[offer_slot] == BufferW'(b))) begin
          buffer_busy_q[b] <= 1'b0;
        end
        if (train_read_i.valid && (returned_buffer == BufferW'(b))) begin
          buffer_l1_write_q[b] <= l1_result.changed;
          buffer_l2_write_q[b] <= l2_result.changed;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Buffers; b++) begin
      if (train_read_i.valid && (returned_buffer == BufferW'(b))) begin
        buffer_l1_set_q[b] <= l1_result.set;
        buffer_l2_set_q[b] <= l2_result.set;
      end
    end
  end

`ifndef SYNTHESIS
  logic [Slots-1:0] in_buffer;
  logic rows_shared;

  always_comb begin
    rows_shared = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      in_buffer[i] = (state_q[i] == UPDATE_READ) || (state_q[i] == UPDATE_WRITE);
    end
    for (int i = 0; i < Slots; i++) begin
      for (int j = i + 1; j < Slots; j++) begin
        rows_shared |= in_buffer[i] && in_buffer[j]
            && ((update_q[i].l1_row == update_q[j].l1_row)
                || (update_q[i].l2_row == update_q[j].l2_row));
      end
    end
  end

  // Grants only for an offer
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_grant_i |-> train_req_o.valid)
  else $error("pred_train: grant without a request");

  // Read data only for a slot that reads
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_read_i.valid |-> state_q[train_read_i.tag[SlotW-1:0]] == UPDATE_READ)
  else $error("pred_train: read data for slot %0d that is not reading", train_read_i.tag);

  // Never two updates of one set between read and write
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rows_shared)
  else $error("pred_train: two updates of one set between read and write");

  // Buffers match the slots that hold them
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      in_buffer
  ) == $countones(
      buffer_busy_q
  ))
  else $error("pred_train: write buffers out of step with the queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_req_o.valid && train_req_o.write |-> (train_req_o.l1_write || train_req_o.l2_write))
  else $error("pred_train: write of no level");

  assert property (@(posedge clk_i) disable iff (!rst_ni) train_req_o.forced |-> live == '1)
  else $error("pred_train: forced while the queue has room");

  // Joined streams stay within the maximum length
  for (genvar t = 0; t < Threads; t++) begin : g_open_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_valid_q[t] |-> (open_q[t].length != '0 && open_q[t].length <= LenW'(MaxStreamParcels)))
    else $error("pred_train: open stream of thread %0d has length %0d", t, open_q[t].length);
  end

  // The drop counter never falls
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> drops_o >= $past(drops_o))
  else $error("pred_train: drop counter fell");

  initial begin
    assert (SlotW == TrainTagW && Ways == PredWays)
    else $fatal(1, "pred_train: configuration does not match the package widths");
  end
`endif

endmodule
