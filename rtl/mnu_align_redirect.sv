// Predecode redirect of one thread

module mnu_align_redirect
  import mnu_pkg::*;
(
  input  logic                                       clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [TidW-1:0]                            thread_i,
  input  logic                                       squash_i,

  // View and entry registers
  input  logic [1:0][VaW-1:5]                        view_window_i,
  input  logic [1:0][VaW-1:5]                        view_up_i,
  input  logic [1:0][VaW-1:TargetLowW]               view_high_up_i,
  input  logic [1:0][VaW-1:TargetLowW]               view_high_down_i,
  input  logic [2*WindowParcels-1:0]                 is32_i,
  input  end_type_e [2*WindowParcels-1:0]            kind_i,
  input  logic [2*WindowParcels-1:0][TargetLowW-1:1] target_low_i,
  input  logic [2*WindowParcels-1:0][1:0]            target_step_i,
  input  logic [FtqIdxW-1:0]                         index_i,
  input  logic [LenW-1:0]                            offset_base_i,
  input  logic [2*WindowParcels-1:0]                 end_minus1_i,
  input  logic [2*WindowParcels-1:0]                 end_minus2_i,
  input  logic                                       known_i,
  input  end_type_e                                  end_type_i,
  input  logic [VaW-1:0]                             target_i,
  input  logic                                       cut_on_i,

  // Lanes of the cut, with each lane's flags as if it were cut
  input  logic [Lanes-1:0][2*WindowParcels-1:0]      lane_at_i,
  input  logic [Lanes-1:0]                           lane_valid_i,
  input  logic [Lanes-1:0]                           lane_fits_i,
  input  logic [Lanes-1:0]                           lane_last_i,
  input  logic [Lanes-1:0]                           lane_fault_i,
  input  logic [Lanes-1:0]                           lane_stale_i,
  input  logic [Lanes-1:0]                           lane_extend_i,
  input  logic [Lanes-1:0]                           lane_self_i,
  input  logic [Lanes-1:0][4:0]                      lane_pos_i,
  input  logic [Lanes-1:0]                           lane_is32_i,
  input  end_type_e [Lanes-1:0]                      lane_kind_i,
  input  logic [Lanes-1:0][VaW-1:0]                  lane_next_pc_i,
  input  logic [Lanes-1:0][VaW-1:0]                  lane_direct_i,

  output pd_redirect_t                               raise_o,
  output logic [TakeW-1:0]                           keep_o,
  output pd_redirect_t                               redirect_o
);

  localparam int unsigned ViewParcels = 2 * WindowParcels;

  function automatic logic is_taken_type(end_type_e end_type);
    return (end_type != END_FALL) && (end_type != END_TRAP);
  endfunction

  // Per window, against the predicted target
  logic [1:0] high_same;
  logic [1:0] high_up_same;
  logic [1:0] high_down_same;
  logic [1:0] page_same;
  logic [1:0] page_up_same;

  // Per position
  logic [ViewParcels-1:0] jump_at;
  logic [ViewParcels-1:0] overlong_at;
  logic [1:0][ViewParcels-1:0] end_start;
  logic [1:0] end_differs;

  // Per lane
  logic [Lanes-1:0] jump;
  logic [Lanes-1:0] mismatch;
  logic [Lanes-1:0] overlong;
  logic [Lanes-1:0] redirect;
  logic [Lanes-1:0] fall_fields;
  logic [Lanes-1:0] raise;
  logic [Lanes-1:0] load;
  logic [Lanes-1:0] first;
  logic [Lanes-1:0] first_cause;

  // Registered raises and fields
  logic [Lanes-1:0] raise_q;
  logic [Lanes-1:0] close_q;
  logic [Lanes-1:0][LenW-1:0] length_q;
  end_type_e [Lanes-1:0] end_type_q;
  logic [Lanes-1:0][VaW-1:0] target_q;
  logic [FtqIdxW-1:0] index_q;

  // Fields of each lane, were it to raise
  logic [Lanes-1:0][LenW-1:0] lane_length;
  end_type_e [Lanes-1:0] lane_end_type;
  logic [Lanes-1:0][VaW-1:0] lane_target;

  // Compare each window and its steps with the predicted target
  // The end checks only pick these results, so the wide compares run beside the walk.
  for (genvar w = 0; w < 2; w++) begin : g_same
    assign high_same[w] = view_window_i[w][VaW-1:TargetLowW] == target_i[VaW-1:TargetLowW];
    assign high_up_same[w] = view_high_up_i[w] == target_i[VaW-1:TargetLowW];
    assign high_down_same[w] = view_high_down_i[w] == target_i[VaW-1:TargetLowW];
    assign page_same[w] = view_window_i[w] == target_i[VaW-1:5];
    assign page_up_same[w] = view_up_i[w] == target_i[VaW-1:5];
  end

  // Flag direct jumps and overlong instructions at every position
  always_comb begin
    for (int j = 0; j < ViewParcels; j++) begin
      logic [LenW-1:0] end_length;
      end_length = offset_base_i + LenW'(j) + (is32_i[j] ? LenW'(2) : LenW'(1));
      jump_at[j] = kind_i[j] inside {END_JUMP, END_CALL};
      overlong_at[j] = end_length > LenW'(MaxStreamParcels);
    end
  end

  // Check the two starts that can end the entry against the predicted end
  // Only an instruction that starts one parcel before the end (16 bits) or two before it (32 bits)
  // ends the entry, so only these are compared. Both starts follow from the entry registers, and
  // the compares run beside the walk.
  assign end_start[0] = end_minus1_i & ~is32_i;
  assign end_start[1] = end_minus2_i & is32_i;

  for (genvar c = 0; c < 2; c++) begin : g_end
    logic [$clog2(ViewParcels)-1:0] at;
    end_type_e at_kind;
    logic [TargetLowW-1:1] at_low;
    logic [1:0] at_step;
    logic [5:0] next_low;
    logic high_matches;
    logic direct_differs;
    logic next_differs;

    always_comb begin
      at = '0;
      at_kind = END_FALL;
      at_low = '0;
      at_step = '0;
      for (int j = 0; j < ViewParcels; j++) begin
        if (end_start[c][j]) begin
          at = at | $clog2(ViewParcels)'(j);
          at_kind = end_type_e'(at_kind | kind_i[j]);
          at_low = at_low | target_low_i[j];
          at_step = at_step | target_step_i[j];
        end
      end
    end

    // Match the direct target and the fall-through of the start against the predicted target
    always_comb begin
      unique case (at_step)
        2'b01: high_matches = high_up_same[at[4]];
        2'b11: high_matches = high_down_same[at[4]];
        default: high_matches = high_same[at[4]];
      endcase
    end

    assign direct_differs = target_i[0] || (target_i[TargetLowW-1:1] != at_low) || !high_matches;
    assign next_low = {1'b0, at[3:0], 1'b0} + ((c == 1) ? 6'd4 : 6'd2);
    assign next_differs = (target_i[4:0] != next_low[4:0])
        || !(next_low[5] ? page_up_same[at[4]] : page_same[at[4]]);

    always_comb begin
      unique case (at_kind)
        END_JUMP, END_CALL: end_differs[c] = (at_kind != end_type_i) || direct_differs;
        END_COND:
        end_differs[c] = (end_type_i == END_COND) ? direct_differs
            : ((end_type_i != END_FALL) || next_differs);
        END_IJUMP, END_ICALL, END_RET:
        end_differs[c] = is_taken_type(end_type_i) ? (at_kind != end_type_i)
            : ((end_type_i != END_FALL) || next_differs);
        default: end_differs[c] = (end_type_i != END_FALL) || next_differs;
      endcase
    end
  end

  // Pick each lane's flags with its one-hot start
  // A stale end always redirects, because its predicted target is never the next PC. The end
  // compares arrive last, so each lane only ANDs them with whether it starts at either end.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      jump[k] = |(lane_at_i[k] & jump_at);
      mismatch[k] = (end_type_i != END_TRAP)
          && ((end_differs[0] && |(lane_at_i[k] & end_start[0]))
          || (end_differs[1] && |(lane_at_i[k] & end_start[1])));
      // The walk runs while the cut is off, so the overlong mark takes cut_on itself
      overlong[k] = cut_on_i && !lane_fault_i[k] && |(lane_at_i[k] & overlong_at);
      redirect[k] = 1'b0;
      if (known_i && !lane_fault_i[k]) begin
        if (!lane_last_i[k]) begin
          redirect[k] = jump[k];
        end else if (lane_stale_i[k]) begin
          redirect[k] = 1'b1;
        end else if (lane_extend_i[k]) begin
          redirect[k] = jump[k];
        end else begin
          redirect[k] = mismatch[k] || (lane_self_i[k] && (end_type_i != END_TRAP));
        end
      end
      fall_fields[k] = !lane_last_i[k] || lane_stale_i[k] || lane_extend_i[k];
      raise[k] = lane_valid_i[k] && (redirect[k] || overlong[k]);
      load[k] = lane_fits_i[k]
          && (overlong[k] || (known_i && !lane_fault_i[k] && (lane_last_i[k] || jump[k])));
    end
  end

  // Build each lane's fields beside its flags
  // Every lane gets its length, end type and target from its own records, so the first raising
  // lane only selects them. One block builds all lanes, which the simulator evaluates faster than a
  // block per lane.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic [VaW-1:0] pc;
      logic [VaW-1:0] next_pc;
      logic [VaW-1:0] direct_target;
      logic [LenW-1:0] offset;
      end_type_e kind;
      end_type_e resolved_type;
      logic [VaW-1:0] resolved_target;

      // Take the PC, fall-through and direct target
      kind = lane_kind_i[k];
      pc = {view_window_i[lane_pos_i[k][4]], lane_pos_i[k][3:0], 1'b0};
      next_pc = lane_next_pc_i[k];
      direct_target = lane_direct_i[k];
      offset = offset_base_i + LenW'(lane_pos_i[k]);

      // Resolve against the predicted end, or against a fall-through end
      resolved_type = END_FALL;
      resolved_target = next_pc;
      if (fall_fields[k]) begin
        if (kind inside {END_JUMP, END_CALL}) begin
          resolved_type   = kind;
          resolved_target = direct_target;
        end
      end else begin
        unique case (kind)
          END_JUMP, END_CALL: begin
            resolved_type   = kind;
            resolved_target = direct_target;
          end
          END_COND: begin
            if (end_type_i == END_COND) begin
              resolved_type   = END_COND;
              resolved_target = direct_target;
            end
          end
          END_IJUMP, END_ICALL, END_RET: begin
            if (is_taken_type(end_type_i)) begin
              resolved_type   = kind;
              resolved_target = target_i;
            end
          end
          default: ;
        endcase
      end

      // Close in front of an overlong instruction at its own PC
      if (overlong[k]) begin
        lane_length[k] = offset;
        lane_end_type[k] = END_FALL;
        lane_target[k] = pc;
      end else begin
        lane_length[k] = offset + (lane_is32_i[k] ? LenW'(2) : LenW'(1));
        lane_end_type[k] = resolved_type;
        lane_target[k] = resolved_target;
      end
    end
  end

  // Take the first lane that raises
  always_comb begin
    logic open;
    open = 1'b1;
    for (int k = 0; k < Lanes; k++) begin
      first[k] = open && raise[k];
      open = open && !raise[k];
    end
  end

  // Select its fields, for the checks against the stored ends
  always_comb begin
    raise_o = '0;
    raise_o.valid = |first && !squash_i;
    raise_o.thread = thread_i;
    raise_o.index = index_i;
    for (int k = 0; k < Lanes; k++) begin
      if (first[k]) begin
        raise_o.length = raise_o.length | lane_length[k];
        raise_o.end_type = end_type_e'(raise_o.end_type | lane_end_type[k]);
        raise_o.target = raise_o.target | lane_target[k];
      end
    end
  end

  // Find the first lane with a cause, whether or not it is cut
  // The cut lanes form a prefix, so the first raising lane is the first lane with a cause if that
  // lane is cut. The order is worked out beside the lane chain, and the chain only enables it.
  always_comb begin
    logic [Lanes-1:0] cause;
    cause = redirect | overlong;
    for (int k = 0; k < Lanes; k++) begin
      first_cause[k] = cause[k] && ((cause & ((Lanes'(1) << k) - 1'b1)) == '0);
    end
  end

  // Register the first raising lane and each lane's fields
  // Thread control drives the squash bus from these registers in the squash cycle, through a
  // one-hot select of the fields.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_q <= '0;
      close_q <= '0;
    end else begin
      raise_q <= squash_i ? '0 : lane_valid_i & first_cause;
      close_q <= overlong;
    end
  end

  // Load each lane's fields only when the lane could raise
  // The enable leaves out the chain of cut lanes, the queue's room and the end compares, which a
  // raise also needs, so it settles early. It still keeps the fields still in the simulator
  // between the ends of entries and the jumps.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Lanes; k++) begin
      if (load[k]) begin
        length_q[k] <= lane_length[k];
        end_type_q[k] <= lane_end_type[k];
        target_q[k] <= lane_target[k];
      end
    end
    if (|load) begin
      index_q <= index_i;
    end
  end

  // Select the registered raise
  always_comb begin
    keep_o = '0;
    redirect_o = '0;
    redirect_o.valid = |raise_q;
    redirect_o.thread = thread_i;
    redirect_o.index = index_q;
    for (int k = 0; k < Lanes; k++) begin
      if (raise_q[k]) begin
        keep_o = keep_o | (close_q[k] ? TakeW'(k) : TakeW'(k + 1));
        redirect_o.length = redirect_o.length | length_q[k];
        redirect_o.end_type = end_type_e'(redirect_o.end_type | end_type_q[k]);
        redirect_o.target = redirect_o.target | target_q[k];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (raise & ~load) == '0)
  else $error("mnu_align: thread %0d raises a lane whose fields do not load", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(raise_q))
  else $error("mnu_align: thread %0d registers more than one predecode redirect", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_valid_i & first_cause) == first)
  else $error("mnu_align: thread %0d first cause differs from the first raise", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(first))
  else $error("mnu_align: thread %0d raises more than one predecode redirect", thread_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raise_o.valid |-> (raise_o.length != '0) && (raise_o.length <= LenW'(MaxStreamParcels)))
  else $error("mnu_align: thread %0d predecode redirect length %0d", thread_i, raise_o.length);
`endif

endmodule
