// Predecode redirect of one thread

module mnu_align_redirect
  import mnu_pkg::*;
#(
  parameter int unsigned Thread = 0
) (
  // Clock and reset only time the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                       squash_i,

  // View and entry registers
  input  logic [1:0][VaW-1:5]                        view_window_i,
  input  logic [2*WindowParcels-1:0]                 is32_i,
  input  end_type_e [2*WindowParcels-1:0]            kind_i,
  input  logic [2*WindowParcels-1:0][TargetLowW-1:1] target_low_i,
  input  logic [2*WindowParcels-1:0][1:0]            target_step_i,
  input  logic [FtqIdxW-1:0]                         index_i,
  input  logic [LenW-1:0]                            offset_base_i,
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

  output pd_redirect_t                               redirect_o,
  output logic [TakeW-1:0]                           keep_o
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
  logic [ViewParcels-1:0][VaW-1:0] pc_at;
  logic [ViewParcels-1:0][LenW-1:0] offset_at;
  logic [ViewParcels-1:0][LenW-1:0] length_at;
  end_type_e [ViewParcels-1:0] end_type_at;
  logic [ViewParcels-1:0][VaW-1:0] target_at;
  end_type_e [ViewParcels-1:0] fall_type_at;
  logic [ViewParcels-1:0][VaW-1:0] fall_target_at;

  // Per lane
  logic [Lanes-1:0] jump;
  logic [Lanes-1:0] mismatch;
  logic [Lanes-1:0] overlong;
  logic [Lanes-1:0] redirect;
  logic [Lanes-1:0] fall_fields;
  logic [Lanes-1:0] raise;
  logic [Lanes-1:0] first;

  // Selected lane
  logic [ViewParcels-1:0] hot;
  logic close;
  logic use_fall;

  // Step each window and its high target bits once
  // Only the redirect fields take these sums. The checks compare without a carry chain.
  for (genvar w = 0; w < 2; w++) begin : g_window
    assign window_up[w] = view_window_i[w] + 1'b1;
    assign high_up[w] = view_window_i[w][VaW-1:TargetLowW] + 1'b1;
    assign high_down[w] = view_window_i[w][VaW-1:TargetLowW] - 1'b1;
  end

  // Check every position as the start of an instruction that ends its entry
  // Only registers feed this, so the compares run beside the walk.
  for (genvar j = 0; j < ViewParcels; j++) begin : g_position
    localparam int unsigned Window = j / WindowParcels;
    localparam int unsigned Parcel = j % WindowParcels;

    logic compressed;
    end_type_e kind;
    logic [5:0] next_low;
    logic [VaW-1:5] next_window;
    logic [HighW-1:0] step;
    logic [HighW-1:0] direct_high;
    logic [VaW-1:0] direct_target;
    logic [VaW-1:0] next_pc;
    logic direct_differs;
    logic next_differs;
    logic end_differs;
    end_type_e resolved_type;
    logic [VaW-1:0] resolved_target;

    assign compressed = !is32_i[j];
    assign kind = kind_i[j];
    assign pc_at[j] = {view_window_i[Window], 4'(Parcel), 1'b0};

    // Build the fall-through and the direct target
    assign next_low = 6'(2 * Parcel) + (compressed ? 6'd2 : 6'd4);
    assign next_window = next_low[5] ? window_up[Window] : view_window_i[Window];
    assign next_pc = {next_window, next_low[4:0]};
    assign step = {{(HighW - 2) {target_step_i[j][1]}}, target_step_i[j]};
    always_comb begin
      unique case (target_step_i[j])
        2'b01: direct_high = high_up[Window];
        2'b11: direct_high = high_down[Window];
        default: direct_high = view_window_i[Window][VaW-1:TargetLowW];
      endcase
    end
    assign direct_target = {direct_high, target_low_i[j], 1'b0};

    // Compare both targets with the predicted one
    assign direct_differs = target_i[0] || (target_i[TargetLowW-1:1] != target_low_i[j])
        || !high_matches(view_window_i[Window][VaW-1:TargetLowW], step, target_i[VaW-1:TargetLowW]);
    assign next_differs = !sum_matches(pc_at[j], compressed ? VaW'(2) : VaW'(4), target_i);

    // Resolve against the predicted end
    always_comb begin
      resolved_type   = END_FALL;
      resolved_target = next_pc;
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

    // Find a mismatch with the predicted end as the stored check does
    always_comb begin
      unique case (kind)
        END_JUMP, END_CALL: end_differs = (kind != end_type_i) || direct_differs;
        END_COND: end_differs = (end_type_i == END_COND) ? direct_differs
            : ((end_type_i != END_FALL) || next_differs);
        END_IJUMP, END_ICALL, END_RET: end_differs = is_taken_type(end_type_i) ? (kind != end_type_i)
            : ((end_type_i != END_FALL) || next_differs);
        default: end_differs = (end_type_i != END_FALL) || next_differs;
      endcase
    end

    assign jump_at[j] = kind inside {END_JUMP, END_CALL};
    assign mismatch_at[j] = (end_type_i != END_TRAP) && end_differs;
    assign end_type_at[j] = resolved_type;
    assign target_at[j] = resolved_target;

    // Resolve against a fall-through end, for stale ends, extensions and jumps before the end
    assign fall_type_at[j] = jump_at[j] ? kind : END_FALL;
    assign fall_target_at[j] = jump_at[j] ? direct_target : next_pc;

    // Place the position in its entry
    assign offset_at[j] = offset_base_i + LenW'(j);
    assign length_at[j] = offset_at[j] + (compressed ? LenW'(1) : LenW'(2));
    assign overlong_at[j] = length_at[j] > LenW'(MaxStreamParcels);
  end

  // Pick each lane's flags with its one-hot start
  // A stale end always redirects, because its predicted target is never the next PC.
  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    assign jump[k] = |(lane_at_i[k] & jump_at);
    assign mismatch[k] = |(lane_at_i[k] & mismatch_at);
    assign overlong[k] = !lane_fault_i[k] && |(lane_at_i[k] & overlong_at);

    always_comb begin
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
    end

    assign fall_fields[k] = !lane_last_i[k] || lane_stale_i[k] || lane_extend_i[k];
    assign raise[k] = lane_valid_i[k] && (redirect[k] || overlong[k]);
  end

  // Take the first lane that raises
  always_comb begin
    logic open;
    open = 1'b1;
    hot = '0;
    close = 1'b0;
    use_fall = 1'b0;
    keep_o = '0;
    for (int k = 0; k < Lanes; k++) begin
      first[k] = open && raise[k];
      if (first[k]) begin
        hot = lane_at_i[k];
        close = overlong[k];
        use_fall = fall_fields[k];
        keep_o = overlong[k] ? TakeW'(k) : TakeW'(k + 1);
      end
      open = open && !raise[k];
    end
  end

  // Select the fields of that position
  always_comb begin
    redirect_o = '0;
    redirect_o.valid = |first && !squash_i;
    redirect_o.thread = TidW'(Thread);
    redirect_o.index = index_i;
    for (int j = 0; j < ViewParcels; j++) begin
      if (hot[j]) begin
        if (close) begin
          redirect_o.length = redirect_o.length | offset_at[j];
          redirect_o.target = redirect_o.target | pc_at[j];
        end else begin
          redirect_o.length = redirect_o.length | length_at[j];
          redirect_o.end_type = end_type_e'(redirect_o.end_type
              | (use_fall ? fall_type_at[j] : end_type_at[j]));
          redirect_o.target = redirect_o.target
              | (use_fall ? fall_target_at[j] : target_at[j]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(first))
  else $error("mnu_align: thread %0d raises more than one predecode redirect", Thread);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_o.valid |-> (redirect_o.length != '0)
          && (redirect_o.length <= LenW'(MaxStreamParcels)))
  else $error("mnu_align: thread %0d predecode redirect length %0d", Thread, redirect_o.length);
`endif

endmodule
