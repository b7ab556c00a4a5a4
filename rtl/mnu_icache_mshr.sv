// Instruction cache miss registers and AXI read master

module mnu_icache_mshr
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  localparam int unsigned Entries = Cfg.mshrs,
  localparam int unsigned WayW = $clog2(Cfg.cache_ways),
  localparam int unsigned SetW = $clog2(Cfg.cache_sets),
  localparam int unsigned LineW = PaW - $clog2(LineBytes)
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Allocation from F1
  input  logic [FetchPorts-1:0][Entries-1:0]  alloc_entry_i,
  input  logic [FetchPorts-1:0][LineW-1:0]    alloc_line_i,
  input  logic [FetchPorts-1:0][WayW-1:0]     alloc_way_i,
  input  logic [FetchPorts-1:0]               alloc_half_i,
  input  logic                                fence_i_i,
  input  logic [Entries-1:0][1:0]             waiters_i,

  // Entry state for joins and victim choice
  output logic [Entries-1:0]                  valid_o,
  output logic [Entries-1:0][LineW-1:0]       line_o,
  output logic [Entries-1:0][WayW-1:0]        way_o,
  output logic [Entries-1:0]                  dropped_o,
  output logic [Entries-1:0][1:0]             written_o,
  output logic [Entries-1:0][1:0]             error_o,
  output logic [Entries-1:0]                  fill_free_o,
  output logic [Entries-1:0]                  drop_free_o,

  // Fill write of one half line
  output fill_slot_t                          fill_req_o,
  input  logic                                fill_grant_i,
  output logic [AxiIdW-1:0]                   fill_id_o,
  output logic                                fill_half_o,
  output logic                                fill_error_o,
  output logic [WayW-1:0]                     fill_way_o,
  output logic [LineW-1:0]                    fill_line_o,
  output logic [WindowBits-1:0]               fill_data_o,

  // AXI4 read master
  output logic                                axi_arvalid_o,
  input  logic                                axi_arready_i,
  output logic [AxiIdW-1:0]                   axi_arid_o,
  output logic [PaW-1:0]                      axi_araddr_o,
  output logic [7:0]                          axi_arlen_o,
  output logic [2:0]                          axi_arsize_o,
  output logic [1:0]                          axi_arburst_o,
  output logic [2:0]                          axi_arprot_o,
  input  logic                                axi_rvalid_i,
  output logic                                axi_rready_o,
  input  logic [AxiIdW-1:0]                   axi_rid_i,
  input  logic [AxiDataW-1:0]                 axi_rdata_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only bit 1 tells SLVERR and DECERR from OKAY and EXOKAY.
  input  logic [1:0]                          axi_rresp_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                axi_rlast_i
);

  localparam int unsigned Beats = LineBytes / (AxiDataW / 8);
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned CountW = BeatW + 1;
  localparam int unsigned HalfBeats = Beats / 2;
  localparam logic [CountW-1:0] CountHalf = CountW'(HalfBeats);
  localparam logic [CountW-1:0] CountFull = CountW'(Beats);
  localparam logic [7:0] BurstLen = 8'(Beats - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(AxiDataW / 8));
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [2:0] InstrProt = 3'b100;

  // Entry registers before last cycle's fill write and allocations
  logic [Entries-1:0] held_valid_q;
  logic [Entries-1:0] held_dropped_q;
  logic [Entries-1:0] held_ar_pending_q;
  logic [Entries-1:0] held_start_half_q;
  logic [Entries-1:0][LineW-1:0] held_line_q;
  logic [Entries-1:0][WayW-1:0] held_way_q;
  logic [Entries-1:0][CountW-1:0] held_count_q;
  logic [Entries-1:0][1:0] held_error_q;
  logic [Entries-1:0][1:0] held_written_q;
  logic [Entries-1:0][Beats-1:0][AxiDataW-1:0] buffer_q;

  // Allocations are registered per port as they arrive and laid over the entries one cycle later,
  // so the F1 decision and the translated line end at these few flops instead of the fields of
  // every entry. The view below is what the entries would have held, so every output keeps its
  // cycle. It keeps the register names, which the checkers bind to.
  logic [FetchPorts-1:0][Entries-1:0] alloc_entry_q;
  logic [FetchPorts-1:0][LineW-1:0] alloc_line_q;
  logic [FetchPorts-1:0][WayW-1:0] alloc_way_q;
  logic [FetchPorts-1:0] alloc_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_entry_q <= '0;
      alloc_line_q <= '0;
      alloc_way_q <= '0;
      alloc_half_q <= '0;
    end else begin
      alloc_entry_q <= alloc_entry_i;
      alloc_line_q <= alloc_line_i;
      alloc_way_q <= alloc_way_i;
      alloc_half_q <= alloc_half_i;
    end
  end

  // Fill write granted last cycle, laid over the entries the same way
  logic grant_q;
  logic [AxiIdW-1:0] grant_id_q;
  logic grant_half_q;

  // Lay last cycle's fill write and allocations over the held entries
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] dropped_q;
  logic [Entries-1:0] ar_pending_q;
  logic [Entries-1:0] start_half_q;
  logic [Entries-1:0][LineW-1:0] line_q;
  logic [Entries-1:0][WayW-1:0] way_q;
  logic [Entries-1:0][CountW-1:0] count_q;
  logic [Entries-1:0][1:0] error_q;
  logic [Entries-1:0][1:0] written_q;

  always_comb begin
    valid_q = held_valid_q;
    dropped_q = held_dropped_q;
    ar_pending_q = held_ar_pending_q;
    start_half_q = held_start_half_q;
    line_q = held_line_q;
    way_q = held_way_q;
    count_q = held_count_q;
    error_q = held_error_q;
    written_q = held_written_q;
    for (int m = 0; m < Entries; m++) begin
      if (grant_q && grant_id_q == AxiIdW'(m)) begin
        written_q[m][grant_half_q] = 1'b1;
        if (held_written_q[m][!grant_half_q]) begin
          valid_q[m] = 1'b0;
          dropped_q[m] = 1'b0;
        end
      end
      for (int p = 0; p < FetchPorts; p++) begin
        if (alloc_entry_q[p][m]) begin
          valid_q[m] = 1'b1;
          dropped_q[m] = 1'b0;
          ar_pending_q[m] = 1'b1;
          start_half_q[m] = alloc_half_q[p];
          line_q[m] = alloc_line_q[p];
          way_q[m] = alloc_way_q[p];
          count_q[m] = '0;
          error_q[m] = '0;
          written_q[m] = '0;
        end
      end
    end
  end

  // AR register
  logic ar_valid_q;
  logic [AxiIdW-1:0] ar_id_q;
  logic [PaW-1:0] ar_addr_q;
  logic rready_q;

  // Decode the state of each half
  logic [Entries-1:0][1:0] complete;
  logic [Entries-1:0][1:0] pending;

  for (genvar m = 0; m < Entries; m++) begin : g_half_state
    for (genvar h = 0; h < 2; h++) begin : g_half
      assign complete[m][h] = (start_half_q[m] == 1'(h)) ? (count_q[m] >= CountHalf)
                                                          : (count_q[m] == CountFull);
      assign pending[m][h] = valid_q[m] && !dropped_q[m] && complete[m][h] && !written_q[m][h];
    end
  end

  // Pick the fill write, lowest entry first
  logic fill_valid;
  logic [AxiIdW-1:0] fill_id;
  logic fill_half;

  always_comb begin
    fill_valid = 1'b0;
    fill_id = '0;
    fill_half = 1'b0;
    for (int m = Entries - 1; m >= 0; m--) begin
      for (int h = 1; h >= 0; h--) begin
        if (pending[m][h]) begin
          fill_valid = 1'b1;
          fill_id = AxiIdW'(m);
          fill_half = 1'(h);
        end
      end
    end
  end

  assign fill_req_o.valid = fill_valid;
  assign fill_req_o.bank = {line_q[fill_id][0], fill_half};
  assign fill_id_o = fill_id;
  assign fill_half_o = fill_half;
  assign fill_error_o = error_q[fill_id][fill_half];
  assign fill_way_o = way_q[fill_id];
  assign fill_line_o = line_q[fill_id];
  assign fill_data_o = buffer_q[fill_id][fill_half*HalfBeats+:HalfBeats];

  // Accept read beats. A build with fewer than eight entries ignores a beat whose ID names none.
  logic beat;
  logic rid_known;
  logic [BeatW-1:0] beat_index;
  logic beat_error;

  if (Entries < (1 << AxiIdW)) begin : g_rid_range
    assign rid_known = axi_rid_i < AxiIdW'(Entries);
  end else begin : g_rid_all
    assign rid_known = 1'b1;
  end

  assign axi_rready_o = rready_q;
  assign beat = axi_rvalid_i && rready_q && rid_known;
  assign beat_index = {start_half_q[axi_rid_i], {(BeatW - 1) {1'b0}}} + count_q[axi_rid_i][BeatW-1:0];
  assign beat_error = axi_rresp_i[1];

  // Choose the next address to issue, lowest entry first
  logic ar_load;
  logic ar_pick_valid;
  logic [AxiIdW-1:0] ar_pick;

  always_comb begin
    ar_pick_valid = 1'b0;
    ar_pick = '0;
    for (int m = Entries - 1; m >= 0; m--) begin
      if (ar_pending_q[m]) begin
        ar_pick_valid = 1'b1;
        ar_pick = AxiIdW'(m);
      end
    end
  end

  assign ar_load = ar_pick_valid && (!ar_valid_q || axi_arready_i);

  // Work out each entry's next state
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] dropped_d;
  logic [Entries-1:0] ar_pending_d;
  logic [Entries-1:0] start_half_d;
  logic [Entries-1:0][LineW-1:0] line_d;
  logic [Entries-1:0][WayW-1:0] way_d;
  logic [Entries-1:0][CountW-1:0] count_d;
  logic [Entries-1:0][1:0] error_d;
  logic [Entries-1:0][1:0] written_d;

  always_comb begin
    valid_d = valid_q;
    dropped_d = dropped_q;
    ar_pending_d = ar_pending_q;
    start_half_d = start_half_q;
    line_d = line_q;
    way_d = way_q;
    count_d = count_q;
    error_d = error_q;
    written_d = written_q;
    fill_free_o = '0;
    drop_free_o = '0;

    for (int m = 0; m < Entries; m++) begin
      // Count a beat and record its response
      if (beat && axi_rid_i == AxiIdW'(m)) begin
        count_d[m] = count_q[m] + CountW'(1);
        if (beat_error) begin
          error_d[m][beat_index[BeatW-1]] = 1'b1;
        end
      end

      // Free the entry with its last half. The held registers take the write a cycle later.
      if (fill_grant_i && fill_valid && fill_id == AxiIdW'(m) && written_q[m][!fill_half]) begin
        fill_free_o[m] = 1'b1;
      end

      // End a dropped burst: ask again for waiters, or free the entry
      if (valid_q[m] && dropped_q[m] && count_q[m] == CountFull) begin
        if (|waiters_i[m]) begin
          dropped_d[m] = 1'b0;
          ar_pending_d[m] = 1'b1;
          count_d[m] = '0;
          error_d[m] = '0;
          written_d[m] = '0;
          if (!waiters_i[m][start_half_q[m]]) begin
            start_half_d[m] = !start_half_q[m];
          end
        end else begin
          valid_d[m] = 1'b0;
          drop_free_o[m] = 1'b1;
        end
      end

      // Drop every live entry on fence.i
      if (fence_i_i && valid_d[m]) begin
        dropped_d[m] = 1'b1;
      end

      // Hand the address to the AR register
      if (ar_load && ar_pick == AxiIdW'(m)) begin
        ar_pending_d[m] = 1'b0;
      end
    end
  end

  // Update the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      held_dropped_q <= '0;
      held_ar_pending_q <= '0;
      held_start_half_q <= '0;
      held_line_q <= '0;
      held_way_q <= '0;
      held_count_q <= '0;
      held_error_q <= '0;
      held_written_q <= '0;
    end else begin
      held_valid_q <= valid_d;
      held_dropped_q <= dropped_d;
      held_ar_pending_q <= ar_pending_d;
      held_start_half_q <= start_half_d;
      held_line_q <= line_d;
      held_way_q <= way_d;
      held_count_q <= count_d;
      held_error_q <= error_d;
      held_written_q <= written_d;
    end
  end

  // Store the beat in the line buffer. Each entry's slot comes from its own registers, so the
  // beat's ID only enables one entry.
  logic [Entries-1:0][BeatW-1:0] slot;

  for (genvar m = 0; m < Entries; m++) begin : g_slot
    assign slot[m] = {start_half_q[m], {(BeatW - 1) {1'b0}}} + count_q[m][BeatW-1:0];
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < Entries; m++) begin
      if (beat && axi_rid_i == AxiIdW'(m)) begin
        buffer_q[m][slot[m]] <= axi_rdata_i;
      end
    end
  end

  // Register the granted fill write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      grant_id_q <= '0;
      grant_half_q <= 1'b0;
    end else begin
      grant_q <= fill_grant_i && fill_valid;
      grant_id_q <= fill_id;
      grant_half_q <= fill_half;
    end
  end

  // Hold the address until it is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= ar_pick;
        ar_addr_q <= {line_q[ar_pick], start_half_q[ar_pick], {($clog2(WindowBytes)) {1'b0}}};
      end else if (axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign axi_arvalid_o = ar_valid_q;
  assign axi_arid_o = ar_id_q;
  assign axi_araddr_o = ar_addr_q;
  assign axi_arlen_o = BurstLen;
  assign axi_arsize_o = BurstSize;
  assign axi_arburst_o = BurstWrap;
  assign axi_arprot_o = InstrProt;

  assign valid_o = valid_q;
  assign line_o = line_q;
  assign way_o = way_q;
  assign dropped_o = dropped_q;
  assign written_o = written_q;

  for (genvar m = 0; m < Entries; m++) begin : g_error
    assign error_o[m] = error_q[m] & complete[m];
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample the asynchronous reset for disable iff only.
  // Track bursts handed to the slave and not yet complete
  logic [Entries-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      if (beat && axi_rlast_i) begin
        issued_q[axi_rid_i] <= 1'b0;
      end
      if (axi_arvalid_o && axi_arready_i) begin
        issued_q[axi_arid_o] <= 1'b1;
      end
    end
  end

  // Never two entries for one line
  for (genvar i = 0; i < Entries; i++) begin : g_line_unique
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      a_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] && valid_q[j] |-> line_q[i] != line_q[j]);
    end
  end

  // Never two entries filling one way of a set
  for (genvar i = 0; i < Entries; i++) begin : g_way_unique
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      a_way_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] && valid_q[j] && line_q[i][SetW-1:0] == line_q[j][SetW-1:0] |-> way_q[i] != way_q[j]);
    end
  end

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      axi_arid_o
  ) && $stable(
      axi_araddr_o
  ));

  a_ar_entry_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid_o |-> valid_q[axi_arid_o] && count_q[axi_arid_o] == '0);

  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat |-> issued_q[axi_rid_i] && valid_q[axi_rid_i] && count_q[axi_rid_i] != CountFull);

  a_rid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rvalid_i && axi_rready_o |-> rid_known);

  a_rlast_fourth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat |-> axi_rlast_i == (count_q[axi_rid_i] == CountFull - CountW'(1)));

  // A burst starts only on an idle ID, so at most Entries are outstanding
  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid_o && axi_arready_i |-> !issued_q[axi_arid_o]);

  for (genvar p = 0; p < FetchPorts; p++) begin : g_alloc_check
    a_alloc_one_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_entry_i[p]));

    a_alloc_free_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_entry_i[p] & valid_q) == '0);
  end

  a_alloc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_entry_i[0] & alloc_entry_i[1]) == '0);

  a_grant_with_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_grant_i |-> fill_req_o.valid);

  a_rready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rready_q |=> axi_rready_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
