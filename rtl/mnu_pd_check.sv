// Predecode prefix acceptance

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
  output logic         [TakeW-1:0] take_o
);

  // Only the default lane count is supported, because the slot ports are sized by the package.
  if (Cfg.lanes != Lanes) begin : g_lanes_check
    $error("mnu_pd_check: Cfg.lanes must equal mnu_pkg::Lanes");
  end

  align_inst_t [Lanes-1:0] inst;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] hold_here;
  logic [Lanes-1:0] last_here;
  logic [Lanes-1:0] overlong;
  logic [Lanes-1:0] accept;

  assign inst = group_i.inst;

  // Read the end checks made when the instructions were cut
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_valid[lane] = group_i.valid && inst[lane].valid;
    assign hold_here[lane] = inst[lane].end_check.hold;
    assign last_here[lane] = inst[lane].end_check.stop;
    assign overlong[lane] = lane_valid[lane] && inst[lane].end_check.overlong;
  end

  // Accept the prefix
  always_comb begin
    logic open;
    open = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      accept[lane] = open && lane_valid[lane] && !hold_here[lane] && !overlong[lane];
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
      slot_o[lane].instr = inst[lane].decoded.instr;
      slot_o[lane].compressed = inst[lane].decoded.compressed;
      slot_o[lane].pc = inst[lane].pc;
      slot_o[lane].thread = group_i.thread;
      slot_o[lane].ftq_index = inst[lane].index;
      slot_o[lane].fault = inst[lane].fault;
      slot_o[lane].fault_upper = inst[lane].fault_upper;
      slot_o[lane].pred_taken = inst[lane].end_check.pred_taken;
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
        slot_o[lane].valid && inst[lane].end_check.redirect |-> (take_o == TakeW'(lane + 1)))
    else $error("mnu_pd_check: redirect at slot %0d is not the last accepted", lane);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o <= TakeW'(Lanes))
  else $error("mnu_pd_check: take out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !group_i.valid |-> (take_o == '0))
  else $error("mnu_pd_check: output without a group");
`endif

endmodule
