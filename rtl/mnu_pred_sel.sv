// Predictor slot selection

module mnu_pred_sel
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                               clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                               rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Policy and thread state
  input  pred_policy_e                       policy_i,
  input  logic [Threads-1:0]                 running_i,
  input  logic [Threads-1:0]                 enabled_i,
  input  logic [Threads-1:0]                 inflight_i,
  input  logic [Threads-1:0]                 ftq_free_i,
  input  logic [Threads-1:0][FtqCountW-1:0]  ftq_entries_i,
  input  logic [Threads-1:0][FtqParcelW-1:0] ftq_parcels_i,
  input  logic [Threads-1:0][IcountSumW-1:0] icount_i,

  // Pending restarts
  input  logic [Threads-1:0]                 restart_pred_i,
  input  logic [Threads-1:0][Threads-1:0]    restart_older_i,

  // Next stream of each thread
  input  logic [Threads-1:0][VaW-1:0]        pred_start_i,
  input  logic [Threads-1:0][FtqIdxW-1:0]    pred_index_i,
  input  logic [Threads-1:0][HistW-1:0]      pred_history_i,

  // Training access
  input  train_req_t                         train_req_i,
  output logic                               train_grant_o,

  // P1 slot
  output logic [Threads-1:0]                 restart_pred_grant_o,
  output pred_req_t                          pred_req_o,
  output logic [Threads-1:0]                 obs_eligible_o
);

  localparam int unsigned MetricW = FtqParcelW > IcountSumW ?
      (FtqParcelW > FtqCountW ? FtqParcelW : FtqCountW) :
      (IcountSumW > FtqCountW ? IcountSumW : FtqCountW);
  localparam int unsigned KeyW = MetricW + TidW;
  localparam int unsigned ForcedMaxEligible = 2;
  localparam int unsigned CountW = $clog2(Threads + 1);

  logic [TidW-1:0] rr_q;

  logic [Threads-1:0] eligible;
  logic [Threads-1:0] restart_ready;
  logic [Threads-1:0] restart_grant;
  logic [Threads-1:0] policy_grant;
  logic [Threads-1:0][MetricW-1:0] metric;
  logic [Threads-1:0][TidW-1:0] distance;
  logic [Threads-1:0][KeyW-1:0] key;
  logic [CountW-1:0] eligible_count;
  logic any_restart;
  logic any_eligible;
  logic take_forced;
  logic take_policy;
  logic take_train;
  logic [TidW-1:0] restart_thread;
  logic [TidW-1:0] policy_thread;
  logic [TidW-1:0] slot_thread;

  // Qualify threads
  // A restart also waits for its thread to leave P2 and P3. The squash that
  // set it kills that prediction in the same cycle, so this costs nothing
  // unless the predictor misreports.
  always_comb begin
    eligible_count = '0;
    for (int t = 0; t < Threads; t++) begin
      eligible[t] = running_i[t] && enabled_i[t] && !inflight_i[t] && ftq_free_i[t]
                    && !restart_pred_i[t];
      restart_ready[t] = restart_pred_i[t] && ftq_free_i[t] && !inflight_i[t];
      eligible_count = eligible_count + CountW'(eligible[t]);
    end
  end

  assign any_restart = |restart_ready;
  assign any_eligible = |eligible;

  // Grant the oldest ready restart
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      restart_grant[t] = restart_ready[t];
      for (int u = 0; u < Threads; u++) begin
        if (u != t && restart_ready[u] && restart_older_i[u][t]) begin
          restart_grant[t] = 1'b0;
        end
      end
    end
  end

  // Form policy keys
  // The low key bits rank threads from the one after the last policy choice,
  // so equal metrics fall back to round robin.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      unique case (policy_i)
        PRED_POLICY_ICOUNT: metric[t] = MetricW'(icount_i[t]);
        PRED_POLICY_FTQ_ENTRIES: metric[t] = MetricW'(ftq_entries_i[t]);
        PRED_POLICY_FTQ_INSTS: metric[t] = MetricW'(ftq_parcels_i[t]);
        default: metric[t] = '0;
      endcase
      if (TidW'(t) > rr_q) begin
        distance[t] = TidW'(t) - rr_q - 1'b1;
      end else begin
        distance[t] = TidW'(TidW'(t) + TidW'(Threads) - rr_q - 1'b1);
      end
      key[t] = {metric[t], distance[t]};
    end
  end

  // Pick the eligible thread with the lowest key
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      policy_grant[t] = eligible[t];
      for (int u = 0; u < Threads; u++) begin
        if (u != t && eligible[u] && key[u] < key[t]) begin
          policy_grant[t] = 1'b0;
        end
      end
    end
  end

  // Encode winners
  always_comb begin
    restart_thread = '0;
    policy_thread = '0;
    for (int t = 0; t < Threads; t++) begin
      if (restart_grant[t]) begin
        restart_thread = TidW'(t);
      end
      if (policy_grant[t]) begin
        policy_thread = TidW'(t);
      end
    end
  end

  // Order the slot users
  assign take_forced = !any_restart && train_req_i.valid && train_req_i.forced
                       && eligible_count <= CountW'(ForcedMaxEligible);
  assign take_policy = !any_restart && !take_forced && any_eligible;
  assign take_train = take_forced || (!any_restart && !any_eligible && train_req_i.valid);
  assign slot_thread = any_restart ? restart_thread : policy_thread;

  // Fill the P1 slot
  always_comb begin
    pred_req_o = '0;
    pred_req_o.train = train_req_i;
    if (any_restart || take_policy) begin
      pred_req_o.kind = SLOT_PREDICT;
      pred_req_o.restart = any_restart;
      pred_req_o.thread = slot_thread;
      pred_req_o.index = pred_index_i[slot_thread];
      pred_req_o.start = pred_start_i[slot_thread];
      pred_req_o.history = pred_history_i[slot_thread];
    end else if (take_train) begin
      pred_req_o.kind = train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ;
      pred_req_o.start = train_req_i.start;
      pred_req_o.history = train_req_i.history;
    end
  end

  assign restart_pred_grant_o = restart_grant;
  assign train_grant_o = take_train;
  assign obs_eligible_o = eligible;

  // Round-robin pointer, moved by policy choices only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= TidW'(Threads - 1);
    end else if (take_policy) begin
      rr_q <= policy_thread;
    end
  end

  // Check the build against the package widths
  if (Cfg.threads != Threads) begin : g_cfg_check
    $error("mnu_pred_sel: Cfg does not match the package widths");
  end

