// Thread control unit test

module tb_thread_ctl;
  import mnu_pkg::*;
  import tb_util_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned RandomCycles = 12000;
  localparam int unsigned MaxReport = 20;
  localparam int unsigned ReadyWait = 4;
  localparam int unsigned WaitLimit = 31;
  localparam int unsigned IcountLimit = 1023;
  localparam longint unsigned Seeds[3] = '{64'h1, 64'h5eed_0002, 64'hdead_beef_0003};

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // Inputs
  redirect_t redirect_i;
  pd_redirect_t [Threads-1:0] pd_redirect_i;
  // Raises that the aligner registers, shown on pd_redirect_i from the next cycle
  pd_redirect_t [Threads-1:0] pd_raised;
  logic reg_valid_i;
  logic reg_write_i;
  logic [RegAddrW-1:0] reg_addr_i;
  logic [RegDataW-1:0] reg_wdata_i;
  logic [Threads-1:0][IcountW-1:0] be_icount_i;
  logic [Threads-1:0][HeldW-1:0] align_held_i;
  logic [Threads-1:0][HeldW-1:0] deliver_held_i;
  logic [Threads-1:0] fetch_waiting_i;
  logic [Threads-1:0][1:0] fetch_issue_i;
  logic [Threads-1:0] fault_stop_i;
  logic [Threads-1:0] fill_wait_i;
  logic [Threads-1:0] walk_wait_i;
  logic [15:0] train_drops_i;
  logic [Threads-1:0] restart_pred_grant_i;
  logic [Threads-1:0] restart_fetch_grant_i;

  // Outputs
  logic reg_ready_o;
  logic reg_rvalid_o;
  logic [RegDataW-1:0] reg_rdata_o;
  squash_t [Threads-1:0] squash_o;
  logic fence_i_o;
  sfence_t sfence_o;
  logic [Threads-1:0] running_o;
  logic [Threads-1:0] enabled_o;
  logic [Threads-1:0] restart_pred_o;
  logic [Threads-1:0] restart_fetch_o;
  logic [Threads-1:0][Threads-1:0] restart_older_o;
  logic [Threads-1:0][IcountSumW-1:0] icount_o;
  logic [Threads-1:0][WaitW-1:0] wait_count_o;
  logic [Threads-1:0] wait_aged_o;
  logic [Threads-1:0] wait_urgent_o;
  logic [Threads-1:0][Threads-1:0] fetch_above_o;
  logic [Threads-1:0][Threads-1:0] fetch_plain_above_o;
  pred_policy_e pred_policy_o;
  fetch_policy_e fetch_policy_o;

  mnu_thread_ctl u_dut (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .redirect_i           (redirect_i),
    .pd_redirect_i        (pd_redirect_i),
    .reg_valid_i          (reg_valid_i),
    .reg_write_i          (reg_write_i),
    .reg_addr_i           (reg_addr_i),
    .reg_wdata_i          (reg_wdata_i),
    .reg_ready_o          (reg_ready_o),
    .reg_rvalid_o         (reg_rvalid_o),
    .reg_rdata_o          (reg_rdata_o),
    .be_icount_i          (be_icount_i),
    .align_held_i         (align_held_i),
    .deliver_held_i       (deliver_held_i),
    .fetch_waiting_i      (fetch_waiting_i),
    .fetch_issue_i        (fetch_issue_i),
    .fault_stop_i         (fault_stop_i),
    .fill_wait_i          (fill_wait_i),
    .walk_wait_i          (walk_wait_i),
    .train_drops_i        (train_drops_i),
    .restart_pred_grant_i (restart_pred_grant_i),
    .restart_fetch_grant_i(restart_fetch_grant_i),
    .squash_o             (squash_o),
    .fence_i_o            (fence_i_o),
    .sfence_o             (sfence_o),
    .running_o            (running_o),
    .enabled_o            (enabled_o),
    .restart_pred_o       (restart_pred_o),
    .restart_fetch_o      (restart_fetch_o),
    .restart_older_o      (restart_older_o),
    .icount_o             (icount_o),
    .wait_count_o         (wait_count_o),
    .wait_aged_o          (wait_aged_o),
    .wait_urgent_o        (wait_urgent_o),
    .fetch_above_o        (fetch_above_o),
    .fetch_plain_above_o  (fetch_plain_above_o),
    .pred_policy_o        (pred_policy_o),
    .fetch_policy_o       (fetch_policy_o)
  );

  // Random numbers, the same sequence in every simulator
  longint unsigned rng;

  function automatic int unsigned below(int unsigned n);
    return int'(xorshift64(rng) % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  bit m_running[Threads];
  bit [Threads-1:0] m_enable;
  int unsigned m_pred_policy;
  int unsigned m_fetch_policy;
  int unsigned m_aging;
  squash_t m_squash[Threads];
  bit m_fence;
  sfence_t m_sfence;
  bit m_pend_pred[Threads];
  bit m_pend_fetch[Threads];
  longint m_stamp[Threads];
  int m_rank[Threads];
  int unsigned m_wait[Threads];
  bit m_ready;
  bit m_rvalid;
  logic [31:0] m_rdata;
  longint m_cycle;

  // Cover counts of the random traffic
  int cov_same_thread;
  int cov_pd_in_squash;
  int cov_three_threads;
  int cov_stop_pending;
  int cov_grant_meets_redirect;
  int cov_pd_before_be;
  int cov_wait_saturated;
  int cov_clamped;

  // Counts the unit registers at the coming edge
  int unsigned m_icount[Threads];

  function automatic void model_reset();
    for (int t = 0; t < Threads; t++) begin
      m_running[t] = 0;
      m_squash[t] = '0;
      m_pend_pred[t] = 0;
      m_pend_fetch[t] = 0;
      m_stamp[t] = -1;
      m_rank[t] = t;
      m_wait[t] = 0;
      m_icount[t] = 0;
    end
    m_enable = '1;
    m_pred_policy = 0;
    m_fetch_policy = 0;
    m_aging = 8;
    m_fence = 0;
    m_sfence = '0;
    m_ready = 0;
    m_rvalid = 0;
    m_rdata = '0;
  endfunction

  // Deadline order: a back-end restart is due in its squash cycle, a predecode one a cycle later
  function automatic bit model_older(int t, int u);
    longint due_t;
    longint due_u;
    due_t = m_stamp[t] + longint'(m_rank[t] >= Threads);
    due_u = m_stamp[u] + longint'(m_rank[u] >= Threads);
    if (due_t != due_u) begin
      return due_t < due_u;
    end
    return m_rank[t] < m_rank[u];
  endfunction

  // Put this cycle's predecode redirects on the bus
  // Each arrives registered in its squash cycle and goes on the bus unless a back-end squash of
  // its thread is there.
  function automatic void model_take_predecode();
    for (int t = 0; t < Threads; t++) begin
      if (!pd_redirect_i[t].valid) continue;
      if (m_running[t] && m_squash[t].valid) cov_pd_in_squash++;
      if (redirect_i.valid && int'(redirect_i.thread) == t) cov_same_thread++;
      if (m_running[t] && !m_squash[t].valid) begin
        m_squash[t] = '0;
        m_squash[t].valid = 1;
        m_squash[t].index = pd_redirect_i[t].index;
        m_squash[t].length = pd_redirect_i[t].length;
        m_squash[t].end_type = pd_redirect_i[t].end_type;
        m_squash[t].target = pd_redirect_i[t].target;
        m_pend_pred[t] = 1;
        m_pend_fetch[t] = 1;
        m_stamp[t] = m_cycle - 1;
        m_rank[t] = Threads + t;
      end
    end
    begin
      int count;
      count = 0;
      for (int k = 0; k < Threads; k++) count += int'(m_squash[k].valid);
      if (count >= 3) cov_three_threads++;
    end
  endfunction

  // Rank two threads for fetch: class first, then wait, age or icount
  function automatic int model_fetch_class(int t, bit urgency = 1'b1);
    if (urgency && m_wait[t] >= UrgentWait) return 3;
    if (m_pend_fetch[t]) return 2;
    if (m_wait[t] >= m_aging) return 1;
    return 0;
  endfunction

  function automatic bit model_above(int t, int u, bit urgency = 1'b1);
    int class_t;
    int class_u;
    class_t = model_fetch_class(t, urgency);
    class_u = model_fetch_class(u, urgency);
    if (t == u) return 1'b0;
    if (class_t != class_u) return class_t > class_u;
    if (class_t == 2) return model_older(t, u);
    if (class_t != 0) return m_wait[t] > m_wait[u];
    return m_fetch_policy == 0 && IcountSumW'(m_icount[t]) < IcountSumW'(m_icount[u]);
  endfunction

  function automatic logic [31:0] model_read(logic [7:0] addr);
    logic [31:0] value;
    value = '0;
    if (addr == 8'h00) begin
      value = m_pred_policy | (m_fetch_policy << 2);
    end else if (addr == 8'h04) begin
      value = 32'(m_enable);
    end else if (addr == 8'h08) begin
      value = m_aging;
    end else if (addr == 8'h0C) begin
      for (int t = 0; t < Threads; t++) begin
        value[4*t] = m_running[t];
        value[4*t+1] = fault_stop_i[t];
        value[4*t+2] = fill_wait_i[t];
        value[4*t+3] = walk_wait_i[t];
      end
    end else if (addr == 8'h10) begin
      value = 32'(train_drops_i);
    end
    return value;
  endfunction

  function automatic int unsigned clamp_aging(logic [31:0] value);
    if (value < 1) return 1;
    if (value > 11) return 11;
    return int'(value);
  endfunction

  // Advance the model by one clock edge with the inputs now applied
  function automatic void model_step();
    squash_t next_squash[Threads];
    bit next_fence;
    sfence_t next_sfence;
    bit backend_named[Threads];
    int t;

    next_fence = 0;
    next_sfence = '0;
    for (int k = 0; k < Threads; k++) begin
      next_squash[k] = '0;
      backend_named[k] = 0;
    end

    // Back-end redirect
    if (redirect_i.valid) begin
      bit lifecycle;
      t = int'(redirect_i.thread);
      backend_named[t] = 1;
      lifecycle = redirect_i.cause == CAUSE_THREAD_START || redirect_i.cause == CAUSE_THREAD_STOP;
      if (m_running[t] || lifecycle) begin
        next_squash[t].valid = 1;
        next_squash[t].backend = 1;
        next_squash[t].target = redirect_i.target;
        if (lifecycle) begin
          next_squash[t].flush = 1;
          next_squash[t].stop = redirect_i.cause == CAUSE_THREAD_STOP;
          next_squash[t].index = 0;
          next_squash[t].length = 0;
          next_squash[t].end_type = END_FALL;
        end else begin
          next_squash[t].index = redirect_i.ftq_index;
          next_squash[t].length = redirect_i.length;
          if (redirect_i.cause == CAUSE_MISPREDICT) begin
            next_squash[t].end_type = redirect_i.end_type;
          end else if (redirect_i.cause == CAUSE_TRAP || redirect_i.cause == CAUSE_TRAP_RETURN) begin
            next_squash[t].end_type = END_TRAP;
          end else begin
            next_squash[t].end_type = END_FALL;
          end
        end
        next_fence = redirect_i.cause == CAUSE_FENCE_I;
        if (redirect_i.cause == CAUSE_SFENCE_VMA) begin
          next_sfence.valid = 1;
          next_sfence.thread = redirect_i.thread;
          next_sfence.addr_valid = redirect_i.sfence_addr_valid;
          next_sfence.addr = redirect_i.sfence_addr;
          next_sfence.asid_valid = redirect_i.sfence_asid_valid;
          next_sfence.asid = redirect_i.sfence_asid;
        end
      end
    end

    // Register read
    m_rvalid = m_ready && reg_valid_i && !reg_write_i;
    if (m_rvalid) begin
      m_rdata = model_read(reg_addr_i);
    end

    // Thread state
    for (int k = 0; k < Threads; k++) begin
      if (next_squash[k].valid && (restart_pred_grant_i[k] || restart_fetch_grant_i[k])) begin
        cov_grant_meets_redirect++;
      end
      if (next_squash[k].stop && (m_pend_pred[k] || m_pend_fetch[k])) cov_stop_pending++;
      if (m_wait[k] == WaitLimit && fetch_waiting_i[k]) cov_wait_saturated++;
      if (next_squash[k].valid) begin
        if (next_squash[k].stop) begin
          m_running[k] = 0;
          m_pend_pred[k] = 0;
          m_pend_fetch[k] = 0;
        end else begin
          if (next_squash[k].flush) begin
            m_running[k] = 1;
          end
          m_pend_pred[k] = 1;
          m_pend_fetch[k] = 1;
          m_stamp[k] = m_cycle;
          m_rank[k] = next_squash[k].backend ? k : Threads + k;
        end
      end else begin
        if (restart_pred_grant_i[k]) m_pend_pred[k] = 0;
        if (restart_fetch_grant_i[k]) m_pend_fetch[k] = 0;
      end
      if (fetch_waiting_i[k]) begin
        if (m_wait[k] < WaitLimit) m_wait[k]++;
      end else begin
        m_wait[k] = 0;
      end
      m_squash[k] = next_squash[k];
    end
    m_fence = next_fence;
    m_sfence = next_sfence;

    // Register write
    if (m_ready && reg_valid_i && reg_write_i) begin
      if (reg_addr_i == 8'h00) begin
        m_pred_policy = 32'(reg_wdata_i[1:0]);
        m_fetch_policy = 32'(reg_wdata_i[2]);
      end else if (reg_addr_i == 8'h04) begin
        m_enable = reg_wdata_i[Threads-1:0];
      end else if (reg_addr_i == 8'h08) begin
        m_aging = clamp_aging(reg_wdata_i);
        if (reg_wdata_i < 1 || reg_wdata_i > 11) cov_clamped++;
      end
    end
    m_ready = 1;
    m_cycle++;

    // Register the counts
    for (int t = 0; t < Threads; t++) begin
      m_icount[t] = 32'(be_icount_i[t]) + 32'(align_held_i[t]) + 32'(deliver_held_i[t]);
      if (m_icount[t] > IcountLimit) m_icount[t] = IcountLimit;
    end
  endfunction

  // Compare every output with the model
  function automatic void check_outputs();
    check(reg_ready_o === m_ready, $sformatf("reg_ready_o %b, model %b", reg_ready_o, m_ready));
    check(reg_rvalid_o === m_rvalid, $sformatf("reg_rvalid_o %b, model %b", reg_rvalid_o, m_rvalid));
    if (m_rvalid) begin
      check(reg_rdata_o === m_rdata, $sformatf("reg_rdata_o %h, model %h", reg_rdata_o, m_rdata));
    end
    for (int t = 0; t < Threads; t++) begin
      check(squash_o[t].valid === m_squash[t].valid,
            $sformatf("squash[%0d].valid %b, model %b", t, squash_o[t].valid, m_squash[t].valid));
      if (m_squash[t].valid) begin
        check(squash_o[t] === m_squash[t],
              $sformatf("squash[%0d] %p, model %p", t, squash_o[t], m_squash[t]));
      end
      check(running_o[t] === m_running[t], $sformatf("running[%0d]", t));
      check(restart_pred_o[t] === m_pend_pred[t],
            $sformatf("restart_pred[%0d] %b, model %b", t, restart_pred_o[t], m_pend_pred[t]));
      check(restart_fetch_o[t] === m_pend_fetch[t],
            $sformatf("restart_fetch[%0d] %b, model %b", t, restart_fetch_o[t], m_pend_fetch[t]));
      check(wait_count_o[t] === WaitW'(m_wait[t]),
            $sformatf("wait_count[%0d] %0d, model %0d", t, wait_count_o[t], m_wait[t]));
      check(wait_aged_o[t] === (m_wait[t] >= m_aging) && wait_urgent_o[t] === (m_wait[t] >= UrgentWait),
            $sformatf("wait class[%0d] aged %b urgent %b, count %0d limit %0d", t, wait_aged_o[t],
                      wait_urgent_o[t], m_wait[t], m_aging));
      check(icount_o[t] === IcountSumW'(m_icount[t]),
            $sformatf("icount[%0d] %0d, model %0d", t, icount_o[t], m_icount[t]));
      for (int u = 0; u < Threads; u++) begin
        check(fetch_above_o[t][u] === model_above(t, u),
              $sformatf("fetch_above[%0d][%0d] %b, model %b (classes %0d and %0d)", t, u,
                        fetch_above_o[t][u], model_above(t, u), model_fetch_class(t),
                        model_fetch_class(u)));
        check(fetch_plain_above_o[t][u] === model_above(t, u, 1'b0),
              $sformatf("fetch_plain_above[%0d][%0d] %b, model %b", t, u, fetch_plain_above_o[t][u],
                        model_above(t, u, 1'b0)));
        if (u != t && (m_pend_pred[t] || m_pend_fetch[t]) && (m_pend_pred[u] || m_pend_fetch[u]))
        begin
          if (m_rank[t] >= Threads && m_rank[u] < Threads && model_older(t, u)) cov_pd_before_be++;
          check(restart_older_o[t][u] === model_older(t, u),
                $sformatf("restart_older[%0d][%0d] %b, model %b", t, u, restart_older_o[t][u],
                          model_older(t, u)));
        end
      end
    end
    check(enabled_o === m_enable, $sformatf("enabled %b, model %b", enabled_o, m_enable));
    check(fence_i_o === m_fence, $sformatf("fence_i %b, model %b", fence_i_o, m_fence));
    check(sfence_o.valid === m_sfence.valid, "sfence valid");
    if (m_sfence.valid) begin
      check(sfence_o === m_sfence, $sformatf("sfence %p, model %p", sfence_o, m_sfence));
    end
    check(pred_policy_o === pred_policy_e'(m_pred_policy), "pred policy");
    check(fetch_policy_o === fetch_policy_e'(m_fetch_policy), "fetch policy");
  endfunction

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  task automatic clear_inputs();
    redirect_i = '0;
    pd_redirect_i = pd_raised;
    pd_raised = '0;
    reg_valid_i = 1'b0;
    reg_write_i = 1'b0;
    reg_addr_i = '0;
    reg_wdata_i = '0;
    be_icount_i = '0;
    align_held_i = '0;
    deliver_held_i = '0;
    fetch_waiting_i = '0;
    fetch_issue_i = '0;
    fault_stop_i = '0;
    fill_wait_i = '0;
    walk_wait_i = '0;
    train_drops_i = '0;
    restart_pred_grant_i = '0;
    restart_fetch_grant_i = '0;
  endtask

  // Check every cycle and clock the inputs into the model
  // Inputs change at the falling edge, so one time unit later every output has
  // settled for the coming rising edge.
  always @(negedge clk_i) begin
    #1;
    if (rst_ni) begin
      model_take_predecode();
    end
    check_outputs();
    if (rst_ni) begin
      model_step();
    end
  end

  // Move to the next cycle
  task automatic tick();
    @(negedge clk_i);
  endtask

  // Same as tick, then leave the inputs idle
  // The wait lets the outputs settle on a predecode redirect that the new inputs show.
  task automatic step();
    tick();
    clear_inputs();
    #0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_ni = 1'b0;
    model_reset();
    repeat (cycles) tick();
    rst_ni = 1'b1;
  endtask

  task automatic backend(int t, cause_e cause, int index = 0, logic [VaW-1:0] target = '0,
                         end_type_e end_type = END_COND, int length = 5);
    redirect_i = '0;
    redirect_i.valid = 1'b1;
    redirect_i.thread = TidW'(t);
    redirect_i.cause = cause;
    redirect_i.ftq_index = FtqIdxW'(index);
    redirect_i.target = target;
    redirect_i.end_type = end_type;
    redirect_i.length = LenW'(length);
  endtask

  // Raise a predecode redirect in this cycle, which the aligner shows in the next
  task automatic predecode(int t, int index, logic [VaW-1:0] target, end_type_e end_type = END_JUMP,
                           int length = 3);
    pd_raised[t] = '0;
    pd_raised[t].valid = 1'b1;
    pd_raised[t].thread = TidW'(t);
    pd_raised[t].index = FtqIdxW'(index);
    pd_raised[t].target = target;
    pd_raised[t].end_type = end_type;
    pd_raised[t].length = LenW'(length);
  endtask

  task automatic reg_write(logic [7:0] addr, logic [31:0] data);
    reg_valid_i = 1'b1;
    reg_write_i = 1'b1;
    reg_addr_i = addr;
    reg_wdata_i = data;
  endtask

  task automatic reg_read(logic [7:0] addr);
    reg_valid_i = 1'b1;
    reg_write_i = 1'b0;
    reg_addr_i = addr;
  endtask

  // Hold the register access until the port takes it
  task automatic reg_transfer();
    int unsigned waited;
    waited = 0;
    while (reg_ready_o !== 1'b1 && waited < ReadyWait) begin
      tick();
      waited++;
    end
    check(reg_ready_o === 1'b1, $sformatf("register port ready within %0d cycles", ReadyWait));
    step();
  endtask

  // Read a register and compare with a value worked out from the register map
  task automatic read_expect(logic [7:0] addr, logic [31:0] expected, string what);
    reg_read(addr);
    reg_transfer();
    check(reg_rvalid_o === 1'b1 && reg_rdata_o === expected,
          $sformatf("%s: read %h got %h, expected %h", what, addr, reg_rdata_o, expected));
  endtask

  // Grant every pending restart in this cycle
  task automatic grant_pending();
    restart_pred_grant_i = restart_pred_o;
    restart_fetch_grant_i = restart_fetch_o;
    fetch_issue_i = '0;
    for (int t = 0; t < Threads; t++) begin
      if (restart_fetch_o[t]) fetch_issue_i[t] = 2'd1;
    end
  endtask

  // Start every thread and take its restarts
  task automatic start_all();
    for (int t = 0; t < Threads; t++) begin
      backend(t, CAUSE_THREAD_START, 0, VaW'(32'h1000 * (t + 1)));
      step();
    end
    grant_pending();
    step();
  endtask

  // ---------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------

  task automatic test_reset_values();
    $display("case: reset values and a read in the first cycle after reset");
    apply_reset(3);

    // Present a read in the first cycle, which the port holds off
    reg_read(RegThreadEnable);
    check(reg_ready_o === 1'b0, "port not ready in the first cycle after reset");
    tick();
    check(reg_rvalid_o === 1'b0, "read in the first cycle after reset not taken");
    check(reg_ready_o === 1'b1, "port ready in the second cycle after reset");
    reg_transfer();
    check(reg_rvalid_o === 1'b1 && reg_rdata_o === 32'hF,
          $sformatf("held read of THREAD_ENABLE got %h, expected f", reg_rdata_o));
    read_expect(RegCtrl, 32'h0, "CTRL reset");
    read_expect(RegAgingLimit, 32'd8, "AGING_LIMIT reset");
    read_expect(RegThreadStatus, 32'h0, "THREAD_STATUS reset");
    read_expect(RegTrainDrops, 32'h0, "TRAIN_DROPS reset");
    check(running_o === '0 && restart_pred_o === '0 && restart_fetch_o === '0,
          "no thread runs after reset");
  endtask

  task automatic test_register_reads();
    $display("case: reads of every register");
    fault_stop_i = 4'b0010;
    fill_wait_i = 4'b0100;
    walk_wait_i = 4'b1000;
    train_drops_i = 16'hBEEF;
    backend(0, CAUSE_THREAD_START, 0, 48'h4000);
    step();
    fault_stop_i = 4'b0010;
    fill_wait_i = 4'b0100;
    walk_wait_i = 4'b1000;
    train_drops_i = 16'hBEEF;
    reg_read(RegThreadStatus);
    reg_transfer();
    check(reg_rdata_o === 32'h8421, $sformatf("THREAD_STATUS %h, expected 8421", reg_rdata_o));
    train_drops_i = 16'hBEEF;
    read_expect(RegTrainDrops, 32'hBEEF, "TRAIN_DROPS");
    reg_write(RegCtrl, 32'hFFFF_FFFF);
    reg_transfer();
    read_expect(RegCtrl, 32'h7, "CTRL unused bits");
    reg_write(RegThreadEnable, 32'hFFFF_FFF5);
    reg_transfer();
    read_expect(RegThreadEnable, 32'h5, "THREAD_ENABLE unused bits");
    check(enabled_o === 4'h5, "enable output follows the register");
    read_expect(8'h14, 32'h0, "offset 0x14");
    read_expect(8'h01, 32'h0, "offset 0x01");
    read_expect(8'h80, 32'h0, "offset 0x80");
    read_expect(8'hFC, 32'h0, "offset 0xFC");

    // Writes to read-only and unused offsets change nothing
    reg_write(RegThreadStatus, 32'hFFFF_FFFF);
    reg_transfer();
    reg_write(RegTrainDrops, 32'hFFFF_FFFF);
    reg_transfer();
    reg_write(8'h14, 32'hFFFF_FFFF);
    reg_transfer();
    reg_write(8'h05, 32'h0);
    reg_transfer();
    read_expect(RegThreadEnable, 32'h5, "enable after stray writes");
    read_expect(RegCtrl, 32'h7, "CTRL after stray writes");
    read_expect(RegAgingLimit, 32'd8, "aging after stray writes");
    reg_write(RegCtrl, 32'h0);
    reg_transfer();
    reg_write(RegThreadEnable, 32'hF);
    reg_transfer();
    backend(0, CAUSE_THREAD_STOP);
    step();
  endtask

  task automatic test_clamping();
    logic [31:0] values[10];
    int unsigned expected[10];
    $display("case: aging limit clamping");
    values = '{32'd0, 32'd1, 32'd5, 32'd11, 32'd12, 32'd15, 32'd16, 32'hFFFF_FFFF, 32'h1000_0003,
               32'd7};
    expected = '{1, 1, 5, 11, 11, 11, 11, 11, 11, 7};
    foreach (values[i]) begin
      reg_write(RegAgingLimit, values[i]);
      reg_transfer();
      read_expect(RegAgingLimit, expected[i], $sformatf("aging read after write %h", values[i]));
    end
    reg_write(RegAgingLimit, 32'd8);
    reg_transfer();
  endtask

  task automatic test_start_stop();
    $display("case: thread start and stop");
    backend(2, CAUSE_THREAD_START, 9, 48'h8000);
    step();
    check(squash_o[2].valid && squash_o[2].backend && squash_o[2].flush && !squash_o[2].stop
          && squash_o[2].index == 0 && squash_o[2].target == 48'h8000, "start squash");
    check(running_o[2] && restart_pred_o[2] && restart_fetch_o[2], "start sets run and restart");
    step();
    check(!squash_o[2].valid, "squash lasts one cycle");
    check(restart_pred_o[2] && restart_fetch_o[2], "restart held until grants");

    // Grants clear each half separately
    restart_pred_grant_i[2] = 1'b1;
    step();
    check(!restart_pred_o[2] && restart_fetch_o[2], "prediction grant clears its half");
    repeat (3) step();
    check(restart_fetch_o[2], "fetch restart still held");
    restart_fetch_grant_i[2] = 1'b1;
    fetch_issue_i[2] = 2'd2;
    step();
    check(!restart_fetch_o[2], "fetch grant clears its half");

    // Stop while a restart is pending
    backend(2, CAUSE_MISPREDICT, 4, 48'h8100);
    step();
    check(restart_pred_o[2], "mispredict sets restart");
    backend(2, CAUSE_THREAD_STOP, 7, 48'h0);
    step();
    check(squash_o[2].valid && squash_o[2].flush && squash_o[2].stop, "stop squash");
    check(!running_o[2] && !restart_pred_o[2] && !restart_fetch_o[2], "stop clears restart");

    // Stop of an idle thread
    backend(3, CAUSE_THREAD_STOP);
    step();
    check(squash_o[3].valid && squash_o[3].stop && !running_o[3] && !restart_pred_o[3],
          "stop of an idle thread");
    step();

    // Start of a running thread restarts it
    backend(1, CAUSE_THREAD_START, 0, 48'h2000);
    step();
    backend(1, CAUSE_THREAD_START, 0, 48'h3000);
    step();
    check(squash_o[1].valid && squash_o[1].flush && squash_o[1].target == 48'h3000,
          "second start");
    check(running_o[1] && restart_pred_o[1], "running after second start");
    backend(1, CAUSE_THREAD_STOP);
    step();
    step();
  endtask

  task automatic test_causes();
    $display("case: redirect causes, fence.i and sfence.vma");
    start_all();
    backend(0, CAUSE_TRAP, 3, 48'h9000, END_JUMP, 0);
    step();
    check(squash_o[0].end_type == END_TRAP && squash_o[0].length == 0 && squash_o[0].index == 3,
          "trap closes with END_TRAP");
    backend(1, CAUSE_TRAP_RETURN, 4, 48'h9100, END_RET, 2);
    step();
    check(squash_o[1].end_type == END_TRAP && squash_o[1].length == 2, "trap return");
    backend(2, CAUSE_FENCE_I, 5, 48'h9200, END_RET, 6);
    step();
    check(fence_i_o && squash_o[2].end_type == END_FALL && squash_o[2].backend, "fence.i pulse");
    redirect_i = '0;
    redirect_i.valid = 1'b1;
    redirect_i.thread = 2'd3;
    redirect_i.cause = CAUSE_SFENCE_VMA;
    redirect_i.ftq_index = 4'd6;
    redirect_i.target = 48'h9300;
    redirect_i.length = 8'd4;
    redirect_i.sfence_addr_valid = 1'b1;
    redirect_i.sfence_addr = 48'h1234_5678_9000;
    redirect_i.sfence_asid_valid = 1'b1;
    redirect_i.sfence_asid = 16'hABCD;
    step();
    check(!fence_i_o, "fence.i pulse lasts one cycle");
    check(sfence_o.valid && sfence_o.thread == 3 && sfence_o.addr == 48'h1234_5678_9000
          && sfence_o.asid == 16'hABCD && sfence_o.addr_valid && sfence_o.asid_valid,
          "sfence fields");
    check(squash_o[3].end_type == END_FALL && squash_o[3].target == 48'h9300, "sfence squash");
    backend(0, CAUSE_MISPREDICT, 8, 48'h9400, END_FALL, 7);
    step();
    check(!sfence_o.valid, "sfence pulse lasts one cycle");
    check(squash_o[0].end_type == END_FALL && squash_o[0].length == 7, "mispredict not taken");
    step();
  endtask

  task automatic test_double_redirect();
    $display("case: two redirects of one thread in consecutive cycles");
    backend(1, CAUSE_MISPREDICT, 3, 48'hA000, END_COND, 4);
    step();
    check(squash_o[1].valid && squash_o[1].index == 3 && squash_o[1].target == 48'hA000,
          "first squash");
    check(restart_pred_o[1] && restart_fetch_o[1], "first restart");

    // The grant of the first restart meets the second redirect
    restart_pred_grant_i[1] = 1'b1;
    backend(1, CAUSE_MISPREDICT, 2, 48'hA100, END_JUMP, 6);
    step();
    check(squash_o[1].valid && squash_o[1].index == 2 && squash_o[1].target == 48'hA100,
          "second squash follows in the next cycle");
    check(restart_pred_o[1] && restart_fetch_o[1], "second redirect sets a new restart");
    step();
    check(!squash_o[1].valid, "no third squash");
    grant_pending();
    step();
  endtask

  task automatic test_same_thread_both();
    $display("case: back-end and predecode redirect of one thread in one cycle");
    backend(2, CAUSE_MISPREDICT, 5, 48'hB000, END_COND, 9);
    predecode(2, 7, 48'hB100);
    step();
    check(squash_o[2].valid && squash_o[2].backend && squash_o[2].index == 5
          && squash_o[2].target == 48'hB000, "back end beats predecode");

    // A back-end redirect in the predecode squash cycle follows it
    predecode(2, 6, 48'hB300);
    step();
    backend(2, CAUSE_MISPREDICT, 4, 48'hB400, END_COND, 3);
    #0;
    check(squash_o[2].valid && !squash_o[2].backend && squash_o[2].target == 48'hB300,
          "predecode squash on the bus beside a back-end redirect of its thread");
    step();
    check(squash_o[2].valid && squash_o[2].backend && squash_o[2].target == 48'hB400,
          "back-end squash in the next cycle");
    grant_pending();
    step();
  endtask

  task automatic test_different_threads();
    $display("case: redirects of different threads in one cycle");
    backend(3, CAUSE_MISPREDICT, 1, 48'hC000, END_COND, 2);
    predecode(1, 2, 48'hC100);
    predecode(0, 3, 48'hC200);
    step();
    check(squash_o[3].valid && squash_o[3].backend, "back-end squash");
    check(squash_o[1].valid && !squash_o[1].backend && squash_o[1].target == 48'hC100,
          "predecode squash of thread 1");
    check(squash_o[0].valid && !squash_o[0].backend && squash_o[0].target == 48'hC200,
          "predecode squash of thread 0");
    check(restart_older_o[3][0] && restart_older_o[3][1] && restart_older_o[0][1],
          "same-cycle order: back end, then lower thread");

    // A back-end restart squashed one cycle after a predecode one has its deadline
    predecode(2, 4, 48'hC300);
    step();
    backend(1, CAUSE_MISPREDICT, 6, 48'hC400, END_COND, 2);
    step();
    step();
    check(restart_older_o[1][2] && !restart_older_o[2][1],
          "back-end restart before the predecode restart of one deadline");
    check(restart_older_o[3][2] && restart_older_o[0][2], "earlier restarts stay older");

    // Granting the oldest keeps the order of the rest
    restart_pred_grant_i[3] = 1'b1;
    restart_fetch_grant_i[3] = 1'b1;
    fetch_issue_i[3] = 2'd1;
    step();
    check(restart_older_o[0][1] && restart_older_o[1][2], "order after a grant");
    grant_pending();
    step();

    // A back-end restart squashed two cycles after a predecode one is due later
    predecode(0, 5, 48'hC500);
    step();
    step();
    backend(3, CAUSE_MISPREDICT, 7, 48'hC600, END_COND, 2);
    step();
    check(restart_older_o[0][3] && !restart_older_o[3][0],
          "predecode restart due first before a later back-end restart");
    grant_pending();
    step();
  endtask

  task automatic test_four_predecode();
    $display("case: predecode redirects of every thread in one cycle");
    for (int t = 0; t < Threads; t++) predecode(t, t + 1, 48'hC800 + VaW'(t << 4));
    step();
    for (int t = 0; t < Threads; t++) begin
      check(squash_o[t].valid && !squash_o[t].backend && squash_o[t].target == 48'hC800 + VaW'(t << 4)
            && squash_o[t].index == FtqIdxW'(t + 1),
            $sformatf("predecode squash of thread %0d beside three others", t));
    end
    check(restart_older_o[0][1] && restart_older_o[1][2] && restart_older_o[2][3],
          "four predecode restarts of one cycle: lower thread first");
    grant_pending();
    step();

    // A back-end redirect of thread 1 on the port drops its own predecode redirect only
    backend(1, CAUSE_MISPREDICT, 5, 48'hC900, END_COND, 2);
    for (int t = 0; t < Threads; t++) predecode(t, t + 8, 48'hCA00 + VaW'(t << 4));
    step();
    check(squash_o[1].valid && squash_o[1].backend && squash_o[1].target == 48'hC900,
          "back-end redirect wins over its thread's predecode redirect");
    for (int t = 0; t < Threads; t++) begin
      if (t == 1) continue;
      check(squash_o[t].valid && !squash_o[t].backend && squash_o[t].target == 48'hCA00 + VaW'(t << 4),
            $sformatf("predecode squash of thread %0d beside a back-end one", t));
    end
    check(restart_older_o[1][0] && restart_older_o[1][2] && restart_older_o[1][3]
          && restart_older_o[0][2] && restart_older_o[2][3],
          "same-cycle order: back end, then predecode by thread");
    grant_pending();
    step();
  endtask

  task automatic test_idle_redirects();
    $display("case: redirects of an idle thread");
    backend(3, CAUSE_THREAD_STOP);
    step();
    step();
    predecode(3, 2, 48'hD000);
    step();
    check(!squash_o[3].valid, "predecode redirect of an idle thread ignored");

    // The design flags this as an error, so its check is off for this case only.
    $assertoff(0, tb_thread_ctl.u_dut);
    backend(3, CAUSE_MISPREDICT, 2, 48'hD100, END_COND, 3);
    step();
    $asserton(0, tb_thread_ctl.u_dut);
    check(!squash_o[3].valid && !restart_pred_o[3], "mispredict of an idle thread ignored");
    backend(3, CAUSE_THREAD_START, 0, 48'hD200);
    step();
    check(squash_o[3].valid && running_o[3], "restart after idle");
    grant_pending();
    step();
  endtask

  task automatic test_counters();
    $display("case: wait counters and instruction counts");
    fetch_waiting_i = 4'b0101;
    repeat (40) begin
      step();
      fetch_waiting_i = 4'b0101;
    end
    check(wait_count_o[0] == 31 && wait_count_o[2] == 31 && wait_count_o[1] == 0,
          "wait counters saturate at 31");
    fetch_waiting_i = 4'b0001;
    step();
    check(wait_count_o[2] == 0 && wait_count_o[0] == 31, "wait counter clears");
    be_icount_i = '{8'hFF, 8'hFF, 8'hFF, 8'hFF};
    align_held_i = '{8'hFF, 8'h10, 8'h00, 8'h01};
    deliver_held_i = '{8'hFF, 8'h00, 8'h20, 8'h02};
    tick();
    check(icount_o[3] == 765 && icount_o[2] == 271 && icount_o[1] == 287 && icount_o[0] == 258,
          "instruction count sums, registered");
    step();
  endtask

  task automatic test_reset_mid_traffic();
    $display("case: reset in mid-traffic and access in the first cycle after it");
    start_all();
    reg_write(RegAgingLimit, 32'd3);
    backend(1, CAUSE_MISPREDICT, 2, 48'hE000, END_COND, 3);
    predecode(2, 3, 48'hE100);
    fetch_waiting_i = '1;
    tick();

    // Reset falls before the squash reaches the bus
    rst_ni = 1'b0;
    model_reset();
    #2;
    check(!squash_o[1].valid && !squash_o[2].valid && restart_pred_o === '0,
          "reset drops registered redirects");
    check(reg_ready_o === 1'b0, "not ready in reset");
    backend(0, CAUSE_THREAD_START, 0, 48'hE200);
    reg_write(RegCtrl, 32'h5);
    tick();
    check(!squash_o[0].valid && running_o === '0, "redirect ignored in reset");
    check(pred_policy_o == PRED_POLICY_ROUND_ROBIN, "register write ignored in reset");
    tick();
    rst_ni = 1'b1;
    clear_inputs();

    // Take the redirect in the first cycle after reset and hold the write for ready
    reg_write(RegCtrl, 32'h6);
    backend(2, CAUSE_THREAD_START, 0, 48'hE300);
    check(reg_ready_o === 1'b0, "port not ready in the first cycle after reset");
    tick();
    redirect_i = '0;
    check(squash_o[2].valid && running_o[2], "redirect in the first cycle after reset");
    check(pred_policy_o == PRED_POLICY_ROUND_ROBIN, "write not taken in the first cycle after reset");
    reg_transfer();
    check(pred_policy_o == PRED_POLICY_FTQ_ENTRIES && fetch_policy_o == FETCH_POLICY_ROUND_ROBIN,
          "held write taken in the second cycle after reset");
    read_expect(RegAgingLimit, 32'd8, "aging back to reset value");
    reg_write(RegCtrl, 32'h0);
    backend(2, CAUSE_THREAD_STOP);
    step();
    step();
  endtask

  task automatic test_reset_aging_write();
    $display("case: aging limit write in the first cycle after reset");
    fetch_waiting_i = 4'b1001;
    tick();
    rst_ni = 1'b0;
    model_reset();
    tick();
    rst_ni = 1'b1;

    // Write limit 0 while the port is not ready, with threads 0 and 3 waiting
    reg_write(RegAgingLimit, 32'd0);
    fetch_waiting_i = 4'b1001;
    check(reg_ready_o === 1'b0, "port not ready in the first cycle after reset");
    step();
    fetch_waiting_i = 4'b1001;
    check(wait_count_o[0] == 1 && wait_count_o[3] == 1, "waits counted after reset");
    check(wait_aged_o === 4'b0000, "class keeps the reset limit after a write not taken");
    repeat (6) begin
      step();
      fetch_waiting_i = 4'b1001;
    end
    check(wait_count_o[0] == 7 && wait_aged_o === 4'b0000, "not aged below the reset limit");
    step();
    check(wait_count_o[0] == 8 && wait_aged_o === 4'b1001, "aged at the reset limit");
    read_expect(RegAgingLimit, 32'd8, "write in the first cycle after reset not taken");
    step();
  endtask

  // ---------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------

  int unsigned persist[Threads];

  function automatic cause_e random_cause();
    int unsigned pick;
    pick = below(100);
    if (pick < 40) return CAUSE_MISPREDICT;
    if (pick < 50) return CAUSE_TRAP;
    if (pick < 55) return CAUSE_TRAP_RETURN;
    if (pick < 60) return CAUSE_FENCE_I;
    if (pick < 65) return CAUSE_SFENCE_VMA;
    if (pick < 85) return CAUSE_THREAD_START;
    return CAUSE_THREAD_STOP;
  endfunction

  task automatic random_inputs(int unsigned redirect_pct, int unsigned pd_pct);

    // Back-end redirect, kept legal for idle threads
    redirect_i = '0;
    if (chance(redirect_pct)) begin
      redirect_i.valid = 1'b1;
      redirect_i.thread = TidW'(below(Threads));
      redirect_i.cause = random_cause();
      if (!m_running[redirect_i.thread]
          && !(redirect_i.cause inside {CAUSE_THREAD_START, CAUSE_THREAD_STOP})) begin
        redirect_i.cause = chance(80) ? CAUSE_THREAD_START : CAUSE_THREAD_STOP;
      end
      redirect_i.ftq_index = FtqIdxW'(xorshift64(rng));
      redirect_i.target = VaW'(xorshift64(rng));
      redirect_i.end_type = end_type_e'(below(7));
      redirect_i.length = LenW'(xorshift64(rng));
      redirect_i.sfence_addr_valid = chance(50);
      redirect_i.sfence_addr = VaW'(xorshift64(rng));
      redirect_i.sfence_asid_valid = chance(50);
      redirect_i.sfence_asid = AsidW'(xorshift64(rng));
    end

    // Predecode redirects, each thread on its own
    pd_redirect_i = '0;
    for (int t = 0; t < Threads; t++) begin
      if (chance(pd_pct)) begin
        pd_redirect_i[t].valid = 1'b1;
        pd_redirect_i[t].thread = TidW'(t);
        pd_redirect_i[t].index = FtqIdxW'(xorshift64(rng));
        pd_redirect_i[t].length = LenW'(xorshift64(rng));
        pd_redirect_i[t].end_type = end_type_e'(below(7));
        pd_redirect_i[t].target = VaW'(xorshift64(rng));
      end
    end

    // Grants only for pending restarts
    restart_pred_grant_i = '0;
    if (chance(50)) begin
      int t;
      t = below(Threads);
      if (m_pend_pred[t]) restart_pred_grant_i[t] = 1'b1;
    end
    restart_fetch_grant_i = '0;
    for (int t = 0; t < Threads; t++) begin
      fetch_issue_i[t] = 2'(below(3));
      if (m_pend_fetch[t] && chance(35)) begin
        restart_fetch_grant_i[t] = 1'b1;
        if (fetch_issue_i[t] == 0) fetch_issue_i[t] = 2'd1;
      end
    end

    // Counts and status
    for (int t = 0; t < Threads; t++) begin
      if (!chance(persist[t])) fetch_waiting_i[t] = ~fetch_waiting_i[t];
      if (chance(5)) begin
        be_icount_i[t] = '1;
        align_held_i[t] = '1;
        deliver_held_i[t] = '1;
      end else begin
        be_icount_i[t] = IcountW'(xorshift64(rng));
        align_held_i[t] = HeldW'(xorshift64(rng));
        deliver_held_i[t] = HeldW'(xorshift64(rng));
      end
      fault_stop_i[t] = chance(20);
      fill_wait_i[t] = chance(20);
      walk_wait_i[t] = chance(20);
    end
    train_drops_i = 16'(xorshift64(rng));

    // Register traffic
    reg_valid_i = chance(20);
    reg_write_i = chance(40);
    begin
      logic [7:0] addrs[9];
      logic [31:0] data[8];
      addrs = '{8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h14, 8'h01, 8'hFF, 8'(xorshift64(rng))};
      data = '{32'd0, 32'd1, 32'd11, 32'd12, 32'd16, 32'hFFFF_FFFF, 32'(xorshift64(rng)),
               32'(below(16))};
      reg_addr_i = addrs[below(9)];
      reg_wdata_i = data[below(8)];
    end
  endtask

  task automatic random_run(longint unsigned seed, int unsigned cycles);
    int unsigned until_reset;
    bit reg_waiting;
    logic reg_write_held;
    logic [7:0] reg_addr_held;
    logic [31:0] reg_wdata_held;
    int passed_before;
    int failed_before;
    passed_before = passed;
    failed_before = failed;
    rng = seed ^ seed_offset();
    reg_waiting = 0;
    until_reset = 300 + below(1200);
    for (int t = 0; t < Threads; t++) persist[t] = 85;
    for (int unsigned c = 0; c < cycles; c++) begin
      int unsigned redirect_pct;
      int unsigned pd_pct;

      // Vary the load in phases
      if (c % 500 == 0) begin
        for (int t = 0; t < Threads; t++) persist[t] = chance(50) ? 99 : 80;
      end
      redirect_pct = (c % 2000 < 1000) ? 30 : 8;
      pd_pct = (c % 3000 < 1500) ? 35 : 10;
      random_inputs(redirect_pct, pd_pct);

      // Keep a register access the port did not take
      if (reg_waiting) begin
        reg_valid_i = 1'b1;
        reg_write_i = reg_write_held;
        reg_addr_i = reg_addr_held;
        reg_wdata_i = reg_wdata_held;
      end

      // Reset in mid-traffic, with traffic on the inputs throughout
      if (until_reset == 0) begin
        int unsigned hold;
        hold = 1 + below(3);
        rst_ni = 1'b0;
        model_reset();
        repeat (hold) begin
          tick();
          random_inputs(redirect_pct, pd_pct);
        end
        rst_ni = 1'b1;
        random_inputs(redirect_pct, pd_pct);
        reg_valid_i = 1'b1;
        until_reset = 300 + below(1200);
      end else begin
        until_reset--;
      end
      reg_waiting = reg_valid_i && reg_ready_o !== 1'b1;
      reg_write_held = reg_write_i;
      reg_addr_held = reg_addr_i;
      reg_wdata_held = reg_wdata_i;
      tick();
      if (c % 4000 == 3999) begin
        $display("  seed %h: %0d cycles, %0d checks passed, %0d failed", seed, c + 1,
                 passed - passed_before, failed - failed_before);
      end
    end
    clear_inputs();
  endtask

  // ---------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------

  initial begin
    report_limit = MaxReport;
    cov_same_thread = 0;
    cov_pd_in_squash = 0;
    cov_three_threads = 0;
    cov_stop_pending = 0;
    cov_grant_meets_redirect = 0;
    cov_pd_before_be = 0;
    cov_wait_saturated = 0;
    cov_clamped = 0;
    m_cycle = 0;
    rng = 64'h1;
    rst_ni = 1'b0;
    model_reset();
    clear_inputs();
    @(negedge clk_i);

    test_reset_values();
    test_register_reads();
    test_clamping();
    test_start_stop();
    test_causes();
    test_double_redirect();
    test_same_thread_both();
    test_different_threads();
    test_four_predecode();
    test_idle_redirects();
    test_counters();
    test_reset_mid_traffic();
    test_reset_aging_write();
    $display("directed cases: %0d passed, %0d failed so far", passed, failed);

    foreach (Seeds[i]) begin
      $display("random traffic, seed %h", Seeds[i]);
      apply_reset(2);
      random_run(Seeds[i], RandomCycles);
    end

    // Require that the random traffic reached every case of interest
    $display("cover: same thread %0d, predecode in squash cycle %0d, three threads %0d",
             cov_same_thread, cov_pd_in_squash, cov_three_threads);
    $display("cover: stop with restart %0d, grant meets redirect %0d, predecode older %0d",
             cov_stop_pending, cov_grant_meets_redirect, cov_pd_before_be);
    $display("cover: wait saturated %0d, aging clamped %0d", cov_wait_saturated, cov_clamped);
    check(cov_same_thread > 0 && cov_pd_in_squash > 0 && cov_three_threads > 0,
          "random traffic covers redirect collisions");
    check(cov_stop_pending > 0 && cov_grant_meets_redirect > 0 && cov_pd_before_be > 0,
          "random traffic covers restart cases");
    check(cov_wait_saturated > 0 && cov_clamped > 0, "random traffic covers counters and clamping");

    finish_test("tb_thread_ctl");
  end

endmodule
