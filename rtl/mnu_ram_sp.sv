// Single-port RAM wrapper

module mnu_ram_sp #(
  parameter int unsigned Depth = 32,
  parameter int unsigned FieldWidth = 8,
  parameter int unsigned Fields = 1,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                              clk_i,
  input  logic                              req_i,
  input  logic [Fields-1:0]                 we_i,
  input  logic [AddrW-1:0]                  addr_i,
  input  logic [Fields-1:0][FieldWidth-1:0] wdata_i,
  output logic [Fields-1:0][FieldWidth-1:0] rdata_o
);

  localparam int unsigned TotalBits = Depth * FieldWidth * Fields;
  localparam int unsigned FlopLimit = 4096;

  // Supported macro shapes
  localparam int unsigned CacheDepth = 32;
  localparam int unsigned CacheDataW = 256;
  localparam int unsigned CacheTagW = 44;
  localparam int unsigned TagLowW = 21;
  localparam int unsigned TagHighW = 25;
  localparam int unsigned PredW = 300;
  localparam int unsigned PredL1Depth = 512;
  localparam int unsigned PredL1GroupDepth = 256;
  localparam int unsigned PredL1WideW = 256;
  localparam int unsigned PredL1NarrowW = 32;
  localparam int unsigned PredL1PadW = PredL1WideW + 2 * PredL1NarrowW - PredW;
  localparam int unsigned PredL2Depth = 2048;
  localparam int unsigned PredL2SliceW = 39;
  localparam int unsigned PredL2Slices = 8;
  localparam int unsigned PredL2PadW = PredL2Slices * PredL2SliceW - PredW;

  if (TotalBits <= FlopLimit) begin : g_flops

    for (genvar f = 0; f < Fields; f++) begin : g_field
      logic [FieldWidth-1:0] mem[Depth];
      logic [AddrW-1:0] read_addr_q;

      // Write the field, or latch the read address
      always_ff @(posedge clk_i) begin
        if (req_i) begin
          if (we_i[f]) begin
            mem[addr_i] <= wdata_i[f];
          end else begin
            read_addr_q <= addr_i;
          end
        end
      end

      assign rdata_o[f] = mem[read_addr_q];
    end

  end else if (Depth == CacheDepth && FieldWidth == CacheDataW) begin : g_cache_data

    // Use the lower half of a 64-row macro
    for (genvar f = 0; f < Fields; f++) begin : g_field
      fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i[f]),
        .addr_in({1'b0, addr_i}),
        .wd_in  (wdata_i[f]),
        .rd_out (rdata_o[f])
      );
    end

  end else if (Depth == CacheDepth && FieldWidth == CacheTagW) begin : g_cache_tag

    for (genvar f = 0; f < Fields; f++) begin : g_field
      logic [TagLowW-1:0] low_rdata;
      // verilator lint_off UNUSEDSIGNAL
      // The pad bits of the upper macro are never read back.
      logic [TagHighW-1:0] high_rdata;
      // verilator lint_on UNUSEDSIGNAL
      logic [TagHighW-1:0] high_wdata;

      // Pad the upper slice to the macro width
      assign high_wdata = TagHighW'(wdata_i[f][CacheTagW-1:TagLowW]);

      fakeram7_64x21 u_low (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i[f]),
        .addr_in({1'b0, addr_i}),
        .wd_in  (wdata_i[f][TagLowW-1:0]),
        .rd_out (low_rdata)
      );

      fakeram7_64x25 u_high (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i[f]),
        .addr_in({1'b0, addr_i}),
        .wd_in  (high_wdata),
        .rd_out (high_rdata)
      );

      assign rdata_o[f] = {high_rdata[CacheTagW-TagLowW-1:0], low_rdata};
    end

  end else if (Depth == PredL1Depth && FieldWidth == PredW) begin : g_pred_l1

    localparam int unsigned GroupAddrW = $clog2(PredL1GroupDepth);
    localparam int unsigned Groups = PredL1Depth / PredL1GroupDepth;

    for (genvar f = 0; f < Fields; f++) begin : g_field
      logic [PredL1WideW+2*PredL1NarrowW-1:0] padded_wdata;
      // verilator lint_off UNUSEDSIGNAL
      // The pad bits of the upper narrow macro are never read back.
      logic [Groups-1:0][PredL1WideW+2*PredL1NarrowW-1:0] group_rdata;
      // verilator lint_on UNUSEDSIGNAL
      logic group_q;

      assign padded_wdata = {{PredL1PadW{1'b0}}, wdata_i[f]};

      // Remember which row group holds the read data
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i[f]) begin
          group_q <= addr_i[AddrW-1];
        end
      end

      for (genvar g = 0; g < Groups; g++) begin : g_group
        logic group_ce;

        assign group_ce = req_i && (addr_i[AddrW-1] == 1'(g));

        fakeram7_256x256 u_wide (
          .clk    (clk_i),
          .ce_in  (group_ce),
          .we_in  (we_i[f]),
          .addr_in(addr_i[GroupAddrW-1:0]),
          .wd_in  (padded_wdata[PredL1WideW-1:0]),
          .rd_out (group_rdata[g][PredL1WideW-1:0])
        );

        fakeram7_256x32 u_narrow_low (
          .clk    (clk_i),
          .ce_in  (group_ce),
          .we_in  (we_i[f]),
          .addr_in(addr_i[GroupAddrW-1:0]),
          .wd_in  (padded_wdata[PredL1WideW+:PredL1NarrowW]),
          .rd_out (group_rdata[g][PredL1WideW+:PredL1NarrowW])
        );

        fakeram7_256x32 u_narrow_high (
          .clk    (clk_i),
          .ce_in  (group_ce),
          .we_in  (we_i[f]),
          .addr_in(addr_i[GroupAddrW-1:0]),
          .wd_in  (padded_wdata[PredL1WideW+PredL1NarrowW+:PredL1NarrowW]),
          .rd_out (group_rdata[g][PredL1WideW+PredL1NarrowW+:PredL1NarrowW])
        );
      end

      assign rdata_o[f] = group_rdata[group_q][PredW-1:0];
    end

  end else if (Depth == PredL2Depth && FieldWidth == PredW) begin : g_pred_l2

    for (genvar f = 0; f < Fields; f++) begin : g_field
      logic [PredL2Slices*PredL2SliceW-1:0] padded_wdata;
      // verilator lint_off UNUSEDSIGNAL
      // The pad bits of the last slice are never read back.
      logic [PredL2Slices*PredL2SliceW-1:0] padded_rdata;
      // verilator lint_on UNUSEDSIGNAL

      assign padded_wdata = {{PredL2PadW{1'b0}}, wdata_i[f]};

      for (genvar s = 0; s < PredL2Slices; s++) begin : g_slice
        fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i[f]),
          .addr_in(addr_i),
          .wd_in  (padded_wdata[s*PredL2SliceW+:PredL2SliceW]),
          .rd_out (padded_rdata[s*PredL2SliceW+:PredL2SliceW])
        );
      end

      assign rdata_o[f] = padded_rdata[PredW-1:0];
    end

  end else begin : g_unsupported

    $fatal(1, "mnu_ram_sp: no macro mapping for %0d x %0d x %0d", Depth, FieldWidth, Fields);

  end

endmodule
