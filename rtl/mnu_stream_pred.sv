// Two-level next-stream predictor

module mnu_stream_pred
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type request_t = pred_req_t,
  parameter type result_t = pred_result_t,
  parameter type read_data_t = train_read_t
) (
  input  logic                              clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  request_t                          req_i,
  input  squash_t    [Threads-1:0]          squash_i,
  input  logic       [Threads-1:0]          ras_top_valid_i,
  input  logic       [Threads-1:0][VaW-1:0] ras_top_addr_i,
  output logic       [Threads-1:0]          inflight_o,
  output logic       [Threads-1:0]          in_p2_o,
  output result_t                           result_o,
  output read_data_t                        train_read_o
);

  localparam int unsigned L1Rows = Cfg.l1_rows;
  localparam int unsigned L2Rows = Cfg.l2_rows;
  localparam int unsigned Ways = Cfg.pred_ways;
  localparam int unsigned SetW = $bits(pred_set_t);
  localparam int unsigned WayW = $bits(pred_way_t);
  localparam int unsigned WindowOffsetW = $clog2(WindowBytes);
  localparam int unsigned FallWindows = 2;

  // Check the build against the package widths
  if (L1Rows != (1 << L1IdxW) || L2Rows != (1 << L2IdxW) || Ways != PredWays) begin : g_cfg_check
    $error("mnu_stream_pred: Cfg does not match the package widths");
  end

  // P1 request decode
  logic predict_p1;
  logic read_p1;
  logic write_p1;
  logic [VaW-1:0] start_p1;
  logic [HistW-1:0] history_p1;
  logic [L1IdxW-1:0] l1_row_p1;
  logic [L2IdxW-1:0] l2_row_p1;
  logic l1_write_p1;
  logic l2_write_p1;
  logic [L1IdxW-1:0] l1_write_row;
  logic [L2IdxW-1:0] l2_write_row;

  // P2 stage
  slot_kind_e kind_p2_q;
  logic restart_p2_q;
  logic [TidW-1:0] thread_p2_q;
  logic [FtqIdxW-1:0] index_p2_q;
  logic [VaW-1:0] start_p2_q;
  logic [HistW-1:0] history_p2_q;
  logic [TrainTagW-1:0] tag_p2_q;
  logic [L1IdxW-1:0] l1_row_p2_q;
  logic [L2IdxW-1:0] l2_row_p2_q;

  // P2 lookup
  pred_set_t l1_set_p2;
  pred_set_t l2_set_p2;
  logic [0:0][SetW-1:0] l1_rdata;
  logic [0:0][SetW-1:0] l2_rdata;
  logic l1_row_valid_p2;
  logic l2_row_valid_p2;
  logic [Ways-1:0] l1_hits;
  logic [Ways-1:0] l2_hits;
  logic [Ways-1:0] l1_first;
  logic [Ways-1:0] l2_first;
  logic l1_hit_p2;
  logic l2_hit_p2;
  logic [PredWayW-1:0] l1_way_p2;
  logic [PredWayW-1:0] l2_way_p2;
  logic [WayW-1:0] l1_pick;
  logic [WayW-1:0] l2_pick;
  // verilator lint_off UNUSEDSIGNAL
  // Valid and tag of the chosen way are already folded into the hit vectors.
  pred_way_t provider_way;
  // verilator lint_on UNUSEDSIGNAL
  provider_e provider_p2;
  logic [LenW-1:0] fall_length;
  logic [VaW-1:0] fall_target;
  logic [VaW-1:LenW+1] start_upper_p2;
  logic [VaW-1:LenW+1] start_upper_next_p2;
  logic [LenW:0] hit_fall_sum;
  logic fall_carry_p2;
  logic [LenW-1:0] length_p2;
  logic [VaW-1:0] target_p2;
  end_type_e end_type_p2;
  logic killed_p2;
  logic hazard_p2;

  // P3 stage
  slot_kind_e kind_p3_q;
  logic restart_p3_q;
  logic [TidW-1:0] thread_p3_q;
  logic [FtqIdxW-1:0] index_p3_q;
  logic [VaW-1:0] start_p3_q;
  logic [HistW-1:0] history_p3_q;
  logic [TrainTagW-1:0] tag_p3_q;
  logic [L1IdxW-1:0] l1_row_p3_q;
  logic [L2IdxW-1:0] l2_row_p3_q;
  logic [LenW-1:0] length_p3_q;
  logic [VaW-1:0] target_p3_q;
  logic [VaW-1:LenW+1] start_upper_next_p3_q;
  logic fall_carry_p3_q;
  logic [VaW-1:LenW+1] target_upper_p3;
  end_type_e end_type_p3_q;
  pred_meta_t meta_p3_q;
  pred_set_t l1_set_p3_q;
  pred_set_t l2_set_p3_q;
  logic hazard_p3;
  logic take_ras;

  // Row-valid flops
  logic [L1Rows-1:0] l1_row_valid_q;
  logic [L2Rows-1:0] l2_row_valid_q;

  // Decode the P1 slot
  assign predict_p1 = req_i.kind == SLOT_PREDICT;
  assign read_p1 = req_i.kind == SLOT_TRAIN_READ;
  assign write_p1 = req_i.kind == SLOT_TRAIN_WRITE;
  assign start_p1 = predict_p1 ? req_i.start : req_i.train.start;
  assign history_p1 = predict_p1 ? req_i.history : req_i.train.history;
  assign l1_write_p1 = write_p1 && req_i.train.l1_write;
  assign l2_write_p1 = write_p1 && req_i.train.l2_write;

  // Take the rows as hashed ahead of P1
  // The slot's rows arrive with it, so no hash sits in front of the address pins. The write
  // rows come from the training fields alone, because they feed the P3 hazard flag straight
  // to the FTQ in the same cycle and must not wait for the slot decode.
  assign l1_row_p1 = req_i.l1_row;
  assign l2_row_p1 = req_i.l2_row;
  assign l1_write_row = req_i.train.l1_row;
  assign l2_write_row = req_i.train.l2_row;

  // Address both levels
  mnu_ram_sp #(
    .Depth     (L1Rows),
    .FieldWidth(SetW),
    .Fields    (1)
  ) u_l1_ram (
    .clk_i  (clk_i),
    .req_i  (predict_p1 || read_p1 || l1_write_p1),
    .we_i   (l1_write_p1),
    .addr_i (l1_row_p1),
    .wdata_i(req_i.train.l1_set),
    .rdata_o(l1_rdata)
  );

  mnu_ram_sp #(
    .Depth     (L2Rows),
    .FieldWidth(SetW),
    .Fields    (1)
  ) u_l2_ram (
    .clk_i  (clk_i),
    .req_i  (predict_p1 || read_p1 || l2_write_p1),
    .we_i   (l2_write_p1),
    .addr_i (l2_row_p1),
    .wdata_i(req_i.train.l2_set),
    .rdata_o(l2_rdata)
  );

  // Mark written rows valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_row_valid_q <= '0;
      l2_row_valid_q <= '0;
    end else begin
      if (l1_write_p1) begin
        l1_row_valid_q[l1_write_row] <= 1'b1;
      end
      if (l2_write_p1) begin
        l2_row_valid_q[l2_write_row] <= 1'b1;
      end
    end
  end

  // Advance P1 to P2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_p2_q <= SLOT_IDLE;
      restart_p2_q <= 1'b0;
      thread_p2_q <= '0;
      index_p2_q <= '0;
      tag_p2_q <= '0;
    end else begin
      kind_p2_q <= write_p1 ? SLOT_IDLE : req_i.kind;
      if (predict_p1 || read_p1) begin
        restart_p2_q <= req_i.restart;
        thread_p2_q <= req_i.thread;
        index_p2_q <= req_i.index;
        tag_p2_q <= req_i.train.tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (predict_p1 || read_p1) begin
      start_p2_q   <= start_p1;
      history_p2_q <= history_p1;
      l1_row_p2_q  <= l1_row_p1;
      l2_row_p2_q  <= l2_row_p1;
    end
  end

  // Compare tags of both sets
  assign l1_set_p2 = pred_set_t'(l1_rdata[0]);
  assign l2_set_p2 = pred_set_t'(l2_rdata[0]);

  // The row-valid lookup runs beside the SRAM read, from the registered row.
  assign l1_row_valid_p2 = l1_row_valid_q[l1_row_p2_q];
  assign l2_row_valid_p2 = l2_row_valid_q[l2_row_p2_q];

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      l1_hits[w] = l1_row_valid_p2 && l1_set_p2[w].valid &&
          (l1_set_p2[w].tag == l1_tag(start_p2_q));
      l2_hits[w] = l2_row_valid_p2 && l2_set_p2[w].valid &&
          (l2_set_p2[w].tag == l2_tag(start_p2_q, history_p2_q));
    end
  end

  // Pick the lowest hitting way of each level
  assign l1_first  = l1_hits & ~(l1_hits - Ways'(1));
  assign l2_first  = l2_hits & ~(l2_hits - Ways'(1));
  assign l1_hit_p2 = |l1_hits;
  assign l2_hit_p2 = |l2_hits;

  always_comb begin
    l1_pick   = '0;
    l2_pick   = '0;
    l1_way_p2 = '0;
    l2_way_p2 = '0;
    for (int w = 0; w < Ways; w++) begin
      l1_pick   = l1_pick | (l1_set_p2[w] & {WayW{l1_first[w]}});
      l2_pick   = l2_pick | (l2_set_p2[w] & {WayW{l2_first[w]}});
      l1_way_p2 = l1_way_p2 | (PredWayW'(w) & {PredWayW{l1_first[w]}});
      l2_way_p2 = l2_way_p2 | (PredWayW'(w) & {PredWayW{l2_first[w]}});
    end
  end

  // Let the second level override the first
  always_comb begin
    if (l2_hit_p2) begin
      provider_p2  = PROVIDER_L2;
      provider_way = pred_way_t'(l2_pick);
    end else if (l1_hit_p2) begin
      provider_p2  = PROVIDER_L1;
      provider_way = pred_way_t'(l1_pick);
    end else begin
      provider_p2  = PROVIDER_NONE;
      provider_way = '0;
    end
  end

  // Fall through to the end of the next window on a miss
  assign fall_length = LenW'(FallWindows * WindowParcels) - LenW'(start_p2_q[WindowOffsetW-1:1]);
  assign fall_target = {
    start_p2_q[VaW-1:WindowOffsetW] + (VaW - WindowOffsetW)'(FallWindows), WindowOffsetW'(0)
  };

  // Add the length of a fall-through hit to the low start bits
  // The stored target is not used, because a row can hold another stream's entry under the same
  // row and tag. The carry is applied to the upper start bits in P3, from an increment registered
  // here, because synthesis merges an increment and select in P2 into one ripple behind the RAM
  // read.
  assign start_upper_p2 = start_p2_q[VaW-1:LenW+1];
  assign start_upper_next_p2 = start_upper_p2 + (VaW - LenW - 1)'(1);
  assign hit_fall_sum = {1'b0, start_p2_q[LenW:1]} + {1'b0, provider_way.length};

  always_comb begin
    fall_carry_p2 = 1'b0;
    if (provider_p2 == PROVIDER_NONE) begin
      length_p2   = fall_length;
      target_p2   = fall_target;
      end_type_p2 = END_FALL;
    end else if (provider_way.end_type == END_FALL) begin
      length_p2     = provider_way.length;
      target_p2     = {start_upper_p2, hit_fall_sum[LenW-1:0], 1'b0};
      end_type_p2   = END_FALL;
      fall_carry_p2 = hit_fall_sum[LenW];
    end else begin
      length_p2   = provider_way.length;
      target_p2   = {provider_way.target, 1'b0};
      end_type_p2 = provider_way.end_type;
    end
  end

  // Flag a training write to a row read by P2 or P3
  assign hazard_p2 = (kind_p2_q == SLOT_PREDICT) &&
      ((l1_write_p1 && (l1_write_row == l1_row_p2_q)) ||
       (l2_write_p1 && (l2_write_row == l2_row_p2_q)));
  assign hazard_p3 = (kind_p3_q == SLOT_PREDICT) &&
      ((l1_write_p1 && (l1_write_row == l1_row_p3_q)) ||
       (l2_write_p1 && (l2_write_row == l2_row_p3_q)));

  // Kill a squashed thread in P2
  assign killed_p2 = (kind_p2_q == SLOT_PREDICT) && squash_i[thread_p2_q].valid;

  // Advance P2 to P3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_p3_q <= SLOT_IDLE;
      restart_p3_q <= 1'b0;
      thread_p3_q <= '0;
      index_p3_q <= '0;
      end_type_p3_q <= END_FALL;
      meta_p3_q <= '0;
      tag_p3_q <= '0;
    end else begin
      kind_p3_q <= killed_p2 ? SLOT_IDLE : kind_p2_q;
      if (kind_p2_q == SLOT_PREDICT) begin
        restart_p3_q <= restart_p2_q;
        thread_p3_q <= thread_p2_q;
        index_p3_q <= index_p2_q;
        end_type_p3_q <= end_type_p2;
        meta_p3_q.provider <= provider_p2;
        meta_p3_q.l1_hit <= l1_hit_p2;
        meta_p3_q.l1_way <= l1_way_p2;
        meta_p3_q.l2_hit <= l2_hit_p2;
        meta_p3_q.l2_way <= l2_way_p2;
        meta_p3_q.saturated <= (provider_p2 != PROVIDER_NONE) && (provider_way.hysteresis == 2'd3);
        meta_p3_q.hazard <= hazard_p2;
      end
      if (kind_p2_q == SLOT_TRAIN_READ) begin
        tag_p3_q <= tag_p2_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (kind_p2_q == SLOT_PREDICT) begin
      start_p3_q   <= start_p2_q;
      history_p3_q <= history_p2_q;
      l1_row_p3_q  <= l1_row_p2_q;
      l2_row_p3_q  <= l2_row_p2_q;
      length_p3_q  <= length_p2;
      target_p3_q  <= target_p2;
      start_upper_next_p3_q <= start_upper_next_p2;
      fall_carry_p3_q <= fall_carry_p2;
    end
  end

  // Capture whole sets for training, empty where the row is not valid
  always_ff @(posedge clk_i) begin
    if (kind_p2_q == SLOT_TRAIN_READ) begin
      l1_set_p3_q <= l1_row_valid_p2 ? l1_set_p2 : '0;
      l2_set_p3_q <= l2_row_valid_p2 ? l2_set_p2 : '0;
    end
  end

  // Drive the P3 result
  assign take_ras = (end_type_p3_q == END_RET) && ras_top_valid_i[thread_p3_q];
  assign target_upper_p3 = fall_carry_p3_q ? start_upper_next_p3_q : target_p3_q[VaW-1:LenW+1];

  always_comb begin
    result_o = '0;
    result_o.valid = (kind_p3_q == SLOT_PREDICT) && !squash_i[thread_p3_q].valid;
    result_o.restart = restart_p3_q;
    result_o.thread = thread_p3_q;
    result_o.index = index_p3_q;
    result_o.start = start_p3_q;
    result_o.history = history_p3_q;
    result_o.length = length_p3_q;
    result_o.target = take_ras ? ras_top_addr_i[thread_p3_q] : {target_upper_p3, target_p3_q[LenW:0]};
    result_o.end_type = end_type_p3_q;
    result_o.meta = meta_p3_q;
    result_o.meta.hazard = meta_p3_q.hazard || hazard_p3;
  end

  always_comb begin
    train_read_o = '0;
    train_read_o.valid = kind_p3_q == SLOT_TRAIN_READ;
    train_read_o.tag = tag_p3_q;
    train_read_o.l1_set = l1_set_p3_q;
    train_read_o.l2_set = l2_set_p3_q;
  end

  // Report live predictions per thread
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      in_p2_o[t] = !squash_i[t].valid && (kind_p2_q == SLOT_PREDICT) && (thread_p2_q == TidW'(t));
      inflight_o[t] = in_p2_o[t] || !squash_i[t].valid &&
          ((kind_p3_q == SLOT_PREDICT) && (thread_p3_q == TidW'(t)));
    end
  end

`ifndef SYNTHESIS
  // One prediction per thread in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.kind == SLOT_PREDICT |-> !inflight_o[req_i.thread])
  else $error("stream_pred: thread %0d started while in flight", req_i.thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (kind_p2_q == SLOT_PREDICT && kind_p3_q == SLOT_PREDICT) |-> thread_p2_q != thread_p3_q)
  else $error("stream_pred: one thread in P2 and P3");

  // Rows arrive as the hash of the slot's start and history
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      predict_p1 || read_p1 |-> l1_row_p1 == l1_index(
      start_p1
  ) && l2_row_p1 == l2_index(
      start_p1, history_p1
  ))
  else $error("stream_pred: P1 rows do not match the slot's start and history");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_p1 |-> l1_write_row == l1_index(
      req_i.train.start
  ) && l2_write_row == l2_index(
      req_i.train.start, req_i.train.history
  ))
  else $error("stream_pred: training rows do not match the update's start and history");

  // A write names at least one level
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.kind == SLOT_TRAIN_WRITE |-> (req_i.train.l1_write || req_i.train.l2_write))
  else $error("stream_pred: training write to no level");

  // Training never leaves two ways with one tag
  assert property (@(posedge clk_i) disable iff (!rst_ni) kind_p2_q != SLOT_IDLE |-> ($onehot0(
      l1_hits
  ) && $onehot0(
      l2_hits
  )))
  else $error("stream_pred: two ways hit in one set");

  // The registered increment matches the P3 start, and only a fall-through carries
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kind_p3_q == SLOT_PREDICT |-> start_upper_next_p3_q == start_p3_q[VaW-1:LenW+1] + (VaW - LenW - 1)'(1))
  else $error("stream_pred: incremented upper start does not match the P3 start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kind_p3_q == SLOT_PREDICT && fall_carry_p3_q |-> end_type_p3_q == END_FALL)
  else $error("stream_pred: carry into the upper start bits of a taken end");

  // Squash kills the P3 result
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid |-> !squash_i[result_o.thread].valid)
  else $error("stream_pred: squashed result written");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (kind_p2_q == SLOT_PREDICT && !squash_i[thread_p2_q].valid) |=> kind_p3_q == SLOT_PREDICT)
  else $error("stream_pred: live prediction lost between P2 and P3");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid |-> (result_o.length != '0 && result_o.length <= LenW'(MaxStreamParcels)))
  else $error("stream_pred: result length %0d out of range", result_o.length);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.kind == SLOT_TRAIN_READ |=> ##1 train_read_o.valid)
  else $error("stream_pred: training read lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(result_o.valid && train_read_o.valid))
  else $error("stream_pred: result and training read in one P3");

  initial begin
    assert (L1Rows == 2 ** L1IdxW && L2Rows == 2 ** L2IdxW && Ways == PredWays)
    else $fatal(1, "stream_pred: configuration does not match the package widths");
  end
`endif

endmodule
