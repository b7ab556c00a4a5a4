// Predecode end check of one instruction

module mnu_pd_end
  import mnu_pkg::*;
(
  // Clock and reset only time the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic        clk_i,
  input  logic        rst_ni,
  // The input's own end_check field is left unread.
  input  align_inst_t inst_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // Fall-through and direct target of the instruction, built from its window beforehand
  input  logic [VaW-1:0] next_pc_i,
  input  logic [VaW-1:0] direct_target_i,
  output pd_end_t     end_o
);

  localparam int unsigned HighW = VaW - TargetLowW;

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

  function automatic logic high_matches(logic [HighW-1:0] a, logic [HighW-1:0] b,
                                        logic [HighW-1:0] c);
    logic [HighW-1:0] carry_needed;
    carry_needed = {
      ((a[HighW-2:0] & b[HighW-2:0]) | ((a[HighW-2:0] | b[HighW-2:0]) & ~c[HighW-2:0])), 1'b0
    };
    return (a ^ b ^ c) == carry_needed;
  endfunction

  logic compressed;
  end_type_e inst_type;
  logic is_transfer;
  logic is_direct_jump;
  logic no_fault;
  logic [HighW-1:0] step;
  logic [LenW-1:0] end_length;
  end_type_e resolved_type;
  logic [VaW-1:0] resolved_target;
  logic type_differs;
  logic target_differs;
  logic target_checked;
  logic direct_differs;
  logic next_differs;
  logic end_mismatch;
  logic redirect;
  logic overlong;

  assign compressed = inst_i.decoded.compressed;
  assign inst_type = inst_i.decoded.kind;
  assign is_transfer = inst_type != END_FALL;
  assign is_direct_jump = inst_type inside {END_JUMP, END_CALL};
  assign no_fault = inst_i.fault == FAULT_NONE;

  assign step = {{(HighW - 2) {inst_i.decoded.target_step[1]}}, inst_i.decoded.target_step};
  assign end_length = inst_i.offset + (compressed ? LenW'(1) : LenW'(2));

  // Resolve what the front end must assume
  // A conditional under another predicted type closes the entry as END_FALL at the next PC, and
  // the back end settles its direction. An indirect transfer keeps the predicted target, which
  // only the back end can check, and under an untaken end type it is left to the back end.
  always_comb begin
    resolved_type   = END_FALL;
    resolved_target = next_pc_i;
    unique case (inst_type)
      END_JUMP, END_CALL: begin
        resolved_type   = inst_type;
        resolved_target = direct_target_i;
      end
      END_COND: begin
        if (inst_i.pred_end_type == END_COND) begin
          resolved_type   = END_COND;
          resolved_target = direct_target_i;
        end
      end
      END_IJUMP, END_ICALL, END_RET: begin
        if (is_taken_type(inst_i.pred_end_type)) begin
          resolved_type   = inst_type;
          resolved_target = inst_i.pred_target;
        end
      end
      default: ;
    endcase
  end

  // Check the predicted end
  // The direct target is compared in its two parts, so neither part needs a carry chain.
  assign direct_differs = inst_i.pred_target[0]
      || (inst_i.pred_target[TargetLowW-1:1] != inst_i.decoded.target_low)
      || !high_matches(inst_i.pc[VaW-1:TargetLowW], step, inst_i.pred_target[VaW-1:TargetLowW]);
  assign next_differs = !sum_matches(inst_i.pc, compressed ? VaW'(2) : VaW'(4),
                                     inst_i.pred_target);

  assign target_checked = !is_indirect_type(resolved_type);
  assign type_differs = resolved_type != inst_i.pred_end_type;

  // An end inside a 32-bit instruction, stale taken ends included, arrives as END_FALL with a
  // target one parcel short.
  assign target_differs = (resolved_type == END_FALL) ? next_differs : direct_differs;
  assign end_mismatch = type_differs || (target_checked && target_differs);

  always_comb begin
    redirect = 1'b0;
    if (inst_i.length_known && no_fault) begin
      if (inst_i.entry_last) begin
        redirect = (inst_i.pred_end_type != END_TRAP) && (end_mismatch || inst_i.self_redirect);
      end else begin
        redirect = is_direct_jump;
      end
    end
  end

  // Keep a 32-bit instruction at parcel 128 out of its entry
  // It would make the entry 129 parcels long, so the entry is closed in front of it and the
  // instruction starts the next one.
  assign overlong = no_fault && (end_length > LenW'(MaxStreamParcels));

  // Build the result
  // An overlong instruction never redirects itself, so its close shares the redirect fields.
  always_comb begin
    end_o.redirect = redirect;
    end_o.hold = !inst_i.length_known && no_fault && is_transfer;
    end_o.stop = redirect || !no_fault;
    end_o.overlong = overlong;
    if (redirect) begin
      end_o.pred_taken = resolved_type != END_FALL;
    end else begin
      end_o.pred_taken = inst_i.length_known && inst_i.entry_last &&
          is_taken_type(inst_i.pred_end_type);
    end
    if (overlong) begin
      end_o.length = inst_i.offset;
      end_o.end_type = END_FALL;
      end_o.target = inst_i.pc;
    end else begin
      end_o.length = end_length;
      end_o.end_type = resolved_type;
      end_o.target = resolved_target;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.valid |-> (next_pc_i == inst_i.pc + (compressed ? VaW'(2) : VaW'(4))))
  else $error("mnu_pd_end: fall-through %h does not follow PC %h", next_pc_i, inst_i.pc);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.valid && no_fault |-> (direct_target_i
          == {inst_i.pc[VaW-1:TargetLowW] + step, inst_i.decoded.target_low, 1'b0}))
  else $error("mnu_pd_end: direct target %h does not follow PC %h", direct_target_i, inst_i.pc);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.valid && end_o.hold |-> !end_o.redirect)
  else $error("mnu_pd_end: held instruction also redirects");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.valid && end_o.redirect |-> (end_o.length != '0))
  else $error("mnu_pd_end: redirect with zero length");
`endif

endmodule
