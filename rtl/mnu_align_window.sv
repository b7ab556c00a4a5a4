// Aligner window buffer of one thread

module mnu_align_window
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                                          clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                          rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [TidW-1:0]                               thread_i,

  // Windows of this thread that were live in F1
  input  fetch_resp_t [FetchPorts-1:0]                  resp_i,
  // The expanded instruction is rebuilt after the cut, so only the type and target are kept.
  // verilator lint_off UNUSEDSIGNAL
  input  pd_record_t [FetchPorts-1:0][WindowParcels-1:0] record_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                          squash_i,
  input  logic                                          active_i,
  input  logic                                          halt_i,

  // Entry of the cut and the windows it releases
  input  logic [FtqIdxW-1:0]                            cur_index_i,
  input  logic [FtqIdxW-1:0]                            next_index_i,
  input  logic                                          advance_i,
  input  logic [1:0]                                    pop_i,
  output logic                                          cur_present_o,
  output logic                                          next_present_o,
  output logic [AlignFreeW-1:0]                         free_o,

  // View of the two oldest windows
  output logic [1:0][VaW-1:5]                           view_window_o,
  output logic                                          v1_valid_o,
  output fault_e                                        v1_fault_o,
  output logic                                          leftover_o,
  output logic                                          v0_own_o,
  output logic                                          v1_own_o,

  // Parcels of the view
  output logic [2*WindowParcels-1:0][15:0]              parcel_o,
  output logic [2*WindowParcels-1:0][15:0]              upper_parcel_o,
  output logic [2*WindowParcels-1:0]                    lower_ok_o,
  output logic [2*WindowParcels-1:0]                    upper_ok_o,
  output logic [2*WindowParcels-1:0]                    is32_o,
  output fault_e [2*WindowParcels-1:0]                  fault_lower_o,
  output fault_e [2*WindowParcels-1:0]                  fault_upper_o,
  output end_type_e [2*WindowParcels-1:0]               kind_o,
  output logic [2*WindowParcels-1:0][TargetLowW-1:1]    target_low_o,
  output logic [2*WindowParcels-1:0][1:0]               target_step_o
);

  localparam int unsigned Windows = Cfg.align_windows;
  localparam int unsigned SlotW = $clog2(Windows);
  localparam int unsigned CountW = $clog2(Windows + 1);
  localparam int unsigned ParcelW = 16;
  localparam int unsigned ViewParcels = 2 * WindowParcels;
  localparam int unsigned LastParcel = WindowParcels - 1;
  localparam int unsigned ArriveW = $clog2(FetchPorts + 1);

  typedef struct packed {
    end_type_e kind;
    logic [TargetLowW-1:1] target_low;
    logic [1:0] target_step;
  } mark_t;

  typedef struct packed {
    logic [VaW-1:5] window;
    logic [FtqIdxW-1:0] index;
    fault_e fault;
    logic speculative;
    logic [WindowParcels-1:0][ParcelW-1:0] data;
    mark_t [WindowParcels-1:0] mark;
  } window_t;

  window_t [Windows-1:0] win_q;
  logic [SlotW-1:0] win_head_q;
  logic [CountW-1:0] win_count_q;
  logic [AlignFreeW-1:0] free_q;
  logic [SlotW-1:0] win_head_d;
  logic [CountW-1:0] win_count_d;
  logic [AlignFreeW-1:0] free_d;
  logic [1:0][Windows-1:0] flag_hot_q;
  logic [1:0][Windows-1:0] flag_hot_d;
  logic [3:0][1:0][Windows-1:0] sel_after;

  // Per-slot flags for the cut
  logic [Windows-1:0] contig_q;
  logic [Windows-1:0] contig_d;
  logic [Windows-1:0] slot_write;

  // Flags of the two view windows
  logic [1:0] view_own_q;
  logic [1:0] view_own_d;
  logic [1:0][WindowParcels-1:0] view_is32_q;
  logic [1:0][WindowParcels-1:0] view_is32_d;
  fault_e [1:0] view_fault_q;
  fault_e [1:0] view_fault_d;
  logic v1_contig_q;
  logic v1_contig_d;

  logic [FetchPorts-1:0] offer;
  logic [FetchPorts-1:0] keep;
  window_t [FetchPorts-1:0] arrive;
  logic [FetchPorts-1:0][SlotW-1:0] arrive_slot;
  logic [ArriveW-1:0] arrive_count;

  window_t [1:0] view;
  logic [1:0] view_valid;
  // Only the type and the target of the seam records are kept, as for the arriving records.
  // verilator lint_off UNUSEDSIGNAL
  pd_record_t [Windows-1:0] slot_seam;
  pd_record_t seam_record;
  // verilator lint_on UNUSEDSIGNAL

  // Build arrival records
  // A faulting window's data is undefined, so it is replaced by zeros (no 32-bit parcels).
  // A speculative window that arrives after its entry ended is dropped from the head later.
  // The slots and counts are worked out without the squash, which arrives late from the
  // predecode redirect. A squash only blocks the writes and clears the count.
  always_comb begin
    arrive_count = '0;
    for (int p = 0; p < FetchPorts; p++) begin
      offer[p] = resp_i[p].req.valid && active_i && !halt_i;
      keep[p] = offer[p] && !squash_i;
      arrive[p].window = resp_i[p].req.window;
      arrive[p].index = resp_i[p].req.index;
      arrive[p].fault = resp_i[p].fault;
      arrive[p].speculative = resp_i[p].req.speculative;
      arrive[p].data = (resp_i[p].fault != FAULT_NONE) ? '0 : resp_i[p].data;
      for (int j = 0; j < WindowParcels; j++) begin
        arrive[p].mark[j].kind = record_i[p][j].kind;
        arrive[p].mark[j].target_low = record_i[p][j].target_low;
        arrive[p].mark[j].target_step = record_i[p][j].target_step;
      end
      arrive_slot[p] = win_head_q + SlotW'(win_count_q) + SlotW'(arrive_count);
      arrive_count = arrive_count + ArriveW'(offer[p]);
    end
  end

  // Take the two oldest buffered windows
  // Arriving windows are only marked and written in F2, and the cut sees them from the next cycle.
  // The one-hot selects pick the view without the head's adder. A view window that is not
  // buffered shows a stale slot, which the cut never takes because its flags are cleared.
  always_comb begin
    view = '0;
    for (int s = 0; s < 2; s++) begin
      view_valid[s] = CountW'(s) < win_count_q;
      for (int w = 0; w < Windows; w++) begin
        view[s] = view[s] | (flag_hot_q[s][w] ? win_q[w] : '0);
      end
    end
  end

  assign leftover_o = view_valid[0] && !view_own_q[0];
  assign v0_own_o = view_own_q[0];
  assign v1_own_o = view_own_q[0] && view_own_q[1];

  for (genvar s = 0; s < 2; s++) begin : g_view
    assign view_window_o[s] = view[s].window;
  end
  assign v1_valid_o = view_valid[1];
  assign v1_fault_o = view_fault_q[1];

  // Lay out the parcels
  for (genvar j = 0; j < ViewParcels; j++) begin : g_parcel
    if (j < WindowParcels) begin : g_low
      assign parcel_o[j] = view[0].data[j];
      assign lower_ok_o[j] = 1'b1;
      assign fault_lower_o[j] = view_fault_q[0];
      assign is32_o[j] = view_is32_q[0][j];
    end else begin : g_high
      assign parcel_o[j] = view[1].data[j-WindowParcels];
      assign lower_ok_o[j] = v1_own_o;
      assign fault_lower_o[j] = view_fault_q[1];
      assign is32_o[j] = v1_own_o && view_is32_q[1][j-WindowParcels];
    end

    if (j == LastParcel) begin : g_seam
      assign upper_parcel_o[j] = view[1].data[0];
      assign upper_ok_o[j] = v1_own_o || v1_contig_q;
      assign fault_upper_o[j] = view_fault_q[1];
    end else if (j == ViewParcels - 1) begin : g_edge
      assign upper_parcel_o[j] = '0;
      assign upper_ok_o[j] = 1'b0;
      assign fault_upper_o[j] = FAULT_NONE;
    end else begin : g_inner
      assign upper_parcel_o[j] = parcel_o[j+1];
      assign upper_ok_o[j] = lower_ok_o[j+1];
      assign fault_upper_o[j] = fault_lower_o[j+1];
    end

    if (j == LastParcel) begin : g_seam_mark
      // Only a 32-bit instruction needs its upper half, and a 16-bit one keeps its own record
      assign kind_o[j] = view_is32_q[0][j] ? seam_record.kind : view[0].mark[j].kind;
      assign target_low_o[j] = view_is32_q[0][j] ? seam_record.target_low
          : view[0].mark[j].target_low;
      assign target_step_o[j] = view_is32_q[0][j] ? seam_record.target_step
          : view[0].mark[j].target_step;
    end else if (j < WindowParcels) begin : g_low_mark
      assign kind_o[j] = view[0].mark[j].kind;
      assign target_low_o[j] = view[0].mark[j].target_low;
      assign target_step_o[j] = view[0].mark[j].target_step;
    end else begin : g_high_mark
      assign kind_o[j] = view[1].mark[j-WindowParcels].kind;
      assign target_low_o[j] = view[1].mark[j-WindowParcels].target_low;
      assign target_step_o[j] = view[1].mark[j-WindowParcels].target_step;
    end
  end

  // Decode each slot's seam again with the upper half from the slot after it
  // Every slot has its own decoder on its registers, so the seam record only waits for the
  // one-hot select of the first view window. The record is only read for a 32-bit instruction,
  // so the decoders leave out the expansion.
  for (genvar w = 0; w < Windows; w++) begin : g_seam
    mnu_predecode #(
      .Only32(1'b1)
    ) u_seam (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .parcels_i({win_q[(w+1)%Windows].data[0], win_q[w].data[LastParcel]}),
      .pc_i     ({win_q[w].window[TargetLowW-1:5], 4'(LastParcel), 1'b0}),
      .record_o (slot_seam[w])
    );
  end

  always_comb begin
    seam_record = '0;
    for (int w = 0; w < Windows; w++) begin
      seam_record = seam_record | (flag_hot_q[0][w] ? slot_seam[w] : '0);
    end
  end

  // Look for the current and the next entry among the buffered windows
  // Only buffered windows are looked at, so the read request leaves from flops.
  always_comb begin
    cur_present_o = 1'b0;
    next_present_o = 1'b0;
    for (int s = 0; s < Windows; s++) begin
      if (CountW'(s) < win_count_q) begin
        cur_present_o = cur_present_o || (win_q[win_head_q + SlotW'(s)].index == cur_index_i);
        next_present_o = next_present_o
            || (win_q[win_head_q + SlotW'(s)].index == cur_index_i + 1'b1);
      end
    end
  end

  // Advance the buffer
  assign win_head_d = win_head_q + SlotW'(pop_i);
  // Count the buffer and its credits for each release, so the cut's release only picks one
  always_comb begin
    logic [3:0][CountW-1:0] count_after;
    logic [3:0][AlignFreeW-1:0] free_after;
    for (int p = 0; p < 4; p++) begin
      count_after[p] = win_count_q + CountW'(arrive_count) - CountW'(p);
      free_after[p] = AlignFreeW'(Windows) - AlignFreeW'(count_after[p]);
    end
    win_count_d = squash_i ? '0 : count_after[pop_i];
    free_d = squash_i ? AlignFreeW'(Windows) : free_after[pop_i];
  end

  // Turn the flag selects with the head
  // Each release gets its own selects of the slots that the view will show, gated by the count,
  // so the view flags below need no compare with the count.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      flag_hot_d[s] = (flag_hot_q[s] << pop_i) | (flag_hot_q[s] >> (Windows - int'(pop_i)));
    end
    for (int p = 0; p < 4; p++) begin
      logic [CountW-1:0] count_after;
      count_after = win_count_q + CountW'(arrive_count) - CountW'(p);
      for (int s = 0; s < 2; s++) begin
        sel_after[p][s] = (CountW'(s) < count_after)
            ? (flag_hot_q[s] << p) | (flag_hot_q[s] >> (Windows - p)) : '0;
      end
    end
  end

  // Work out the view flags of the next cycle for every release
  // The cut's walk starts from these flags and its release ends in them, so they are registered
  // as the view will show them. Each slot's next flags come from the arriving window or the
  // slot's own, and the late release, the entry move and the squash only pick among the results.
  always_comb begin
    logic [Windows-1:0][WindowParcels-1:0] next_is32;
    fault_e [Windows-1:0] next_fault;
    logic [Windows-1:0][FtqIdxW-1:0] next_index;
    logic [Windows-1:0] next_contig;
    logic [Windows-1:0] own_stay;
    logic [Windows-1:0] own_move;
    logic [3:0][1:0][1:0] own_after;
    logic [3:0][1:0][WindowParcels-1:0] is32_after;
    fault_e [3:0][1:0] fault_after;
    logic [3:0] contig_after;

    for (int w = 0; w < Windows; w++) begin
      for (int j = 0; j < WindowParcels; j++) begin
        next_is32[w][j] = win_q[w].data[j][1:0] == 2'b11;
      end
      next_fault[w] = win_q[w].fault;
      next_index[w] = win_q[w].index;
      next_contig[w] = contig_q[w];
      if (slot_write[w] || slot_write[(w+Windows-1)%Windows]) begin
        next_contig[w] = contig_d[w];
      end
      for (int p = 0; p < FetchPorts; p++) begin
        if (offer[p] && (arrive_slot[p] == SlotW'(w))) begin
          for (int j = 0; j < WindowParcels; j++) begin
            next_is32[w][j] = arrive[p].data[j][1:0] == 2'b11;
          end
          next_fault[w] = arrive[p].fault;
          next_index[w] = arrive[p].index;
        end
      end
      own_stay[w] = next_index[w] == cur_index_i;
      own_move[w] = next_index[w] == cur_index_i + 1'b1;
    end

    own_after = '0;
    is32_after = '0;
    fault_after = '0;
    contig_after = '0;
    for (int p = 0; p < 4; p++) begin
      for (int s = 0; s < 2; s++) begin
        for (int w = 0; w < Windows; w++) begin
          if (sel_after[p][s][w]) begin
            own_after[p][s] = own_after[p][s] | {own_move[w], own_stay[w]};
            is32_after[p][s] = is32_after[p][s] | next_is32[w];
            fault_after[p][s] = fault_e'(fault_after[p][s] | next_fault[w]);
          end
        end
      end
      for (int w = 0; w < Windows; w++) begin
        contig_after[p] = contig_after[p] | (sel_after[p][1][w] & next_contig[w]);
      end
    end

    for (int s = 0; s < 2; s++) begin
      view_own_d[s] = !squash_i && own_after[pop_i][s][advance_i];
      view_is32_d[s] = squash_i ? '0 : is32_after[pop_i][s];
      view_fault_d[s] = squash_i ? FAULT_NONE : fault_after[pop_i][s];
    end
    v1_contig_d = !squash_i && contig_after[pop_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_head_q <= '0;
      win_count_q <= '0;
      free_q <= AlignFreeW'(Windows);
      flag_hot_q[0] <= Windows'(1);
      flag_hot_q[1] <= Windows'(2);
      view_own_q <= '0;
      view_is32_q <= '0;
      view_fault_q <= {FAULT_NONE, FAULT_NONE};
      v1_contig_q <= 1'b0;
    end else begin
      win_head_q <= win_head_d;
      flag_hot_q <= flag_hot_d;
      win_count_q <= win_count_d;
      free_q <= free_d;
      view_own_q <= view_own_d;
      view_is32_q <= view_is32_d;
      view_fault_q <= view_fault_d;
      v1_contig_q <= v1_contig_d;
    end
  end

  // Write each kept window into its own slot
  // The slot follows from the ports kept before it, so no window is moved between ports first.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < FetchPorts; p++) begin
      if (keep[p]) begin
        win_q[arrive_slot[p]] <= arrive[p];
      end
    end
  end

  // Mark each slot whose window follows the one in the slot before it, as the windows are written
  // The seam test of the cut reads this mark, so the window compare and its carry run on the
  // write path and not ahead of the walk. Every window is stepped before the slot choice, which
  // keeps the carry chain off the arrival slots.
  always_comb begin
    logic [Windows-1:0][VaW-1:5] next_window;
    logic [Windows-1:0][VaW-1:5] next_up;
    slot_write = '0;
    for (int w = 0; w < Windows; w++) begin
      next_window[w] = win_q[w].window;
      next_up[w] = win_q[w].window + 1'b1;
    end
    for (int p = 0; p < FetchPorts; p++) begin
      if (offer[p]) begin
        slot_write[arrive_slot[p]] = 1'b1;
        next_window[arrive_slot[p]] = arrive[p].window;
        next_up[arrive_slot[p]] = arrive[p].window + 1'b1;
      end
    end
    for (int w = 0; w < Windows; w++) begin
      contig_d[w] = next_window[w] == next_up[(w+Windows-1)%Windows];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Windows; w++) begin
      if ((slot_write[w] || slot_write[(w+Windows-1)%Windows]) && !squash_i) begin
        contig_q[w] <= contig_d[w];
      end
    end
  end

  assign free_o = free_q;

`ifndef SYNTHESIS
  // Keep the gated selects and the entry marks of each slot as a reference for the view flags
  logic [1:0][Windows-1:0] flag_sel_q;
  logic [Windows-1:0] own_q;
  logic [1:0] view_own;
  logic [1:0][WindowParcels-1:0] view_is32;
  fault_e [1:0] view_fault;
  logic v1_contig;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_sel_q <= '0;
    end else begin
      flag_sel_q <= squash_i ? '0 : sel_after[pop_i];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Windows; w++) begin
      logic [FtqIdxW-1:0] index;
      index = win_q[w].index;
      for (int p = 0; p < FetchPorts; p++) begin
        if (keep[p] && (arrive_slot[p] == SlotW'(w))) begin
          index = arrive[p].index;
        end
      end
      own_q[w] <= index == next_index_i;
    end
  end

  always_comb begin
    view_own = '0;
    view_is32 = '0;
    view_fault = {FAULT_NONE, FAULT_NONE};
    v1_contig = 1'b0;
    for (int s = 0; s < 2; s++) begin
      for (int w = 0; w < Windows; w++) begin
        if (flag_sel_q[s][w]) begin
          view_own[s] = view_own[s] | own_q[w];
          for (int j = 0; j < WindowParcels; j++) begin
            view_is32[s][j] = view_is32[s][j] | (win_q[w].data[j][1:0] == 2'b11);
          end
          view_fault[s] = fault_e'(view_fault[s] | win_q[w].fault);
        end
      end
    end
    for (int w = 0; w < Windows; w++) begin
      v1_contig = v1_contig | (flag_sel_q[1][w] & contig_q[w]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_own_q == view_own && view_is32_q == view_is32 && view_fault_q == view_fault
      && v1_contig_q == v1_contig)
  else
    $error("mnu_align: thread %0d registered view flags differ from the selected slots", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !squash_i |-> next_index_i == cur_index_i + FtqIdxW'(advance_i))
  else $error("mnu_align: thread %0d entry move does not match the next index", thread_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !squash_i |-> CountW'(arrive_count) + win_count_q <= CountW'(Windows))
  else $error("mnu_align: thread %0d window buffer overflow", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_q == AlignFreeW'(Windows) - AlignFreeW'(win_count_q))
  else $error("mnu_align: thread %0d credit count out of step", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) CountW'(pop_i) <= win_count_q)
  else $error("mnu_align: thread %0d releases a window it does not hold", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_i[0].req.valid || resp_i[FetchPorts-1].req.valid |-> active_i || squash_i)
  else $error("mnu_align: thread %0d gets a window while idle", thread_i);
  for (genvar w = 0; w < Windows; w++) begin : g_contig_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) flag_sel_q[1][w]
        |-> contig_q[w] == (win_q[w].window == win_q[(w+Windows-1)%Windows].window + 1'b1))
    else $error("mnu_align: thread %0d follow mark of slot %0d out of step", thread_i, w);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) v1_own_o |-> v1_contig_q)
  else $error("mnu_align: thread %0d windows of one entry are not contiguous", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) leftover_o |-> view[0].speculative)
  else $error("mnu_align: thread %0d drops a window that was not speculative", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) squash_i |=> (win_count_q == '0))
  else $error("mnu_align: thread %0d keeps windows after a squash", thread_i);
  for (genvar s = 0; s < 2; s++) begin : g_flag_hot_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flag_hot_q[s] == (Windows'(1) << (win_head_q + SlotW'(s))))
    else $error("mnu_align: thread %0d flag select %0d is not at the head", thread_i, s);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flag_sel_q[s] == ((CountW'(s) < win_count_q) ? flag_hot_q[s] : '0))
    else $error("mnu_align: thread %0d gated flag select %0d out of step", thread_i, s);
  end
  for (genvar w = 0; w < Windows; w++) begin : g_own_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flag_sel_q[0][w] || flag_sel_q[1][w] |-> own_q[w] == (win_q[w].index == cur_index_i))
    else $error("mnu_align: thread %0d entry mark of slot %0d out of step", thread_i, w);
  end
`endif

endmodule
