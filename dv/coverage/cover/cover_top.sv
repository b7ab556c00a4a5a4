// Cover points of the top level

module cover_top
  import mnu_pkg::*;
(
  input logic                                     clk_i,
  input logic                                     rst_ni,
  input logic [Threads-1:0]                       backend_take_i,
  input logic [Threads-1:0]                       predecode_take_i,
  input cause_e                                   cause_i,
  input logic [Threads-1:0]                       squash_i,
  input logic                                     p1_valid_i,
  input logic [TidW-1:0]                          p1_thread_i,
  input logic                                     p2_valid_i,
  input logic [TidW-1:0]                          p2_thread_i,
  input logic                                     p3_valid_i,
  input logic [TidW-1:0]                          p3_thread_i,
  input logic                                     p3_hazard_i,
  input fetch_req_t [FetchPorts-1:0]              f1_req_i,
  input fetch_resp_t [FetchPorts-1:0]             f2_resp_i,
  input logic [Threads-1:0]                       f3_queued_i,
  input logic [Threads-1:0]                       fill_wait_i,
  input logic [Threads-1:0]                       walk_wait_i,
  input logic [Threads-1:0][FtqCountW-1:0]        ftq_entries_i,
  input fetch_stall_t [FetchPorts-1:0]            stall_i,
  input be_slot_t [Lanes-1:0]                     slot_i
);

  localparam int unsigned Causes = 8;
  localparam int unsigned States = 9;
  localparam logic [2:0] CausePredecode = 3'd7;

  logic [Threads-1:0][2:0] cause_q;
  logic [Threads-1:0] backend_q;
  logic [Threads-1:0][2:0] squash_cause;
  logic [Threads-1:0][States-1:0] state;
  logic [Causes-1:0][States-1:0] seen;
  logic hazard_seen;

  // Remember a back-end cause until its squash reaches the units
  // A back-end redirect squashes in the cycle after it is taken, while a predecode
  // redirect is taken in its own squash cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
      backend_q <= '0;
    end else begin
      backend_q <= backend_take_i;
      for (int t = 0; t < Threads; t++) begin
        if (backend_take_i[t]) begin
          cause_q[t] <= cause_i;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      squash_cause[t] = cause_q[t];
      if (!backend_q[t] && predecode_take_i[t]) begin
        squash_cause[t] = CausePredecode;
      end
    end
  end

  // Classify each thread's pipeline in the squash cycle
  // The F3 groups are already gated by the squash in that cycle, so F3 counts the
  // instructions the aligner has queued for predecode.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      state[t] = '0;
      state[t][0] = p1_valid_i && p1_thread_i == TidW'(t);
      state[t][1] = p2_valid_i && p2_thread_i == TidW'(t);
      state[t][2] = p3_valid_i && p3_thread_i == TidW'(t);
      for (int p = 0; p < FetchPorts; p++) begin
        state[t][3] |= f1_req_i[p].valid && f1_req_i[p].thread == TidW'(t);
        state[t][4] |= f2_resp_i[p].req.valid && f2_resp_i[p].req.thread == TidW'(t);
      end
      state[t][5] = f3_queued_i[t];
      state[t][6] = fill_wait_i[t];
      state[t][7] = walk_wait_i[t];
      state[t][8] = ftq_entries_i[t] == FtqCountW'(FtqDepth);
    end
  end

  always_comb begin
    seen = '0;
    for (int t = 0; t < Threads; t++) begin
      if (squash_i[t]) begin
        seen[squash_cause[t]] |= state[t];
      end
    end
  end

  // Check that a back-end squash finds no window of its thread in F1
  // The redirect on the port cancels its thread's claims in its own cycle, so the
  // squash cycle's F1 can hold no window of that thread. This replaces the F1
  // cover points of the back-end causes, which the design rules out.
  for (genvar t = 0; t < Threads; t++) begin : g_backend_f1
    assert_backend_squash_no_f1: assert property (@(posedge clk_i) disable iff (!rst_ni)
        squash_i[t] && backend_q[t] |-> !state[t][3]);
  end

  // Redirect cause against pipeline state
  // A stopped thread is no longer running in its squash cycle, so thread stop has no P1 point.
  cover_redirect_mispredict_p1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][0]);
  cover_redirect_mispredict_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][1]);
  cover_redirect_mispredict_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][2]);
  cover_redirect_mispredict_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][4]);
  cover_redirect_mispredict_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][5]);
  cover_redirect_mispredict_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][6]);
  cover_redirect_mispredict_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][7]);
  cover_redirect_mispredict_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[0][8]);

  cover_redirect_trap_p1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][0]);
  cover_redirect_trap_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][1]);
  cover_redirect_trap_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][2]);
  cover_redirect_trap_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][4]);
  cover_redirect_trap_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][5]);
  cover_redirect_trap_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][6]);
  cover_redirect_trap_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][7]);
  cover_redirect_trap_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[1][8]);

  cover_redirect_trap_return_p1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][0]);
  cover_redirect_trap_return_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][1]);
  cover_redirect_trap_return_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][2]);
  cover_redirect_trap_return_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][4]);
  cover_redirect_trap_return_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][5]);
  cover_redirect_trap_return_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][6]);
  cover_redirect_trap_return_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][7]);
  cover_redirect_trap_return_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[2][8]);

  cover_redirect_fence_i_p1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][0]);
  cover_redirect_fence_i_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][1]);
  cover_redirect_fence_i_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][2]);
  cover_redirect_fence_i_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][4]);
  cover_redirect_fence_i_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][5]);
  cover_redirect_fence_i_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][6]);
  cover_redirect_fence_i_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][7]);
  cover_redirect_fence_i_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[3][8]);

  cover_redirect_sfence_vma_p1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][0]);
  cover_redirect_sfence_vma_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][1]);
  cover_redirect_sfence_vma_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][2]);
  cover_redirect_sfence_vma_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][4]);
  cover_redirect_sfence_vma_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][5]);
  cover_redirect_sfence_vma_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][6]);
  cover_redirect_sfence_vma_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][7]);
  cover_redirect_sfence_vma_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[4][8]);

  cover_redirect_thread_start_p1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][0]);
  cover_redirect_thread_start_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][1]);
  cover_redirect_thread_start_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][2]);
  cover_redirect_thread_start_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][4]);
  cover_redirect_thread_start_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][5]);
  cover_redirect_thread_start_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][6]);
  cover_redirect_thread_start_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][7]);
  cover_redirect_thread_start_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[5][8]);

  cover_redirect_thread_stop_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[6][1]);
  cover_redirect_thread_stop_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[6][2]);
  cover_redirect_thread_stop_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[6][4]);
  cover_redirect_thread_stop_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[6][5]);
  cover_redirect_thread_stop_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[6][6]);
  cover_redirect_thread_stop_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[6][7]);
  cover_redirect_thread_stop_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[6][8]);

  cover_redirect_predecode_p1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][0]);
  cover_redirect_predecode_p2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][1]);
  cover_redirect_predecode_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][2]);
  cover_redirect_predecode_f1: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][3]);
  cover_redirect_predecode_f2: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][4]);
  cover_redirect_predecode_f3: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][5]);
  cover_redirect_predecode_miss_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][6]);
  cover_redirect_predecode_walk_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][7]);
  cover_redirect_predecode_ftq_full: cover property (@(posedge clk_i) disable iff (!rst_ni) seen[7][8]);
  // Training write on the row of a prediction in P3 that its squash kills
  assign hazard_seen = p3_valid_i && p3_hazard_i && squash_i[p3_thread_i];

  cover_hazard_redirect_p3: cover property (@(posedge clk_i) disable iff (!rst_ni) hazard_seen);

  // Straddling instruction whose upper page needed a walk
  // A walk stall on the first window of a page marks that page until a 32-bit
  // instruction from the last parcel of the page before is delivered.
  logic [Threads-1:0] walked_q;
  logic [Threads-1:0][VaW-13:0] walked_page_q;
  logic [Threads-1:0] straddle_walked;
  logic straddle_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walked_q <= '0;
      walked_page_q <= '0;
    end else begin
      for (int p = 0; p < FetchPorts; p++) begin
        if (stall_i[p].valid && stall_i[p].kind == STALL_WALK && stall_i[p].window[11:5] == '0) begin
          walked_q[stall_i[p].thread] <= 1'b1;
          walked_page_q[stall_i[p].thread] <= stall_i[p].window[VaW-1:12];
        end
      end
    end
  end

  always_comb begin
    straddle_walked = '0;
    straddle_fault = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      if (slot_i[l].valid && !slot_i[l].compressed && slot_i[l].pc[11:0] == 12'hFFE) begin
        if (slot_i[l].fault == FAULT_NONE && walked_q[slot_i[l].thread]
            && walked_page_q[slot_i[l].thread] == slot_i[l].pc[VaW-1:12] + 1'b1) begin
          straddle_walked[slot_i[l].thread] = 1'b1;
        end
        if (slot_i[l].fault != FAULT_NONE && slot_i[l].fault_upper) begin
          straddle_fault = 1'b1;
        end
      end
    end
  end

  cover_straddle_upper_itlb_miss: cover property (@(posedge clk_i) disable iff (!rst_ni) |straddle_walked);
  cover_straddle_upper_fault: cover property (@(posedge clk_i) disable iff (!rst_ni) straddle_fault);

endmodule

bind mnu_top cover_top u_cover_top (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .backend_take_i  (u_thread_ctl.be_take),
  .predecode_take_i(u_thread_ctl.pd_take),
  .cause_i         (redirect_i.cause),
  .squash_i        ({squash[3].valid, squash[2].valid, squash[1].valid, squash[0].valid}),
  .p1_valid_i      (pred_req.kind == SLOT_PREDICT),
  .p1_thread_i     (pred_req.thread),
  .p2_valid_i      (u_stream_pred.kind_p2_q == SLOT_PREDICT),
  .p2_thread_i     (u_stream_pred.thread_p2_q),
  .p3_valid_i      (u_stream_pred.kind_p3_q == SLOT_PREDICT),
  .p3_thread_i     (u_stream_pred.thread_p3_q),
  .p3_hazard_i     (u_stream_pred.hazard_p3 || u_stream_pred.meta_p3_q.hazard),
  .f1_req_i        (u_icache.f1_req_q),
  .f2_resp_i       (fetch_resp),
  .f3_queued_i     ({u_align.g_thread[3].u_thread.iq_count != '0,
                     u_align.g_thread[2].u_thread.iq_count != '0,
                     u_align.g_thread[1].u_thread.iq_count != '0,
                     u_align.g_thread[0].u_thread.iq_count != '0}),
  .fill_wait_i     (fill_wait),
  .walk_wait_i     (walk_wait),
  .ftq_entries_i   (ftq_entries),
  .stall_i         (fetch_stall),
  .slot_i          (be_slot_o)
);
