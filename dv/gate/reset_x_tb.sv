// Reset of the gate netlist from unknown state

module reset_x_tb;
  import mnu_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  be_slot_t [Lanes-1:0] be_slot;
  logic axi_arvalid;
  logic axi_rready;
  logic ptw_req_valid;
  logic reg_ready;
  ptw_req_t ptw_req;
  logic [AxiIdW-1:0] axi_arid;
  logic [PaW-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [2:0] axi_arprot;
  logic reg_rvalid;
  logic [RegDataW-1:0] reg_rdata;

  // Hold every input idle and known; only the state starts unknown
  mnu_top u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .be_slot_o(be_slot),
    .be_ready_i('0),
    .be_icount_i('0),
    .redirect_i('0),
    .retire_i('0),
    .priv_i('0),
    .satp_i('0),
    .axi_arvalid_o(axi_arvalid),
    .axi_arready_i(1'b0),
    .axi_arid_o(axi_arid),
    .axi_araddr_o(axi_araddr),
    .axi_arlen_o(axi_arlen),
    .axi_arsize_o(axi_arsize),
    .axi_arburst_o(axi_arburst),
    .axi_arprot_o(axi_arprot),
    .axi_rvalid_i(1'b0),
    .axi_rready_o(axi_rready),
    .axi_rid_i('0),
    .axi_rdata_i('0),
    .axi_rresp_i('0),
    .axi_rlast_i(1'b0),
    .ptw_req_valid_o(ptw_req_valid),
    .ptw_req_ready_i(1'b0),
    .ptw_req_o(ptw_req),
    .ptw_resp_valid_i(1'b0),
    .ptw_resp_i('0),
    .reg_valid_i(1'b0),
    .reg_write_i(1'b0),
    .reg_addr_i('0),
    .reg_wdata_i('0),
    .reg_ready_o(reg_ready),
    .reg_rvalid_o(reg_rvalid),
    .reg_rdata_o(reg_rdata)
  );

  always #5 clk = ~clk;

  // Name the control outputs that are unknown
  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(reg_ready)) names = {names, " reg_ready_o"};
    if ($isunknown(reg_rvalid)) names = {names, " reg_rvalid_o"};
    if ($isunknown(axi_arvalid)) names = {names, " axi_arvalid_o"};
    if ($isunknown(axi_rready)) names = {names, " axi_rready_o"};
    if ($isunknown(ptw_req_valid)) names = {names, " ptw_req_valid_o"};
    for (int lane = 0; lane < Lanes; lane++) begin
      if ($isunknown(be_slot[lane].valid)) names = {names, $sformatf(" be_slot_o[%0d].valid", lane)};
    end
    return names;
  endfunction

  // Name the transfers presented while reset is asserted
  function automatic string busy_outputs();
    string names = "";
    if (axi_arvalid === 1'b1) names = {names, " axi_arvalid_o"};
    if (reg_rvalid === 1'b1) names = {names, " reg_rvalid_o"};
    if (ptw_req_valid === 1'b1) names = {names, " ptw_req_valid_o"};
    for (int lane = 0; lane < Lanes; lane++) begin
      if (be_slot[lane].valid === 1'b1) names = {names, $sformatf(" be_slot_o[%0d].valid", lane)};
    end
    return names;
  endfunction

  // Count the unknown bits of the slot port, which shows that the state started unknown
  function automatic int unsigned unknown_slot_bits();
    logic [$bits(be_slot)-1:0] bits = be_slot;
    int unsigned count = 0;
    for (int bit_index = 0; bit_index < $bits(be_slot); bit_index++) begin
      if ($isunknown(bits[bit_index])) count++;
    end
    return count;
  endfunction

  int unsigned reset_cycles = 4;
  int unsigned idle_cycles = 200;
  int unsigned errors = 0;
  int known_from = -1;

  initial begin
    string unknown;
    string busy;
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    $display("reset_x: reset for %0d cycles from unknown state, then %0d idle cycles", reset_cycles, idle_cycles);

    // Sample before each rising edge while reset is asserted
    for (int cycle = 0; cycle < reset_cycles; cycle++) begin
      @(negedge clk);
      unknown = unknown_outputs();
      busy = busy_outputs();
      $display("reset_x: reset cycle %0d:%s%s, %0d of %0d slot bits unknown", cycle,
               unknown == "" ? " control outputs known" : {" unknown", unknown},
               busy == "" ? "" : {", busy", busy}, unknown_slot_bits(), $bits(be_slot));
      if (unknown == "" && known_from < 0) known_from = cycle;
      if (unknown != "") known_from = -1;
      if (busy != "") errors++;
    end
    if (known_from < 0) begin
      $error("reset_x: control outputs still unknown after %0d cycles of reset:%s", reset_cycles, unknown);
      errors++;
    end

    // Release reset and keep the outputs known with the inputs idle
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < idle_cycles; cycle++) begin
      @(negedge clk);
      unknown = unknown_outputs();
      if (unknown != "") begin
        $error("reset_x: cycle %0d after reset: unknown%s", cycle, unknown);
        errors++;
        break;
      end
      if (cycle % 50 == 49) begin
        $display("reset_x: %0d cycles after reset, control outputs known, %0d slot bits unknown", cycle + 1,
                 unknown_slot_bits());
      end
    end

    if (errors == 0) begin
      $display("reset_x: PASS: control outputs known from reset cycle %0d of %0d and for %0d cycles after",
               known_from, reset_cycles, idle_cycles);
    end else begin
      $display("reset_x: FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
