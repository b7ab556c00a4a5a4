// Path history and return stack unit test

module tb_path_ras;
  import mnu_pkg::*;
  import tb_util_pkg::*;
  import tb_path_ras_model_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int RandomCycles = 30000;
  localparam int ResetCycle = 13000;
  localparam int MaxReport = 30;
  localparam logic [VaW-1:0] CodeBase = 48'h0000_7000_0000;

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Stimulus and ports
  stim_t stim;
  observed_t observed;
  observed_t seen;
  logic [Threads-1:0][HistW-1:0] pred_history_o;
  ras_ptr_t [Threads-1:0] live_top_o;
  logic [Threads-1:0] ras_top_valid_o;
  logic [Threads-1:0][VaW-1:0] ras_top_addr_o;
  ras_rewrite_t rewrite_o;
  ckpt_t [Threads-1:0] obs_restore_o;

  mnu_path_ras u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .squash_i       (stim.squash),
    .squash_ckpt_i  (stim.squash_ckpt),
    .result_i       (stim.result),
    .retire_i       (stim.retire),
    .pred_history_o (pred_history_o),
    .live_top_o     (live_top_o),
    .ras_top_valid_o(ras_top_valid_o),
    .ras_top_addr_o (ras_top_addr_o),
    .rewrite_o      (rewrite_o),
    .obs_restore_o  (obs_restore_o)
  );

  ras_bench bench;
  int cycle_count;

  // Collect the outputs for the scoreboard
  always_comb begin
    observed.pred_history = pred_history_o;
    observed.live_top = live_top_o;
    observed.ras_top_valid = ras_top_valid_o;
    observed.ras_top_addr = ras_top_addr_o;
    observed.rewrite = rewrite_o;
    observed.obs_restore = obs_restore_o;
  end

  // Compare, clock the design, move the model
  task automatic cycle();
    #1;
    bench.compare(stim, observed);
    seen = observed;
    @(posedge clk_i);
    bench.clock(stim, seen);
    cycle_count++;
    #1;
  endtask

  // Stimulus helpers
  function automatic void clear_stim();
    stim.squash = '0;
    stim.squash_ckpt = '0;
    stim.result = '0;
    stim.retire = '0;
    stim.moved = '{default: 0};
  endfunction

  function automatic logic [VaW-1:0] random_target();
    logic [VaW-1:0] va;
    va = CodeBase + VaW'($urandom_range(0, 20'hfffff));
    va[0] = 1'b0;
    return va;
  endfunction

  function automatic end_type_e random_end();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) return END_CALL;
    if (pick < 38) return END_ICALL;
    if (pick < 68) return END_RET;
    return end_type_e'($urandom_range(0, 7));
  endfunction

  // Fill the checkpoint read as the FTQ does
  function automatic void drive_ckpt(int t);
    int k;
    entry e;
    logic [VaW-1:0] orig;
    if (!stim.squash[t].valid || stim.squash[t].flush) return;
    k = bench.th[t].pos_of(int'(stim.squash[t].index));
    e = bench.th[t].q[k];
    orig = orig_start(e);
    stim.squash_ckpt[t].start = {orig[VaW-1:1], e.moved};
    stim.squash_ckpt[t].ckpt.history = e.hist;
    stim.squash_ckpt[t].ckpt.top = e.ptr;
  endfunction

  function automatic void set_predict(int t, int length, end_type_e end_type,
                                      logic [VaW-1:0] target, bit moved = 0);
    stim.result = '0;
    stim.result.valid = 1'b1;
    stim.result.restart = bench.th[t].open_r;
    stim.result.thread = TidW'(t);
    stim.result.index = FtqIdxW'(bench.th[t].pred_idx());
    stim.result.start = bench.th[t].next_start;
    stim.result.history = bench.th[t].hist;
    stim.result.length = LenW'(length);
    stim.result.target = target;
    stim.result.end_type = end_type;
    stim.moved[t] = moved;
  endfunction

  function automatic void set_retire(int t);
    entry e;
    e = bench.th[t].q[0];
    stim.retire = '0;
    stim.retire.valid = 1'b1;
    stim.retire.thread = TidW'(t);
    stim.retire.index = FtqIdxW'(e.idx);
    stim.retire.start = e.start;
    stim.retire.history = e.hist;
    stim.retire.pred_length = LenW'($urandom());
    stim.retire.pred_end_type = end_type_e'($urandom_range(0, 7));
    stim.retire.length = LenW'(e.length);
    stim.retire.target = random_target();
    stim.retire.end_type = e.end_type;
  endfunction

  function automatic void set_squash(int t, int index, end_type_e end_type, int length,
                                     logic [VaW-1:0] target);
    stim.squash[t] = '0;
    stim.squash[t].valid = 1'b1;
    stim.squash[t].backend = 1'b1;
    stim.squash[t].index = FtqIdxW'(index);
    stim.squash[t].end_type = end_type;
    stim.squash[t].length = LenW'(length);
    stim.squash[t].target = target;
    drive_ckpt(t);
  endfunction

  function automatic void set_flush(int t, logic [VaW-1:0] target, bit stop);
    stim.squash[t] = '0;
    stim.squash[t].valid = 1'b1;
    stim.squash[t].flush = 1'b1;
    stim.squash[t].stop = stop;
    stim.squash[t].target = target;
  endfunction

  task automatic start_thread(int t, logic [VaW-1:0] target);
    clear_stim();
    set_flush(t, target, 0);
    cycle();
    clear_stim();
    cycle();
  endtask

  task automatic predict(int t, int length, end_type_e end_type, logic [VaW-1:0] target,
                         bit moved = 0);
    clear_stim();
    set_predict(t, length, end_type, target, moved);
    cycle();
  endtask

  task automatic retire_oldest(int t);
    clear_stim();
    set_retire(t);
    cycle();
  endtask

  task automatic squash_at(int t, int index, end_type_e end_type, int length,
                           logic [VaW-1:0] target);
    clear_stim();
    set_squash(t, index, end_type, length, target);
    cycle();
    clear_stim();
    cycle();
  endtask

  task automatic peek();
    clear_stim();
    #1;
  endtask

  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    clear_stim();
    bench.reset();
    repeat (cycles) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    #1;
  endtask

  // Directed cases
  task automatic test_calls();
    logic [VaW-1:0] a_ret;
    logic [VaW-1:0] b_ret;
    $display("[%0t] case: predicted calls and returns", $time);
    start_thread(0, CodeBase + 48'h100);
    a_ret = CodeBase + 48'h100 + 2 * 10;
    predict(0, 10, END_CALL, CodeBase + 48'h4000);
    b_ret = CodeBase + 48'h4000 + 2 * 6;
    predict(0, 6, END_CALL, CodeBase + 48'h5000);
    peek();
    check(ras_top_valid_o[0] && ras_top_addr_o[0] == b_ret && live_top_o[0] == {1'b1, 5'd1},
          "second call is the top");
    predict(0, 4, END_RET, b_ret);
    peek();
    check(ras_top_valid_o[0] && ras_top_addr_o[0] == a_ret && live_top_o[0] == {1'b1, 5'd0},
          "return pops to the first call");
    predict(0, 4, END_RET, a_ret);
    peek();
    check(!ras_top_valid_o[0] && !live_top_o[0].node, "empty stack after two returns");
    // Retire the calls: the committed stack takes their addresses
    for (int i = 0; i < 4; i++) retire_oldest(0);
    peek();
    check(!ras_top_valid_o[0] && bench.th[0].stack_top == 0, "committed stack back to empty");
  endtask

  task automatic test_rewrite_race();
    int t;
    logic [VaW-1:0] call_ret;
    t = 1;
    $display("[%0t] case: R2 call retiring while P3 checkpoints its node", $time);
    start_thread(t, CodeBase + 48'h1000);
    for (int i = 0; i < 3; i++) predict(t, 8, END_JUMP, CodeBase + 48'h1100 + 48'h100 * i);
    call_ret = bench.th[t].next_start + 2 * 5;
    predict(t, 5, END_CALL, CodeBase + 48'h9000);
    for (int i = 0; i < 5; i++) predict(t, 7, END_COND, CodeBase + 48'h9100 + 48'h100 * i);
    for (int i = 0; i < 3; i++) retire_oldest(t);
    // Entry 3 (the call) retires while P3 writes entry 9, whose checkpoint names node 3
    clear_stim();
    set_retire(t);
    set_predict(t, 9, END_JUMP, CodeBase + 48'ha000);
    #1;
    check(rewrite_o.valid && rewrite_o.node == 3 && rewrite_o.slot == 1 && live_top_o[t] == 6'h01,
          "P3 checkpoint of the retiring node is the new slot");
    cycle();
    peek();
    check(!live_top_o[t].node && ras_top_valid_o[t] && ras_top_addr_o[t] == call_ret,
          "live top rewritten to the committed slot");
    // Restore the checkpoint written in that cycle
    clear_stim();
    set_squash(t, 9, END_RET, 2, call_ret);
    #1;
    check(stim.squash_ckpt[t].ckpt.top == 6'h01, "stored checkpoint holds the slot");
    check(obs_restore_o[t].top == 6'h00, "restore pops through the committed slot");
    cycle();
    clear_stim();
    set_squash(t, 9, END_JUMP, 9, CodeBase + 48'ha000);
    #1;
    check(obs_restore_o[t].top == 6'h01, "restore of the race checkpoint names the slot");
    cycle();
    peek();
    check(ras_top_valid_o[t] && ras_top_addr_o[t] == call_ret,
          "restored top reads the call address");
  endtask

  task automatic test_deep_recursion();
    int t;
    int calls;
    logic [VaW-1:0] addrs[$];
    t = 2;
    calls = RasDepth + 8;
    $display("[%0t] case: recursion %0d calls deep", $time, calls);
    start_thread(t, CodeBase + 48'h20000);
    for (int i = 0; i < calls; i++) begin
      addrs.push_back(bench.th[t].next_start + 2 * 4);
      predict(t, 4, END_CALL, bench.th[t].next_start);
      retire_oldest(t);
    end
    for (int i = 0; i < calls; i++) begin
      logic [VaW-1:0] want;
      want = addrs[calls - 1 - i];
      peek();
      if (i < RasDepth) begin
        check(ras_top_valid_o[t] && ras_top_addr_o[t] == want,
              $sformatf("return %0d of the recursion predicts %h, got %h", i, want,
                        ras_top_addr_o[t]));
      end
      predict(t, 2, END_RET, want);
      retire_oldest(t);
    end
    peek();
    check(bench.th[t].stack_top == 0, "recursion unwound");
  endtask

  task automatic test_restores();
    int t;
    logic [VaW-1:0] ret_addr;
    t = 3;
    $display("[%0t] case: restores of calls, returns, moved entries and flushes", $time);
    start_thread(t, CodeBase + 48'h30000);
    predict(t, 6, END_CALL, CodeBase + 48'h31000);
    predict(t, 6, END_CALL, CodeBase + 48'h32000);
    predict(t, 10, END_FALL, CodeBase + 48'h32014, 1);
    // A moved entry closed as a call returns past its real start
    ret_addr = CodeBase + 48'h32002 + 2 * 4;
    squash_at(t, 2, END_CALL, 4, CodeBase + 48'h33000);
    peek();
    check(ras_top_valid_o[t] && ras_top_addr_o[t] == ret_addr && live_top_o[t] == {1'b1, 5'd2},
          "moved call node holds the address after its real end");
    // A return resolved at entry 1 pops node 0's link
    squash_at(t, 1, END_RET, 3, CodeBase + 48'h30006 + 12);
    peek();
    check(!ras_top_valid_o[t] && !live_top_o[t].node,
          "restore of a return pops the checkpointed node");
    // A trap on the unpredicted restart restores the same state
    squash_at(t, 2, END_TRAP, 0, CodeBase + 48'h38000);
    peek();
    check(!live_top_o[t].node && pred_history_o[t] == bench.th[t].hist,
          "trap on the restart keeps its state");
    predict(t, 5, END_CALL, CodeBase + 48'h39000);
    clear_stim();
    set_flush(t, CodeBase + 48'h40000, 0);
    cycle();
    peek();
    check(pred_history_o[t] == '0 && live_top_o[t] == '0 && !ras_top_valid_o[t],
          "thread start clears history and stacks");
  endtask

  // Random traffic
  task automatic random_stim();
    bit busy[Threads];
    int rt;
    clear_stim();
    busy = '{default: 0};

    // Redirects, thread start and stop
    for (int t = 0; t < Threads; t++) begin
      int pick;
      pick = $urandom_range(0, 999);
      if (!bench.th[t].running) begin
        if (pick < 40) set_flush(t, random_target(), 0);
      end else if (pick < 3) begin
        set_flush(t, random_target(), pick < 1);
      end else if (pick < 45 && bench.th[t].q.size() > 0) begin
        int k;
        k = $urandom_range(0, bench.th[t].q.size() - 1);
        if (k == FtqDepth - 1) k--;
        if (k >= 0 && (bench.th[t].q[k].known || bench.th[t].q[k].ptr_set)) begin
          int length;
          end_type_e end_type;
          end_type = random_end();
          length = end_type == END_TRAP && $urandom_range(0, 1) == 1 ? 0 : $urandom_range(1, 60);
          set_squash(t, bench.th[t].q[k].idx, end_type, length, random_target());
        end
      end
      busy[t] = stim.squash[t].valid;
    end

    // Retire the oldest entry of one thread
    rt = $urandom_range(0, Threads - 1);
    if ($urandom_range(0, 99) < 30 && bench.th[rt].q.size() > 0 && bench.th[rt].q[0].known
        && !(busy[rt] && stim.squash[rt].flush)
        && !(busy[rt] && int'(stim.squash[rt].index) == bench.th[rt].q[0].idx)) begin
      set_retire(rt);
    end

    // P3 of one thread
    for (int i = 0; i < Threads; i++) begin
      int t;
      t = (i + cycle_count) % Threads;
      if (!bench.th[t].running || (busy[t] && $urandom_range(0, 9) != 0)) continue;
      if (!bench.th[t].open_r && bench.th[t].q.size() >= FtqDepth) continue;
      // The FTQ never reuses an entry in the cycle its retirement is reported
      if (stim.retire.valid && int'(stim.retire.thread) == t
          && int'(stim.retire.index) == bench.th[t].pred_idx()) continue;
      if ($urandom_range(0, 99) < 60) begin
        int length;
        length = $urandom_range(1, 40);
        set_predict(t, length, random_end(), random_target(),
                    length > 1 && $urandom_range(0, 9) == 0);
        break;
      end
    end
  endtask

  task automatic test_random(int cycles, int reset_at);
    string names[$];
    $display("[%0t] case: random traffic with squashes, %0d cycles", $time, cycles);
    names = '{"call retirement", "squash of an unpredicted restart", "restore of a call",
              "restore of a return", "restore of a moved call",
              "return through the committed stack",
              "retirement with a restore", "retirement with a checkpoint of its node"};
    bench.hits.delete();
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("[%0t] reset in mid-traffic", $time);
        apply_reset(3);
        // Access in the first cycle after reset
        clear_stim();
        set_flush(2, random_target(), 0);
        cycle();
        continue;
      end
      random_stim();
      if (stim.retire.valid && stim.squash[stim.retire.thread].valid) begin
        bench.hits["retirement with a restore"]++;
      end
      if (stim.retire.valid && is_call(stim.retire.end_type) && stim.result.valid
          && stim.result.thread == stim.retire.thread && bench.th[stim.retire.thread].pointer(
              bench.th[stim.retire.thread].live) == {1'b1, RasIdxW'(stim.retire.index)}) begin
        bench.hits["retirement with a checkpoint of its node"]++;
      end
      cycle();
      if (c % 5000 == 4999) $display("[%0t] %0d cycles, %0d passed, %0d failed", $time, c + 1,
                                     passed, failed);
    end
    foreach (names[i]) begin
      int count;
      count = bench.hits.exists(names[i]) ? bench.hits[names[i]] : 0;
      $display("  covered %6d  %s", count, names[i]);
      check(count > 0, {"random traffic never reached: ", names[i]});
    end
  endtask

  initial begin
    report_limit = MaxReport;
    cycle_count = 0;
    bench = new();
    clear_stim();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    #1;

    // Access in the first cycle after reset
    $display("[%0t] case: first cycle after reset", $time);
    clear_stim();
    set_flush(0, CodeBase, 0);
    #1;
    check(pred_history_o[0] == '0 && !ras_top_valid_o[0] && live_top_o[0] == '0,
          "idle after reset");
    cycle();
    test_calls();
    test_rewrite_race();
    test_deep_recursion();
    test_restores();
    apply_reset(2);
    test_random(RandomCycles, ResetCycle);

    finish_test("path_ras unit test");
  end

endmodule
