// Cover points of the instruction cache

module cover_icache
  import mnu_pkg::*;
(
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic                      miss_pair_i,
  input logic                      younger_hit_killed_i,
  input logic                      joins_dropped_i,
  input logic                      drop_i,
  input logic                      fence_i_i,
  input logic [Mshrs-1:0]          mshr_valid_i,
  input logic [Mshrs-1:0][1:0]     mshr_written_i,
  input logic [Mshrs-1:0][1:0]     mshr_error_i,
  input logic                      fill_write_i,
  input logic                      fill_error_i,
  input logic [AxiIdW-1:0]         fill_id_i,
  input logic                      fill_half_i
);

  logic other_written;
  logic other_ok;

  // Half written before this one, the critical half when it exists
  assign other_written = mshr_written_i[fill_id_i][!fill_half_i];
  assign other_ok = other_written && !mshr_error_i[fill_id_i][!fill_half_i];

  cover_R1_two_misses_one_line: cover property (@(posedge clk_i) disable iff (!rst_ni) miss_pair_i);
  cover_R6_younger_hit_killed: cover property (@(posedge clk_i) disable iff (!rst_ni) younger_hit_killed_i);
  cover_R13_miss_joins_dropped_fill: cover property (@(posedge clk_i) disable iff (!rst_ni) joins_dropped_i);
  cover_R15_other_half_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write_i && fill_error_i && other_ok);
  cover_S2_speculative_window_dropped: cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i);

  cover_fence_i_during_fill: cover property (@(posedge clk_i) disable iff (!rst_ni) fence_i_i && |mshr_valid_i);
  cover_all_mshrs_busy: cover property (@(posedge clk_i) disable iff (!rst_ni) &mshr_valid_i);
  cover_axi_error_critical_half: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write_i && fill_error_i && !other_written);
  cover_axi_error_other_half: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write_i && fill_error_i && other_written);

endmodule

bind mnu_icache cover_icache u_cover_icache (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .miss_pair_i         (lookup[0] == LOOKUP_MISS && lookup[1] == LOOKUP_MISS && line[0] == line[1]
                        && !killed[1]),
  .younger_hit_killed_i(killed[1] && lookup[1] == LOOKUP_HIT),
  .joins_dropped_i     ((lookup[0] == LOOKUP_MISS && !killed[0] && join_found[0] && mshr_dropped[join_id[0]])
                        || (lookup[1] == LOOKUP_MISS && !killed[1] && join_found[1]
                            && mshr_dropped[join_id[1]])),
  .drop_i              ((stall_o[0].valid && stall_o[0].kind == STALL_DROP)
                        || (stall_o[1].valid && stall_o[1].kind == STALL_DROP)),
  .fence_i_i           (fence_i_i),
  .mshr_valid_i        (mshr_valid),
  .mshr_written_i      (mshr_written),
  .mshr_error_i        (mshr_error),
  .fill_write_i        (fill_write),
  .fill_error_i        (fill_error),
  .fill_id_i           (fill_id),
  .fill_half_i         (fill_half)
);
