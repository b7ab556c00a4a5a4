// Miss register line uniqueness

module fv_mshr_line_check #(
  parameter int unsigned Entries = 8,
  parameter int unsigned LineW = 50
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  input logic [Entries-1:0]                valid_i,
  input logic [Entries-1:0][LineW-1:0]     line_i
);

  for (genvar i = 0; i < Entries; i++) begin : g_first
    for (genvar j = i + 1; j < Entries; j++) begin : g_second
      a_line_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_i[i] && valid_i[j] && line_i[i] == line_i[j]))
      else $error("miss registers %0d and %0d hold one line", i, j);
    end
  end

endmodule
