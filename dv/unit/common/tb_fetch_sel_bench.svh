// Fetch selection bench for directed cases

localparam int unsigned HalfPeriod = 5;

// Clock and reset
logic clk_i;
logic rst_ni;

initial clk_i = 1'b0;
always #(HalfPeriod) clk_i = ~clk_i;

// Inputs
fetch_policy_e policy_i;
logic [Threads-1:0] running_i;
logic [Threads-1:0] enabled_i;
logic [Threads-1:0] enabled_next_i;
logic [Threads-1:0] squash_next_i;
logic [Threads-1:0] restart_open_i;
logic [Threads-1:0] be_ready_i;
logic [Threads-1:0][IcountSumW-1:0] icount_i;
logic [Threads-1:0][WaitW-1:0] wait_count_i;
logic [Threads-1:0][Threads-1:0] fetch_above_i;
logic [Threads-1:0][Threads-1:0] fetch_plain_above_i;
logic [Threads-1:0] wait_aged_i;
logic [Threads-1:0] wait_urgent_i;
logic [Threads-1:0] restart_fetch_i;
logic [Threads-1:0][Threads-1:0] restart_older_i;
fetch_offer_t [Threads-1:0] offer_i;
squash_t [Threads-1:0] squash_i;
fetch_stall_t [FetchPorts-1:0] stall_i;
logic [Threads-1:0] fill_wait_i;
logic [Threads-1:0] walk_wait_i;
logic [Threads-1:0][AlignFreeW-1:0] align_free_i;
logic [Threads-1:0][AlignFreeHotW-1:0] align_free_hot_i;
fill_slot_t fill_req_i;

// Outputs
logic [Threads-1:0] restart_fetch_grant_o;
logic [Threads-1:0][1:0] issue_o;
logic [Threads-1:0][1:0] advance_o;
fetch_stall_t [Threads-1:0] lost_o;
logic fill_grant_o;
fetch_req_t [FetchPorts-1:0] req_o;
logic [Threads-1:0][EpochW-1:0] epoch_o;
logic [Threads-1:0] fetch_waiting_o;
logic [Threads-1:0] fault_stop_o;
logic [Threads-1:0] obs_fetchable_o;

mnu_fetch_sel u_dut (
  .clk_i                (clk_i),
  .rst_ni               (rst_ni),
  .policy_i             (policy_i),
  .running_i            (running_i),
  .enabled_i            (enabled_i),
  .enabled_next_i       (enabled_next_i),
  .be_ready_i           (be_ready_i),
  .icount_i             (icount_i),
  .wait_count_i         (wait_count_i),
  .fetch_above_i        (fetch_above_i),
  .fetch_plain_above_i  (fetch_plain_above_i),
  .wait_aged_i          (wait_aged_i),
  .wait_urgent_i        (wait_urgent_i),
  .restart_fetch_i      (restart_fetch_i),
  .restart_older_i      (restart_older_i),
  .restart_fetch_grant_o(restart_fetch_grant_o),
  .offer_i              (offer_i),
  .restart_open_i       (restart_open_i),
  .advance_o            (advance_o),
  .lost_o               (lost_o),
  .issue_o              (issue_o),
  .squash_i             (squash_i),
  .squash_next_i        (squash_next_i),
  .stall_i              (stall_i),
  .fill_wait_i          (fill_wait_i),
  .walk_wait_i          (walk_wait_i),
  .align_free_i         (align_free_i),
  .align_free_hot_i     (align_free_hot_i),
  .fill_req_i           (fill_req_i),
  .fill_grant_o         (fill_grant_o),
  .req_o                (req_o),
  .epoch_o              (epoch_o),
  .fetch_waiting_o      (fetch_waiting_o),
  .fault_stop_o         (fault_stop_o),
  .obs_fetchable_o      (obs_fetchable_o)
);

// Classify waits as thread control does at the reset limit
always_comb begin
  for (int t = 0; t < Threads; t++) begin
    wait_aged_i[t] = wait_count_i[t] >= WaitW'(AgingLimitReset);
    wait_urgent_i[t] = wait_count_i[t] >= WaitW'(UrgentWait);
  end
end

// Open every restart entry that the squash offers
always_comb begin
  for (int t = 0; t < Threads; t++) begin
    restart_open_i[t] = squash_i[t].valid && !squash_i[t].stop && offer_i[t].first.valid;
  end
end

always_comb begin
  for (int t = 0; t < Threads; t++) begin
    align_free_hot_i[t] = AlignFreeHotW'(1) << align_free_i[t];
  end
end

