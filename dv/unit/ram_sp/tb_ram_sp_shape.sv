// RAM wrapper check for one shape

module tb_ram_sp_shape
  import tb_util_pkg::*;
#(
    parameter string Name = "shape",
    parameter int unsigned Depth = 32,
    parameter int unsigned FieldWidth = 8,
    parameter int unsigned Fields = 1,
    parameter int unsigned Cycles = 2000,
    parameter longint unsigned Seed = 64'h1
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PoolSize = 12;

  logic req;
  logic [Fields-1:0] we;
  logic [AddrW-1:0] addr;
  logic [Fields-1:0][FieldWidth-1:0] wdata;
  logic [Fields-1:0][FieldWidth-1:0] rdata;

  mnu_ram_sp #(
      .Depth     (Depth),
      .FieldWidth(FieldWidth),
      .Fields    (Fields)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Reference contents and expected read data
  logic [FieldWidth-1:0] model_mem[Depth][Fields];
  bit model_written[Depth][Fields];
  logic [FieldWidth-1:0] expect_data[Fields];
  bit expect_valid[Fields];
  logic [AddrW-1:0] pool[PoolSize];
  longint unsigned rng;
  int compared;

  function automatic logic [FieldWidth-1:0] rand_field();
    logic [FieldWidth-1:0] value;
    for (int b = 0; b < FieldWidth; b += 64) begin
      longint unsigned chunk;
      chunk = xorshift64(rng);
      for (int k = 0; k < 64 && b + k < FieldWidth; k++) value[b+k] = chunk[k];
    end
    return value;
  endfunction

  function automatic logic [AddrW-1:0] rand_addr();
    return AddrW'(xorshift64(rng) % Depth);
  endfunction

  // Apply one access to the model and drive it
  task automatic access (input bit do_req, input logic [Fields-1:0] write_mask,
                         input logic [AddrW-1:0] address);
    req  = do_req;
    we   = write_mask;
    addr = address;
    for (int f = 0; f < Fields; f++) wdata[f] = rand_field();
    if (do_req) begin
      for (int f = 0; f < Fields; f++) begin
        if (write_mask[f]) begin
          model_mem[address][f] = wdata[f];
          model_written[address][f] = 1'b1;
          expect_valid[f] = 1'b0;
        end else begin
          expect_data[f]  = model_mem[address][f];
          expect_valid[f] = model_written[address][f];
        end
      end
    end
  endtask

  // Compare every field whose read data is defined
  task automatic compare_reads();
    for (int f = 0; f < Fields; f++) begin
      if (expect_valid[f]) begin
        check(rdata[f] === expect_data[f],
              $sformatf("%s: field %0d read %h, expected %h", Name, f, rdata[f], expect_data[f]));
        compared++;
      end
    end
  endtask

  task automatic step(input bit do_req, input logic [Fields-1:0] write_mask,
                      input logic [AddrW-1:0] address);
    @(negedge clk_i);
    compare_reads();
    access (do_req, write_mask, address);
  endtask

  initial begin
    done_o = 1'b0;
    compared = 0;
    rng = Seed ^ seed_offset();
    req = 1'b0;
    we = '0;
    addr = '0;
    wdata = '0;
    for (int f = 0; f < Fields; f++) expect_valid[f] = 1'b0;
    for (int d = 0; d < Depth; d++) begin
      for (int f = 0; f < Fields; f++) model_written[d][f] = 1'b0;
    end

    // Pick a pool spanning the lowest, highest and random rows
    pool[0] = '0;
    pool[1] = AddrW'(Depth - 1);
    pool[2] = AddrW'(Depth / 2);
    pool[3] = AddrW'(Depth / 2 - 1);
    for (int p = 4; p < PoolSize; p++) pool[p] = rand_addr();

    // Fill the pool rows
    foreach (pool[p]) step(1'b1, '1, pool[p]);

    // Read back each pool row and hold it over idle cycles
    foreach (pool[p]) begin
      step(1'b1, '0, pool[p]);
      step(1'b0, '0, '0);
      step(1'b0, '1, rand_addr());
    end

    // Read one row while other fields are written elsewhere
    if (Fields > 1) begin
      for (int f = 0; f < Fields; f++) begin
        logic [Fields-1:0] others;
        others = '1;
        others[f] = 1'b0;
        step(1'b1, '0, pool[f%PoolSize]);
        step(1'b1, others, pool[(f+1)%PoolSize]);
        step(1'b0, '0, '0);
        step(1'b1, '0, pool[(f+1)%PoolSize]);
      end
    end

    // Read right after a write of the same row
    for (int p = 0; p < PoolSize; p++) begin
      step(1'b1, '1, pool[p]);
      step(1'b1, '0, pool[p]);
    end

    // Random traffic, mostly on the pool
    for (int c = 0; c < Cycles; c++) begin
      logic [AddrW-1:0] address;
      logic [Fields-1:0] write_mask;
      longint unsigned roll;
      roll = xorshift64(rng);
      address = (roll[3:0] < 4'd12) ? pool[roll[7:4]%PoolSize] : rand_addr();
      case (roll[10:8])
        3'd0, 3'd1: write_mask = '1;
        3'd2: write_mask = Fields'(xorshift64(rng));
        default: write_mask = '0;
      endcase
      step(roll[13:11] != 3'd0, write_mask, address);
    end

    step(1'b0, '0, '0);
    $display("%s (%0d x %0d x %0d): %0d reads compared", Name, Depth, FieldWidth, Fields,
             compared);
    done_o = 1'b1;
  end

endmodule
