// Predecode end check

module mnu_pd_check
  import mnu_pkg::*;
#(
    parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
    // Clock and reset only time the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     clk_i,
    input  logic                     rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  align_group_t             group_i,
    output be_slot_t     [Lanes-1:0] slot_o,
    output logic         [TakeW-1:0] take_o,
    output pd_redirect_t             redirect_o
);

  // Only the default lane count is supported, because the slot ports are sized by the package.
  if (Cfg.lanes != Lanes) begin : g_lanes_check
    $error("mnu_pd_check: Cfg.lanes must equal mnu_pkg::Lanes");
  end

  function automatic logic is_taken_type(end_type_e end_type);
    return (end_type != END_FALL) && (end_type != END_TRAP);
  endfunction

  function automatic logic is_indirect_type(end_type_e end_type);
    return (end_type == END_IJUMP) || (end_type == END_ICALL) || (end_type == END_RET);
  endfunction

  // Compare a + b with c without a carry chain: each bit's carry-in is implied by the bit below.
  function automatic logic sum_matches(logic [VaW-1:0] a, logic [VaW-1:0] b, logic [VaW-1:0] c);
    logic [VaW-1:0] carry_needed;
    carry_needed = {((a[VaW-2:0] & b[VaW-2:0]) | ((a[VaW-2:0] | b[VaW-2:0]) & ~c[VaW-2:0])), 1'b0};
    return (a ^ b ^ c) == carry_needed;
  endfunction

  localparam int unsigned HighW = VaW - TargetLowW;

  function automatic logic high_matches(logic [HighW-1:0] a, logic [HighW-1:0] b,
                                        logic [HighW-1:0] c);
    logic [HighW-1:0] carry_needed;
    carry_needed = {((a[HighW-2:0] & b[HighW-2:0]) | ((a[HighW-2:0] | b[HighW-2:0]) & ~c[HighW-2:0])),
                    1'b0};
    return (a ^ b ^ c) == carry_needed;
  endfunction

  align_inst_t [Lanes-1:0] inst;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0][InstW-1:0] instr;
  logic [Lanes-1:0] compressed;
  logic [Lanes-1:0] is_transfer;
  logic [Lanes-1:0] is_direct_jump;
  end_type_e [Lanes-1:0] inst_type;
  logic [Lanes-1:0][VaW-1:0] direct_target;
  logic [Lanes-1:0][VaW-1:0] next_pc;
  logic [Lanes-1:0][LenW-1:0] end_length;
  end_type_e [Lanes-1:0] resolved_type;
  logic [Lanes-1:0][VaW-1:0] resolved_target;
  logic [Lanes-1:0] end_mismatch;
  logic [Lanes-1:0] redirect_here;
  logic [Lanes-1:0] hold_here;
  logic [Lanes-1:0] last_here;
  logic [Lanes-1:0] overlong;
  logic [Lanes-1:0] accept;
  logic [Lanes-1:0] close_before;

  assign inst = group_i.inst;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic type_differs;
    logic target_differs;
    logic target_checked;
    logic [HighW-1:0] step;
    logic direct_differs;
    logic next_differs;

    assign lane_valid[lane] = group_i.valid && inst[lane].valid;
    assign compressed[lane] = inst[lane].decoded.compressed;
    assign instr[lane] = inst[lane].decoded.instr;
    assign inst_type[lane] = inst[lane].decoded.kind;
    assign is_transfer[lane] = inst_type[lane] != END_FALL;
    assign is_direct_jump[lane] = inst_type[lane] inside {END_JUMP, END_CALL};

    // Rebuild the direct target and the fall-through
    assign step = {{(HighW - 2) {inst[lane].decoded.target_step[1]}},
                   inst[lane].decoded.target_step};
    assign direct_target[lane] = {inst[lane].pc[VaW-1:TargetLowW] + step,
                                  inst[lane].decoded.target_low, 1'b0};
    assign next_pc[lane] = inst[lane].pc + (compressed[lane] ? VaW'(2) : VaW'(4));
    assign end_length[lane] = inst[lane].offset + (compressed[lane] ? LenW'(1) : LenW'(2));

    // Resolve what the front end must assume
    // A conditional under another predicted type closes the entry as END_FALL at the next PC, and
    // the back end settles its direction. An indirect transfer keeps the predicted target, which
    // only the back end can check, and under an untaken end type it is left to the back end.
    always_comb begin
      resolved_type[lane]   = END_FALL;
      resolved_target[lane] = next_pc[lane];
      unique case (inst_type[lane])
        END_JUMP, END_CALL: begin
          resolved_type[lane]   = inst_type[lane];
          resolved_target[lane] = direct_target[lane];
        end
        END_COND: begin
          if (inst[lane].pred_end_type == END_COND) begin
            resolved_type[lane]   = END_COND;
            resolved_target[lane] = direct_target[lane];
          end
        end
        END_IJUMP, END_ICALL, END_RET: begin
          if (is_taken_type(inst[lane].pred_end_type)) begin
            resolved_type[lane]   = inst_type[lane];
            resolved_target[lane] = inst[lane].pred_target;
          end
        end
        default: ;
      endcase
    end

    // Check the predicted end
    // The direct target is compared in its two parts, so neither part needs a carry chain.
    assign direct_differs = inst[lane].pred_target[0]
        || (inst[lane].pred_target[TargetLowW-1:1] != inst[lane].decoded.target_low)
        || !high_matches(inst[lane].pc[VaW-1:TargetLowW], step,
                         inst[lane].pred_target[VaW-1:TargetLowW]);
    assign next_differs = !sum_matches(inst[lane].pc, compressed[lane] ? VaW'(2) : VaW'(4),
                                       inst[lane].pred_target);

    assign target_checked = !is_indirect_type(resolved_type[lane]);
    assign type_differs = resolved_type[lane] != inst[lane].pred_end_type;

    // An end inside a 32-bit instruction, stale taken ends included, arrives as END_FALL with a
    // target one parcel short.
    assign target_differs = (resolved_type[lane] == END_FALL) ? next_differs : direct_differs;
    assign end_mismatch[lane] = type_differs || (target_checked && target_differs);

    always_comb begin
      redirect_here[lane] = 1'b0;
      if (lane_valid[lane] && inst[lane].length_known && (inst[lane].fault == FAULT_NONE)) begin
        if (inst[lane].entry_last) begin
          redirect_here[lane] = (inst[lane].pred_end_type != END_TRAP)
              && (end_mismatch[lane] || inst[lane].self_redirect);
        end else begin
          redirect_here[lane] = is_direct_jump[lane];
        end
      end
    end

    // Hold a transfer until the entry length is known
    assign hold_here[lane] = !inst[lane].length_known && (inst[lane].fault == FAULT_NONE)
        && is_transfer[lane];
    assign last_here[lane] = redirect_here[lane] || (inst[lane].fault != FAULT_NONE);

    // Keep a 32-bit instruction at parcel 128 out of its entry
    // It would make the entry 129 parcels long, so the entry is closed in front of it and the
    // instruction starts the next one.
    assign overlong[lane] = lane_valid[lane] && (inst[lane].fault == FAULT_NONE)
        && (end_length[lane] > LenW'(MaxStreamParcels));
  end

  // Accept the prefix
  always_comb begin
    logic open;
    open = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      accept[lane] = open && lane_valid[lane] && !hold_here[lane] && !overlong[lane];
      close_before[lane] = open && overlong[lane];
      open = accept[lane] && !last_here[lane];
    end
  end

  always_comb begin
    take_o = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      take_o = take_o + TakeW'(accept[lane]);
    end
  end

  // Build slots
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_slot
    always_comb begin
      slot_o[lane].valid = accept[lane];
      slot_o[lane].instr = instr[lane];
      slot_o[lane].compressed = compressed[lane];
      slot_o[lane].pc = inst[lane].pc;
      slot_o[lane].thread = group_i.thread;
      slot_o[lane].ftq_index = inst[lane].index;
      slot_o[lane].fault = inst[lane].fault;
      slot_o[lane].fault_upper = inst[lane].fault_upper;
      if (redirect_here[lane]) begin
        slot_o[lane].pred_taken = resolved_type[lane] != END_FALL;
      end else begin
        slot_o[lane].pred_taken = inst[lane].length_known && inst[lane].entry_last &&
            is_taken_type(inst[lane].pred_end_type);
      end
    end
  end

  // Select the redirect
  // At most one lane redirects, because a redirect or a close ends the accepted prefix.
  always_comb begin
    redirect_o = '0;
    redirect_o.thread = group_i.thread;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (accept[lane] && redirect_here[lane]) begin
        redirect_o.valid = 1'b1;
        redirect_o.index = inst[lane].index;
        redirect_o.length = end_length[lane];
        redirect_o.end_type = resolved_type[lane];
        redirect_o.target = resolved_target[lane];
      end else if (close_before[lane]) begin
        redirect_o.valid = close_before[lane];
        redirect_o.index = inst[lane].index;
        redirect_o.length = inst[lane].offset;
        redirect_o.end_type = END_FALL;
        redirect_o.target = inst[lane].pc;
      end
    end
  end

`ifndef SYNTHESIS
  // Check that lanes and slots are prefixes
  for (genvar lane = 1; lane < Lanes; lane++) begin : g_prefix_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        group_i.valid && inst[lane].valid |-> inst[lane-1].valid)
    else $error("mnu_pd_check: group lane %0d valid after an empty lane", lane);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_o[lane].valid |-> slot_o[lane-1].valid)
    else $error("mnu_pd_check: slot lane %0d valid after an empty slot", lane);
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_o[lane].valid |-> (take_o > TakeW'(lane)))
    else $error("mnu_pd_check: take does not cover slot %0d", lane);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_o[lane].valid && redirect_here[lane] |-> redirect_o.valid
            && (take_o == TakeW'(lane + 1)))
    else $error("mnu_pd_check: redirect at slot %0d is not the last accepted", lane);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o <= TakeW'(Lanes))
  else $error("mnu_pd_check: take out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !group_i.valid |-> (take_o == '0) && !redirect_o.valid)
  else $error("mnu_pd_check: output without a group");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_o.valid |-> (redirect_o.length != '0))
  else $error("mnu_pd_check: redirect with zero length");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_o.valid |-> (redirect_o.length <= LenW'(MaxStreamParcels)))
  else $error("mnu_pd_check: redirect length %0d beyond %0d parcels", redirect_o.length,
              MaxStreamParcels);
`endif

endmodule
