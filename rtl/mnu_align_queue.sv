// Aligner instruction queue of one thread

module mnu_align_queue
  import mnu_pkg::*;
(
  input  logic                                    clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                    rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [TidW-1:0]                         thread_i,
  input  logic                                    squash_i,
  input  logic                                    keep_i,

  // Cut lanes
  input  logic [Lanes-1:0]                        write_i,
  input  align_inst_t [Lanes-1:0]                 inst_i,
  input  logic [Lanes-1:0][4:0]                   pos_i,
  input  logic [TakeW-1:0]                        written_i,
  input  logic [Lanes:0]                          written_hot_i,
  input  logic                                    recut_i,
  input  logic                                    overdue_i,
  input  logic [LenW-1:0]                         entry_length_i,
  output logic [$clog2(2*Lanes+1)-1:0]            count_o,
  output logic                                    some_o,
  output logic [$clog2(2*Lanes+1)-1:0]            free_o,
  output logic [4:0]                              front_pos_o,
  output logic [2*WindowParcels+1:0]              front_hot_o,
  output logic [LenW-1:0]                         front_offset_o,

  // Predecode redirect of the cut
  input  logic                                    raise_i,
  input  logic [TakeW-1:0]                        raise_keep_i,

  // Instruction group
  output align_group_t                            group_o,
  input  logic [TakeW-1:0]                        take_i,
  output logic [HeldW-1:0]                        held_o
);

  localparam int unsigned IqDepth = 2 * Lanes;
  localparam int unsigned IqIdxW = $clog2(IqDepth);
  localparam int unsigned IqCountW = $clog2(IqDepth + 1);
  localparam int unsigned EndW = LenW + 1;
  localparam int unsigned LaneW = $clog2(Lanes);
  // View positions of the cut, up to two past the view
  localparam int unsigned Reach = 2 * WindowParcels + 2;

  if ((1 << LaneW) != Lanes) begin : g_lanes_check
    $error("mnu_align_queue: the lane count must be a power of two");
  end

  align_inst_t [IqDepth-1:0] iq_q;
  logic [IqDepth-1:0][4:0] iq_pos_q;
  logic [IqIdxW-1:0] iq_head_q;
  logic [IqDepth-1:0] iq_head_hot_q;
  logic [Lanes-1:0][IqDepth-1:0] iq_pick_q;
  logic [IqCountW-1:0] iq_count_q;
  logic iq_some_q;
  logic [IqIdxW-1:0] iq_head_d;
  logic [IqDepth-1:0] iq_head_hot_d;
  logic [Lanes-1:0][IqDepth-1:0] iq_pick_d;
  logic [IqCountW-1:0] iq_count_d;
  logic iq_some_d;
  logic [IqCountW-1:0] iq_base;
  logic [IqCountW-1:0] kept_base_q;
  logic [IqCountW-1:0] kept;
  logic [IqIdxW-1:0] write_start;
  logic [IqDepth-1:0] write_entry;
  align_inst_t [Lanes-1:0] rotated;
  logic [Lanes-1:0][4:0] rotated_pos;
  logic [4:0] front_pos_q;
  logic [Reach-1:0] front_hot_q;
  logic [LenW-1:0] front_offset_q;
  logic [4:0] front_pos_d;
  logic [LenW-1:0] front_offset_d;

  // Write from the head in the re-cut cycle
  assign iq_base = recut_i ? '0 : iq_count_q;
  assign free_o = IqCountW'(IqDepth) - iq_base;

  // Advance the queue
  assign iq_head_d = iq_head_q + IqIdxW'(take_i);
  assign iq_head_hot_d = IqDepth'({iq_head_hot_q, iq_head_hot_q} >> (IqDepth - int'(take_i)));

  // Keep one copy of the rotated head per lane, so a select flop drives one lane of the group
  for (genvar k = 0; k < Lanes; k++) begin : g_pick
    assign iq_pick_d[k] = IqDepth'({iq_pick_q[k], iq_pick_q[k]} >> (IqDepth - int'(take_i)));
  end

  // Count what a predecode squash keeps, up to the redirecting instruction
  // The raise cycle registers where its cut wrote and what it took, and the squash cycle adds
  // the lanes up to the redirecting instruction, which the raise register gives.
  assign kept = kept_base_q + IqCountW'(raise_keep_i);

  // Count the queue after each possible cut, so the cut's one-hot count only picks one
  // The not-empty flag has a flop of its own, because the cut's restart test leads the walk. It
  // compares the take with what the queue held, so no subtraction follows the take.
  always_comb begin
    logic [IqCountW-1:0] after_cut;
    logic after_some;
    after_cut = '0;
    after_some = 1'b0;
    for (int n = 0; n <= Lanes; n++) begin
      after_cut |= written_hot_i[n] ? iq_base + IqCountW'(n) - IqCountW'(take_i) : '0;
      after_some |= written_hot_i[n] && (IqCountW'(iq_base + IqCountW'(n)) != IqCountW'(take_i));
    end
    if (squash_i) begin
      iq_count_d = keep_i ? kept - IqCountW'(take_i) : '0;
      iq_some_d = keep_i && (kept != IqCountW'(take_i));
    end else begin
      iq_count_d = after_cut;
      iq_some_d = after_some;
    end
  end

  // Pick the view position and offset of the instruction that will be oldest, for a re-cut
  // A re-cut follows only a cycle that takes a restart length, which is neither a squash nor a
  // re-cut, so its cut writes behind the held entries. The oldest instruction after the take is
  // then a held one, or the first cut lane when the take empties the queue. Every held choice is
  // made from the registers, so only the take's select follows the deliver stage.
  always_comb begin
    logic [Lanes:0][4:0] held_pos;
    logic [Lanes:0][LenW-1:0] held_offset;
    for (int t = 0; t <= Lanes; t++) begin
      logic [IqDepth-1:0] at;
      at = IqDepth'({iq_head_hot_q, iq_head_hot_q} >> (IqDepth - t));
      held_pos[t] = '0;
      held_offset[t] = '0;
      for (int i = 0; i < IqDepth; i++) begin
        held_pos[t] |= at[i] ? iq_pos_q[i] : '0;
        held_offset[t] |= at[i] ? iq_q[i].offset : '0;
      end
    end

    front_pos_d = '0;
    front_offset_d = '0;
    if (IqCountW'(take_i) == iq_count_q) begin
      front_pos_d = pos_i[0];
      front_offset_d = inst_i[0].offset;
    end else begin
      for (int t = 0; t <= Lanes; t++) begin
        if (take_i == TakeW'(t)) begin
          front_pos_d = held_pos[t];
          front_offset_d = held_offset[t];
        end
      end
    end
  end

  assign front_pos_o = front_pos_q;
  assign front_hot_o = front_hot_q;
  assign front_offset_o = front_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_head_q <= '0;
      iq_head_hot_q <= IqDepth'(1);
      for (int k = 0; k < Lanes; k++) begin
        iq_pick_q[k] <= IqDepth'(1) << k;
      end
      iq_count_q <= '0;
      iq_some_q <= 1'b0;
      kept_base_q <= '0;
      front_pos_q <= '0;
      front_hot_q <= Reach'(1);
      front_offset_q <= '0;
    end else begin
      iq_head_q <= iq_head_d;
      iq_head_hot_q <= iq_head_hot_d;
      iq_pick_q <= iq_pick_d;
      iq_count_q <= iq_count_d;
      iq_some_q <= iq_some_d;
      kept_base_q <= iq_base - IqCountW'(take_i);
      front_pos_q <= front_pos_d;
      front_hot_q <= Reach'(1) << front_pos_d;
      front_offset_q <= front_offset_d;
    end
  end

  // Rotate the cut lanes onto their entries
  // Lane k goes to entry write_start + k. The queue holds two entries per lane, so each entry
  // takes the rotated lane at its own position modulo Lanes instead of choosing among all lanes.
  assign write_start = iq_head_q + IqIdxW'(iq_base);

  always_comb begin
    rotated = inst_i;
    rotated_pos = pos_i;
    for (int b = 0; b < LaneW; b++) begin
      align_inst_t [Lanes-1:0] shifted;
      logic [Lanes-1:0][4:0] shifted_pos;
      for (int m = 0; m < Lanes; m++) begin
        shifted[m] = rotated[(m+Lanes-(1<<b))%Lanes];
        shifted_pos[m] = rotated_pos[(m+Lanes-(1<<b))%Lanes];
      end
      if (write_start[b]) begin
        rotated = shifted;
        rotated_pos = shifted_pos;
      end
    end
  end

  always_comb begin
    write_entry = '0;
    for (int k = 0; k < Lanes; k++) begin
      write_entry |= write_i[k] ? IqDepth'(1) << (write_start + IqIdxW'(k)) : '0;
    end
  end

  // Write the cut instructions
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < IqDepth; i++) begin
      if (write_entry[i]) begin
        iq_q[i] <= rotated[i%Lanes];
        iq_pos_q[i] <= rotated_pos[i%Lanes];
      end
    end
  end

  // Present the oldest instructions
  // In the re-cut cycle only instructions that end two parcels or more before the entry end are
  // offered. Their stored checks are the ones the re-cut makes, because no end, short end or
  // straddle lies there, and the re-cut writes them again in place, so a take moves past them.
  always_comb begin
    align_inst_t [Lanes-1:0] picked;
    logic [Lanes-1:0] clear_of_end;
    picked = '0;
    for (int k = 0; k < Lanes; k++) begin
      for (int i = 0; i < IqDepth; i++) begin
        picked[k] |= iq_pick_q[k][i] ? iq_q[i] : '0;
      end
      clear_of_end[k] = !overdue_i && ({1'b0, picked[k].end_check.length} + EndW'(2)
          <= {1'b0, entry_length_i});
    end

    group_o = '0;
    group_o.valid = (iq_count_q != '0) && (!squash_i || keep_i) && (!recut_i || clear_of_end[0]);
    group_o.thread = thread_i;
    for (int k = 0; k < Lanes; k++) begin
      group_o.inst[k] = picked[k];
      group_o.inst[k].valid = group_o.valid && (IqCountW'(k) < iq_count_q)
          && (!recut_i || clear_of_end[k]) && (!squash_i || (IqCountW'(k) < kept));
    end
  end

  assign count_o = iq_count_q;
  assign some_o = iq_some_q;
  assign held_o = HeldW'(iq_count_q);

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_hot_i == ((Lanes + 1)'(1) << written_i))
  else $error("mnu_align: thread %0d one-hot cut count out of step", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) iq_some_q == (iq_count_q != '0))
  else $error("mnu_align: thread %0d queue flag out of step", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) iq_count_q <= IqCountW'(IqDepth))
  else $error("mnu_align: thread %0d instruction queue overflow", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      IqCountW'(take_i) <= (group_o.valid ? iq_count_q : '0))
  else $error("mnu_align: thread %0d takes more than its group", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recut_i && (iq_count_q != '0) |-> (IqCountW'(take_i) <= IqCountW'(written_i)))
  else
    $error("mnu_align: thread %0d takes more in the re-cut cycle than the re-cut writes", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) squash_i && !keep_i |=> !group_o.valid)
  else $error("mnu_align: thread %0d keeps instructions after a back-end squash", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      squash_i && keep_i |-> raise_i && (IqCountW'(take_i) <= kept) && (kept <= iq_count_q)
          && !recut_i)
  else $error("mnu_align: thread %0d keeps more than it holds after a predecode squash", thread_i);
  for (genvar k = 0; k < Lanes; k++) begin : g_pick_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iq_pick_q[k] == IqDepth'({iq_head_hot_q, iq_head_hot_q} >> (IqDepth - k)))
    else $error("mnu_align: thread %0d lane %0d select out of step", thread_i, k);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iq_head_hot_q == (IqDepth'(1) << iq_head_q))
  else $error("mnu_align: thread %0d one-hot head out of step", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recut_i && iq_some_q |-> (front_pos_q == iq_pos_q[iq_head_q])
          && (front_hot_q == (Reach'(1) << iq_pos_q[iq_head_q]))
          && (front_offset_q == iq_q[iq_head_q].offset))
  else $error("mnu_align: thread %0d re-cut start is not the oldest instruction", thread_i);
`endif

endmodule
