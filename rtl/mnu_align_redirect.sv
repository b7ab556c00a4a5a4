// Predecode redirect of one thread

module mnu_align_redirect
  import mnu_pkg::*;
#(
  parameter int unsigned Thread = 0
) (
  input  logic                                       clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                                       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                       squash_i,

  // View and entry registers
  input  logic [1:0][VaW-1:5]                        view_window_i,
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

  // Lanes of the cut
  input  logic [Lanes-1:0][2*WindowParcels-1:0]      lane_at_i,
  input  logic [Lanes-1:0]                           lane_valid_i,
  input  logic [Lanes-1:0]                           lane_last_i,
  input  logic [Lanes-1:0]                           lane_fault_i,
  input  logic [Lanes-1:0]                           lane_stale_i,
  input  logic [Lanes-1:0]                           lane_extend_i,
  input  logic [Lanes-1:0]                           lane_self_i,
  input  logic [Lanes-1:0][4:0]                      lane_pos_i,
  input  logic [Lanes-1:0]                           lane_is32_i,
  input  end_type_e [Lanes-1:0]                      lane_kind_i,
  input  logic [Lanes-1:0][TargetLowW-1:1]           lane_target_low_i,
  input  logic [Lanes-1:0][1:0]                      lane_target_step_i,

  output pd_redirect_t                               raise_o,
  output logic [TakeW-1:0]                           keep_o,
  output pd_redirect_t                               redirect_o
);

  localparam int unsigned ViewParcels = 2 * WindowParcels;
  localparam int unsigned HighW = VaW - TargetLowW;

  function automatic logic is_taken_type(end_type_e end_type);
    return (end_type != END_FALL) && (end_type != END_TRAP);
  endfunction

  // Compare a + b with c without a carry chain: each bit's carry-in is implied by the bit below.
  function automatic logic sum_matches(logic [VaW-1:0] a, logic [VaW-1:0] b, logic [VaW-1:0] c);
    logic [VaW-1:0] carry_needed;
    carry_needed = {((a[VaW-2:0] & b[VaW-2:0]) | ((a[VaW-2:0] | b[VaW-2:0]) & ~c[VaW-2:0])), 1'b0};
    return (a ^ b ^ c) == carry_needed;
  endfunction

  function automatic logic high_matches(logic [HighW-1:0] a, logic [HighW-1:0] b,
                                        logic [HighW-1:0] c);
    logic [HighW-1:0] carry_needed;
    carry_needed = {
      ((a[HighW-2:0] & b[HighW-2:0]) | ((a[HighW-2:0] | b[HighW-2:0]) & ~c[HighW-2:0])), 1'b0
    };
    return (a ^ b ^ c) == carry_needed;
  endfunction

  // Per window
  logic [1:0][VaW-1:5] window_up;
  logic [1:0][HighW-1:0] high_up;
  logic [1:0][HighW-1:0] high_down;

  // Per position
  logic [ViewParcels-1:0] jump_at;
  logic [ViewParcels-1:0] mismatch_at;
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
  logic [Lanes-1:0] first;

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

  // Step each window and its high target bits once
  for (genvar w = 0; w < 2; w++) begin : g_window
    assign window_up[w] = view_window_i[w] + 1'b1;
    assign high_up[w] = view_window_i[w][VaW-1:TargetLowW] + 1'b1;
    assign high_down[w] = view_window_i[w][VaW-1:TargetLowW] - 1'b1;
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
    logic [VaW-1:5] at_window;
    logic [VaW-1:0] at_pc;
    logic [HighW-1:0] step;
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

    assign at_window = view_window_i[at[4]];
    assign at_pc = {at_window, at[3:0], 1'b0};
    assign step = {{(HighW - 2) {at_step[1]}}, at_step};
    assign direct_differs = target_i[0] || (target_i[TargetLowW-1:1] != at_low)
        || !high_matches(at_window[VaW-1:TargetLowW], step, target_i[VaW-1:TargetLowW]);
    assign next_differs = !sum_matches(at_pc, (c == 1) ? VaW'(4) : VaW'(2), target_i);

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

  assign mismatch_at = (end_type_i == END_TRAP) ? '0
      : ((end_differs[0] ? end_start[0] : '0) | (end_differs[1] ? end_start[1] : '0));

  // Pick each lane's flags with its one-hot start
  // A stale end always redirects, because its predicted target is never the next PC.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      jump[k] = |(lane_at_i[k] & jump_at);
      mismatch[k] = |(lane_at_i[k] & mismatch_at);
      overlong[k] = !lane_fault_i[k] && |(lane_at_i[k] & overlong_at);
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
    end
  end

  // Build each lane's fields beside its flags
  // Every lane gets its length, end type and target from its own records, so the first raising
  // lane only selects them. One block builds all lanes, which the simulator evaluates faster than a
  // block per lane.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic [VaW-1:5] window;
      logic [5:0] next_low;
      logic [VaW-1:0] pc;
      logic [VaW-1:0] next_pc;
      logic [HighW-1:0] direct_high;
      logic [VaW-1:0] direct_target;
      logic [LenW-1:0] offset;
      end_type_e kind;
      end_type_e resolved_type;
      logic [VaW-1:0] resolved_target;

      // Rebuild the PC, fall-through and direct target
      kind = lane_kind_i[k];
      window = view_window_i[lane_pos_i[k][4]];
      pc = {window, lane_pos_i[k][3:0], 1'b0};
      next_low = {1'b0, lane_pos_i[k][3:0], 1'b0} + (lane_is32_i[k] ? 6'd4 : 6'd2);
      next_pc = {next_low[5] ? window_up[lane_pos_i[k][4]] : window, next_low[4:0]};
      offset = offset_base_i + LenW'(lane_pos_i[k]);
      unique case (lane_target_step_i[k])
        2'b01: direct_high = high_up[lane_pos_i[k][4]];
        2'b11: direct_high = high_down[lane_pos_i[k][4]];
        default: direct_high = window[VaW-1:TargetLowW];
      endcase
      direct_target = {direct_high, lane_target_low_i[k], 1'b0};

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
    raise_o.thread = TidW'(Thread);
    raise_o.index = index_i;
    for (int k = 0; k < Lanes; k++) begin
      if (first[k]) begin
        raise_o.length = raise_o.length | lane_length[k];
        raise_o.end_type = end_type_e'(raise_o.end_type | lane_end_type[k]);
        raise_o.target = raise_o.target | lane_target[k];
      end
    end
  end

  // Register each lane's raise and fields
  // The first raising lane is chosen after the register, in the squash cycle, so the raise cycle
  // ends a few gates after the lane chain. Thread control drives the squash bus from the choice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_q <= '0;
      close_q <= '0;
    end else begin
      raise_q <= squash_i ? '0 : raise;
      close_q <= overlong;
    end
  end

  // Load the fields only with a raise, which keeps them still in the simulator between raises
  always_ff @(posedge clk_i) begin
    if (|raise) begin
      length_q <= lane_length;
      end_type_q <= lane_end_type;
      target_q <= lane_target;
      index_q <= index_i;
    end
  end

  // Choose the first registered raise
  always_comb begin
    logic open;
    open = 1'b1;
    keep_o = '0;
    redirect_o = '0;
    redirect_o.valid = |raise_q;
    redirect_o.thread = TidW'(Thread);
    redirect_o.index = index_q;
    for (int k = 0; k < Lanes; k++) begin
      if (open && raise_q[k]) begin
        keep_o = close_q[k] ? TakeW'(k) : TakeW'(k + 1);
        redirect_o.length = length_q[k];
        redirect_o.end_type = end_type_q[k];
        redirect_o.target = target_q[k];
      end
      open = open && !raise_q[k];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(first))
  else $error("mnu_align: thread %0d raises more than one predecode redirect", Thread);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raise_o.valid |-> (raise_o.length != '0) && (raise_o.length <= LenW'(MaxStreamParcels)))
  else $error("mnu_align: thread %0d predecode redirect length %0d", Thread, raise_o.length);
`endif

endmodule
