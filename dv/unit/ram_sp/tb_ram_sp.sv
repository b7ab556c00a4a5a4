// RAM wrapper unit test

module tb_ram_sp;
  import tb_util_pkg::*;

  localparam int unsigned Shapes = 7;

  logic clk;
  logic [Shapes-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Flop arrays
  tb_ram_sp_shape #(
      .Name("flops small"),
      .Depth(16),
      .FieldWidth(8),
      .Fields(4),
      .Seed(64'h1234_5678_9abc_def1)
  ) u_flops_small (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_ram_sp_shape #(
      .Name("flops limit"),
      .Depth(64),
      .FieldWidth(16),
      .Fields(4),
      .Seed(64'h0fed_cba9_8765_4321)
  ) u_flops_limit (
      .clk_i (clk),
      .done_o(done[1])
  );

  tb_ram_sp_shape #(
      .Name("flops odd"),
      .Depth(24),
      .FieldWidth(67),
      .Fields(2),
      .Seed(64'h5555_aaaa_1111_eeee)
  ) u_flops_odd (
      .clk_i (clk),
      .done_o(done[2])
  );

  // Macro shapes
  tb_ram_sp_shape #(
      .Name("cache data"),
      .Depth(32),
      .FieldWidth(256),
      .Fields(8),
      .Seed(64'h2468_ace0_1357_9bdf)
  ) u_cache_data (
      .clk_i (clk),
      .done_o(done[3])
  );

  tb_ram_sp_shape #(
      .Name("cache tag"),
      .Depth(32),
      .FieldWidth(44),
      .Fields(8),
      .Seed(64'h1111_2222_3333_4444)
  ) u_cache_tag (
      .clk_i (clk),
      .done_o(done[4])
  );

  tb_ram_sp_shape #(
      .Name("predictor l1"),
      .Depth(512),
      .FieldWidth(300),
      .Fields(1),
      .Seed(64'h9999_8888_7777_6666)
  ) u_pred_l1 (
      .clk_i (clk),
      .done_o(done[5])
  );

  tb_ram_sp_shape #(
      .Name("predictor l2"),
      .Depth(2048),
      .FieldWidth(300),
      .Fields(1),
      .Seed(64'h0123_4567_89ab_cdef)
  ) u_pred_l2 (
      .clk_i (clk),
      .done_o(done[6])
  );

  // Check the specified placement of the 32-row cache arrays
  // The arrays must sit in the lower half of each 64-row macro, so the upper
  // rows are marked before the test and must still hold the mark after it.
  localparam int unsigned CacheFields = 8;
  localparam logic [255:0] Mark = {8{32'h5a5a_c3c3}};
  logic [CacheFields-1:0] placement_done;
  int placement_failed[CacheFields];

  for (genvar f = 0; f < CacheFields; f++) begin : g_placement
    initial begin
      placement_failed[f] = 0;
      placement_done[f] = 1'b0;
      for (int r = 32; r < 64; r++) begin
        u_cache_data.u_dut.g_cache_data.g_field[f].u_macro.mem[r] = Mark;
        u_cache_tag.u_dut.g_cache_tag.g_field[f].u_low.mem[r] = Mark[20:0];
        u_cache_tag.u_dut.g_cache_tag.g_field[f].u_high.mem[r] = Mark[24:0];
      end
      wait (&done);
      for (int r = 32; r < 64; r++) begin
        if (u_cache_data.u_dut.g_cache_data.g_field[f].u_macro.mem[r] !== Mark
            || u_cache_tag.u_dut.g_cache_tag.g_field[f].u_low.mem[r] !== Mark[20:0]
            || u_cache_tag.u_dut.g_cache_tag.g_field[f].u_high.mem[r] !== Mark[24:0]) begin
          placement_failed[f]++;
        end
      end
      placement_done[f] = 1'b1;
    end
  end

  // Collect the results
  initial begin
    $display("ram_sp: checking %0d shapes", Shapes);
    wait (&done);
    wait (&placement_done);
    for (int f = 0; f < CacheFields; f++) begin
      check(placement_failed[f] == 0,
            $sformatf("cache field %0d: %0d upper macro rows written", f, placement_failed[f]));
    end
    finish_test("ram_sp test");
  end

  // Give up on a hang
  initial begin
    #10ms;
    $fatal(1, "ram_sp test timed out");
  end

endmodule