// Order threads by class, restart age and wait as thread control registers it
function automatic int fetch_class(int t, bit urgency = 1'b1);
  if (urgency && wait_urgent_i[t]) return 3;
  if (restart_fetch_i[t]) return 2;
  if (wait_aged_i[t]) return 1;
  return 0;
endfunction

always_comb begin
  for (int t = 0; t < Threads; t++) begin
    for (int u = 0; u < Threads; u++) begin
      if (t == u) begin
        fetch_above_i[t][u] = 1'b0;
      end else if (fetch_class(t) != fetch_class(u)) begin
        fetch_above_i[t][u] = fetch_class(t) > fetch_class(u);
      end else if (fetch_class(t) == 2) begin
        fetch_above_i[t][u] = restart_older_i[t][u];
      end else if (fetch_class(t) != 0) begin
        fetch_above_i[t][u] = wait_count_i[t] > wait_count_i[u];
      end else begin
        fetch_above_i[t][u] = policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];
      end
    end
  end
end

always_comb begin
  for (int t = 0; t < Threads; t++) begin
    for (int u = 0; u < Threads; u++) begin
      if (t == u) begin
        fetch_plain_above_i[t][u] = 1'b0;
      end else if (fetch_class(t, 1'b0) != fetch_class(u, 1'b0)) begin
        fetch_plain_above_i[t][u] = fetch_class(t, 1'b0) > fetch_class(u, 1'b0);
      end else if (fetch_class(t, 1'b0) == 2) begin
        fetch_plain_above_i[t][u] = restart_older_i[t][u];
      end else if (fetch_class(t, 1'b0) != 0) begin
        fetch_plain_above_i[t][u] = wait_count_i[t] > wait_count_i[u];
      end else begin
        fetch_plain_above_i[t][u] = policy_i == FETCH_POLICY_ICOUNT && icount_i[t] < icount_i[u];
      end
    end
  end
end

// End one cycle
task automatic step();
  @(posedge clk_i);
  #1;
endtask

function automatic logic [VaW-1:5] window_in(int bank, int tag);
  logic [VaW-1:5] window;
  window = '0;
  window[6:5] = 2'(bank);
  window[20:7] = 14'(tag);
  return window;
endfunction

task automatic idle_inputs();
  policy_i = FETCH_POLICY_ICOUNT;
  running_i = '1;
  enabled_i = '1;
  enabled_next_i = '1;
  squash_next_i = '0;
  be_ready_i = '1;
  icount_i = '0;
  wait_count_i = '0;
  restart_fetch_i = '0;
  for (int t = 0; t < Threads; t++) begin
    for (int u = 0; u < Threads; u++) restart_older_i[t][u] = t < u;
  end
  offer_i = '0;
  squash_i = '0;
  stall_i = '0;
  fill_wait_i = '0;
  walk_wait_i = '0;
  for (int t = 0; t < Threads; t++) align_free_i[t] = AlignFreeW'(MnuDefaultCfg.align_windows);
  fill_req_i = '0;
endtask

// Idle until no window is in flight
task automatic quiet();
  idle_inputs();
  repeat (3) step();
endtask

task automatic offer(int t, int bank, int tag, int second_bank = -1);
  offer_i[t] = '0;
  offer_i[t].first.valid = 1'b1;
  offer_i[t].first.thread = TidW'(t);
  offer_i[t].first.window = window_in(bank, tag);
  offer_i[t].second.thread = TidW'(t);
  if (second_bank >= 0) begin
    offer_i[t].second.valid = 1'b1;
    offer_i[t].second.window = window_in(second_bank, tag + 1);
  end
endtask

// Offer a restart entry's first two windows, as the FTQ does before the length
task automatic offer_restart(int t, logic [VaW-1:5] window);
  offer_i[t] = '0;
  offer_i[t].first.valid = 1'b1;
  offer_i[t].first.thread = TidW'(t);
  offer_i[t].first.index = FtqIdxW'(4);
  offer_i[t].first.window = window;
  offer_i[t].first.restart = 1'b1;
  offer_i[t].second = offer_i[t].first;
  offer_i[t].second.window = window + 1'b1;
  offer_i[t].second.speculative = 1'b1;
endtask

// Put a squash of thread t on the bus
task automatic squash(int t, logic [VaW-1:5] window, int parcel, bit backend);
  squash_i[t] = '0;
  squash_i[t].valid = 1'b1;
  squash_i[t].backend = backend;
  squash_i[t].index = FtqIdxW'(3);
  squash_i[t].target = {window, 4'(parcel), 1'b0};
  offer_restart(t, window);
  restart_fetch_i[t] = 1'b1;
endtask

function automatic int picked(int t);
  return int'(u_dut.count[t]);
endfunction

function automatic int pick_port(int t);
  for (int p = 0; p < FetchPorts; p++) begin
    if (u_dut.pick_d[p].valid && int'(u_dut.pick_d[p].thread) == t) return p;
  end
  return -1;
endfunction

function automatic bit issued_window(int t, logic [VaW-1:5] window);
  for (int p = 0; p < FetchPorts; p++) begin
    if (req_o[p].valid && int'(req_o[p].thread) == t && req_o[p].window == window) return 1'b1;
  end
  return 1'b0;
endfunction