`ifndef SYNTHESIS
  // Grants are one-hot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(restart_pred_grant_o))
  else $error("two restart grants");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_restart |-> $onehot(restart_pred_grant_o))
  else $error("ready restart without grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(policy_grant))
  else $error("two policy choices");

  // No prediction for a thread that may not start one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req_o.kind == SLOT_PREDICT |-> !inflight_i[pred_req_o.thread]
          && ftq_free_i[pred_req_o.thread])
  else $error("prediction for thread %0d in flight or without a free entry",
              pred_req_o.thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req_o.kind == SLOT_PREDICT && !pred_req_o.restart |-> eligible[pred_req_o.thread])
  else $error("policy choice of ineligible thread %0d", pred_req_o.thread);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_req_o.kind == SLOT_PREDICT && pred_req_o.restart
      |-> restart_pred_grant_o[pred_req_o.thread] && restart_pred_i[pred_req_o.thread])
  else $error("restart slot without its grant");

  for (genvar t = 0; t < Threads; t++) begin : g_assert_thread
    // The granted restart is older than every other ready one
    for (genvar u = 0; u < Threads; u++) begin : g_pair
      if (u != t) begin : g_other
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            restart_pred_grant_o[t] && restart_ready[u] |-> restart_older_i[t][u])
        else $error("restart of %0d granted before older %0d", t, u);
      end
    end
  end

  // Training takes only slots that no thread claims
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_grant_o |-> train_req_i.valid && !any_restart)
  else $error("training grant without request or over a restart");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_grant_o && !train_req_i.forced |-> !any_eligible)
  else $error("unforced training over an eligible thread");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_grant_o |-> pred_req_o.kind == (train_req_i.write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ))
  else $error("training slot of the wrong kind");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_eligible && eligible_count > CountW'(ForcedMaxEligible) && !any_restart
      |-> pred_req_o.kind == SLOT_PREDICT)
  else $error("slot lost with three or more eligible threads");
`endif

endmodule
