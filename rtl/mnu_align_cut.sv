// Aligner cut of one thread

module mnu_align_cut
  import mnu_pkg::*;
(
  input  logic                                clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [TidW-1:0]                     thread_i,
  // The aligner drops all of its work on any squash, so the closing fields are not used.
  // verilator lint_off UNUSEDSIGNAL
  input  squash_t                             squash_i,
  // verilator lint_on UNUSEDSIGNAL

  // P3 prediction, for the length of a restart entry
  // verilator lint_off UNUSEDSIGNAL
  input  pred_result_t                        result_i,
  // verilator lint_on UNUSEDSIGNAL

  // View of the two oldest windows
  input  logic [1:0][VaW-1:5]                 view_window_i,
  input  logic                                v1_valid_i,
  input  fault_e                              v1_fault_i,
  input  logic                                leftover_i,
  input  logic                                v0_own_i,
  input  logic                                v1_own_i,
  input  logic [2*WindowParcels-1:0][15:0]    parcel_i,
  input  logic [2*WindowParcels-1:0][15:0]    upper_parcel_i,
  input  logic [2*WindowParcels-1:0]          lower_ok_i,
  input  logic [2*WindowParcels-1:0]          upper_ok_i,
  input  logic [2*WindowParcels-1:0]          is32_i,
  input  fault_e [2*WindowParcels-1:0]        fault_lower_i,
  input  fault_e [2*WindowParcels-1:0]        fault_upper_i,
  input  end_type_e [2*WindowParcels-1:0]     kind_i,
  input  logic [2*WindowParcels-1:0][TargetLowW-1:1] target_low_i,
  input  logic [2*WindowParcels-1:0][1:0]     target_step_i,

  // Window buffer
  input  logic                                cur_present_i,
  input  logic                                next_present_i,
  output logic                                active_o,
  output logic                                halt_o,
  output logic [FtqIdxW-1:0]                  cur_index_o,
  output logic [FtqIdxW-1:0]                  next_index_o,
  output logic                                advance_o,
  output logic [1:0]                          pop_o,

  // Instruction queue
  input  logic                                iq_some_i,
  input  logic [$clog2(2*Lanes+1)-1:0]        iq_free_i,
  input  logic [4:0]                          iq_front_pos_i,
  input  logic [2*WindowParcels+1:0]          iq_front_hot_i,
  input  logic [LenW-1:0]                     iq_front_offset_i,
  output logic [Lanes-1:0][4:0]               lane_pos_o,
  output logic [Lanes-1:0]                    lane_fill_o,
  output align_inst_t [Lanes-1:0]             lane_queued_o,
  output logic [TakeW-1:0]                    written_o,
  output logic [Lanes:0]                      written_hot_o,
  output logic                                recut_o,
  output logic                                overdue_o,
  output logic [LenW-1:0]                     entry_length_o,
  output logic [TakeW-1:0]                    pd_keep_o,

  // Predecode redirect
  output pd_redirect_t                        pd_redirect_o,

  // FTQ entry read
  output logic                                rd_want_o,
  output logic [FtqIdxW-1:0]                  rd_index_o,
  input  logic                                rd_grant_i,
  input  ftq_rd_resp_t                        rd_resp_i,

  // Entry extension
  output logic                                extend_want_o,
  output logic [FtqIdxW-1:0]                  extend_index_o,
  input  logic                                extend_grant_i
);

  localparam int unsigned ParcelW = 16;
  localparam int unsigned IqDepth = 2 * Lanes;
  localparam int unsigned IqCountW = $clog2(IqDepth + 1);
  localparam int unsigned ViewParcels = 2 * WindowParcels;
  localparam int unsigned LastParcel = WindowParcels - 1;
  // Cursor positions count parcels from the first window in view and reach two past the view
  localparam int unsigned Reach = ViewParcels + 2;
  localparam int unsigned PosW = $clog2(Reach);
  localparam int unsigned EndW = LenW + 1;
  // View positions of an entry end, which can lie behind the view
  localparam int unsigned PlaceW = EndW + 1;
  // Bits of the start that an entry's length can carry out of
  localparam int unsigned EndLowW = LenW + 1;
  localparam int unsigned HighW = VaW - TargetLowW;
  // The lane after the last one is looked at to find a taken end inside a 32-bit instruction
  localparam int unsigned Chain = Lanes + 1;

  typedef struct packed {
    logic valid;
    logic known;
    logic [VaW-1:0] start;
    logic [LenW-1:0] length;
    logic [VaW-1:0] target;
    end_type_e end_type;
  } entry_t;

  // Cutter state
  logic active_q;
  logic halt_q;
  logic recut_q;
  logic overdue_q;
  logic drain_q;
  logic [FtqIdxW-1:0] cur_index_q;
  entry_t cur_q;
  entry_t next_q;
  logic [PosW-1:0] cursor_q;
  logic [LenW-1:0] offset_q;
  logic signed [PlaceW-1:0] end_pos_q;
  logic end_at_start_q;
  logic signed [PlaceW-1:0] start_end_q;

  // Next state
  logic active_d;
  logic halt_d;
  logic recut_d;
  logic overdue_d;
  logic drain_d;
  logic [FtqIdxW-1:0] cur_index_d;
  entry_t cur_d;
  entry_t next_d;
  logic [PosW-1:0] cursor_d;
  logic [LenW-1:0] offset_d;
  logic signed [PlaceW-1:0] end_pos_d;
  logic end_at_start_d;
  logic signed [PlaceW-1:0] start_end_d;

  // Cursor
  logic draining;
  logic restart_cut;
  logic [LenW-1:0] offset_eff;
  logic [LenW-1:0] offset_base;
  logic signed [PlaceW-1:0] span;
  logic end_ahead;
  logic end_behind;
  logic halt_eff;
  logic cut_on;
  logic [PosW-1:0] cursor;
  logic [PosW-1:0] restart_pos;
  logic [Reach-1:0] restart_hot;
  logic [LenW-1:0] restart_offset;
  logic restart_ahead;
  logic restart_behind;

  // Instruction chain
  logic [Reach-1:0] is32_reach;
  logic [Reach-1:0][2:0] reach2;
  logic [Reach-1:0][4:0] reach4;
  logic [4:0][Reach-1:0][4:0] reach;
  logic [Chain-1:0][Reach-1:0] lane_at;
  logic [Lanes-1:0][ViewParcels-1:0] lane_view;
  logic [Lanes-1:0][4:0] lane_view_pos;
  logic [Reach-1:0] later_starts;
  logic [Chain-1:0][PosW-1:0] lane_pos;
  logic [Chain-1:0] lane_is32;
  logic [Chain-1:0] lane_lower_ok;
  logic [Chain-1:0] lane_upper_ok;
  fault_e [Chain-1:0] lane_fault_lower;
  fault_e [Chain-1:0] lane_fault_upper;
  logic [Chain-1:0][ParcelW-1:0] lane_lower;
  logic [Chain-1:0][ParcelW-1:0] lane_upper;
  end_type_e [Chain-1:0] lane_kind;
  logic [Chain-1:0][TargetLowW-1:1] lane_target_low;
  logic [Chain-1:0][1:0] lane_target_step;
  logic [Lanes-1:0][InstW-1:0] lane_expanded;
  logic [1:0][VaW-1:5] view_up;
  logic [1:0][HighW-1:0] view_high_up;
  logic [1:0][HighW-1:0] view_high_down;
  logic [Lanes-1:0][VaW-1:0] lane_next_pc;
  logic [Lanes-1:0][VaW-1:0] lane_direct;

  // Entry end
  logic length_open;
  logic length_now;
  logic [LenW-1:0] known_length;
  end_type_e known_end_type;
  logic [VaW-1:0] known_target;
  end_type_e cur_end_type;
  logic known;
  logic taken_end;
  logic signed [PlaceW-1:0] start_end;
  (* keep *) logic signed [PlaceW-1:0] next_start_end;
  (* keep *) logic signed [PlaceW-1:0] step_start_end;
  (* keep *) logic signed [PlaceW-1:0] read_start_end;
  (* keep *) logic signed [PlaceW-1:0] poll_start_end;
  (* keep *) logic signed [PlaceW-1:0] direct_start_end;
  logic signed [PlaceW-1:0] held_end;
  logic held_ahead;
  logic held_behind;
  logic p3_ahead;
  logic signed [PlaceW-1:0] p3_length;
  logic signed [PlaceW-1:0] p3_distance[Reach+3];
  logic [Reach-1:0][4:0] held_mark;
  logic [Reach-1:0] before_end;
  logic [Reach-1:0] before_short_end;
  logic [Reach-1:0] end_minus1;
  logic [Reach-1:0] end_minus2;
  logic [Reach-1:0] end_minus3;
  logic [Reach-1:0] window_last;
  logic [VaW-1:EndLowW] start_up;
  logic [VaW-1:0] end_pc;
  logic [VaW-1:0] end_pc_up;
  logic [VaW-1:0] held_end_pc;
  logic [Reach-1:0] straddle_end;
  logic short_taken;
  logic next_short_taken;
  logic cut_short;
  logic overdue_found;
  logic placed_overdue;
  logic overdue;
  logic next_ready;
  logic [Lanes-1:0] held_extend;

  // Cut result
  align_inst_t [Lanes-1:0] lane_inst;
  align_inst_t [Lanes-1:0] lane_queued;
  logic [Lanes-1:0] lane_cut;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] lane_extend;
  logic [Lanes-1:0] lane_straddle;
  // Flags of each position, for an end that is not cut short and for one that is
  logic [1:0][Reach-1:0] cut_at;
  logic [1:0][Reach-1:0] pass_at;
  logic [Reach-1:0] fault_at;
  logic [1:0][Reach-1:0] last_at;
  logic [1:0][Reach-1:0] stale_at;
  logic [1:0][Reach-1:0] extend_at;
  logic [1:0][Reach-1:0] straddle_at;
  logic [1:0][Reach-1:0] self_at;
  logic [VaW-1:0] stale_pc;
  logic [VaW-1:0] plain_target;
  logic [Lanes-1:0] fits_cut;
  logic [Lanes-1:0] fits_fault;
  logic [Lanes-1:0] fits_last;
  logic [Lanes-1:0] fits_stale;
  logic [Lanes-1:0] fits_extend;
  logic [Lanes-1:0] fits_straddle;
  logic [Lanes-1:0] fits_self;
  logic [Lanes-1:0] lane_pass;
  logic full_length;
  pd_redirect_t raise;
  logic [TakeW-1:0] written;
  logic [Lanes-1:0][PosW-1:0] next_pos;
  logic [Lanes-1:0][LenW-1:0] next_offset;
  logic [PosW-1:0] cut_next;
  logic [LenW-1:0] offset_next;
  logic [Lanes:0] written_hot;
  logic [Lanes:0] count_finish;
  logic [Lanes:0] count_fault;
  logic [Lanes:0] count_past_view;
  logic [Lanes:0] count_past_first;
  logic finish;
  logic straddle_finish;
  logic extend_finish;
  logic fault_cut;
  logic [1:0] pop;

  // Reads
  logic want_fill;
  logic want_poll;
  logic want_next;
  logic rd_ok;
  logic direct_length;

  // Hold the cut while the queue keeps instructions of the old path
  // A predecode squash keeps the redirecting instruction and older ones queued. The re-cut and the
  // first cut with the P3 length assume that the queue holds only this entry, so the cut of the
  // restart entry waits until they have left. A length that arrives meanwhile needs no re-cut,
  // because nothing of the entry has been cut.
  assign draining = drain_q && iq_some_i;

  // Place the restart cursor at the oldest queued instruction
  // Every instruction of the entry was cut in the same view, which keeps its windows until the
  // length is known, so each queue entry keeps its view position. The queue registers the
  // position and offset of its oldest instruction, and only the held length counts, because a
  // length written by P3 in this cycle finds the queue empty.
  assign restart_pos = PosW'(iq_front_pos_i);
  assign restart_hot = iq_front_hot_i;
  assign restart_offset = iq_front_offset_i;
  assign restart_ahead = cur_q.length > iq_front_offset_i;
  assign restart_behind = cur_q.length < iq_front_offset_i;

  // Place the cursor
  // The cycle after the length arrives re-cuts from the oldest queued instruction. Its windows
  // were all kept, so the first one in view still holds the entry start.
  assign restart_cut = recut_q && iq_some_i;
  assign cursor = restart_cut ? restart_pos : cursor_q;
  assign offset_eff = restart_cut ? restart_offset : offset_q;
  assign offset_base = restart_cut ? -LenW'(cur_q.start[4:1]) : offset_q - LenW'(cursor_q);
  assign span = PlaceW'(cursor_q) - PlaceW'(offset_q);
  assign halt_eff = halt_q && !restart_cut;

  // Leave the squash out of the cut, to keep it off the walk. A cut made in a squash cycle is
  // dropped with the rest of the thread's state, and only its extension request is gated.
  assign cut_on = active_q && cur_q.valid && v0_own_i && !halt_eff && !draining;

  if (Chain != 9) begin : g_chain_check
    $error("mnu_align_cut: the walk is built for eight lanes");
  end

  // Find how far two and four instructions reach from every position
  // The distances follow from the parcels alone, beside the cursor.
  assign is32_reach = Reach'(is32_i);

  always_comb begin
    logic [Reach+3:0] is32_ext;
    is32_ext = {4'b0, is32_reach};
    for (int j = 0; j < Reach; j++) begin
      reach2[j][0] = !is32_ext[j] && !is32_ext[j+1];
      reach2[j][1] = (!is32_ext[j] && is32_ext[j+1]) || (is32_ext[j] && !is32_ext[j+2]);
      reach2[j][2] = is32_ext[j] && is32_ext[j+2];
    end
    for (int j = 0; j < Reach; j++) begin
      reach4[j] = '0;
      for (int a = 0; a < 3; a++) begin
        for (int b = 0; b < 3; b++) begin
          if (j + a + 2 < Reach) begin
            reach4[j][a+b] = reach4[j][a+b] || (reach2[j][a] && reach2[j+a+2][b]);
          end
        end
      end
    end
  end

  // Find how far one to four instructions reach from every position
  // reach[k][j][d] says that k instructions from position j cover k + d parcels. Three
  // instructions are two and then one.
  always_comb begin
    reach = '0;
    for (int j = 0; j < Reach; j++) begin
      reach[1][j][0] = !is32_reach[j];
      reach[1][j][1] = is32_reach[j];
      reach[2][j][2:0] = reach2[j];
      reach[4][j][4:0] = reach4[j];
      for (int a = 0; a < 3; a++) begin
        if (j + a + 2 < Reach) begin
          reach[3][j][a] = reach[3][j][a] || (reach2[j][a] && !is32_reach[j+a+2]);
          reach[3][j][a+1] = reach[3][j][a+1] || (reach2[j][a] && is32_reach[j+a+2]);
        end
      end
    end
  end

  // Walk the instruction starts from the cursor
  // Lanes 1 to 4 move from the cursor and lanes 5 to 8 from lane 4, each by the distance that
  // its count of instructions covers, so the last lane is two moves from the cursor.
  always_comb begin
    lane_at = '0;
    lane_at[0] = restart_cut ? restart_hot : Reach'(1) << cursor_q;
    for (int k = 1; k < Chain; k++) begin
      int unsigned base;
      int unsigned count;
      base = (k > 4) ? 4 : 0;
      count = k - base;
      for (int j = 0; j < Reach; j++) begin
        for (int d = 0; d <= count; d++) begin
          if (j + count + d < Reach) begin
            lane_at[k][j+count+d] = lane_at[k][j+count+d]
                || (lane_at[base][j] && reach[count][j][d]);
          end
        end
      end
    end
  end

  for (genvar k = 0; k < Lanes; k++) begin : g_view
    assign lane_view[k] = lane_at[k][ViewParcels-1:0];
    assign lane_view_pos[k] = lane_pos[k][4:0];
  end

  assign lane_pos_o = lane_view_pos;

  always_comb begin
    later_starts = '0;
    for (int k = 1; k < Chain; k++) begin
      later_starts |= lane_at[k];
    end
  end

  // Read each lane's parcels and flags
  always_comb begin
    for (int k = 0; k < Chain; k++) begin
      lane_is32[k] = |(lane_at[k][ViewParcels-1:0] & is32_i);
      lane_lower_ok[k] = |(lane_at[k][ViewParcels-1:0] & lower_ok_i);
      lane_upper_ok[k] = |(lane_at[k][ViewParcels-1:0] & upper_ok_i);
      lane_pos[k] = '0;
      lane_lower[k] = '0;
      lane_upper[k] = '0;
      lane_fault_lower[k] = FAULT_NONE;
      lane_fault_upper[k] = FAULT_NONE;
      lane_kind[k] = END_FALL;
      lane_target_low[k] = '0;
      lane_target_step[k] = '0;
      for (int j = 0; j < ViewParcels; j++) begin
        if (lane_at[k][j]) begin
          lane_kind[k] = end_type_e'(lane_kind[k] | kind_i[j]);
          lane_target_low[k] = lane_target_low[k] | target_low_i[j];
          lane_target_step[k] = lane_target_step[k] | target_step_i[j];
          lane_pos[k] = lane_pos[k] | PosW'(j);
          lane_lower[k] = lane_lower[k] | parcel_i[j];
          lane_upper[k] = lane_upper[k] | upper_parcel_i[j];
          lane_fault_lower[k] = fault_e'(lane_fault_lower[k] | fault_lower_i[j]);
          lane_fault_upper[k] = fault_e'(lane_fault_upper[k] | fault_upper_i[j]);
        end
      end
    end
  end

  // Cut with a restart length that P3 writes in this cycle
  // Only an entry with nothing cut yet takes it, so no queued instruction lacks the length. The
  // index compare is left out to keep the cut path short. While the length is unknown, the only
  // result of the thread is the restart's own, which an assertion checks.
  assign length_open = (result_i.thread == thread_i) && active_q && cur_q.valid
      && !cur_q.known && !iq_some_i && (offset_q == '0);
  assign length_now = length_open && result_i.valid;

  // Take the P3 fields whenever the entry is open to them
  // The P3 valid carries the squash that this aligner's own raise drives, so it arrives late.
  // The end is placed as if the length were known, and known only picks between those lane flags
  // and the flags of an unknown length below.
  assign known_length = length_open ? result_i.length : cur_q.length;
  assign known_end_type = length_open ? result_i.end_type : cur_q.end_type;
  assign known_target = length_open ? result_i.target : cur_q.target;
  assign known = cur_q.known || length_now;
  assign cur_end_type = known ? known_end_type : cur_q.end_type;

  // Find the entry end in the view
  // From here to the lane flags the length is taken as known.
  assign taken_end = known_end_type != END_FALL;
  // Place the end, for a re-cut as picked above, else from the cursor's distance to the entry start
  // The held length's end is followed in view positions below, or is the length past the entry
  // start while the entry's first window leads the view, as it does for a re-cut. The P3
  // length is only taken at offset 0, so its end lies the length past the cursor, never behind
  // it. Each position's distance from the cursor is worked out from the registers, so only
  // compares with the length follow the P3 result, and the restart-length test picks the marks.
  assign start_end = start_end_q;
  assign held_end = end_at_start_q ? start_end : end_pos_q;
  assign p3_length = PlaceW'(result_i.length);
  assign held_ahead = cur_q.length > offset_q;
  assign held_behind = cur_q.length < offset_q;
  assign p3_ahead = result_i.length != '0;
  assign end_ahead = restart_cut ? restart_ahead : length_open ? p3_ahead : held_ahead;
  assign end_behind = restart_cut ? restart_behind : !length_open && held_behind;

  always_comb begin
    for (int m = 0; m < Reach + 3; m++) begin
      p3_distance[m] = $signed(PlaceW'(m)) - $signed(PlaceW'(cursor_q));
    end
  end

  assign next_ready = next_q.valid && next_q.known;

  // Add a length to the entry start without a carry chain behind the length
  // The length adds to the low bits only, and the upper bits pick the start or the start stepped
  // beforehand. A length of up to 256 parcels carries at most once out of the low bits.
  function automatic logic [VaW-1:0] end_at(logic [VaW-1:0] start, logic [VaW-1:EndLowW] up,
                                            logic [LenW:0] parcels);
    logic [EndLowW:0] low;
    low = {1'b0, start[EndLowW-1:0]} + {parcels, 1'b0};
    return {low[EndLowW] ? up : start[VaW-1:EndLowW], low[EndLowW-1:0]};
  endfunction

  // Place the entry end PC, and one parcel past it for an extension
  // Both lengths are added and the P3 test only picks one.
  assign start_up = cur_q.start[VaW-1:EndLowW] + 1'b1;
  assign held_end_pc = end_at(cur_q.start, start_up, {1'b0, cur_q.length});
  assign end_pc = length_open ? end_at(cur_q.start, start_up, {1'b0, result_i.length})
      : held_end_pc;
  assign end_pc_up = length_open
      ? end_at(cur_q.start, start_up, {1'b0, result_i.length} + 1'b1)
      : end_at(cur_q.start, start_up, {1'b0, cur_q.length} + 1'b1);

  // Catch a restart end that lies among instructions already taken
  // Those instructions were cut while the length was unknown and carry no end, so the oldest
  // untaken one closes the entry with a stale end and predecode redirects there. A fall-through
  // end exactly at the taken boundary is still correct and finishes the entry as usual.
  assign overdue_found = recut_q && !end_ahead && (end_behind || taken_end);
  assign placed_overdue = overdue_q || overdue_found;
  assign overdue = overdue_q || (known && overdue_found);

  // Mark a position against an end: before it, before its last parcel, and one, two and three
  // parcels short of it
  function automatic logic [4:0] mark_at(int unsigned j, logic signed [PlaceW-1:0] end_pos);
    return {
      $signed(PlaceW'(j)) < end_pos,
      $signed(PlaceW'(j + 1)) < end_pos,
      $signed(PlaceW'(j + 1)) == end_pos,
      $signed(PlaceW'(j + 2)) == end_pos,
      $signed(PlaceW'(j + 3)) == end_pos
    };
  endfunction

  // Mark the positions around the entry end
  // Every end is marked before the re-cut and restart-length tests pick one, so no adder or
  // compare follows those tests. An end that is not ahead of the first lane leaves every position
  // from that lane on unmarked, as the first lane's own position would, so the marks need no test
  // of whether the end lies ahead. Only lanes read the marks, and no lane starts behind the first.
  for (genvar j = 0; j < Reach; j++) begin : g_end_mark
    logic [4:0] p3_mark;
    assign held_mark[j] = restart_cut ? mark_at(j, start_end) : mark_at(j, held_end);
    assign p3_mark = {
      p3_distance[j] < p3_length,
      p3_distance[j+1] < p3_length,
      p3_distance[j+1] == p3_length,
      p3_distance[j+2] == p3_length,
      p3_distance[j+3] == p3_length
    };
    assign {before_end[j], before_short_end[j], end_minus1[j], end_minus2[j], end_minus3[j]} =
        (length_open && !restart_cut) ? p3_mark : held_mark[j];
    assign window_last[j] = (j % WindowParcels) == LastParcel;
  end

  // Cut a taken end short before a 32-bit instruction whose upper half was never fetched
  // The instruction before it then closes the entry with a stale end, and predecode
  // redirects to the straddling instruction.
  assign cut_short = taken_end
      && |(later_starts & is32_reach & end_minus1 & window_last);

  assign full_length = known_length >= LenW'(MaxStreamParcels);

  // Find a one-parcel taken entry on a window's last parcel
  // Its entry also fetches the next window, which holds the upper half of a 32-bit instruction
  // there, so its only instruction waits for that window.
  assign short_taken = taken_end && (known_length == LenW'(1))
      && (cur_q.start[4:1] == 4'(LastParcel));
  assign next_short_taken = (next_q.length == LenW'(2)) && (next_q.end_type != END_FALL)
      && (next_q.start[4:1] == 4'(LastParcel - 1));

  // Expand each lane's parcel
  // The window records keep only the type and the target, because the expanded form follows
  // from the parcels in view.
  for (genvar k = 0; k < Lanes; k++) begin : g_expand
    mnu_rvc_expand u_expand (
      .parcel_i(lane_lower[k]),
      .instr_o (lane_expanded[k])
    );
  end

  // Step each view window and its high target bits once
  for (genvar w = 0; w < 2; w++) begin : g_window
    assign view_up[w] = view_window_i[w] + 1'b1;
    assign view_high_up[w] = view_window_i[w][VaW-1:TargetLowW] + 1'b1;
    assign view_high_down[w] = view_window_i[w][VaW-1:TargetLowW] - 1'b1;
  end

  // Build each lane's fall-through and direct target from its window
  // The steps are taken before the lane picks its window, so no carry chain follows the walk.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic [VaW-1:5] window;
      logic [5:0] next_low;
      logic [HighW-1:0] direct_high;
      window = view_window_i[lane_pos[k][4]];
      next_low = {1'b0, lane_pos[k][3:0], 1'b0} + (lane_is32[k] ? 6'd4 : 6'd2);
      lane_next_pc[k] = {next_low[5] ? view_up[lane_pos[k][4]] : window, next_low[4:0]};
      unique case (lane_target_step[k])
        2'b01: direct_high = view_high_up[lane_pos[k][4]];
        2'b11: direct_high = view_high_down[lane_pos[k][4]];
        default: direct_high = window[VaW-1:TargetLowW];
      endcase
      lane_direct[k] = {direct_high, lane_target_low[k], 1'b0};
    end
  end

  // Work out the cut of an instruction at every position, as if every lane before it were cut
  // The flags follow from the start alone, so each lane picks its own with its one-hot start and
  // the predecode redirect reads them beside the chain of cut lanes below. They are worked out
  // against the entry end and for a length still unknown, and known picks one per position.
  always_comb begin
    logic stop_extend;
    stop_extend = (next_q.length <= LenW'(1)) || next_short_taken || full_length;
    for (int j = 0; j < Reach; j++) begin
      logic lower_ok;
      logic upper_ok;
      logic is32;
      logic next_whole;
      logic in_range;
      logic ends_entry;
      logic whole;
      logic fits;
      logic placed_cut;
      logic placed_last;
      logic placed_stale;
      logic placed_extend;
      logic placed_straddle;
      logic placed_self;
      logic unplaced_cut;
      logic unplaced_last;

      // Take the parcel flags, which are clear past the view
      lower_ok = 1'b0;
      upper_ok = 1'b0;
      fault_at[j] = 1'b0;
      if (j < ViewParcels) begin
        lower_ok = lower_ok_i[j];
        upper_ok = upper_ok_i[j];
        fault_at[j] = (fault_lower_i[j] != FAULT_NONE)
            || (is32_i[j] && upper_ok_i[j] && (fault_upper_i[j] != FAULT_NONE));
      end
      is32 = is32_reach[j];
      whole = !is32 || upper_ok;

      // Check that the successor is wholly in view
      // With the length unknown, an instruction is cut only then, so an end that turns out to
      // lie among instructions already passed closes at one the aligner still holds.
      next_whole = 1'b0;
      if (is32 && (j + 2 < ViewParcels)) begin
        next_whole = lower_ok_i[j+2] && (!is32_i[j+2] || upper_ok_i[j+2]);
      end else if (!is32 && (j + 1 < ViewParcels)) begin
        next_whole = lower_ok_i[j+1] && (!is32_i[j+1] || upper_ok_i[j+1]);
      end

      // Place the instruction while the length is unknown
      // Only an instruction whose successor is wholly in view is cut, and an overdue end closes
      // at the first one left with a stale end.
      unplaced_last = !fault_at[j] && overdue_q;
      if (fault_at[j]) begin
        unplaced_cut = cut_on && lower_ok;
      end else if (overdue_q) begin
        unplaced_cut = cut_on && lower_ok && whole;
      end else begin
        unplaced_cut = cut_on && lower_ok && whole && next_whole;
      end

      // Place the instruction against the end, as it is and cut short
      // The short cut waits for every lane's start, so both forms are worked out and each lane
      // picks between them after its own pick.
      straddle_end[j] = is32 && end_minus1[j];
      for (int c = 0; c < 2; c++) begin
        logic short_end;
        short_end = c == 1;
        in_range = short_end ? before_short_end[j] : before_end[j];
        if (short_end) begin
          ends_entry = is32 ? end_minus3[j] : end_minus2[j];
        end else begin
          ends_entry = is32 ? end_minus2[j] : end_minus1[j];
        end

        fits = 1'b1;
        placed_last = 1'b0;
        placed_stale = 1'b0;
        placed_extend = 1'b0;
        placed_straddle = 1'b0;
        placed_self = 1'b0;
        if (fault_at[j]) begin
          fits = 1'b1;
        end else if (placed_overdue) begin
          // Close an overdue end at the first instruction left
          fits = whole;
          placed_last = 1'b1;
          placed_stale = 1'b1;
        end else if (straddle_end[j] && !short_end) begin
          placed_last = 1'b1;
          if (taken_end) begin
            // A taken end inside an instruction is stale. An end on the last parcel of the view,
            // or on a window's last parcel without the upper half, has no older instruction to
            // carry it.
            fits = ((j != LastParcel) && (j != ViewParcels - 1)) || ((j == LastParcel) && upper_ok);
            placed_stale = 1'b1;
          end else begin
            // A fall-through end inside an instruction extends the entry unless that would leave
            // the next entry empty or the entry longer than 128 parcels. A 128-parcel entry never
            // extends, so its overlong instruction is cut without waiting for the next entry.
            fits = upper_ok && (next_ready || full_length);
            placed_straddle = 1'b1;
            placed_stale = stop_extend;
            placed_extend = !stop_extend;
          end
        end else begin
          fits = whole && !(short_taken && !v1_own_i);
          placed_last = ends_entry;
          placed_stale = ends_entry && short_end;
          // Redirect at a short entry's 16-bit end whose next window faulted, to clear the fault
          placed_self = short_taken && (v1_fault_i != FAULT_NONE);
        end
        placed_cut = cut_on && fits && lower_ok && (in_range || placed_overdue);

        // Pick the flags by whether the length is known
        cut_at[c][j] = known ? placed_cut : unplaced_cut;
        last_at[c][j] = known ? placed_last : unplaced_last;
        stale_at[c][j] = known ? placed_stale : unplaced_last;
        extend_at[c][j] = known && placed_extend;
        straddle_at[c][j] = known && placed_straddle;
        self_at[c][j] = known && placed_self;
        pass_at[c][j] = cut_at[c][j] && !fault_at[j] && !last_at[c][j];
      end
    end
  end

  // Pick each lane's flags with its start
  // Each lane picks both forms of the end, and the short cut only chooses between the results.
  function automatic logic pick_end(logic [Reach-1:0] at, logic [1:0][Reach-1:0] flags,
                                    logic short_end);
    logic [1:0] picked;
    picked[0] = |(at & flags[0]);
    picked[1] = |(at & flags[1]);
    return short_end ? picked[1] : picked[0];
  endfunction

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      fits_cut[k] = pick_end(lane_at[k], cut_at, cut_short);
      fits_fault[k] = |(lane_at[k] & fault_at);
      fits_last[k] = pick_end(lane_at[k], last_at, cut_short);
      fits_stale[k] = pick_end(lane_at[k], stale_at, cut_short);
      fits_extend[k] = pick_end(lane_at[k], extend_at, cut_short);
      fits_straddle[k] = pick_end(lane_at[k], straddle_at, cut_short);
      fits_self[k] = pick_end(lane_at[k], self_at, cut_short);
    end
  end


  // Cut up to one lane per instruction
  // A lane is cut when it fits and every lane before it was cut without ending the entry. Each
  // lane ANDs the lanes before it as a prefix, not through the lane before it, so the cut is a
  // tree and not a chain of eight lanes.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_pass[k] = (IqCountW'(k) < iq_free_i) && pick_end(lane_at[k], pass_at, cut_short);
    end
    for (int k = 0; k < Lanes; k++) begin
      lane_cut[k] = (IqCountW'(k) < iq_free_i) && fits_cut[k]
          && ((~lane_pass & ((Lanes'(1) << k) - 1'b1)) == '0);
    end
  end

  // Pick the predicted targets that a lane's flags choose among
  // These depend on the entry alone, so only the lane's flags follow the walk.
  assign stale_pc = known ? end_pc : held_end_pc;
  assign plain_target = known ? known_target : cur_q.target;

  // Build each lane's instruction
  // An extending lane also needs the extension grant, which answers last cycle's request. Each
  // lane's instruction takes the flags it would have if cut, so its end check does not wait for
  // the cut, and the queue keeps a lane's entry only when the lane is cut.
  always_comb begin
    logic [VaW-1:5] lane_window;
    lane_inst = '0;
    lane_extend = '0;
    lane_straddle = '0;
    for (int k = 0; k < Lanes; k++) begin
      lane_window = lane_pos[k][4] ? view_window_i[1] : view_window_i[0];
      if (lane_cut[k]) begin
        lane_extend[k] = fits_extend[k];
        lane_straddle[k] = fits_straddle[k];
      end

      lane_inst[k].valid = fits_cut[k];
      lane_inst[k].self_redirect = fits_self[k];
      if (lane_fault_lower[k] != FAULT_NONE) begin
        lane_inst[k].fault = lane_fault_lower[k];
      end else if (fits_fault[k]) begin
        lane_inst[k].fault = lane_fault_upper[k];
        lane_inst[k].fault_upper = 1'b1;
      end
      lane_inst[k].decoded.compressed = lane_lower[k][1:0] != 2'b11;
      lane_inst[k].decoded.instr = lane_inst[k].decoded.compressed ? lane_expanded[k]
          : {lane_upper[k], lane_lower[k]};
      lane_inst[k].decoded.kind = lane_kind[k];
      lane_inst[k].decoded.target_low = lane_target_low[k];
      lane_inst[k].decoded.target_step = lane_target_step[k];
      lane_inst[k].pc = {lane_window, lane_pos[k][3:0], 1'b0};
      lane_inst[k].index = cur_index_q;
      lane_inst[k].offset = offset_base + LenW'(lane_pos[k]);
      lane_inst[k].length_known = known;
      lane_inst[k].entry_last = fits_last[k];
      lane_inst[k].pred_end_type = fits_stale[k] ? END_FALL : cur_end_type;
      if (fits_stale[k]) begin
        lane_inst[k].pred_target = stale_pc;
      end else if (fits_extend[k]) begin
        lane_inst[k].pred_target = end_pc_up;
      end else begin
        lane_inst[k].pred_target = plain_target;
      end
      if (fits_fault[k]) begin
        lane_inst[k].raw = lane_inst[k].fault_upper ? {{ParcelW{1'b0}}, lane_lower[k]} : '0;
      end else if (lane_is32[k]) begin
        lane_inst[k].raw = {lane_upper[k], lane_lower[k]};
      end else begin
        lane_inst[k].raw = {{ParcelW{1'b0}}, lane_lower[k]};
      end
    end
  end

  // Check each lane against its entry
  // The results go into the queue with the instruction, so delivery only accepts a prefix.
  for (genvar k = 0; k < Lanes; k++) begin : g_end_check
    pd_end_t lane_end;

    mnu_pd_end u_end (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .inst_i         (lane_inst[k]),
      .next_pc_i      (lane_next_pc[k]),
      .direct_target_i(lane_direct[k]),
      .end_o          (lane_end)
    );

    always_comb begin
      lane_queued[k] = lane_inst[k];
      lane_queued[k].end_check = lane_end;
    end
  end

  // Raise the predecode redirect
  mnu_align_redirect u_redirect (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .thread_i     (thread_i),
    .squash_i     (squash_i.valid),
    .view_window_i(view_window_i),
    .view_up_i    (view_up),
    .view_high_up_i(view_high_up),
    .view_high_down_i(view_high_down),
    .is32_i       (is32_i),
    .kind_i       (kind_i),
    .target_low_i (target_low_i),
    .target_step_i(target_step_i),
    .index_i      (cur_index_q),
    .offset_base_i(offset_base),
    .end_minus1_i (end_minus1[ViewParcels-1:0]),
    .end_minus2_i (end_minus2[ViewParcels-1:0]),
    .known_i      (known),
    .end_type_i   (known_end_type),
    .target_i     (known_target),
    .cut_on_i     (cut_on),
    .lane_at_i    (lane_view),
    .lane_valid_i (lane_valid),
    .lane_fits_i  (fits_cut),
    .lane_last_i  (fits_last),
    .lane_fault_i (fits_fault),
    .lane_stale_i (fits_stale),
    .lane_extend_i(fits_extend),
    .lane_self_i  (fits_self),
    .lane_pos_i   (lane_view_pos),
    .lane_is32_i  (lane_is32[Lanes-1:0]),
    .lane_kind_i  (lane_kind[Lanes-1:0]),
    .lane_next_pc_i(lane_next_pc),
    .lane_direct_i(lane_direct),
    .raise_o      (raise),
    .keep_o       (pd_keep_o),
    .redirect_o   (pd_redirect_o)
  );

  // Ask for the extension port
  // Only a held entry with a fall-through end and a known next entry extends. An entry whose
  // length P3 writes in this cycle has no next entry yet, so the request is worked out again from
  // the held entry alone, which keeps the P3 result off this port.
  always_comb begin
    logic [Reach-1:0] held_before_end;
    logic [Reach-1:0] held_minus1;
    logic [Reach-1:0] held_minus2;
    logic held_overdue;
    logic held_stop;
    logic open;
    held_overdue = overdue_q || (recut_q && (restart_cut ? restart_behind : held_behind));
    held_stop = (next_q.length <= LenW'(1)) || next_short_taken
        || (cur_q.length >= LenW'(MaxStreamParcels));
    for (int j = 0; j < Reach; j++) begin
      held_before_end[j] = held_mark[j][4];
      held_minus1[j] = held_mark[j][2];
      held_minus2[j] = held_mark[j][1];
    end
    open = cut_on && cur_q.known && (cur_q.end_type == END_FALL) && next_ready;
    held_extend = '0;
    for (int k = 0; k < Lanes; k++) begin
      logic ahead;
      logic at_end;
      logic last;
      logic fits_held;
      ahead = |(lane_at[k] & held_before_end);
      at_end = |(lane_at[k] & held_minus1);
      last = |(lane_at[k] & (lane_is32[k] ? held_minus2 : held_minus1));
      fits_held = 1'b1;
      if (fits_fault[k]) begin
        last = 1'b0;
      end else if (held_overdue) begin
        fits_held = !lane_is32[k] || lane_upper_ok[k];
        last = 1'b1;
      end else if (lane_is32[k] && at_end) begin
        fits_held = lane_upper_ok[k];
        held_extend[k] = !held_stop;
        last = 1'b1;
      end else begin
        fits_held = !lane_is32[k] || lane_upper_ok[k];
      end
      open = open && (IqCountW'(k) < iq_free_i) && lane_lower_ok[k] && (ahead || held_overdue)
          && fits_held;
      held_extend[k] = open && held_extend[k];
      open = open && !fits_fault[k] && !last;
    end
  end

  assign extend_want_o = |held_extend && !squash_i.valid;
  assign extend_index_o = cur_index_q;
  assign lane_valid = lane_cut & ~(lane_extend & {Lanes{!extend_grant_i}});

  // Write every lane that could be cut into the queue's free entries
  // A lane past the cut lands beyond the queue's new count, so it is never offered, and its
  // write leaves the chain of cut lanes off the queue's write enables.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_fill_o[k] = fits_cut[k] && (IqCountW'(k) < iq_free_i);
    end
  end

  // Place the start after each lane
  // This runs beside the lane chain, so the sum below only picks the figures of the last cut lane.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      next_pos[k] = '0;
      for (int j = 0; j < Reach; j++) begin
        next_pos[k] |= lane_at[k+1][j] ? PosW'(j) : '0;
      end
      next_offset[k] = offset_base + LenW'(next_pos[k]);
    end
  end

  // Sum up the cut
  // The cut lanes form a prefix, so the last one gives the count and the next start. Every lane
  // before the last one passed, so only the last can end the entry or fault, and the finish and
  // the release are worked out for each count beside the lane chain.
  always_comb begin
    logic early_finish;
    written_hot = '0;
    written_hot[0] = !lane_valid[0];
    for (int k = 0; k < Lanes; k++) begin
      written_hot[k+1] = lane_valid[k] && ((k + 1 == Lanes) || !lane_valid[k+1]);
    end

    written = '0;
    cut_next = '0;
    offset_next = '0;
    straddle_finish = 1'b0;
    extend_finish = 1'b0;
    for (int k = 0; k < Lanes; k++) begin
      if (lane_valid[k]) begin
        straddle_finish = straddle_finish || lane_straddle[k];
        extend_finish = extend_finish || lane_extend[k];
      end
      if (written_hot[k+1]) begin
        written |= TakeW'(k + 1);
        cut_next |= next_pos[k];
        offset_next |= next_offset[k];
      end
    end
    if (lane_valid == '0) begin
      cut_next = cursor;
      offset_next = offset_eff;
    end

    // Finish without a lane when the end is not ahead
    early_finish = cut_on && known && !end_ahead && !placed_overdue && !(short_taken && !v1_own_i);
    count_finish[0] = early_finish;
    count_fault[0] = 1'b0;
    count_past_view[0] = cursor >= PosW'(ViewParcels);
    count_past_first[0] = cursor >= PosW'(WindowParcels);
    for (int k = 0; k < Lanes; k++) begin
      count_finish[k+1] = fits_last[k] || early_finish;
      count_fault[k+1] = fits_fault[k];
      count_past_view[k+1] = |lane_at[k+1][Reach-1:ViewParcels];
      count_past_first[k+1] = |lane_at[k+1][Reach-1:WindowParcels];
    end
    finish = |(written_hot & count_finish);
    fault_cut = |(written_hot & count_fault);
  end

  // Release windows
  // An entry whose length is still unknown keeps its windows for the re-cut, and a thread
  // stopped on a fault keeps everything until its squash. Each count of cut lanes has its own
  // release, and the count picks one.
  always_comb begin
    pop = '0;
    for (int n = 0; n <= Lanes; n++) begin
      logic [1:0] count_pop;
      count_pop = '0;
      if (count_finish[n]) begin
        count_pop = v1_own_i ? 2'd2 : 2'd1;
      end else if (cut_on && known && !count_fault[n]) begin
        if (count_past_view[n]) begin
          count_pop = v1_own_i ? 2'd2 : 2'd1;
        end else if (count_past_first[n]) begin
          count_pop = 2'd1;
        end
      end
      pop |= written_hot[n] ? count_pop : '0;
    end
    if (leftover_i && !halt_eff) begin
      pop = 2'd1;
    end
  end

  // Ask for entry reads
  // A read made in a squash cycle is thrown away with the rest of the thread's state.
  assign want_fill = active_q && !cur_q.valid && cur_present_i;
  assign want_poll = active_q && cur_q.valid && !cur_q.known;
  assign want_next = active_q && cur_q.valid && cur_q.known && !next_q.valid && next_present_i;

  assign rd_want_o = want_fill || want_poll || want_next;
  assign rd_index_o = (want_fill || want_poll) ? cur_index_q : cur_index_q + 1'b1;
  assign rd_ok = rd_grant_i && rd_resp_i.valid;

  // Take a restart entry's length from P3 as it is written
  // The FTQ shows it only a cycle later, and a poll answered then would hold the first cut
  // instructions back for the re-cut one cycle longer.
  assign direct_length = result_i.valid && (result_i.thread == thread_i)
      && (result_i.index == cur_index_q) && active_q && cur_q.valid && !cur_q.known;

  // Add the entry start and length of every entry that can be taken
  // The held sum is a register, so the end marks of a just-read entry or a re-cut wait for no
  // adder. Each source is added on its own net and the late finish and read tests only pick one,
  // because synthesis would otherwise add after the pick.
  function automatic logic signed [PlaceW-1:0] start_plus(logic [3:0] start_parcel,
                                                          logic [LenW-1:0] length);
    return PlaceW'(start_parcel) + PlaceW'(length);
  endfunction

  assign next_start_end = start_plus(next_q.start[4:1], next_q.length);
  assign step_start_end = start_plus(next_q.start[4:1] + 4'd1, next_q.length - 1'b1);
  assign read_start_end = start_plus(rd_resp_i.start[4:1], rd_resp_i.length);
  assign poll_start_end = start_plus(cur_q.start[4:1], rd_resp_i.length);
  assign direct_start_end = start_plus(cur_q.start[4:1], result_i.length);

  // Move the cursor and the entry
  always_comb begin
    entry_t read_entry;
    read_entry.valid = 1'b1;
    read_entry.known = rd_resp_i.length_known;
    read_entry.start = rd_resp_i.start;
    read_entry.length = rd_resp_i.length;
    read_entry.target = rd_resp_i.target;
    read_entry.end_type = rd_resp_i.end_type;

    active_d = active_q;
    cur_index_d = cur_index_q;
    cur_d = cur_q;
    start_end_d = start_end_q;
    next_d = next_q;
    cursor_d = cut_next;
    if (pop == 2'd2) begin
      cursor_d = cut_next - PosW'(ViewParcels);
    end else if (pop == 2'd1 && !leftover_i) begin
      cursor_d = cut_next - PosW'(WindowParcels);
    end
    offset_d = offset_next;
    recut_d = 1'b0;
    overdue_d = overdue && (written == '0);
    halt_d = halt_eff || fault_cut;
    drain_d = draining;

    if (finish) begin
      cur_index_d = cur_index_q + 1'b1;
      next_d.valid = 1'b0;
      cur_d = next_q;
      start_end_d = next_start_end;
      // The next entry's first window comes to the front of the view
      cursor_d = PosW'(next_q.start[4:1]);
      if (extend_finish) begin
        cur_d.start = next_q.start + VaW'(2);
        cur_d.length = next_q.length - 1'b1;
        start_end_d = step_start_end;
        cursor_d = PosW'(next_q.start[4:1]) + 1'b1;
        offset_d = '0;
      end else if (straddle_finish) begin
        cursor_d = PosW'(next_q.start[4:1]) + 1'b1;
        offset_d = LenW'(1);
      end else begin
        offset_d = '0;
        if (!next_q.valid && want_next && rd_ok && rd_resp_i.length_known) begin
          cur_d = read_entry;
          start_end_d = read_start_end;
          cursor_d = PosW'(rd_resp_i.start[4:1]);
        end
      end
    end else if (want_fill && rd_ok) begin
      cur_d = read_entry;
      start_end_d = read_start_end;
      cursor_d = PosW'(rd_resp_i.start[4:1]);
      offset_d = '0;
    end else if (direct_length) begin
      cur_d.known = 1'b1;
      cur_d.length = result_i.length;
      start_end_d = direct_start_end;
      cur_d.target = result_i.target;
      cur_d.end_type = result_i.end_type;
      recut_d = !length_now && !draining;
    end else if (want_poll && rd_ok) begin
      cur_d.known = rd_resp_i.length_known;
      cur_d.length = rd_resp_i.length;
      cur_d.target = rd_resp_i.target;
      cur_d.end_type = rd_resp_i.end_type;
      start_end_d = poll_start_end;
      recut_d = rd_resp_i.length_known && !draining;
    end else if (want_next && rd_ok && rd_resp_i.length_known) begin
      next_d = read_entry;
    end

    if (squash_i.valid) begin
      active_d = !squash_i.stop;
      cur_index_d = squash_i.flush ? '0 : squash_i.index + 1'b1;
      cur_d = '0;
      cur_d.valid = !squash_i.stop;
      cur_d.start = squash_i.target;
      cur_d.end_type = END_FALL;
      start_end_d = PlaceW'(squash_i.target[4:1]);
      next_d = '0;
      cursor_d = PosW'(squash_i.target[4:1]);
      offset_d = '0;
      recut_d = 1'b0;
      overdue_d = 1'b0;
      halt_d = 1'b0;
      drain_d = !squash_i.backend;
    end
  end

  // Follow the held entry's end in view positions
  // The end is the held length plus the cursor less the offset. A cut keeps the cursor's distance
  // to the offset, so the end only moves with a released window, a new length or a new entry, and
  // each of those is added from early inputs before the late release and finish pick one. The
  // FTQ's read answers late, so an entry or a length read there takes the end from the entry
  // start instead. Its first window then leads the view, and nothing is released in that cycle.
  always_comb begin
    logic signed [PlaceW-1:0] stay_span;
    logic signed [PlaceW-1:0] stay_end;
    stay_span = restart_cut ? PlaceW'(cur_q.start[4:1]) : span;
    stay_end = PlaceW'(direct_length ? result_i.length : cur_q.length) + stay_span;

    end_pos_d = stay_end;
    end_at_start_d = !direct_length && want_poll && rd_ok;
    if (pop == 2'd2) begin
      end_pos_d = stay_end - PlaceW'(ViewParcels);
    end else if (pop == 2'd1 && !leftover_i) begin
      end_pos_d = stay_end - PlaceW'(WindowParcels);
    end

    if (finish) begin
      end_pos_d = PlaceW'(next_q.length) + PlaceW'(next_q.start[4:1]);
      end_at_start_d = !extend_finish && !straddle_finish && !next_q.valid && want_next && rd_ok
          && rd_resp_i.length_known;
    end else if (want_fill && rd_ok) begin
      end_at_start_d = 1'b1;
    end

    if (squash_i.valid) begin
      end_pos_d = PlaceW'(squash_i.target[4:1]);
      end_at_start_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      halt_q <= 1'b0;
      recut_q <= 1'b0;
      overdue_q <= 1'b0;
      drain_q <= 1'b0;
      cur_index_q <= '0;
      cur_q <= '0;
      next_q <= '0;
      cursor_q <= '0;
      offset_q <= '0;
      end_pos_q <= '0;
      end_at_start_q <= 1'b0;
      start_end_q <= '0;
    end else begin
      active_q <= active_d;
      halt_q <= halt_d;
      recut_q <= recut_d;
      overdue_q <= overdue_d;
      drain_q <= drain_d;
      cur_index_q <= cur_index_d;
      cur_q <= cur_d;
      next_q <= next_d;
      cursor_q <= cursor_d;
      offset_q <= offset_d;
      end_pos_q <= end_pos_d;
      end_at_start_q <= end_at_start_d;
      start_end_q <= start_end_d;
    end
  end

  assign active_o = active_q;
  assign halt_o = halt_q;
  assign cur_index_o = cur_index_q;
  assign next_index_o = cur_index_d;
  assign advance_o = finish;
  assign pop_o = pop;
  assign lane_queued_o = lane_queued;
  assign written_o = written;

  assign written_hot_o = written_hot;
  assign recut_o = recut_q;
  assign overdue_o = overdue_q;
  assign entry_length_o = cur_q.length;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_end_q == PlaceW'(cur_q.start[4:1]) + PlaceW'(cur_q.length))
  else
    $error("mnu_align: thread %0d held start and length sum %0d is stale", thread_i, start_end_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_end == PlaceW'(cur_q.length) + PlaceW'(cursor_q) - PlaceW'(offset_q))
  else $error("mnu_align: thread %0d held end %0d is not the held length's", thread_i, held_end);

  // A 128-parcel entry is closed in front of its overlong instruction without the next entry, and
  // the squash of that close replaces the cut state in the next cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish && straddle_finish && !full_length |-> known && next_q.valid && (next_q.start == end_pc))
  else $error("mnu_align: thread %0d next entry does not follow a fall-through end", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      want_poll && rd_ok |-> (rd_resp_i.start == cur_q.start))
  else $error("mnu_align: thread %0d restart entry start changed", thread_i);
  for (genvar k = 0; k + 1 < Chain; k++) begin : g_walk_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_at[k+1] == (((lane_at[k] & ~is32_reach) << 1) | ((lane_at[k] & is32_reach) << 2)))
    else $error("mnu_align: thread %0d lane %0d start is off the walk", thread_i, k + 1);
  end
  // Check the P3 marks against the P3 end, the length past the cursor's distance to the offset
  logic signed [PlaceW-1:0] p3_end;
  logic [Reach-1:0][4:0] p3_end_mark;
  assign p3_end = PlaceW'(result_i.length) + span;

  always_comb begin
    for (int j = 0; j < Reach; j++) begin
      p3_end_mark[j] = mark_at(j, p3_end);
    end
  end

  for (genvar j = 0; j < Reach; j++) begin : g_p3_mark_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        length_open |-> (g_end_mark[j].p3_mark == p3_end_mark[j]))
    else $error("mnu_align: thread %0d P3 end marks at %0d are off the P3 end", thread_i, j);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_cut |-> (EndW'(restart_pos) == EndW'(cur_q.start[4:1]) + EndW'(restart_offset)))
  else $error("mnu_align: thread %0d re-cut position is not the entry start and offset", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_q.valid && !cur_q.known |-> !next_q.valid)
  else $error("mnu_align: thread %0d holds a next entry behind an unknown length", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_extend == lane_extend)
  else $error("mnu_align: thread %0d extension request differs from the cut", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      extend_want_o |-> !squash_i.valid && next_ready)
  else $error("mnu_align: thread %0d extends without the next entry", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      length_now && !squash_i.valid |-> (result_i.index == cur_index_q) && direct_length)
  else $error("mnu_align: thread %0d takes the length of another entry from P3", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q && !recut_q |-> (written == '0))
  else $error("mnu_align: thread %0d cuts after a fault", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_valid[0] && overdue |-> fits_last[0] || fits_fault[0])
  else $error("mnu_align: thread %0d overdue end not closed at the first lane", thread_i);

  // Track an entry entered behind a stale straddling end
  // Predecode redirects at that end and squashes the entry, so a wait in it ends there.
  logic behind_stale_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_stale_q <= 1'b0;
    end else if (squash_i.valid) begin
      behind_stale_q <= 1'b0;
    end else if (finish) begin
      behind_stale_q <= straddle_finish && !extend_finish;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_on && lane_is32[0] && lane_at[0][LastParcel] && v1_valid_i && !lane_upper_ok[0]
      && !behind_stale_q
      |-> !overdue && !(known && |(lane_at[0] & straddle_end) && taken_end && !cut_short))
  else
    $error("mnu_align: thread %0d end at an instruction whose upper half is not fetched", thread_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !squash_i.valid && finish && straddle_finish && full_length |-> raise.valid)
  else $error("mnu_align: thread %0d closes a 128-parcel entry without a redirect", thread_i);

  // Compare the raise with the redirect that the stored checks carry
  // Only the narrow end checks are read, once per clock edge. The simulator spent most of a
  // top-level run on a concurrent form that read the queued lanes whole.
  pd_end_t [Lanes-1:0] lane_check;

  for (genvar k = 0; k < Lanes; k++) begin : g_check_view
    assign lane_check[k] = g_end_check[k].lane_end;
  end

  always @(posedge clk_i) begin
    if (rst_ni && !squash_i.valid) begin
      logic open;
      logic stored_valid;
      logic [LenW-1:0] stored_length;
      end_type_e stored_end_type;
      logic [VaW-1:0] stored_target;
      open = 1'b1;
      stored_valid = 1'b0;
      stored_length = '0;
      stored_end_type = END_FALL;
      stored_target = '0;
      for (int k = 0; k < Lanes; k++) begin
        if (open && lane_valid[k] && (lane_check[k].redirect || lane_check[k].overlong)) begin
          stored_valid = 1'b1;
          stored_length = lane_check[k].length;
          stored_end_type = lane_check[k].end_type;
          stored_target = lane_check[k].target;
          open = 1'b0;
        end
      end
      assert ((raise.valid == stored_valid) && (!stored_valid || ((raise.thread == thread_i)
          && (raise.index == cur_index_q) && (raise.length == stored_length)
          && (raise.end_type == stored_end_type) && (raise.target == stored_target))))
      else
        $error(
            "mnu_align: thread %0d predecode redirect %0b %0d %0d %h differs from the stored checks %0b %0d %0d %h",
            thread_i,
            raise.valid,
            raise.length,
            raise.end_type,
            raise.target,
            stored_valid,
            stored_length,
            stored_end_type,
            stored_target
        );
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) draining |-> (written == '0) && !recut_q)
  else $error("mnu_align: thread %0d cuts or re-cuts before the kept instructions left", thread_i);

  // Work out the finish and the release from every cut lane, as a reference
  logic whole_finish;
  logic whole_fault;
  logic [1:0] whole_pop;

  always_comb begin
    whole_finish = |(lane_valid & fits_last)
        || (cut_on && known && !end_ahead && !placed_overdue && !(short_taken && !v1_own_i));
    whole_fault = |(lane_valid & fits_fault);
    whole_pop = '0;
    if (leftover_i && !halt_eff) begin
      whole_pop = 2'd1;
    end else if (whole_finish || (cut_on && known && !whole_fault
        && (cut_next >= PosW'(ViewParcels)))) begin
      whole_pop = v1_own_i ? 2'd2 : 2'd1;
    end else if (cut_on && known && !whole_fault && (cut_next >= PosW'(WindowParcels))) begin
      whole_pop = 2'd1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (finish == whole_finish) && (fault_cut == whole_fault) && (pop == whole_pop))
  else
    $error("mnu_align: thread %0d release of the last cut lane differs from the cut's", thread_i);

  for (genvar k = 1; k < Lanes; k++) begin : g_prefix_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid[k] |-> lane_valid[k-1])
    else $error("mnu_align: thread %0d lane %0d cut after an empty lane", thread_i, k);
  end
`endif

endmodule
