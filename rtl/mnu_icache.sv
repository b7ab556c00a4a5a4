// Instruction cache

module mnu_icache
  import mnu_pkg::*;
#(
  parameter mnu_cfg_t Cfg = MnuDefaultCfg,
  parameter type req_t = fetch_req_t,
  parameter type resp_t = fetch_resp_t,
  parameter type stall_t = fetch_stall_t,
  parameter type tlb_resp_t = itlb_resp_t
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // F0 requests and thread state
  input  req_t [FetchPorts-1:0]               req_i,
  input  logic [Threads-1:0][EpochW-1:0]      epoch_i,
  input  squash_t [Threads-1:0]               squash_i,

  // F1 translation
  input  tlb_resp_t [FetchPorts-1:0]          itlb_i,

  // Fill write slot
  output fill_slot_t                          fill_req_o,
  input  logic                                fill_grant_i,
  input  logic                                fence_i_i,

  // Results
  output resp_t [FetchPorts-1:0]              resp_o,
  output stall_t [FetchPorts-1:0]             stall_o,
  output logic [Threads-1:0]                  fill_wait_o,

  // AXI4 read master
  output logic                                axi_arvalid_o,
  input  logic                                axi_arready_i,
  output logic [AxiIdW-1:0]                   axi_arid_o,
  output logic [PaW-1:0]                      axi_araddr_o,
  output logic [7:0]                          axi_arlen_o,
  output logic [2:0]                          axi_arsize_o,
  output logic [1:0]                          axi_arburst_o,
  output logic [2:0]                          axi_arprot_o,
  input  logic                                axi_rvalid_i,
  output logic                                axi_rready_o,
  input  logic [AxiIdW-1:0]                   axi_rid_i,
  input  logic [AxiDataW-1:0]                 axi_rdata_i,
  input  logic [1:0]                          axi_rresp_i,
  input  logic                                axi_rlast_i
);

  localparam int unsigned Ways = Cfg.cache_ways;
  localparam int unsigned WayW = $clog2(Cfg.cache_ways);
  localparam int unsigned TreeW = Cfg.cache_ways - 1;
  localparam int unsigned SetW = $clog2(Cfg.cache_sets);
  localparam int unsigned Rows = Cfg.cache_sets / 2;
  localparam int unsigned RowW = SetW - 1;
  localparam int unsigned Banks = CacheBanks;
  localparam int unsigned Entries = Cfg.mshrs;
  localparam int unsigned LineOffW = $clog2(LineBytes);
  localparam int unsigned LineW = PaW - LineOffW;
  localparam int unsigned HalfBit = $clog2(WindowBytes);
  localparam int unsigned SetMsb = LineOffW + SetW - 1;

  typedef enum logic [2:0] {
    LOOKUP_NONE,
    LOOKUP_HIT,
    LOOKUP_WALK,
    LOOKUP_FAULT,
    LOOKUP_MISS
  } lookup_e;

  // Miss state shared with the entry file
  logic [Entries-1:0] mshr_valid;
  logic [Entries-1:0][LineW-1:0] mshr_line;
  logic [Entries-1:0][WayW-1:0] mshr_way;
  logic [Entries-1:0] mshr_dropped;
  logic [Entries-1:0][1:0] mshr_written;
  logic [Entries-1:0][1:0] mshr_error;
  logic [Entries-1:0] mshr_fill_free;
  logic [Entries-1:0] mshr_drop_free;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] mshr_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Entries-1:0][1:0] waiters_held;
  logic [Entries-1:0][1:0] waiters;

  logic [AxiIdW-1:0] fill_id;
  logic fill_half;
  logic fill_error;
  logic [WayW-1:0] fill_way;
  // verilator lint_off UNUSEDSIGNAL
  // The line's lowest set bit reaches the banks through fill_req_o.bank.
  logic [LineW-1:0] fill_line;
  // verilator lint_on UNUSEDSIGNAL
  logic [WindowBits-1:0] fill_data;
  logic fill_write;

  assign fill_write = fill_grant_i && fill_req_o.valid;

  // ---------------------------------------------------------------------
  // F0: address the banks
  // ---------------------------------------------------------------------

  logic [Banks-1:0][Ways-1:0][WindowBits-1:0] data_rdata;
  logic [Banks-1:0][Ways-1:0][PpnW-1:0] tag_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    mnu_icache_bank #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .Bank (b)
    ) u_bank (
      .clk_i       (clk_i),
      .req_i       (req_i),
      .fill_write_i(fill_write),
      .fill_bank_i (fill_req_o.bank),
      .fill_way_i  (fill_way),
      .fill_row_i  (fill_line[SetW-1:1]),
      .fill_data_i (fill_data),
      .fill_tag_i  (fill_line[LineW-1:SetW]),
      .data_o      (data_rdata[b]),
      .tag_o       (tag_rdata[b])
    );
  end

  req_t [FetchPorts-1:0] f1_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_req_q <= '0;
    end else begin
      f1_req_q <= req_i;
    end
  end

  // ---------------------------------------------------------------------
  // F1: compare tags and decide each port
  // ---------------------------------------------------------------------

  logic [Banks-1:0][Rows-1:0][Ways-1:0] valid_q;
  logic [Banks-1:0][Rows-1:0][Ways-1:0] valid;
  logic [Banks-1:0][Rows-1:0][Ways-1:0] valid_d;
  logic [Threads-1:0] fault_valid;
  logic [Threads-1:0][VaW-1:5] fault_window;

  logic [FetchPorts-1:0][TidW-1:0] thread;
  logic [FetchPorts-1:0] current;
  logic [FetchPorts-1:0] squashed;
  logic [FetchPorts-1:0] live;
  logic [FetchPorts-1:0][BankW-1:0] bank;
  logic [FetchPorts-1:0][RowW-1:0] row;
  logic [FetchPorts-1:0][SetW-1:0] set;
  logic [FetchPorts-1:0] half;
  logic [FetchPorts-1:0][LineW-1:0] line;
  logic [FetchPorts-1:0][Ways-1:0] tag_equal;
  logic [FetchPorts-1:0][Ways-1:0] hit_way;
  logic [FetchPorts-1:0][WayW-1:0] hit_index;
  logic [FetchPorts-1:0][WindowBits-1:0] hit_data;
  logic [FetchPorts-1:0][Ways-1:0] busy;
  logic [FetchPorts-1:0][Ways-1:0] reusable;
  logic [FetchPorts-1:0][Entries-1:0] join_match;
  logic [FetchPorts-1:0] join_found;
  logic [FetchPorts-1:0] join_done;
  logic [FetchPorts-1:0] join_failed;
  logic [FetchPorts-1:0][AxiIdW-1:0] join_id;
  logic [FetchPorts-1:0] record_match;
  lookup_e [FetchPorts-1:0] lookup_open;
  lookup_e [FetchPorts-1:0] lookup;
  fault_e [FetchPorts-1:0] lookup_fault;

  for (genvar p = 0; p < FetchPorts; p++) begin : g_lookup
    logic [Ways-1:0] valid_here;
    logic [Ways-1:0] valid_other;

    assign thread[p] = f1_req_q[p].thread;
    assign current[p] = f1_req_q[p].valid && f1_req_q[p].epoch == epoch_i[thread[p]];
    assign squashed[p] = squash_i[thread[p]].valid;
    assign live[p] = current[p] && !squashed[p];
    assign bank[p] = window_bank(f1_req_q[p].window);
    assign row[p] = f1_req_q[p].window[SetMsb:LineOffW+1];
    assign set[p] = f1_req_q[p].window[SetMsb:LineOffW];
    assign half[p] = f1_req_q[p].window[HalfBit];
    assign line[p] = {itlb_i[p].ppn, set[p]};

    // Compare all ways of the bank
    assign valid_here = valid[bank[p]][row[p]];
    assign valid_other = valid[bank[p]^BankW'(1)][row[p]];
    for (genvar w = 0; w < Ways; w++) begin : g_way
      assign tag_equal[p][w] = tag_rdata[bank[p]][w] == itlb_i[p].ppn;
    end
    assign hit_way[p] = tag_equal[p] & valid_here;

    always_comb begin
      hit_data[p] = '0;
      hit_index[p] = '0;
      for (int w = 0; w < Ways; w++) begin
        if (hit_way[p][w]) begin
          hit_data[p] |= data_rdata[bank[p]][w];
          hit_index[p] |= WayW'(w);
        end
      end
    end

    // Find the entry holding the line and the ways entries are filling
    always_comb begin
      busy[p] = '0;
      join_id[p] = '0;
      for (int m = 0; m < Entries; m++) begin
        join_match[p][m] = mshr_valid[m] && mshr_line[m] == line[p];
        if (join_match[p][m]) begin
          join_id[p] |= AxiIdW'(m);
        end
        if (mshr_valid[m] && mshr_line[m][SetW-1:0] == set[p]) begin
          busy[p][mshr_way[m]] = 1'b1;
        end
      end
    end
    assign join_found[p] = |join_match[p];

    // Read the joined entry's half through the match itself, which is one-hot, instead of
    // through its encoded ID. The half that this cycle's fill writes is read alongside, and the
    // late fill grant only adds it at the end.
    always_comb begin
      logic held_done;
      logic held_failed;
      logic fill_done;
      logic fill_failed;
      held_done = 1'b0;
      held_failed = 1'b0;
      fill_done = 1'b0;
      fill_failed = 1'b0;
      for (int m = 0; m < Entries; m++) begin
        if (join_match[p][m] && !mshr_dropped[m]) begin
          if (mshr_written[m][half[p]]) begin
            held_done = 1'b1;
            held_failed |= mshr_error[m][half[p]];
          end
          if (fill_id == AxiIdW'(m) && fill_half == half[p]) begin
            fill_done = 1'b1;
            fill_failed |= mshr_error[m][half[p]];
          end
        end
      end
      join_done[p] = held_done || (fill_write && fill_done);
      join_failed[p] = held_failed || (fill_write && fill_failed);
    end

    // Refill the way that still holds the other half of this line. Another way would leave that
    // half valid twice once the new fill lands.
    assign reusable[p] = tag_equal[p] & valid_other & ~busy[p];

    assign record_match[p] = fault_valid[thread[p]] && fault_window[thread[p]] == f1_req_q[p].window;

    // Classify the lookup of a current window, and take the squash last
    always_comb begin
      lookup_open[p] = LOOKUP_NONE;
      lookup_fault[p] = FAULT_NONE;
      if (current[p]) begin
        if (itlb_i[p].miss || !(itlb_i[p].hit || itlb_i[p].fault != FAULT_NONE)) begin
          lookup_open[p] = LOOKUP_WALK;
        end else if (itlb_i[p].fault != FAULT_NONE) begin
          lookup_open[p] = LOOKUP_FAULT;
          lookup_fault[p] = itlb_i[p].fault;
        end else if (record_match[p]) begin
          lookup_open[p] = LOOKUP_FAULT;
          lookup_fault[p] = FAULT_ACCESS;
        end else if (|hit_way[p]) begin
          lookup_open[p] = LOOKUP_HIT;
        end else begin
          lookup_open[p] = LOOKUP_MISS;
        end
      end
    end
    assign lookup[p] = squashed[p] ? LOOKUP_NONE : lookup_open[p];
  end

  // Pick the two lowest free entries
  logic first_free_valid;
  logic [AxiIdW-1:0] first_free;
  logic [Entries-1:0] first_free_entry;
  logic second_free_valid;
  logic [AxiIdW-1:0] second_free;
  logic [Entries-1:0] second_free_entry;

  always_comb begin
    first_free_valid = 1'b0;
    first_free = '0;
    first_free_entry = '0;
    second_free_valid = 1'b0;
    second_free = '0;
    second_free_entry = '0;
    for (int m = 0; m < Entries; m++) begin
      if (!mshr_valid[m]) begin
        if (!first_free_valid) begin
          first_free_valid = 1'b1;
          first_free = AxiIdW'(m);
          first_free_entry[m] = 1'b1;
        end else if (!second_free_valid) begin
          second_free_valid = 1'b1;
          second_free = AxiIdW'(m);
          second_free_entry[m] = 1'b1;
        end
      end
    end
  end

  // Choose both victims together, the second avoiding the first's new entry
  logic [FetchPorts-1:0][TreeW-1:0] tree;
  logic first_alloc;
  logic first_found;
  logic [WayW-1:0] first_plru;
  logic first_can;
  logic [WayW-1:0] first_victim;
  logic [Ways-1:0] second_reusable;
  logic second_can;
  logic [WayW-1:0] second_victim;

  mnu_icache_victim #(
    .Cfg(Cfg)
  ) u_first_victim (
    .tree_i (tree[0]),
    .avail_i(~busy[0]),
    .found_o(first_found),
    .way_o  (first_plru)
  );

  always_comb begin
    first_victim = first_plru;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (reusable[0][w]) begin
        first_victim = WayW'(w);
      end
    end
  end
  assign first_can = first_found || |reusable[0];
  assign first_alloc = lookup[0] == LOOKUP_MISS && !join_found[0] && first_free_valid && first_can;

  // Choose port 1's victim twice, beside port 0's new entry and alone. Port 0's allocation waits on
  // the translation and only picks between the two, which keeps it off the front of port 1's
  // victim choice and allocation.
  logic same_set;
  logic [Ways-1:0] first_victim_way;
  logic [Ways-1:0] beside_exclude;
  logic [Ways-1:0] beside_reusable;
  logic [Ways-1:0] beside_found_each;
  logic [Ways-1:0][WayW-1:0] beside_plru_each;
  logic beside_found;
  logic [WayW-1:0] beside_plru;
  logic beside_can;
  logic [WayW-1:0] beside_victim;
  logic alone_found;
  logic [WayW-1:0] alone_plru;
  logic alone_can;
  logic [WayW-1:0] alone_victim;

  assign same_set = set[1] == set[0];

  // Name port 0's victim one-hot
  always_comb begin
    first_victim_way = '0;
    first_victim_way[first_plru] = 1'b1;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (reusable[0][w]) begin
        first_victim_way = Ways'(1) << w;
      end
    end
  end

  assign beside_exclude = same_set ? first_victim_way : '0;
  assign beside_reusable = reusable[1] & ~beside_exclude;

  // Walk port 1's tree once without each way, from registers alone, so port 0's victim only
  // selects a finished walk instead of starting one
  for (genvar e = 0; e < Ways; e++) begin : g_beside
    mnu_icache_victim #(
      .Cfg(Cfg)
    ) u_beside_victim (
      .tree_i (tree[1]),
      .avail_i(~busy[1] & ~(Ways'(1) << e)),
      .found_o(beside_found_each[e]),
      .way_o  (beside_plru_each[e])
    );
  end

  mnu_icache_victim #(
    .Cfg(Cfg)
  ) u_alone_victim (
    .tree_i (tree[1]),
    .avail_i(~busy[1]),
    .found_o(alone_found),
    .way_o  (alone_plru)
  );

  // Select the walk without port 0's victim in a shared set
  always_comb begin
    beside_found = alone_found;
    beside_plru = alone_plru;
    if (same_set) begin
      beside_found = |(beside_found_each & first_victim_way);
      beside_plru = '0;
      for (int e = 0; e < Ways; e++) begin
        if (first_victim_way[e]) begin
          beside_plru |= beside_plru_each[e];
        end
      end
    end
  end

  always_comb begin
    beside_victim = beside_plru;
    alone_victim = alone_plru;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (beside_reusable[w]) begin
        beside_victim = WayW'(w);
      end
      if (reusable[1][w]) begin
        alone_victim = WayW'(w);
      end
    end
  end
  assign beside_can = beside_found || |beside_reusable;
  assign alone_can = alone_found || |reusable[1];

  // Select port 1's victim by port 0's allocation
  assign second_reusable = first_alloc ? beside_reusable : reusable[1];
  assign second_victim = first_alloc ? beside_victim : alone_victim;
  assign second_can = first_alloc ? beside_can : alone_can;

  // Resolve misses, kills and waits
  logic [FetchPorts-1:0] killed;
  logic [FetchPorts-1:0] alloc;
  logic [FetchPorts-1:0][AxiIdW-1:0] alloc_id;
  logic [FetchPorts-1:0][WayW-1:0] alloc_way;
  logic [FetchPorts-1:0] wait_set;
  logic [FetchPorts-1:0] wait_any;
  logic [FetchPorts-1:0][AxiIdW-1:0] wait_id;
  logic [FetchPorts-1:0] resp_valid;
  fault_e [FetchPorts-1:0] resp_fault;

  always_comb begin
    killed = '0;
    alloc = '0;
    alloc_id = '0;
    alloc_way = '0;
    wait_set = '0;
    wait_any = '0;
    wait_id = '0;
    resp_fault = '{default: FAULT_NONE};
    stall_o = '0;

    // Kill the younger window of a thread that stalls on port 0
    if (lookup[0] != LOOKUP_NONE && lookup[0] != LOOKUP_HIT && thread[1] == thread[0]) begin
      killed[1] = 1'b1;
    end

    for (int p = 0; p < FetchPorts; p++) begin
      logic speculative;
      logic joined;
      logic [AxiIdW-1:0] target;
      logic done;
      logic failed;
      stall_kind_e kind;
      logic stall;

      speculative = f1_req_q[p].speculative;
      joined = 1'b0;
      target = '0;
      done = 1'b0;
      failed = 1'b0;
      kind = STALL_MISS;
      stall = 1'b0;

      if (!killed[p]) begin
        unique case (lookup[p])
          LOOKUP_WALK: begin
            stall = 1'b1;
            kind = STALL_WALK;
          end
          LOOKUP_FAULT: begin
            stall = 1'b1;
            kind = STALL_FAULT;
            resp_fault[p] = lookup_fault[p];
          end
          LOOKUP_MISS: begin
            stall = 1'b1;
            kind = STALL_MISS;

            // Join a live entry, the other port's new entry, or allocate
            if (join_found[p]) begin
              joined = 1'b1;
              target = join_id[p];
            end else if (p == 1 && alloc[0] && line[1] == line[0]) begin
              joined = 1'b1;
              target = alloc_id[0];
            end else if (p == 0) begin
              alloc[p] = first_alloc;
              alloc_id[p] = first_free;
              alloc_way[p] = first_victim;
            end else begin
              alloc[p] = (alloc[0] ? second_free_valid : first_free_valid) && second_can;
              alloc_id[p] = alloc[0] ? second_free : first_free;
              alloc_way[p] = second_victim;
            end

            // A joined half that is written, or written now, needs no wait
            done = join_done[p];
            failed = join_failed[p];

            if (failed) begin
              kind = STALL_FAULT;
              resp_fault[p] = FAULT_ACCESS;
            end else if (!speculative && !done) begin
              wait_set[p] = 1'b1;
              wait_any[p] = !joined && !alloc[p];
              wait_id[p] = joined ? target : alloc_id[p];
            end
          end
          default: begin
          end
        endcase
      end

      // Name the window from the F1 register whether or not it stalls
      // Only the valid bit and kind wait for the lookup, so the FTQ can locate the
      // window ahead of them.
      stall_o[p].thread = thread[p];
      stall_o[p].index = f1_req_q[p].index;
      stall_o[p].window = f1_req_q[p].window;
      if (stall) begin
        stall_o[p].valid = 1'b1;
        stall_o[p].kind = speculative ? STALL_DROP : kind;
      end
    end
  end

  // Answer a hit, and a fault or a failed join unless the window is speculative. The answer is
  // worked out as if no squash came and the squash is applied last, because the squash arrives late
  // and these bits enable every data register.
  logic [FetchPorts-1:0] resp_open;

  always_comb begin
    for (int p = 0; p < FetchPorts; p++) begin
      unique case (lookup_open[p])
        LOOKUP_HIT: resp_open[p] = 1'b1;
        LOOKUP_FAULT: resp_open[p] = !f1_req_q[p].speculative;
        LOOKUP_MISS: resp_open[p] = join_failed[p] && !f1_req_q[p].speculative;
        default: resp_open[p] = 1'b0;
      endcase
    end

    // Kill port 1 behind a stall of its thread on port 0. Port 0 is read without the squash, which
    // is safe because a squash of the shared thread clears port 1 as well.
    if (lookup_open[0] != LOOKUP_NONE && lookup_open[0] != LOOKUP_HIT && thread[1] == thread[0])
    begin
      resp_open[1] = 1'b0;
    end
  end

  assign resp_valid = resp_open & ~squashed;

  // Name each port's new entry one-hot, so the MSHRs decode no ID
  logic [FetchPorts-1:0][Entries-1:0] alloc_entry;

  always_comb begin
    alloc_entry = '0;
    if (alloc[0]) begin
      alloc_entry[0] = first_free_entry;
    end
    if (alloc[1]) begin
      alloc_entry[1] = alloc[0] ? second_free_entry : first_free_entry;
    end
  end

  // The miss registers read the waiters of an entry only at the end of a dropped burst. A dropped
  // entry gains a waiter in F1 only by a join that is neither done nor failed, so its new waiters
  // are taken from the join match alone. This keeps the victim choice, the allocation and the fill
  // grant off the paths into the entry registers.
  always_comb begin
    waiters = waiters_held;
    for (int p = 0; p < FetchPorts; p++) begin
      if (!killed[p] && lookup[p] == LOOKUP_MISS && !f1_req_q[p].speculative) begin
        for (int m = 0; m < Entries; m++) begin
          if (join_match[p][m] && mshr_dropped[m]) begin
            waiters[m][half[p]] = 1'b1;
          end
        end
      end
    end
  end

  // Register the window for the aligner
  req_t [FetchPorts-1:0] resp_req_q;
  fault_e [FetchPorts-1:0] resp_fault_q;
  logic [FetchPorts-1:0][WindowBits-1:0] resp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_req_q <= '0;
      resp_fault_q <= '{default: FAULT_NONE};
    end else begin
      for (int p = 0; p < FetchPorts; p++) begin
        resp_req_q[p] <= f1_req_q[p];
        resp_req_q[p].valid <= resp_valid[p];
        resp_fault_q[p] <= resp_fault[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < FetchPorts; p++) begin
      if (resp_valid[p]) begin
        resp_data_q[p] <= hit_data[p];
      end
    end
  end

  for (genvar p = 0; p < FetchPorts; p++) begin : g_resp
    assign resp_o[p].req = resp_req_q[p];
    assign resp_o[p].data = resp_data_q[p];
    assign resp_o[p].fault = resp_fault_q[p];
  end

  // ---------------------------------------------------------------------
  // Valid bits and replacement
  // ---------------------------------------------------------------------

  logic [FetchPorts-1:0] touch;
  logic [FetchPorts-1:0][WayW-1:0] touch_way;

  // Merge the victim and the hit way without a select on the allocation. A miss has no hit way,
  // and a hit leaves its victim at zero.
  for (genvar p = 0; p < FetchPorts; p++) begin : g_touch
    assign touch[p] = (lookup[p] == LOOKUP_HIT && !killed[p]) || alloc[p];
    assign touch_way[p] = alloc_way[p] | hit_index[p];
  end

  mnu_icache_plru #(
    .Cfg(Cfg)
  ) u_plru (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .touch_valid_i(touch),
    .touch_set_i  (set),
    .touch_way_i  (touch_way),
    .read_set_i   (set),
    .tree_o       (tree)
  );

  // Mark allocations that refill the way of their line's good half. A reusable way is always the
  // victim, so any reusable way marks it.
  logic [FetchPorts-1:0] alloc_keep;

  assign alloc_keep[0] = |reusable[0];
  assign alloc_keep[1] = |second_reusable;

  // The victims of new entries are registered and cleared one cycle later, so the F1 allocation
  // ends at these flops instead of the valid bits. The view is what the bits would have held, and
  // the lookup reads it.
  logic [FetchPorts-1:0] clear_q;
  logic [FetchPorts-1:0][SetW-1:0] clear_set_q;
  logic [FetchPorts-1:0] clear_half_q;
  logic [FetchPorts-1:0][WayW-1:0] clear_way_q;
  logic [FetchPorts-1:0] clear_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
      clear_set_q <= '0;
      clear_half_q <= '0;
      clear_way_q <= '0;
      clear_keep_q <= '0;
    end else begin
      clear_q <= alloc;
      clear_set_q <= set;
      clear_half_q <= half;
      clear_way_q <= alloc_way;
      clear_keep_q <= alloc_keep;
    end
  end

  // Clear both halves of last cycle's victims. A refill for a failed half leaves the good half
  // valid, so its readers keep hitting while the failed half is retried.
  always_comb begin
    valid = valid_q;
    for (int p = 0; p < FetchPorts; p++) begin
      logic [RowW-1:0] clear_row;
      clear_row = clear_set_q[p][SetW-1:1];
      if (clear_q[p]) begin
        valid[{clear_set_q[p][0], clear_half_q[p]}][clear_row][clear_way_q[p]] = 1'b0;
        if (!clear_keep_q[p]) begin
          valid[{clear_set_q[p][0], !clear_half_q[p]}][clear_row][clear_way_q[p]] = 1'b0;
        end
      end
    end
  end

  // Set a filled half, clear all on fence.i. A failed half is written too, so its tag copy names
  // the line, but it stays invalid. The retry burst rewrites that half with the same bytes, and
  // clears it if it fails this time.
  always_comb begin
    valid_d = valid;
    if (fill_write) begin
      valid_d[fill_req_o.bank][fill_line[SetW-1:1]][fill_way] = !fill_error;
    end
    if (fence_i_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // ---------------------------------------------------------------------
  // Miss entries and waits
  // ---------------------------------------------------------------------

  mnu_icache_mshr #(
    .Cfg(Cfg)
  ) u_mshr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_entry_i(alloc_entry),
    .alloc_line_i (line),
    .alloc_way_i  (alloc_way),
    .alloc_half_i (half),
    .fence_i_i    (fence_i_i),
    .waiters_i    (waiters),
    .valid_o      (mshr_valid),
    .line_o       (mshr_line),
    .way_o        (mshr_way),
    .dropped_o    (mshr_dropped),
    .written_o    (mshr_written),
    .error_o      (mshr_error),
    .fill_free_o  (mshr_fill_free),
    .drop_free_o  (mshr_drop_free),
    .fill_req_o   (fill_req_o),
    .fill_grant_i (fill_grant_i),
    .fill_id_o    (fill_id),
    .fill_half_o  (fill_half),
    .fill_error_o (fill_error),
    .fill_way_o   (fill_way),
    .fill_line_o  (fill_line),
    .fill_data_o  (fill_data),
    .axi_arvalid_o(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_arid_o   (axi_arid_o),
    .axi_araddr_o (axi_araddr_o),
    .axi_arlen_o  (axi_arlen_o),
    .axi_arsize_o (axi_arsize_o),
    .axi_arburst_o(axi_arburst_o),
    .axi_arprot_o (axi_arprot_o),
    .axi_rvalid_i (axi_rvalid_i),
    .axi_rready_o (axi_rready_o),
    .axi_rid_i    (axi_rid_i),
    .axi_rdata_i  (axi_rdata_i),
    .axi_rresp_i  (axi_rresp_i),
    .axi_rlast_i  (axi_rlast_i)
  );

  // Join both kinds of free for the testbench, which reads them from here
  assign mshr_free = mshr_fill_free | mshr_drop_free;

  logic [FetchPorts-1:0][VaW-1:5] wait_window;

  for (genvar p = 0; p < FetchPorts; p++) begin : g_wait_window
    assign wait_window[p] = f1_req_q[p].window;
  end

  mnu_icache_wait #(
    .Cfg(Cfg)
  ) u_wait (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .set_valid_i     (wait_set),
    .set_thread_i    (thread),
    .set_any_i       (wait_any),
    .set_id_i        (wait_id),
    .set_half_i      (half),
    .set_window_i    (wait_window),
    .grant_i         (fill_write),
    .grant_id_i      (fill_id),
    .grant_half_i    (fill_half),
    .grant_error_i   (fill_error),
    .fill_free_i     (mshr_fill_free),
    .drop_free_i     (mshr_drop_free),
    .squash_i        (squash_i),
    .fill_wait_o     (fill_wait_o),
    .waiters_o       (waiters_held),
    .fault_valid_o   (fault_valid),
    .fault_window_o  (fault_window)
  );

  // Check the build's cache fields
  if (Cfg.cache_sets * LineBytes != 1 << (PaW - PpnW)) begin : g_sets_check
    $error(
        "mnu_icache: cache_sets must be %0d, so the set index lies in the page offset",
        (1 << (PaW - PpnW)) / LineBytes
    );
  end
  if (Cfg.cache_ways < 2 || Cfg.cache_ways > 8 || (Cfg.cache_ways & (Cfg.cache_ways - 1)) != 0)
  begin : g_ways_check
    $error("mnu_icache: cache_ways must be 2, 4 or 8");
  end
  if (Cfg.cache_banks != CacheBanks) begin : g_banks_check
    $error("mnu_icache: cache_banks must be %0d", CacheBanks);
  end
  if (Cfg.mshrs < 2 || Cfg.mshrs > 1 << AxiIdW) begin : g_mshrs_check
    $error("mnu_icache: mshrs must be 2 to %0d", 1 << AxiIdW);
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample the asynchronous reset for disable iff only.
  a_f0_banks_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i[0].valid && req_i[1].valid |-> window_bank(
      req_i[0].window
  ) != window_bank(
      req_i[1].window
  ));

  for (genvar p = 0; p < FetchPorts; p++) begin : g_check
    a_fill_bank_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write && req_i[p].valid |-> window_bank(
        req_i[p].window
    ) != fill_req_o.bank);

    a_single_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live[p] |-> $onehot0(hit_way[p]));

    a_tlb_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live[p] |-> itlb_i[p].hit || itlb_i[p].miss || itlb_i[p].fault != FAULT_NONE);

    a_no_fetch_while_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live[p] |-> !fill_wait_o[thread[p]]);

    a_single_join :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(join_match[p]));

    a_resp_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid[p] |=> resp_o[p].req.valid);
  end

  a_victims_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc[0] && alloc[1] && set[0] == set[1] |-> alloc_way[0] != alloc_way[1]);

  // A line keeps one way: a refill goes to the one way that still holds its other half
  a_refill_own_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc[0] && |reusable[0] |-> reusable[0] == Ways'(1) << alloc_way[0]);

  a_refill_own_way_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc[1] && |second_reusable |-> second_reusable == Ways'(1) << alloc_way[1]);

  // Port 1 leaves the way of its good half only to port 0's new entry
  a_refill_own_way_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc[1] && |reusable[1] && !(alloc[0] && set[0] == set[1] && reusable[1][alloc_way[0]])
    |-> reusable[1][alloc_way[1]]);

  a_alloc_new_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc[0] && alloc[1] |-> line[0] != line[1]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
