// Minuet-IFU shared package

package mnu_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned threads;
    int unsigned ftq_depth;
    int unsigned fetch_ports;
    int unsigned lanes;
    int unsigned l1_rows;
    int unsigned l2_rows;
    int unsigned pred_ways;
    int unsigned ras_depth;
    int unsigned train_queue_depth;
    int unsigned itlb_entries;
    int unsigned walks;
    int unsigned cache_sets;
    int unsigned cache_ways;
    int unsigned cache_banks;
    int unsigned mshrs;
    int unsigned align_windows;
    int unsigned skid_depth;
  } mnu_cfg_t;

  localparam mnu_cfg_t MnuDefaultCfg = '{
      threads: 4,
      ftq_depth: 16,
      fetch_ports: 2,
      lanes: 8,
      l1_rows: 512,
      l2_rows: 2048,
      pred_ways: 4,
      ras_depth: 32,
      train_queue_depth: 8,
      itlb_entries: 48,
      walks: 2,
      cache_sets: 64,
      cache_ways: 8,
      cache_banks: 4,
      mshrs: 8,
      align_windows: 4,
      skid_depth: 8
  };

  // Widths fixed by the architecture
  localparam int unsigned VaW = 48;
  localparam int unsigned PaW = 56;
  localparam int unsigned PpnW = PaW - 12;
  localparam int unsigned VpnW = VaW - 12;
  localparam int unsigned AsidW = 16;
  localparam int unsigned SatpW = 64;
  localparam int unsigned InstW = 32;
  localparam int unsigned WindowBytes = 32;
  localparam int unsigned WindowBits = WindowBytes * 8;
  localparam int unsigned WindowParcels = WindowBytes / 2;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned MaxStreamParcels = 128;
  localparam int unsigned LenW = 8;
  localparam int unsigned HistW = 20;
  localparam int unsigned TargetW = VaW - 1;

  // Widths derived from the default build
  localparam int unsigned Threads = MnuDefaultCfg.threads;
  localparam int unsigned TidW = $clog2(MnuDefaultCfg.threads);
  localparam int unsigned FtqDepth = MnuDefaultCfg.ftq_depth;
  localparam int unsigned FtqIdxW = $clog2(MnuDefaultCfg.ftq_depth);
  localparam int unsigned FetchPorts = MnuDefaultCfg.fetch_ports;
  localparam int unsigned Lanes = MnuDefaultCfg.lanes;
  localparam int unsigned L1IdxW = $clog2(MnuDefaultCfg.l1_rows);
  localparam int unsigned L2IdxW = $clog2(MnuDefaultCfg.l2_rows);
  localparam int unsigned PredWays = MnuDefaultCfg.pred_ways;
  localparam int unsigned PredWayW = $clog2(MnuDefaultCfg.pred_ways);
  localparam int unsigned RasDepth = MnuDefaultCfg.ras_depth;
  localparam int unsigned RasIdxW = $clog2(MnuDefaultCfg.ras_depth);
  localparam int unsigned WalkIdW = $clog2(MnuDefaultCfg.walks);
  localparam int unsigned CacheBanks = MnuDefaultCfg.cache_banks;
  localparam int unsigned BankW = $clog2(MnuDefaultCfg.cache_banks);
  localparam int unsigned BankSets = MnuDefaultCfg.cache_sets / MnuDefaultCfg.cache_banks * 2;
  localparam int unsigned CacheWays = MnuDefaultCfg.cache_ways;
  localparam int unsigned Mshrs = MnuDefaultCfg.mshrs;
  localparam int unsigned AxiIdW = $clog2(MnuDefaultCfg.mshrs);
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned PredTagW = 14;
  localparam int unsigned EpochW = 2;
  localparam int unsigned IcountW = 8;
  localparam int unsigned IcountSumW = 10;
  localparam int unsigned WaitW = 5;
  localparam int unsigned FtqCountW = FtqIdxW + 1;
  localparam int unsigned FtqParcelW = 12;
  localparam int unsigned AlignFreeW = 3;
  localparam int unsigned AlignFreeHotW = 1 << AlignFreeW;
  localparam int unsigned TakeW = $clog2(Lanes + 1);
  localparam int unsigned HeldW = 8;
  localparam int unsigned FtqRdPorts = FetchPorts;

  // Register map (byte offsets)
  localparam logic [7:0] RegCtrl = 8'h00;
  localparam logic [7:0] RegThreadEnable = 8'h04;
  localparam logic [7:0] RegAgingLimit = 8'h08;
  localparam logic [7:0] RegThreadStatus = 8'h0C;
  localparam logic [7:0] RegTrainDrops = 8'h10;
  localparam int unsigned RegAddrW = 8;
  localparam int unsigned RegDataW = 32;
  localparam logic [3:0] AgingLimitReset = 4'd8;
  localparam logic [3:0] AgingLimitMin = 4'd1;
  localparam logic [3:0] AgingLimitMax = 4'd11;
  localparam int unsigned UrgentWait = 8;

  typedef enum logic [1:0] {
    PRED_POLICY_ROUND_ROBIN = 2'd0,
    PRED_POLICY_ICOUNT = 2'd1,
    PRED_POLICY_FTQ_ENTRIES = 2'd2,
    PRED_POLICY_FTQ_INSTS = 2'd3
  } pred_policy_e;

  typedef enum logic {
    FETCH_POLICY_ICOUNT = 1'b0,
    FETCH_POLICY_ROUND_ROBIN = 1'b1
  } fetch_policy_e;

  // Stream end types
  typedef enum logic [2:0] {
    END_FALL = 3'd0,
    END_COND = 3'd1,
    END_JUMP = 3'd2,
    END_CALL = 3'd3,
    END_IJUMP = 3'd4,
    END_ICALL = 3'd5,
    END_RET = 3'd6,
    END_TRAP = 3'd7
  } end_type_e;

  // Redirect causes
  typedef enum logic [2:0] {
    CAUSE_MISPREDICT = 3'd0,
    CAUSE_TRAP = 3'd1,
    CAUSE_TRAP_RETURN = 3'd2,
    CAUSE_FENCE_I = 3'd3,
    CAUSE_SFENCE_VMA = 3'd4,
    CAUSE_THREAD_START = 3'd5,
    CAUSE_THREAD_STOP = 3'd6
  } cause_e;

  typedef enum logic [1:0] {
    FAULT_NONE = 2'd0,
    FAULT_PAGE = 2'd1,
    FAULT_ACCESS = 2'd2
  } fault_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  localparam logic [3:0] SatpModeBare = 4'd0;
  localparam logic [3:0] SatpModeSv39 = 4'd8;
  localparam logic [3:0] SatpModeSv48 = 4'd9;

  // ---------------------------------------------------------------------
  // Port structs of mnu_top
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic valid;
    logic [InstW-1:0] instr;
    logic compressed;
    logic [VaW-1:0] pc;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] ftq_index;
    logic pred_taken;
    fault_e fault;
    logic fault_upper;
  } be_slot_t;

  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] ftq_index;
    logic [VaW-1:0] target;
    cause_e cause;
    end_type_e end_type;
    logic [LenW-1:0] length;
    logic sfence_addr_valid;
    logic [VaW-1:0] sfence_addr;
    logic sfence_asid_valid;
    logic [AsidW-1:0] sfence_asid;
  } redirect_t;

  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] ftq_index;
    logic [LenW-1:0] length;
    logic [VaW-1:0] target;
    end_type_e end_type;
  } retire_t;

  typedef struct packed {
    logic [WalkIdW-1:0] id;
    logic [TidW-1:0] thread;
    logic [VpnW-1:0] vpn;
    logic [SatpW-1:0] satp;
  } ptw_req_t;

  // PTE flag bits in ptw_resp_t.flags
  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteW = 2;
  localparam int unsigned PteX = 3;
  localparam int unsigned PteU = 4;
  localparam int unsigned PteG = 5;
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;

  typedef struct packed {
    logic [WalkIdW-1:0] id;
    fault_e fault;
    logic [PpnW-1:0] ppn;
    logic [1:0] level;
    logic [7:0] flags;
  } ptw_resp_t;

  // ---------------------------------------------------------------------
  // Internal structs
  // ---------------------------------------------------------------------

  // Tagged return-stack pointer: a committed slot or an FTQ call node
  typedef struct packed {
    logic node;
    logic [RasIdxW-1:0] index;
  } ras_ptr_t;

  typedef struct packed {
    logic [HistW-1:0] history;
    ras_ptr_t top;
  } ckpt_t;

  // Squash bus, one per thread
  typedef struct packed {
    logic valid;
    logic backend;
    logic flush;
    logic stop;
    logic [FtqIdxW-1:0] index;
    logic [LenW-1:0] length;
    end_type_e end_type;
    logic [VaW-1:0] target;
  } squash_t;

  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic addr_valid;
    logic [VaW-1:0] addr;
    logic asid_valid;
    logic [AsidW-1:0] asid;
  } sfence_t;

  // Predictor storage
  typedef struct packed {
    logic valid;
    logic [PredTagW-1:0] tag;
    logic [LenW-1:0] length;
    end_type_e end_type;
    logic [1:0] hysteresis;
    logic [TargetW-1:0] target;
  } pred_way_t;

  typedef pred_way_t [PredWays-1:0] pred_set_t;

  typedef enum logic [1:0] {
    PROVIDER_NONE = 2'd0,
    PROVIDER_L1 = 2'd1,
    PROVIDER_L2 = 2'd2
  } provider_e;

  typedef struct packed {
    provider_e provider;
    logic l1_hit;
    logic [PredWayW-1:0] l1_way;
    logic l2_hit;
    logic [PredWayW-1:0] l2_way;
    logic saturated;
    logic hazard;
  } pred_meta_t;

  typedef enum logic [1:0] {
    SLOT_IDLE = 2'd0,
    SLOT_PREDICT = 2'd1,
    SLOT_TRAIN_READ = 2'd2,
    SLOT_TRAIN_WRITE = 2'd3
  } slot_kind_e;

  localparam int unsigned TrainTagW = 3;

  // Training access offered to the predictor
  typedef struct packed {
    logic valid;
    logic write;
    logic forced;
    logic [TrainTagW-1:0] tag;
    logic [VaW-1:0] start;
    logic [HistW-1:0] history;
    logic [L1IdxW-1:0] l1_row;
    logic [L2IdxW-1:0] l2_row;
    logic l1_write;
    logic l2_write;
    pred_set_t l1_set;
    pred_set_t l2_set;
  } train_req_t;

  // P1 slot as chosen by mnu_pred_sel
  typedef struct packed {
    slot_kind_e kind;
    logic restart;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
    logic [VaW-1:0] start;
    logic [HistW-1:0] history;
    logic [L1IdxW-1:0] l1_row;
    logic [L2IdxW-1:0] l2_row;
    train_req_t train;
  } pred_req_t;

  // P3 prediction written to the FTQ
  typedef struct packed {
    logic valid;
    logic restart;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
    logic [VaW-1:0] start;
    logic [HistW-1:0] history;
    logic [LenW-1:0] length;
    logic [VaW-1:0] target;
    end_type_e end_type;
    pred_meta_t meta;
  } pred_result_t;

  // Training read data returned at P3
  typedef struct packed {
    logic valid;
    logic [TrainTagW-1:0] tag;
    pred_set_t l1_set;
    pred_set_t l2_set;
  } train_read_t;

  // Entry leaving the FTQ by retirement, for training and the committed stack
  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
    logic [VaW-1:0] start;
    logic [HistW-1:0] history;
    logic [LenW-1:0] pred_length;
    logic [VaW-1:0] pred_target;
    end_type_e pred_end_type;
    pred_meta_t meta;
    logic [LenW-1:0] length;
    logic [VaW-1:0] target;
    end_type_e end_type;
  } retire_info_t;

  // Rewrite of pointers to a retired call node
  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] node;
    logic [RasIdxW-1:0] slot;
  } ras_rewrite_t;

  // Checkpoint read for a squash
  typedef struct packed {
    logic [VaW-1:0] start;
    ckpt_t ckpt;
  } squash_ckpt_t;

  // FTQ entry read by align and predecode
  typedef struct packed {
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
  } ftq_rd_req_t;

  typedef struct packed {
    logic valid;
    logic length_known;
    logic [VaW-1:0] start;
    logic [LenW-1:0] length;
    logic [VaW-1:0] target;
    end_type_e end_type;
  } ftq_rd_resp_t;

  // One 32-byte fetch request
  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
    logic [EpochW-1:0] epoch;
    logic [VaW-1:5] window;
    logic restart;
    logic speculative;
  } fetch_req_t;

  // FTQ offer per thread: the next windows to fetch
  typedef struct packed {
    fetch_req_t first;
    fetch_req_t second;
  } fetch_offer_t;

  typedef struct packed {
    fetch_req_t req;
    logic [WindowBits-1:0] data;
    fault_e fault;
  } fetch_resp_t;

  typedef enum logic [1:0] {
    STALL_MISS = 2'd0,
    STALL_WALK = 2'd1,
    STALL_FAULT = 2'd2,
    STALL_DROP = 2'd3
  } stall_kind_e;

  // F1 event that rewinds a thread's fetch pointer
  typedef struct packed {
    logic valid;
    stall_kind_e kind;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
    logic [VaW-1:5] window;
  } fetch_stall_t;

  // Fill write of one half line through F0 and F1
  typedef struct packed {
    logic valid;
    logic [BankW-1:0] bank;
  } fill_slot_t;

  // ITLB lookup result in F1
  typedef struct packed {
    logic hit;
    logic miss;
    fault_e fault;
    logic [PpnW-1:0] ppn;
  } itlb_resp_t;

  // Fall-through end inside a 32-bit instruction: the entry grows by one parcel
  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
  } ftq_extend_t;

  // Decode of one parcel position, made in F2
  // The direct target keeps its low bits and a step of -1, 0 or +1 on the bits above them,
  // which no branch or jal offset can carry further.
  localparam int unsigned TargetLowW = 21;
  typedef struct packed {
    logic compressed;
    logic [InstW-1:0] instr;
    end_type_e kind;
    logic [TargetLowW-1:1] target_low;
    logic [1:0] target_step;
  } pd_record_t;

  // End check of a queued instruction against its entry
  typedef struct packed {
    logic redirect;
    logic hold;
    logic stop;
    logic overlong;
    logic pred_taken;
    logic [LenW-1:0] length;
    end_type_e end_type;
    logic [VaW-1:0] target;
  } pd_end_t;

  // Instruction cut out by the aligner
  typedef struct packed {
    logic valid;
    logic [InstW-1:0] raw;
    pd_record_t decoded;
    logic [VaW-1:0] pc;
    logic [FtqIdxW-1:0] index;
    logic [LenW-1:0] offset;
    fault_e fault;
    logic fault_upper;
    logic length_known;
    logic entry_last;
    logic self_redirect;
    end_type_e pred_end_type;
    logic [VaW-1:0] pred_target;
    pd_end_t end_check;
  } align_inst_t;

  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    align_inst_t [Lanes-1:0] inst;
  } align_group_t;

  typedef struct packed {
    logic valid;
    logic [TidW-1:0] thread;
    logic [FtqIdxW-1:0] index;
    logic [LenW-1:0] length;
    end_type_e end_type;
    logic [VaW-1:0] target;
  } pd_redirect_t;

  // ---------------------------------------------------------------------
  // Path history fold and predictor hashes
  // ---------------------------------------------------------------------

  function automatic logic [HistW-1:0] hist_next(logic [HistW-1:0] history, logic [VaW-1:0] start);
    return {history[HistW-3:0], 2'b00} ^ start[HistW:1];
  endfunction

  function automatic logic [L1IdxW-1:0] l1_index(logic [VaW-1:0] start);
    return start[L1IdxW:1];
  endfunction

  function automatic logic [PredTagW-1:0] l1_tag(logic [VaW-1:0] start);
    return start[L1IdxW+PredTagW:L1IdxW+1];
  endfunction

  function automatic logic [L2IdxW-1:0] l2_index(logic [VaW-1:0] start, logic [HistW-1:0] history);
    return start[L2IdxW:1] ^ history[L2IdxW-1:0] ^ L2IdxW'(history[HistW-1:L2IdxW]);
  endfunction

  function automatic logic [PredTagW-1:0] l2_tag(logic [VaW-1:0] start, logic [HistW-1:0] history);
    return start[L2IdxW+PredTagW:L2IdxW+1] ^ {history[6:0], history[HistW-1:HistW-7]};
  endfunction

  function automatic logic [BankW-1:0] window_bank(logic [VaW-1:5] window);
    return window[5+BankW-1:5];
  endfunction

endpackage
