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
  input  logic [Entries-1:0]                  fill_free_i,
  input  logic [Entries-1:0]                  drop_free_i,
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

  // New waits are registered per port as they arrive and merged into the table one cycle later,
  // so the F1 decision ends at a few flops instead of the per-thread write enables. The merged
  // view below is what the table would have held, so every output keeps its cycle.
  logic [FetchPorts-1:0] set_q;
  logic [FetchPorts-1:0][TidW-1:0] set_thread_q;
  logic [FetchPorts-1:0] set_any_q;
  logic [FetchPorts-1:0][AxiIdW-1:0] set_id_q;
  logic [FetchPorts-1:0] set_half_q;
  logic [FetchPorts-1:0][VaW-1:5] set_window_q;

  // Drop a wait whose thread is squashed now
  logic [FetchPorts-1:0] set_keep;

  for (genvar p = 0; p < FetchPorts; p++) begin : g_set
    assign set_keep[p] = set_valid_i[p] && !squash_i[set_thread_i[p]].valid;
  end

  // A free releases the waits for any entry one cycle later, in the view below, so the free and
  // the fill grant behind it reach two flops here instead of the table and the new waits. The
  // frees by a fill write and at the end of a dropped burst keep flops of their own. Hold repair
  // pads the short path from the fill grant, and that padding must stay off the long path from
  // the F1 lookup through the new waiters.
  logic freed_fill_q;
  logic freed_drop_q;
  logic freed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_fill_q <= 1'b0;
      freed_drop_q <= 1'b0;
    end else begin
      freed_fill_q <= |fill_free_i;
      freed_drop_q <= |drop_free_i;
    end
  end

  assign freed = freed_fill_q || freed_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
      set_thread_q <= '0;
      set_any_q <= '0;
      set_id_q <= '0;
      set_half_q <= '0;
      set_window_q <= '0;
    end else begin
      set_q <= set_keep;
      set_thread_q <= set_thread_i;
      set_any_q <= set_any_i;
      set_id_q <= set_id_i;
      set_half_q <= set_half_i;
      set_window_q <= set_window_i;
    end
  end

  // Merge last cycle's waits into the table view
  logic [Threads-1:0] now_wait;
  logic [Threads-1:0] now_any;
  logic [Threads-1:0][AxiIdW-1:0] now_id;
  logic [Threads-1:0] now_half;
  logic [Threads-1:0][VaW-1:5] now_window;

  always_comb begin
    now_wait = wait_q & ~(any_q & {Threads{freed}});
    now_any = any_q;
    now_id = id_q;
    now_half = half_q;
    now_window = window_q;
    for (int p = 0; p < FetchPorts; p++) begin
      if (set_q[p] && !(set_any_q[p] && freed)) begin
        now_wait[set_thread_q[p]] = 1'b1;
        now_any[set_thread_q[p]] = set_any_q[p];
        now_id[set_thread_q[p]] = set_id_q[p];
        now_half[set_thread_q[p]] = set_half_q[p];
        now_window[set_thread_q[p]] = set_window_q[p];
      end
    end
  end

  // Find the threads woken this cycle
  logic [Threads-1:0] wake;
  logic [Threads-1:0] wake_fault;

  for (genvar t = 0; t < Threads; t++) begin : g_wake
    logic fill_done;
    assign fill_done = grant_i && !now_any[t] && now_id[t] == grant_id_i
        && now_half[t] == grant_half_i;
    assign wake[t] = now_wait[t] && fill_done;
    assign wake_fault[t] = now_wait[t] && fill_done && grant_error_i;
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
      any_q <= now_any;
      id_q <= now_id;
      half_q <= now_half;
      window_q <= now_window;
      for (int t = 0; t < Threads; t++) begin
        // Release a woken waiter, keeping an error for its replay
        wait_q[t] <= now_wait[t] && !wake[t];
        if (wake_fault[t]) begin
          fault_q[t] <= 1'b1;
          fault_window_q[t] <= now_window[t];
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
      if (now_wait[t] && !now_any[t]) begin
        waiters_o[now_id[t]][now_half[t]] = 1'b1;
      end
    end
  end

  assign fill_wait_o = now_wait;
  assign fault_valid_o = fault_q;
  assign fault_window_o = fault_window_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample the asynchronous reset for disable iff only.
  for (genvar p = 0; p < FetchPorts; p++) begin : g_check
    a_set_not_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_valid_i[p] |-> !now_wait[set_thread_i[p]]);
  end

  a_set_distinct_threads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_valid_i[0] && set_valid_i[1] |-> set_thread_i[0] != set_thread_i[1]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
