// Predecode of one parcel position

module mnu_predecode
  import mnu_pkg::*;
#(
  // The parcels always hold a 32-bit instruction, so no expansion is built
  parameter bit Only32 = 1'b0
) (
  // Clock and reset only time the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                clk_i,
  input  logic                rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [InstW-1:0]    parcels_i,
  input  logic [TargetLowW-1:0] pc_i,
  output pd_record_t          record_o
);

  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [2:0] Funct3Jalr = 3'b000;

  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegT0 = 5'd5;

  function automatic logic is_link(logic [4:0] register);
    return (register == RegRa) || (register == RegT0);
  endfunction

  logic [InstW-1:0] expanded;
  logic [InstW-1:0] instr;
  logic compressed;
  logic [6:0] major_op;
  logic [2:0] minor_op;
  logic [4:0] dest_reg;
  logic [4:0] base_reg;
  logic is_branch;
  logic is_jal;
  logic is_jalr;
  logic [TargetLowW-1:0] offset;
  logic [TargetLowW:0] low_sum;

  // Expand RVC
  mnu_rvc_expand u_rvc_expand (
    .parcel_i(parcels_i[15:0]),
    .instr_o (expanded)
  );

  assign compressed = !Only32 && (parcels_i[1:0] != 2'b11);
  assign instr = compressed ? expanded : parcels_i;

  // Classify
  assign major_op = instr[6:0];
  assign minor_op = instr[14:12];
  assign dest_reg = instr[11:7];
  assign base_reg = instr[19:15];
  assign is_branch = (major_op == OpBranch) && (minor_op != 3'b010) && (minor_op != 3'b011);
  assign is_jal = major_op == OpJal;
  assign is_jalr = (major_op == OpJalr) && (minor_op == Funct3Jalr);

  always_comb begin
    record_o.kind = END_FALL;
    if (is_branch) begin
      record_o.kind = END_COND;
    end else if (is_jal) begin
      record_o.kind = is_link(dest_reg) ? END_CALL : END_JUMP;
    end else if (is_jalr) begin
      if (is_link(dest_reg)) begin
        record_o.kind = END_ICALL;
      end else if (is_link(base_reg)) begin
        record_o.kind = END_RET;
      end else begin
        record_o.kind = END_IJUMP;
      end
    end
  end

  // Add the direct target
  // The low sum's carry and the offset's sign give the step of the bits above.
  assign offset = is_jal
      ? {instr[31], instr[19:12], instr[20], instr[30:21], 1'b0}
      : {{(TargetLowW - 12) {instr[31]}}, instr[7], instr[30:25], instr[11:8], 1'b0};
  // Add in three blocks, each upper block for both carries in, so the carry chain is one block
  // long. The seam records of the aligner's view wait for this sum.
  always_comb begin
    logic [7:0] sum_low;
    logic [1:0][7:0] sum_mid;
    logic [1:0][7:0] sum_high;
    sum_low = {1'b0, pc_i[6:0]} + {1'b0, offset[6:0]};
    for (int c = 0; c < 2; c++) begin
      sum_mid[c] = {1'b0, pc_i[13:7]} + {1'b0, offset[13:7]} + 8'(c);
      sum_high[c] = {1'b0, pc_i[20:14]} + {1'b0, offset[20:14]} + 8'(c);
    end
    low_sum[6:0] = sum_low[6:0];
    low_sum[13:7] = sum_mid[sum_low[7]][6:0];
    low_sum[21:14] = sum_high[sum_mid[sum_low[7]][7]];
  end

  assign record_o.compressed = compressed;
  assign record_o.instr = instr;
  assign record_o.target_low = low_sum[TargetLowW-1:1];
  assign record_o.target_step = {1'b0, low_sum[TargetLowW]} - {1'b0, offset[TargetLowW-1]};

  if (TargetLowW != 21) begin : g_width_check
    $error("mnu_predecode: the target adder is built for 21 low bits");
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) low_sum == {1'b0, pc_i} + {1'b0, offset})
  else $error("mnu_predecode: target sum of %h and %h is %h", pc_i, offset, low_sum);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compressed |-> (expanded[1:0] == 2'b11) || (expanded == {16'b0, parcels_i[15:0]}))
  else $error("mnu_predecode: expansion of %h is neither 32-bit nor the parcel", parcels_i[15:0]);
`endif

endmodule
