// Thread control and redirects

module mnu_thread_ctl
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg
) (
  input  logic                               clk_i,
  // The lint tool counts the assertions' disable iff as a synchronous use of reset.
  // verilator lint_off SYNCASYNCNET
  input  logic                               rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Redirect sources
  input  redirect_t                          redirect_i,
  input  pd_redirect_t [Threads-1:0]         pd_redirect_i,

  // Register port
  input  logic                               reg_valid_i,
  input  logic                               reg_write_i,
  input  logic [RegAddrW-1:0]                reg_addr_i,
  input  logic [RegDataW-1:0]                reg_wdata_i,
  output logic                               reg_ready_o,
  output logic                               reg_rvalid_o,
  output logic [RegDataW-1:0]                reg_rdata_o,

  // Thread counts and status
  input  logic [Threads-1:0][IcountW-1:0]    be_icount_i,
  input  logic [Threads-1:0][HeldW-1:0]      align_held_i,
  input  logic [Threads-1:0][HeldW-1:0]      deliver_held_i,
  input  logic [Threads-1:0]                 fetch_waiting_i,
  input  logic [Threads-1:0][1:0]            fetch_issue_i,
  input  logic [Threads-1:0]                 fault_stop_i,
  input  logic [Threads-1:0]                 fill_wait_i,
  input  logic [Threads-1:0]                 walk_wait_i,
  input  logic [15:0]                        train_drops_i,

  // Restart grants
  input  logic [Threads-1:0]                 restart_pred_grant_i,
  input  logic [Threads-1:0]                 restart_fetch_grant_i,

  // Squash broadcast
  output squash_t [Threads-1:0]              squash_o,
  output logic                               fence_i_o,
  output sfence_t                            sfence_o,

  // Thread state
  output logic [Threads-1:0]                 running_o,
  output logic [Threads-1:0]                 enabled_o,
  output logic [Threads-1:0]                 enabled_next_o,
  output logic [Threads-1:0]                 squash_next_o,
  output logic [Threads-1:0]                 restart_pred_o,
  output logic [Threads-1:0]                 restart_fetch_o,
  output logic [Threads-1:0][Threads-1:0]    restart_older_o,
  output logic [Threads-1:0][IcountSumW-1:0] icount_o,
  output logic [Threads-1:0][WaitW-1:0]      wait_count_o,
  output logic [Threads-1:0]                 wait_aged_o,
  output logic [Threads-1:0]                 wait_urgent_o,
  output logic [Threads-1:0][Threads-1:0]    fetch_above_o,
  output logic [Threads-1:0][Threads-1:0]    fetch_plain_above_o,
  output pred_policy_e                       pred_policy_o,
  output fetch_policy_e                      fetch_policy_o
);

  localparam int unsigned StatusBits = 4;
  localparam int unsigned DropsW = 16;
  localparam logic [WaitW-1:0] WaitMax = '1;
  localparam int unsigned IcountWideW = IcountSumW + 2;
  localparam longint unsigned IcountMax = 2 ** IcountSumW - 1;
  localparam longint unsigned IcountPeak = 2 ** IcountW - 1 + 2 * (2 ** HeldW - 1);

  // Thread status bit positions
  localparam int unsigned StatusRunning = 0;
  localparam int unsigned StatusFaultStop = 1;
  localparam int unsigned StatusFillWait = 2;
  localparam int unsigned StatusWalkWait = 3;

  // CTRL fields
  localparam int unsigned CtrlPredLsb = 0;
  localparam int unsigned CtrlPredMsb = 1;
  localparam int unsigned CtrlFetchBit = 2;

  // State
  logic [Threads-1:0] running_q;
  logic [Threads-1:0] running_d;
  squash_t [Threads-1:0] squash_q;
  squash_t [Threads-1:0] squash_d;
  logic fence_i_q;
  logic fence_i_d;
  sfence_t sfence_q;
  sfence_t sfence_d;
  logic [Threads-1:0] pend_pred_q;
  logic [Threads-1:0] pend_pred_d;
  logic [Threads-1:0] pend_fetch_q;
  logic [Threads-1:0] pend_fetch_d;
  logic [Threads-1:0][Threads-1:0] older_q;
  logic [Threads-1:0][Threads-1:0] older_d;
  logic [Threads-1:0][WaitW-1:0] wait_q;
  logic [Threads-1:0][WaitW-1:0] wait_d;
  logic [Threads-1:0][WaitW-1:0] wait_step;
  logic [Threads-1:0][Threads-1:0] wait_more_d;
  logic [Threads-1:0] aged_q;
  logic [Threads-1:0] aged_d;
  logic [Threads-1:0] urgent_q;
  logic [Threads-1:0] urgent_d;
  logic [3:0] aging_limit_d;
  pred_policy_e pred_policy_q;
  fetch_policy_e fetch_policy_q;
  logic [Threads-1:0] enable_q;
  logic [3:0] aging_limit_q;
  logic reg_ready_q;
  logic rvalid_q;
  logic [RegDataW-1:0] rdata_q;

  // Arbitration results
  logic [Threads-1:0] be_hit;
  logic [Threads-1:0] be_take;
  logic [Threads-1:0] pd_take;
  logic [Threads-1:0] new_restart;
  logic [Threads-1:0] pend_pred;
  logic [Threads-1:0] pend_fetch;
  logic [Threads-1:0][Threads-1:0] older;
  logic be_lifecycle;
  logic be_accept;
  squash_t be_squash;
  squash_t [Threads-1:0] squash;
  logic [Threads-1:0][IcountWideW-1:0] icount_sum;
  logic [Threads-1:0][IcountSumW-1:0] icount_d;
  logic [Threads-1:0][IcountSumW-1:0] icount_q;
  logic [Threads-1:0][Threads-1:0] icount_less_d;

  // Fetch order
  fetch_policy_e fetch_policy_d;
  logic [Threads-1:0][1:0] fetch_class_d;
  logic [Threads-1:0][1:0] fetch_class_q;
  logic [Threads-1:0][1:0] fetch_class;
  logic [Threads-1:0][Threads-1:0] fetch_above_d;
  logic [Threads-1:0][Threads-1:0] fetch_above_q;
  logic [Threads-1:0][Threads-1:0] fetch_above;
  logic [Threads-1:0][1:0] plain_class_d;
  logic [Threads-1:0][1:0] plain_class_q;
  logic [Threads-1:0][1:0] plain_class;
  logic [Threads-1:0][Threads-1:0] plain_above_d;
  logic [Threads-1:0][Threads-1:0] plain_above_q;
  logic [Threads-1:0][Threads-1:0] plain_above;

  // Register access
  logic reg_read;
  logic reg_write;
  logic [RegDataW-1:0] read_data;
  logic [3:0] aging_write;

  // Decode the back-end redirect
  assign be_lifecycle = redirect_i.cause inside {CAUSE_THREAD_START, CAUSE_THREAD_STOP};
  assign be_accept = redirect_i.valid && (running_q[redirect_i.thread] || be_lifecycle);

  always_comb begin
    be_squash = '0;
    be_squash.valid = 1'b1;
    be_squash.backend = 1'b1;
    be_squash.index = redirect_i.ftq_index;
    be_squash.length = redirect_i.length;
    be_squash.end_type = redirect_i.end_type;
    be_squash.target = redirect_i.target;

    unique case (redirect_i.cause)
      CAUSE_TRAP, CAUSE_TRAP_RETURN: begin
        be_squash.end_type = END_TRAP;
      end
      CAUSE_FENCE_I, CAUSE_SFENCE_VMA: begin
        be_squash.end_type = END_FALL;
      end
      CAUSE_THREAD_START, CAUSE_THREAD_STOP: begin
        // A flushed thread opens entry 0, so the closing fields carry nothing.
        be_squash.flush = 1'b1;
        be_squash.stop = redirect_i.cause == CAUSE_THREAD_STOP;
        be_squash.index = '0;
        be_squash.length = '0;
        be_squash.end_type = END_FALL;
      end
      default: begin
      end
    endcase
  end

  // Match redirects to threads
  // The aligner registers its predecode redirect in the raise cycle, so it arrives here in its own
  // squash cycle. A back-end squash on the bus in that cycle came from a redirect of the raise
  // cycle, and it wins.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      be_hit[t] = redirect_i.valid && redirect_i.thread == TidW'(t);
      be_take[t] = be_hit[t] && be_accept;
      pd_take[t] = pd_redirect_i[t].valid && running_q[t] && !squash_q[t].valid;
    end
  end

  // Drive the squash bus
  // A predecode squash goes from the aligner's register to the bus through one select, so no
  // path runs from the cut through thread control into the squash bus in the raise cycle.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      squash[t] = squash_q[t];
      if (pd_take[t]) begin
        squash[t].valid = 1'b1;
        squash[t].index = pd_redirect_i[t].index;
        squash[t].length = pd_redirect_i[t].length;
        squash[t].end_type = pd_redirect_i[t].end_type;
        squash[t].target = pd_redirect_i[t].target;
      end
    end
  end

  // Build the next back-end squash
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      squash_d[t] = be_take[t] ? be_squash : '0;
      new_restart[t] = be_take[t] && !be_squash.stop;
    end
  end

  // Decode fences
  always_comb begin
    fence_i_d = be_accept && redirect_i.cause == CAUSE_FENCE_I;
    sfence_d = '0;
    if (be_accept && redirect_i.cause == CAUSE_SFENCE_VMA) begin
      sfence_d.valid = 1'b1;
      sfence_d.thread = redirect_i.thread;
      sfence_d.addr_valid = redirect_i.sfence_addr_valid;
      sfence_d.addr = redirect_i.sfence_addr;
      sfence_d.asid_valid = redirect_i.sfence_asid_valid;
      sfence_d.asid = redirect_i.sfence_asid;
    end
  end

  // Update run state and pending restarts
  // A predecode restart is pending from its squash cycle, which is the cycle its redirect arrives.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      pend_pred[t] = pend_pred_q[t] || pd_take[t];
      pend_fetch[t] = pend_fetch_q[t] || pd_take[t];
      running_d[t] = running_q[t];
      pend_pred_d[t] = pend_pred[t] && !restart_pred_grant_i[t];
      pend_fetch_d[t] = pend_fetch[t] && !restart_fetch_grant_i[t];
      if (be_take[t] && redirect_i.cause == CAUSE_THREAD_START) begin
        running_d[t] = 1'b1;
      end
      if (be_take[t] && redirect_i.cause == CAUSE_THREAD_STOP) begin
        running_d[t] = 1'b0;
      end
      if (be_take[t]) begin
        pend_pred_d[t] = new_restart[t];
        pend_fetch_d[t] = new_restart[t];
      end
    end
  end

  // Order restarts by deadline
  // A back-end restart is due in its squash cycle and a predecode restart one cycle later. The
  // predecode restarts on the bus are due after every pending one, lowest thread first. A
  // back-end restart taken now is squashed next cycle, so it ties with them and goes ahead of
  // them, behind every other one. Only the upper triangle is kept in flops, and the lower one is
  // its complement.
  always_comb begin
    older = older_q;
    for (int t = 0; t < Threads; t++) begin
      for (int u = t + 1; u < Threads; u++) begin
        if (pd_take[t] && pd_take[u]) begin
          older[t][u] = 1'b1;
        end else if (pd_take[t]) begin
          older[t][u] = 1'b0;
        end else if (pd_take[u]) begin
          older[t][u] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    older_d = older;
    for (int t = 0; t < Threads; t++) begin
      for (int u = t + 1; u < Threads; u++) begin
        if (new_restart[t]) begin
          older_d[t][u] = pd_take[u];
        end else if (new_restart[u]) begin
          older_d[t][u] = !pd_take[t];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        if (t < u) begin
          restart_older_o[t][u] = older[t][u];
        end else if (t > u) begin
          restart_older_o[t][u] = !older[u][t];
        end else begin
          restart_older_o[t][u] = 1'b0;
        end
      end
    end
  end

  // Sum instruction counts
  // Saturation logic is built only when the largest possible sum overflows.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      icount_sum[t] = IcountWideW'(be_icount_i[t]) + IcountWideW'(align_held_i[t])
          + IcountWideW'(deliver_held_i[t]);
    end
  end

  if (IcountPeak > IcountMax) begin : g_icount_saturate
    always_comb begin
      for (int t = 0; t < Threads; t++) begin
        icount_d[t] = icount_sum[t] > IcountWideW'(IcountMax) ? IcountSumW'(IcountMax)
                    : IcountSumW'(icount_sum[t]);
      end
    end
  end else begin : g_icount_plain
    always_comb begin
      for (int t = 0; t < Threads; t++) begin
        icount_d[t] = IcountSumW'(icount_sum[t]);
      end
    end
  end

  // Rank the next counts pairwise
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        icount_less_d[t][u] = icount_d[t] < icount_d[u];
      end
    end
  end

  // Register the counts
  // The selection policies take a count one cycle old: the sum comes from an input port and
  // would otherwise sit in front of the fetch choice and the memory addresses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      icount_q <= '0;
    end else begin
      icount_q <= icount_d;
    end
  end

  assign icount_o = icount_q;

  // Decode register transfers
  // Ready comes from a flop rather than from the reset input, so the port is
  // first ready in the second cycle after reset. Transfers count only with it.
  assign reg_ready_o = reg_ready_q;
  assign reg_read = reg_valid_i && !reg_write_i;
  assign reg_write = reg_valid_i && reg_write_i;

  // Clamp the aging limit on the whole written value
  always_comb begin
    if (reg_wdata_i < RegDataW'(AgingLimitMin)) begin
      aging_write = AgingLimitMin;
    end else if (reg_wdata_i > RegDataW'(AgingLimitMax)) begin
      aging_write = AgingLimitMax;
    end else begin
      aging_write = reg_wdata_i[3:0];
    end
  end

  // Select read data
  always_comb begin
    read_data = '0;
    unique case (reg_addr_i)
      RegCtrl: begin
        read_data[CtrlPredMsb:CtrlPredLsb] = pred_policy_q;
        read_data[CtrlFetchBit] = fetch_policy_q;
      end
      RegThreadEnable: begin
        read_data[Threads-1:0] = enable_q;
      end
      RegAgingLimit: begin
        read_data[3:0] = aging_limit_q;
      end
      RegThreadStatus: begin
        for (int t = 0; t < Threads; t++) begin
          read_data[StatusBits*t+StatusRunning] = running_q[t];
          read_data[StatusBits*t+StatusFaultStop] = fault_stop_i[t];
          read_data[StatusBits*t+StatusFillWait] = fill_wait_i[t];
          read_data[StatusBits*t+StatusWalkWait] = walk_wait_i[t];
        end
      end
      RegTrainDrops: begin
        read_data[DropsW-1:0] = train_drops_i;
      end
      default: begin
      end
    endcase
  end

  // Redirect and thread state flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      squash_q <= '0;
      fence_i_q <= 1'b0;
      sfence_q <= '0;
      pend_pred_q <= '0;
      pend_fetch_q <= '0;
    end else begin
      running_q <= running_d;
      squash_q <= squash_d;
      fence_i_q <= fence_i_d;
      sfence_q <= sfence_d;
      pend_pred_q <= pend_pred_d;
      pend_fetch_q <= pend_fetch_d;
    end
  end

  // Restart order flops, lower thread first after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Threads; t++) begin
        for (int u = 0; u < Threads; u++) begin
          older_q[t][u] <= t < u;
        end
      end
    end else begin
      older_q <= older_d;
    end
  end

  // Count waits and classify them
  // The classes are registered from the next counts and the next limit, so they match the
  // registered counts in every cycle and no consumer compares against the limit.
  assign aging_limit_d = reg_write && reg_ready_q && reg_addr_i == RegAgingLimit ? aging_write
                                                                                 : aging_limit_q;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      if (wait_q[t] != WaitMax) begin
        wait_step[t] = wait_q[t] + 1'b1;
      end else begin
        wait_step[t] = wait_q[t];
      end
      wait_d[t] = fetch_waiting_i[t] ? wait_step[t] : '0;
      aged_d[t] = wait_d[t] >= WaitW'(aging_limit_d);
      urgent_d[t] = wait_d[t] >= WaitW'(UrgentWait);
    end
  end

  // Rank the next waits pairwise
  // A thread that stops waiting drops to zero, below every thread that keeps waiting, so only
  // the stepped counts are compared and the waiting flags come last.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        wait_more_d[t][u] = fetch_waiting_i[t]
            && (!fetch_waiting_i[u] || wait_step[t] > wait_step[u]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      aged_q <= '0;
      urgent_q <= '0;
    end else begin
      wait_q <= wait_d;
      aged_q <= aged_d;
      urgent_q <= urgent_d;
    end
  end

  // Order threads for fetch in the next cycle
  // Fetch selection ranks threads by class (urgent, restart, aged, then the rest) and inside a
  // class by wait, age or icount. The order is registered here from the next state, so fetch
  // selection only breaks the remaining ties by round robin and holds no compare.
  assign fetch_policy_d = reg_write && reg_ready_q && reg_addr_i == RegCtrl
                          ? fetch_policy_e'(reg_wdata_i[CtrlFetchBit]) : fetch_policy_q;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      if (urgent_d[t]) begin
        fetch_class_d[t] = 2'd3;
      end else if (pend_fetch_d[t]) begin
        fetch_class_d[t] = 2'd2;
      end else if (aged_d[t]) begin
        fetch_class_d[t] = 2'd1;
      end else begin
        fetch_class_d[t] = 2'd0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        if (fetch_class_d[t] != fetch_class_d[u]) begin
          fetch_above_d[t][u] = fetch_class_d[t] > fetch_class_d[u];
        end else if (fetch_class_d[t] == 2'd2) begin
          if (t < u) begin
            fetch_above_d[t][u] = older_d[t][u];
          end else if (t > u) begin
            fetch_above_d[t][u] = !older_d[u][t];
          end else begin
            fetch_above_d[t][u] = 1'b0;
          end
        end else if (fetch_class_d[t] != 2'd0) begin
          fetch_above_d[t][u] = wait_more_d[t][u];
        end else begin
          fetch_above_d[t][u] = fetch_policy_d == FETCH_POLICY_ICOUNT && icount_less_d[t][u];
        end
      end
    end
  end

  // Order threads for fetch as if none were urgent
  // Fetch selection moves a squashed or served urgent thread into the class below Urgent, where
  // it ranks as any other member, so it compares such pairs in this order.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      if (pend_fetch_d[t]) begin
        plain_class_d[t] = 2'd2;
      end else if (aged_d[t]) begin
        plain_class_d[t] = 2'd1;
      end else begin
        plain_class_d[t] = 2'd0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        if (plain_class_d[t] != plain_class_d[u]) begin
          plain_above_d[t][u] = plain_class_d[t] > plain_class_d[u];
        end else if (plain_class_d[t] == 2'd2) begin
          if (t < u) begin
            plain_above_d[t][u] = older_d[t][u];
          end else if (t > u) begin
            plain_above_d[t][u] = !older_d[u][t];
          end else begin
            plain_above_d[t][u] = 1'b0;
          end
        end else if (plain_class_d[t] != 2'd0) begin
          plain_above_d[t][u] = wait_more_d[t][u];
        end else begin
          plain_above_d[t][u] = fetch_policy_d == FETCH_POLICY_ICOUNT && icount_less_d[t][u];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_above_q <= '0;
      fetch_class_q <= '0;
      plain_above_q <= '0;
      plain_class_q <= '0;
    end else begin
      fetch_above_q <= fetch_above_d;
      fetch_class_q <= fetch_class_d;
      plain_above_q <= plain_above_d;
      plain_class_q <= plain_class_d;
    end
  end

  // Rank the predecode restarts on the bus
  // They join the restart class in their squash cycle, behind its other members, and an urgent
  // thread stays urgent. Every other pair keeps its registered order.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      fetch_class[t] = (pd_take[t] && (fetch_class_q[t] != 2'd3)) ? 2'd2 : fetch_class_q[t];
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        fetch_above[t][u] = fetch_above_q[t][u];
        if (pd_take[t] || pd_take[u]) begin
          if (fetch_class[t] != fetch_class[u]) begin
            fetch_above[t][u] = fetch_class[t] > fetch_class[u];
          end else if (fetch_class[t] == 2'd2) begin
            fetch_above[t][u] = restart_older_o[t][u];
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      plain_class[t] = pd_take[t] ? 2'd2 : plain_class_q[t];
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int u = 0; u < Threads; u++) begin
        plain_above[t][u] = plain_above_q[t][u];
        if (pd_take[t] || pd_take[u]) begin
          if (plain_class[t] != plain_class[u]) begin
            plain_above[t][u] = plain_class[t] > plain_class[u];
          end else if (plain_class[t] == 2'd2) begin
            plain_above[t][u] = restart_older_o[t][u];
          end
        end
      end
    end
  end

  // Register block flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_policy_q <= PRED_POLICY_ROUND_ROBIN;
      fetch_policy_q <= FETCH_POLICY_ICOUNT;
      enable_q <= '1;
      aging_limit_q <= AgingLimitReset;
      reg_ready_q <= 1'b0;
      rvalid_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      reg_ready_q <= 1'b1;
      rvalid_q <= reg_read && reg_ready_q;
      if (reg_read && reg_ready_q) begin
        rdata_q <= read_data;
      end
      if (reg_write && reg_ready_q && reg_addr_i == RegCtrl) begin
        pred_policy_q <= pred_policy_e'(reg_wdata_i[CtrlPredMsb:CtrlPredLsb]);
      end
      fetch_policy_q <= fetch_policy_d;
      enable_q <= enabled_next_o;
      aging_limit_q <= aging_limit_d;
    end
  end

  // Outputs
  assign squash_o = squash;
  assign fence_i_o = fence_i_q;
  assign sfence_o = sfence_q;
  assign running_o = running_q;
  assign enabled_o = enable_q;
  assign squash_next_o = be_take;
  assign enabled_next_o = reg_write && reg_ready_q && reg_addr_i == RegThreadEnable
                          ? reg_wdata_i[Threads-1:0] : enable_q;
  assign restart_pred_o = pend_pred;
  assign restart_fetch_o = pend_fetch;
  assign wait_count_o = wait_q;
  assign wait_aged_o = aged_q;
  assign wait_urgent_o = urgent_q;
  assign fetch_above_o = fetch_above;
  assign fetch_plain_above_o = plain_above;
  assign pred_policy_o = pred_policy_q;
  assign fetch_policy_o = fetch_policy_q;
  assign reg_rvalid_o = rvalid_q;
  assign reg_rdata_o = rdata_q;

  // Check the build against the package widths
  if (Cfg.threads != Threads || Cfg.fetch_ports != FetchPorts) begin : g_cfg_check
    $error("mnu_thread_ctl: Cfg does not match the package widths");
  end
  if (Threads * StatusBits > RegDataW) begin : g_status_check
    $error("mnu_thread_ctl: THREAD_STATUS does not fit the register width");
  end

`ifndef SYNTHESIS
  // Each thread's predecode redirect names its own thread
  for (genvar t = 0; t < Threads; t++) begin : g_assert_pd
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pd_redirect_i[t].valid |-> (pd_redirect_i[t].thread == TidW'(t)))
    else $error("predecode redirect of thread %0d names thread %0d", t, pd_redirect_i[t].thread);
  end

  // Only start and stop reach an idle thread
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid && !be_lifecycle |-> running_q[redirect_i.thread])
  else
    $error(
        "back-end redirect of cause %0d for idle thread %0d", redirect_i.cause, redirect_i.thread
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid |-> redirect_i.cause inside {CAUSE_MISPREDICT, CAUSE_TRAP,
          CAUSE_TRAP_RETURN, CAUSE_FENCE_I, CAUSE_SFENCE_VMA, CAUSE_THREAD_START,
          CAUSE_THREAD_STOP})
  else $error("unknown redirect cause");

  // Fence pulses follow their redirect by one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i_d |=> fence_i_o && squash_o[$past(
      redirect_i.thread
  )].backend)
  else $error("fence.i redirect without its pulse");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_i_d |=> !fence_i_o)
  else $error("fence.i pulse without its redirect");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sfence_o.valid |-> squash_o[sfence_o.thread].valid && squash_o[sfence_o.thread].backend)
  else $error("sfence without its squash");

  for (genvar t = 0; t < Threads; t++) begin : g_assert_thread
    // Squash one cycle after a back-end redirect, in the cycle of a predecode one
    assert property (@(posedge clk_i) disable iff (!rst_ni) be_take[t] |=> squash_o[t].valid
        && squash_o[t].backend)
    else $error("thread %0d: back-end redirect without squash", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        squash_o[t].valid |-> pd_take[t] || $past(
        be_take[t]
    ))
    else $error("thread %0d: squash without redirect", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pd_take[t] |-> squash_o[t].valid && !squash_o[t].backend)
    else $error("thread %0d: predecode redirect without squash", t);

    // Stop clears the restart and the run state
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        squash_o[t].stop |-> squash_o[t].valid && squash_o[t].flush && !running_o[t]
            && !restart_pred_o[t] && !restart_fetch_o[t])
    else $error("thread %0d: stop left state behind", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        squash_o[t].valid && !squash_o[t].stop |-> restart_pred_o[t] && restart_fetch_o[t])
    else $error("thread %0d: squash without pending restart", t);

    // Restarts exist only for running threads
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restart_pred_o[t] || restart_fetch_o[t] |-> running_o[t])
    else $error("thread %0d: restart pending while idle", t);

    // Grants only for pending restarts
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restart_pred_grant_i[t] |-> restart_pred_o[t])
    else $error("thread %0d: prediction grant without restart", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restart_fetch_grant_i[t] |-> restart_fetch_o[t] && fetch_issue_i[t] != 2'd0)
    else $error("thread %0d: fetch grant without restart or issue", t);

    // Order is a strict total order
    for (genvar u = 0; u < Threads; u++) begin : g_pair
      if (u != t) begin : g_other
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            restart_older_o[t][u] != restart_older_o[u][t])
        else $error("restart order of %0d and %0d not antisymmetric", t, u);

        for (genvar v = 0; v < Threads; v++) begin : g_third
          if (v != t && v != u) begin : g_distinct
            assert property (@(posedge clk_i) disable iff (!rst_ni)
                restart_older_o[t][u] && restart_older_o[u][v] |-> restart_older_o[t][v])
            else $error("restart order of %0d, %0d, %0d not transitive", t, u, v);
          end
        end
      end
    end
  end

  // The look-ahead enable matches the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> enabled_o == $past(
      enabled_next_o
  ))
  else $error("look-ahead thread enable differs from the next cycle");

  // Ready from the second cycle after reset on
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> reg_ready_o)
  else $error("register port not ready after its first cycle out of reset");

  // Register reads answer in the next cycle only
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_read && reg_ready_o |=> reg_rvalid_o)
  else $error("register read without data");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(reg_read && reg_ready_o) |=> !reg_rvalid_o)
  else $error("register data without read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aging_limit_q >= AgingLimitMin && aging_limit_q <= AgingLimitMax)
  else $error("aging limit outside its range");

  // Classes follow the registered counts
  for (genvar t = 0; t < Threads; t++) begin : g_assert_class
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_aged_o[t] == (wait_q[t] >= WaitW'(aging_limit_q))
        && wait_urgent_o[t] == (wait_q[t] >= WaitW'(UrgentWait)))
    else $error("thread %0d: wait class does not match count %0d", t, wait_q[t]);

    // The fetch order follows the registered state
    for (genvar u = 0; u < Threads; u++) begin : g_assert_order
      logic [1:0] class_t;
      logic [1:0] class_u;
      logic above;

      assign class_t = urgent_q[t] ? 2'd3 : pend_fetch[t] ? 2'd2 : aged_q[t] ? 2'd1 : 2'd0;
      assign class_u = urgent_q[u] ? 2'd3 : pend_fetch[u] ? 2'd2 : aged_q[u] ? 2'd1 : 2'd0;
      assign above = class_t != class_u ? class_t > class_u
                   : class_t == 2'd2 ? restart_older_o[t][u]
                   : class_t != 2'd0 ? wait_q[t] > wait_q[u]
                   : fetch_policy_q == FETCH_POLICY_ICOUNT && icount_q[t] < icount_q[u];

      assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_above_o[t][u] == above)
      else $error("threads %0d and %0d: fetch order does not match the registered state", t, u);

      logic [1:0] plain_t;
      logic [1:0] plain_u;
      logic plain;

      assign plain_t = pend_fetch[t] ? 2'd2 : aged_q[t] ? 2'd1 : 2'd0;
      assign plain_u = pend_fetch[u] ? 2'd2 : aged_q[u] ? 2'd1 : 2'd0;
      assign plain = plain_t != plain_u ? plain_t > plain_u
                   : plain_t == 2'd2 ? restart_older_o[t][u]
                   : plain_t != 2'd0 ? wait_q[t] > wait_q[u]
                   : fetch_policy_q == FETCH_POLICY_ICOUNT && icount_q[t] < icount_q[u];

      assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_plain_above_o[t][u] == plain)
      else $error("threads %0d and %0d: order without urgency does not match the state", t, u);
    end
  end
`endif

endmodule
