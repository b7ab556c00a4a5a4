// Fetch issue with restart override

module mnu_fetch_issue
  import mnu_pkg::*;
#(
  parameter type req_t = fetch_req_t,
  parameter type fill_t = fill_slot_t
) (
  input  logic                               clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                               rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Registered picks
  input  req_t [FetchPorts-1:0]              pick_i,
  input  logic                               pick_pair_i,
  input  logic [FetchPorts-1:0]              pick_protect_i,
  input  logic [FetchPorts-1:0]              pick_lead_i,
  input  logic [Threads-1:0]                 drop_i,

  // Restarts on the squash bus
  input  logic [Threads-1:0]                 restart_valid_i,
  input  logic [Threads-1:0]                 restart_backend_i,
  input  logic [Threads-1:0]                 restart_pair_i,
  input  req_t [Threads-1:0]                 restart_first_i,
  input  req_t [Threads-1:0]                 restart_second_i,
  input  logic [Threads-1:0]                 cancel_i,

  // Fill write
  input  fill_t                              fill_req_i,
  output logic                               fill_grant_o,

  // Issued windows
  output req_t [FetchPorts-1:0]              req_o,
  output logic [Threads-1:0][1:0]            issue_o,
  output logic [Threads-1:0]                 restart_taken_o,
  output logic [Threads-1:0]                 lost_o,
  output logic [Threads-1:0]                 lost_port_o,
  output req_t [Threads-1:0]                 lost_req_o
);

  // Claims are the two picks and one restart per thread
  localparam int unsigned Claims = 2 + Threads;
  localparam int unsigned PickA = 0;
  localparam int unsigned PickB = 1;
  localparam int unsigned RestartBase = 2;

  logic [Claims-1:0] valid;
  logic [Claims-1:0] two;
  logic [Claims-1:0][CacheBanks-1:0] banks;
  logic [Claims-1:0][2:0] level;
  logic [Claims-1:0][TidW-1:0] thread;
  req_t [Claims-1:0] older;
  req_t [Claims-1:0] younger;
  logic [Claims-1:0][Claims-1:0] beats;
  logic [Claims-1:0][Claims-1:0] fits;
  logic [Claims-1:0] win_first;
  logic [Claims-1:0][Claims-1:0] cand_second_if;
  logic [Claims-1:0][Claims-1:0] win_second_if;
  logic [Claims-1:0] win_second;
  logic [Claims-1:0] granted;
  logic [CacheBanks-1:0] used_banks;

  // Claim ranks, highest first
  localparam logic [2:0] LevelLead = 3'd4;
  localparam logic [2:0] LevelBackend = 3'd3;
  localparam logic [2:0] LevelProtect = 3'd2;
  localparam logic [2:0] LevelPredecode = 3'd1;
  localparam logic [2:0] LevelOther = 3'd0;

  function automatic logic [CacheBanks-1:0] bank_bit(logic [VaW-1:5] window);
    return CacheBanks'(1) << window_bank(window);
  endfunction

  function automatic logic [2:0] pick_level(logic protect, logic lead);
    return lead ? LevelLead : protect ? LevelProtect : LevelOther;
  endfunction

  // Build the claims
  // A thread's younger picked window issues only behind its older one on port 0,
  // so the older window never loses its bank while the younger one issues.
  always_comb begin
    valid[PickA] = pick_i[0].valid && !drop_i[pick_i[0].thread] && !cancel_i[pick_i[0].thread];
    two[PickA] = 1'b0;
    banks[PickA] = bank_bit(pick_i[0].window);
    level[PickA] = pick_level(pick_protect_i[0], pick_lead_i[0]);
    thread[PickA] = pick_i[0].thread;
    older[PickA] = pick_i[0];
    younger[PickA] = pick_i[1];

    valid[PickB] = pick_i[1].valid && !drop_i[pick_i[1].thread] && !cancel_i[pick_i[1].thread];
    two[PickB] = 1'b0;
    banks[PickB] = bank_bit(pick_i[1].window);
    level[PickB] = pick_level(pick_protect_i[1], pick_lead_i[1]);
    thread[PickB] = pick_i[1].thread;
    older[PickB] = pick_i[1];
    younger[PickB] = '0;

    for (int t = 0; t < Threads; t++) begin
      banks[RestartBase+t] = bank_bit(restart_first_i[t].window)
          | (restart_pair_i[t] ? bank_bit(restart_second_i[t].window) : '0);
      valid[RestartBase+t] = restart_valid_i[t] && !cancel_i[t];
      two[RestartBase+t] = restart_pair_i[t];
      level[RestartBase+t] = restart_backend_i[t] ? LevelBackend : LevelPredecode;
      thread[RestartBase+t] = TidW'(t);
      older[RestartBase+t] = restart_first_i[t];
      younger[RestartBase+t] = restart_second_i[t];
    end
  end

  // Order the claims
  // Lead picks (restart picks and urgent picks of insistent threads) come first,
  // then the back-end restart on the bus, the other urgent picks, the predecode
  // restarts on the bus by thread, and the other picks. The levels come from flops,
  // and at most one bus restart is a back-end one.
  always_comb begin
    for (int k = 0; k < Claims; k++) begin
      for (int j = 0; j < Claims; j++) begin
        if (k == j) begin
          beats[k][j] = 1'b0;
        end else if (level[k] != level[j]) begin
          beats[k][j] = level[k] > level[j];
        end else begin
          beats[k][j] = k < j;
        end
        fits[k][j] = !(two[k] || two[j]) && (banks[k] & banks[j]) == '0;
      end
    end
  end

  // Grant the first claim
  always_comb begin
    for (int k = 0; k < Claims; k++) begin
      win_first[k] = valid[k] && !(k == PickB && pick_pair_i);
      for (int j = 0; j < Claims; j++) begin
        if (valid[j] && beats[j][k]) begin
          win_first[k] = 1'b0;
        end
      end
    end
  end

  // Grant the second claim for every possible first one
  always_comb begin
    for (int a = 0; a < Claims; a++) begin
      for (int k = 0; k < Claims; k++) begin
        cand_second_if[a][k] = valid[k] && k != a && fits[a][k]
            && !(k == PickB && pick_pair_i && a != PickA);
      end
    end
    for (int a = 0; a < Claims; a++) begin
      for (int k = 0; k < Claims; k++) begin
        win_second_if[a][k] = cand_second_if[a][k];
        for (int j = 0; j < Claims; j++) begin
          if (cand_second_if[a][j] && beats[j][k]) begin
            win_second_if[a][k] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    win_second = '0;
    for (int a = 0; a < Claims; a++) begin
      if (win_first[a]) begin
        win_second = win_second | win_second_if[a];
      end
    end
  end

  assign granted = win_first | win_second;

  // Drive the ports
  // The first claim takes port 0, and both ports when it holds two windows of a
  // restart on the bus.
  always_comb begin
    req_o = '0;
    for (int k = 0; k < Claims; k++) begin
      if (win_first[k]) begin
        req_o[0] = req_o[0] | older[k];
        req_o[1] = req_o[1] | (two[k] ? younger[k] : '0);
      end
      if (win_second[k]) begin
        req_o[1] = req_o[1] | older[k];
      end
    end
  end

  // Count each thread's issued windows
  // The counts of the claims are added in a tree, because a loop of adds becomes one chain behind
  // the late grants.
  localparam int unsigned SumLevels = $clog2(Claims);

  always_comb begin
    logic [SumLevels:0][(1<<SumLevels)-1:0][1:0] sum;
    for (int t = 0; t < Threads; t++) begin
      sum = '0;
      for (int k = 0; k < Claims; k++) begin
        if (granted[k] && thread[k] == TidW'(t)) begin
          sum[0][k] = two[k] ? 2'd2 : 2'd1;
        end
      end
      for (int step = 0; step < SumLevels; step++) begin
        for (int k = 0; k < (1 << (SumLevels - step - 1)); k++) begin
          sum[step+1][k] = sum[step][2*k] + sum[step][2*k+1];
        end
      end
      issue_o[t] = sum[SumLevels][0];
    end
  end

  // Report lost picks and taken restarts
  always_comb begin
    lost_o = '0;
    lost_req_o = '0;
    used_banks = '0;
    for (int k = 0; k < Claims; k++) begin
      if (granted[k]) begin
        used_banks = used_banks | banks[k];
      end
    end
    // Report the younger window first, so a lost older window of the same thread
    // overrides it and the thread rewinds to the oldest window not issued.
    if (valid[PickB] && !granted[PickB]) begin
      lost_o[thread[PickB]] = 1'b1;
      lost_req_o[thread[PickB]] = older[PickB];
    end
    if (valid[PickA] && !granted[PickA]) begin
      lost_o[thread[PickA]] = 1'b1;
      lost_req_o[thread[PickA]] = older[PickA];
    end
    for (int t = 0; t < Threads; t++) begin
      restart_taken_o[t] = granted[RestartBase+t];
    end
  end

  // Name the port of each thread's lost pick, the older one as above
  always_comb begin
    lost_port_o = '0;
    if (valid[PickB] && !granted[PickB]) begin
      lost_port_o[thread[PickB]] = 1'b1;
    end
    if (valid[PickA] && !granted[PickA]) begin
      lost_port_o[thread[PickA]] = 1'b0;
    end
  end

  // Give the fill write a bank that no port uses
  assign fill_grant_o = fill_req_i.valid && !used_banks[fill_req_i.bank];

`ifndef SYNTHESIS
  // Two claims at most, on disjoint banks
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      win_first
  ) && $countones(
      granted
  ) <= 2)
  else $error("more than two fetch claims granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_o[0].valid && req_o[1].valid
      |-> window_bank(
      req_o[0].window
  ) != window_bank(
      req_o[1].window
  ))
  else $error("both issued windows in bank %0d", window_bank(req_o[0].window));

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o[1].valid |-> req_o[0].valid)
  else $error("port 1 issued without port 0");

  // A lead pick is never overridden, and another protected pick only by the back-end restart
  logic backend_granted;

  always_comb begin
    backend_granted = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      backend_granted |= granted[RestartBase+t] && restart_backend_i[t];
    end
  end

  for (genvar p = 0; p < FetchPorts; p++) begin : g_assert_port
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid[p] && pick_lead_i[p] && !(p == PickB && pick_pair_i && !granted[PickA])
        |-> granted[p])
    else $error("lead pick on port %0d lost its slot", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid[p] && pick_protect_i[p] && !(p == PickB && pick_pair_i && !granted[PickA])
        && !granted[p] |-> backend_granted)
    else $error("protected pick on port %0d lost its slot to no back-end restart", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_lead_i[p] |-> pick_protect_i[p])
    else $error("lead pick on port %0d is not protected", p);
  end

  // A younger window issues only behind its older one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_pair_i && granted[PickB] |-> win_first[PickA])
  else $error("younger picked window issued without its older one");

  // The first valid restart in claim order is taken unless a protected pick holds its slot
  for (genvar t = 0; t < Threads; t++) begin : g_assert_restart
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid[RestartBase+t] && !granted[RestartBase+t]
        |-> (|(granted & ~(Claims'(1) << (RestartBase + t)))))
    else $error("restart of thread %0d lost with nothing issued", t);
  end
`endif

endmodule
