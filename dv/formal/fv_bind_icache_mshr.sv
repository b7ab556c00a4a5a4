// Checker binding for the miss registers

bind mnu_icache_mshr fv_mshr_line_check #(
  .Entries(Entries),
  .LineW  (LineW)
) u_line_check (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i(valid_q),
  .line_i (line_q)
);
