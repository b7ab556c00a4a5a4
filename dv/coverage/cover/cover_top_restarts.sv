// Cover points of restarts and the predictor slot

module cover_top_restarts
  import mnu_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic   [Threads-1:0] eligible_i,
  input slot_kind_e           pred_kind_i,
  input logic                 pred_restart_i,
  input logic   [   TidW-1:0] pred_thread_i,
  input logic   [Threads-1:0] squash_i,
  input logic   [Threads-1:0] squash_backend_i,
  input logic   [Threads-1:0] squash_stop_i,
  input logic                 redirect_valid_i,
  input logic   [   TidW-1:0] redirect_thread_i
);

  localparam int unsigned AgeW = 32;

  logic [AgeW-1:0] cycle_q;
  logic [Threads-1:0] waiting_q;
  logic [Threads-1:0] backend_q;
  logic [Threads-1:0][AgeW-1:0] since_q;
  logic [Threads-1:0] redirected_q;
  logic picked_valid;
  logic [TidW-1:0] picked;
  logic picked_killed;
  logic slot_empty;

  // Follow each restart from its squash until P1 holds its prediction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      waiting_q <= '0;
      backend_q <= '0;
      since_q <= '0;
      redirected_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int t = 0; t < Threads; t++) begin
        redirected_q[t] <= redirect_valid_i && redirect_thread_i == TidW'(t);
        if (squash_i[t]) begin
          waiting_q[t] <= !squash_stop_i[t];
          backend_q[t] <= squash_backend_i[t];
          since_q[t] <= cycle_q;
        end
        if (pred_kind_i == SLOT_PREDICT && pred_restart_i && pred_thread_i == TidW'(t)) begin
          waiting_q[t] <= 1'b0;
        end
      end
    end
  end

  // Find the restart that this cycle's slot was picked for in the cycle before
  // The pick cannot see a squash or a redirect on the port of this cycle, but it passes
  // over a thread whose back-end redirect was on the port in the cycle before.
  always_comb begin
    picked_valid = 1'b0;
    picked = '0;
    for (int t = 0; t < Threads; t++) begin
      if (waiting_q[t] && !redirected_q[t]) begin
        if (!picked_valid || since_q[t] < since_q[picked]
            || (since_q[t] == since_q[picked] && backend_q[t] && !backend_q[picked])) begin
          picked_valid = 1'b1;
          picked = TidW'(t);
        end
      end
    end
    picked_killed = picked_valid
        && (squash_i[picked] || (redirect_valid_i && redirect_thread_i == picked));
    slot_empty = pred_kind_i == SLOT_IDLE && eligible_i != '0;
  end

  cover_picked_restart_killed: cover property (@(posedge clk_i) disable iff (!rst_ni) picked_killed);
  cover_p1_empty_threads_eligible: cover property (@(posedge clk_i) disable iff (!rst_ni) slot_empty);

endmodule

bind mnu_top cover_top_restarts u_cover_top_restarts (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .eligible_i       (obs_pred_eligible),
  .pred_kind_i      (pred_req.kind),
  .pred_restart_i   (pred_req.restart),
  .pred_thread_i    (pred_req.thread),
  .squash_i         ({squash[3].valid, squash[2].valid, squash[1].valid, squash[0].valid}),
  .squash_backend_i ({squash[3].backend, squash[2].backend, squash[1].backend, squash[0].backend}),
  .squash_stop_i    ({squash[3].stop, squash[2].stop, squash[1].stop, squash[0].stop}),
  .redirect_valid_i (redirect_i.valid),
  .redirect_thread_i(redirect_i.thread)
);
