// Instruction cache fill waits per thread

module mnu_icache_wait
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  localparam int unsigned Entries = Cfg.mshrs
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // New waits from F1, at most one per thread
  input  logic [FetchPorts-1:0]               set_valid_i,
  input  logic [FetchPorts-1:0][TidW-1:0]     set_thread_i,
  input  logic [FetchPorts-1:0]               set_any_i,
  input  logic [FetchPorts-1:0][AxiIdW-1:0]   set_id_i,
  input  logic [FetchPorts-1:0]               set_half_i,
  input  logic [FetchPorts-1:0][VaW-1:5]      set_window_i,

  // Wake events
  input  logic                                grant_i,
  input  logic [AxiIdW-1:0]                   grant_id_i,
  input  logic                                grant_half_i,
  input  logic                                grant_error_i,
  input  logic [Entries-1:0]                  free_i,
  input  squash_t [Threads-1:0]               squash_i,

  output logic [Threads-1:0]                  fill_wait_o,
  output logic [Entries-1:0][1:0]             waiters_o,
  output logic [Threads-1:0]                  fault_valid_o,
  output logic [Threads-1:0][VaW-1:5]         fault_window_o
);

  logic [Threads-1:0] wait_q;
  logic [Threads-1:0] any_q;
  logic [Threads-1:0][AxiIdW-1:0] id_q;
  logic [Threads-1:0] half_q;
  logic [Threads-1:0][VaW-1:5] window_q;
  logic [Threads-1:0] fault_q;
  logic [Threads-1:0][VaW-1:5] fault_window_q;

  // Find the threads woken this cycle
  logic [Threads-1:0] wake;
  logic [Threads-1:0] wake_fault;

  for (genvar t = 0; t < Threads; t++) begin : g_wake
    logic fill_done;
    assign fill_done = grant_i && !any_q[t] && id_q[t] == grant_id_i && half_q[t] == grant_half_i;
    assign wake[t] = wait_q[t] && (fill_done || (any_q[t] && |free_i));
    assign wake_fault[t] = wait_q[t] && fill_done && grant_error_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      any_q <= '0;
      id_q <= '0;
      half_q <= '0;
      window_q <= '0;
      fault_q <= '0;
      fault_window_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        // Release a woken waiter, keeping an error for its replay
        if (wake[t]) begin
          wait_q[t] <= 1'b0;
        end
        if (wake_fault[t]) begin
          fault_q[t] <= 1'b1;
          fault_window_q[t] <= window_q[t];
        end

        // Start a wait. A wait for any entry that sees one freed now is not needed.
        for (int p = 0; p < FetchPorts; p++) begin
          if (set_valid_i[p] && set_thread_i[p] == TidW'(t) && !(set_any_i[p] && |free_i)) begin
            wait_q[t] <= 1'b1;
            any_q[t] <= set_any_i[p];
            id_q[t] <= set_id_i[p];
            half_q[t] <= set_half_i[p];
            window_q[t] <= set_window_i[p];
          end
        end

        // Clear everything of a squashed thread. A delivered fault always ends in a squash, so the
        // record needs no other clear.
        if (squash_i[t].valid) begin
          wait_q[t] <= 1'b0;
          fault_q[t] <= 1'b0;
        end
      end
    end
  end

  // Report waiters per entry and half
  always_comb begin
    waiters_o = '0;
    for (int t = 0; t < Threads; t++) begin
      if (wait_q[t] && !any_q[t]) begin
        waiters_o[id_q[t]][half_q[t]] = 1'b1;
      end
    end
  end

  assign fill_wait_o = wait_q;
  assign fault_valid_o = fault_q;
  assign fault_window_o = fault_window_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample the asynchronous reset for disable iff only.
  for (genvar p = 0; p < FetchPorts; p++) begin : g_check
    a_set_not_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_valid_i[p] |-> !wait_q[set_thread_i[p]]);
  end

  a_set_distinct_threads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_valid_i[0] && set_valid_i[1] |-> set_thread_i[0] != set_thread_i[1]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
