// Fetch slot wait bound

module fv_fetch_wait_check
  import mnu_pkg::*;
#(
  parameter int unsigned WaitBound = 16
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic [Threads-1:0]           fetchable_i,
  input squash_t [Threads-1:0]        squash_i,
  input logic [Threads-1:0]           redirect_taken_i,
  input fetch_req_t [FetchPorts-1:0]  req_i,
  input logic [Threads-1:0][WaitW-1:0] wait_count_i
);

  localparam int unsigned CountW = $clog2(WaitBound + 2);
  localparam logic [CountW-1:0] CountMax = '1;

  logic [Threads-1:0] served;
  logic [Threads-1:0] waiting;
  logic [Threads-1:0][CountW-1:0] waited_q;

  // Find threads that are fetchable with ready high and get no slot
  // A cycle with the thread's own back-end redirect on the port or its squash is no waiting
  // cycle, because that squash discards every window the thread could fetch in it.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      served[t] = 1'b0;
      for (int p = 0; p < FetchPorts; p++) begin
        if (req_i[p].valid && req_i[p].thread == TidW'(t)) begin
          served[t] = 1'b1;
        end
      end
      waiting[t] = fetchable_i[t] && !served[t] && !squash_i[t].valid && !redirect_taken_i[t];
    end
  end

  // Count consecutive waiting cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        if (!waiting[t]) begin
          waited_q[t] <= '0;
        end else if (waited_q[t] != CountMax) begin
          waited_q[t] <= waited_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(waiting[t] && waited_q[t] >= CountW'(WaitBound)))
    else $error("thread %0d fetchable without a slot for more than %0d cycles", t, WaitBound);

    a_fetchable_excluded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(fetchable_i[t] && (squash_i[t].valid || redirect_taken_i[t])))
    else $error("thread %0d fetchable in a cycle of its own redirect or squash", t);

    // Thread control counts every waiting cycle but the first, whose enable may be new
    a_wait_tracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (CountW + 1)'(waited_q[t]) <= (CountW + 1)'(wait_count_i[t]) + 1'b1)
    else $error("thread %0d waited %0d cycles, thread control counts %0d", t, waited_q[t],
                wait_count_i[t]);
  end

endmodule
