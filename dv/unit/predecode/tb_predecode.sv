// Predecode unit testbench

module tb_predecode;
  import mnu_pkg::*;
  import tb_util_pkg::*;
  import tb_predecode_rvc_pkg::*;
  import tb_predecode_ref_pkg::*;

  localparam int RandomGroups = 60000;
  localparam int ResetAtGroup = 20000;
  localparam int MaxReports = 20;

  logic clk;
  logic rst_n;

  align_group_t group;
  be_slot_t [Lanes-1:0] slot;
  logic [TakeW-1:0] take;
  pd_redirect_t redirect;

  logic [15:0] sweep_parcel;
  logic [InstW-1:0] sweep_instr;

  rvc_model rvc;
  predecode_ref reference;

  // Decode each lane's position as F2 does, then check the group
  align_group_t decoded_group;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_decode
    pd_record_t record;

    mnu_predecode u_dut_position (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .parcels_i(group.inst[lane].raw),
      .pc_i     (group.inst[lane].pc[TargetLowW-1:0]),
      .record_o (record)
    );

    // Check the lane against its entry as F3 does
    align_inst_t cut;
    pd_end_t lane_end;

    always_comb begin
      cut = group.inst[lane];
      cut.decoded = record;
    end

    // Build the fall-through and the direct target from the PC, as the aligner does from its window
    logic [VaW-1:0] next_pc;
    logic [VaW-1:0] direct_target;

    always_comb begin
      next_pc = cut.pc + (cut.decoded.compressed ? VaW'(2) : VaW'(4));
      direct_target = {
        cut.pc[VaW-1:TargetLowW] + {{(VaW - TargetLowW - 2) {cut.decoded.target_step[1]}},
                                    cut.decoded.target_step},
        cut.decoded.target_low,
        1'b0
      };
    end

    mnu_pd_end u_dut_end (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .inst_i         (cut),
      .next_pc_i      (next_pc),
      .direct_target_i(direct_target),
      .end_o          (lane_end)
    );

    always_comb begin
      decoded_group.inst[lane] = cut;
      decoded_group.inst[lane].end_check = lane_end;
    end
  end

  assign decoded_group.valid = group.valid;
  assign decoded_group.thread = group.thread;

  mnu_pd_check u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .group_i(decoded_group),
    .slot_o (slot),
    .take_o (take)
  );

  // Read the redirect that the stored checks of the accepted prefix carry, as F3 raises it
  always_comb begin
    logic open;
    open = 1'b1;
    redirect = '0;
    redirect.thread = decoded_group.thread;
    for (int k = 0; k < Lanes; k++) begin
      if (open && decoded_group.valid && decoded_group.inst[k].valid
          && (decoded_group.inst[k].end_check.overlong
              || (slot[k].valid && decoded_group.inst[k].end_check.redirect))) begin
        redirect.valid = 1'b1;
        redirect.index = decoded_group.inst[k].index;
        redirect.length = decoded_group.inst[k].end_check.length;
        redirect.end_type = decoded_group.inst[k].end_check.end_type;
        redirect.target = decoded_group.inst[k].end_check.target;
        open = 1'b0;
      end
      open = open && slot[k].valid && !decoded_group.inst[k].end_check.stop;
    end
  end

  mnu_rvc_expand u_sweep (
    .parcel_i(sweep_parcel),
    .instr_o (sweep_instr)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Pools of compressed encodings, sorted by the reference model
  bit [15:0] pool_plain[$];
  bit [15:0] pool_reserved[$];
  bit [15:0] pool_cond[$];
  bit [15:0] pool_jump[$];
  bit [15:0] pool_ijump[$];
  bit [15:0] pool_ret[$];
  bit [15:0] pool_icall[$];

  // Encoders for 32-bit stimulus
  function automatic bit [31:0] enc_jal(bit [4:0] rd, longint offset);
    bit [20:0] imm;
    imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  function automatic bit [31:0] enc_branch(bit [2:0] funct3, bit [4:0] rs1, bit [4:0] rs2,
                                           longint offset);
    bit [12:0] imm;
    imm = 13'(offset);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic bit [31:0] enc_jalr(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return {imm, rs1, 3'b000, rd, 7'b1100111};
  endfunction

  function automatic bit [31:0] enc_addi(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return {imm, rs1, 3'b000, rd, 7'b0010011};
  endfunction

  function automatic bit [15:0] pick(ref bit [15:0] pool[$]);
    return pool[$urandom_range(pool.size() - 1)];
  endfunction

  function automatic bit [4:0] random_register();
    int choice;
    choice = $urandom_range(9);
    if (choice < 3) return 5'd0;
    if (choice < 5) return 5'd1;
    if (choice < 7) return 5'd5;
    return 5'($urandom_range(31));
  endfunction

  function automatic bit [31:0] random_plain32();
    bit [31:0] word;
    int choice;
    choice = $urandom_range(19);
    if (choice == 0) begin
      return enc_branch(3'($urandom_range(2, 3)), 5'($urandom), 5'($urandom),
                        longint'($urandom_range(4095)) - 2048);
    end
    if (choice == 1) begin
      word = enc_jalr(random_register(), random_register(), 12'($urandom));
      word[14:12] = 3'($urandom_range(1, 7));
      return word;
    end
    do begin
      word = $urandom;
      word[1:0] = 2'b11;
    end while (word[6:0] inside {7'b1100011, 7'b1101111, 7'b1100111});
    return word;
  endfunction

  // Build a lane
  function automatic align_inst_t make_lane(bit [31:0] raw, bit [VaW-1:0] pc, int index,
                                            int offset, bit known, bit last, end_type_e ptype,
                                            bit [VaW-1:0] ptarget, fault_e fault = FAULT_NONE,
                                            bit upper = 0);
    align_inst_t in;
    in.valid = 1'b1;
    in.raw = raw;
    in.pc = pc;
    in.index = FtqIdxW'(index);
    in.offset = LenW'(offset);
    in.fault = fault;
    in.fault_upper = upper;
    in.length_known = known;
    in.entry_last = last;
    in.self_redirect = 1'b0;
    in.pred_end_type = ptype;
    in.pred_target = ptarget;
    return in;
  endfunction

  function automatic bit [VaW-1:0] random_target();
    bit [VaW-1:0] target;
    target = VaW'({$urandom, $urandom});
    target[0] = 1'b0;
    return target;
  endfunction

  // Compare the design with the reference for the group now on the inputs
  task automatic check_group(string name);
    ref_result_t expect_r;
    bit ok;
    expect_r = reference.run(group);
    ok = 1;
    if (int'(take) != expect_r.take) begin
      fail($sformatf("%s: take %0d, expected %0d", name, take, expect_r.take));
      ok = 0;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane < expect_r.take) begin
        be_slot_t want;
        want.valid = 1'b1;
        want.instr = expect_r.instr[lane];
        want.compressed = expect_r.compressed[lane];
        want.pc = group.inst[lane].pc;
        want.thread = group.thread;
        want.ftq_index = group.inst[lane].index;
        want.pred_taken = expect_r.pred_taken[lane];
        want.fault = group.inst[lane].fault;
        want.fault_upper = group.inst[lane].fault_upper;
        if (slot[lane] !== want) begin
          fail($sformatf("%s: slot %0d is %p, expected %p", name, lane, slot[lane], want));
          ok = 0;
        end
      end else if (slot[lane].valid !== 1'b0) begin
        fail($sformatf("%s: slot %0d valid beyond take", name, lane));
        ok = 0;
      end
    end
    if (redirect.valid !== expect_r.redirect) begin
      fail($sformatf("%s: redirect valid %b, expected %b", name, redirect.valid,
                     expect_r.redirect));
      ok = 0;
    end else if (expect_r.redirect) begin
      if (redirect.thread !== group.thread
          || redirect.index !== group.inst[expect_r.redirect_lane].index
          || redirect.length !== expect_r.redirect_length
          || redirect.end_type !== expect_r.redirect_type
          || redirect.target !== expect_r.redirect_target) begin
        fail($sformatf("%s: redirect %p, expected type %s target %h length %0d lane %0d", name,
                       redirect, expect_r.redirect_type.name(), expect_r.redirect_target,
                       expect_r.redirect_length, expect_r.redirect_lane));
        ok = 0;
      end
    end
    if (ok) pass();
  endtask

  // Apply a group for one cycle and check it
  task automatic apply(align_group_t stimulus, string name);
    @(negedge clk);
    group = stimulus;
    #1;
    check_group(name);
  endtask

  // Directed case with a stated outcome
  task automatic directed(string name, align_group_t stimulus, int want_take, bit want_redirect,
                          end_type_e want_type = END_FALL, bit [VaW-1:0] want_target = '0,
                          int want_length = 0);
    int failed_before;
    failed_before = failed;
    apply(stimulus, name);
    if (int'(take) != want_take) begin
      fail($sformatf("%s: take %0d, stated %0d", name, take, want_take));
    end else if (redirect.valid !== want_redirect) begin
      fail($sformatf("%s: redirect %b, stated %b", name, redirect.valid, want_redirect));
    end else if (want_redirect && (redirect.end_type !== want_type
                                   || redirect.target !== want_target
                                   || int'(redirect.length) != want_length)) begin
      fail($sformatf("%s: redirect %s %h %0d, stated %s %h %0d", name, redirect.end_type.name(),
                     redirect.target, redirect.length, want_type.name(), want_target,
                     want_length));
    end else begin
      pass();
    end
    $display("  directed %s: %s", name, failed == failed_before ? "ok" : "FAILED");
  endtask

  // Fill a group with straight-line 32-bit instructions of one entry
  function automatic align_group_t plain_group(bit [VaW-1:0] pc, int index, int offset,
                                               bit known = 1);
    align_group_t g;
    g = '0;
    g.valid = 1'b1;
    g.thread = 2'd1;
    for (int lane = 0; lane < Lanes; lane++) begin
      g.inst[lane] = make_lane(enc_addi(5'd10, 5'd10, 12'(lane)), pc + VaW'(4 * lane), index,
                               offset + 2 * lane, known, 0, END_JUMP, 48'h0000_dead_0000);
    end
    return g;
  endfunction

  // Put one instruction into a lane of a straight-line group
  function automatic align_group_t with_lane(align_group_t g, int lane, bit [31:0] raw,
                                             bit last = 0, end_type_e ptype = END_FALL,
                                             bit [VaW-1:0] ptarget = '0);
    g.inst[lane].raw = raw;
    g.inst[lane].entry_last = last;
    if (last) begin
      for (int k = 0; k <= lane; k++) begin
        g.inst[k].pred_end_type = ptype;
        g.inst[k].pred_target = ptarget;
      end
    end
    return g;
  endfunction

  task automatic run_directed();
    align_group_t g;
    bit [VaW-1:0] base;
    bit [VaW-1:0] pc;
    base = 48'h0000_8000_1000;

    $display("directed cases");

    g = plain_group(base, 3, 0);
    directed("straight line", g, 8, 0);

    // Correct conditional end, next entry at its target
    g = with_lane(plain_group(base, 3, 0), 2, enc_branch(3'd0, 5'd10, 5'd11, 64), 1, END_COND,
                  base + 8 + 64);
    for (int lane = 3; lane < Lanes; lane++) begin
      g.inst[lane].pc = base + 8 + 64 + VaW'(4 * (lane - 3));
      g.inst[lane].index = 4'd4;
      g.inst[lane].offset = LenW'(2 * (lane - 3));
    end
    directed("conditional end taken", g, 8, 0);
    if (slot[2].pred_taken !== 1'b1 || slot[1].pred_taken !== 1'b0) begin
      fail("conditional end taken: pred_taken not on the end lane alone");
    end

    g = with_lane(plain_group(base, 3, 4), 2, enc_branch(3'd1, 5'd10, 5'd11, 64), 1, END_COND,
                  base + 8 + 60);
    directed("conditional target wrong", g, 3, 1, END_COND, base + 8 + 64, 4 + 4 + 2);

    g = with_lane(plain_group(base, 3, 0), 1, enc_jal(5'd0, -256));
    directed("jump before end", g, 2, 1, END_JUMP, base + 4 - 256, 4);

    // A correctly predicted end redirects with its own outcome when the aligner asks
    g = with_lane(plain_group(base, 3, 0), 2, enc_jal(5'd0, 64), 1, END_JUMP, base + 8 + 64);
    directed("jump end as predicted", g, 8, 0);
    g.inst[2].self_redirect = 1'b1;
    directed("jump end with self redirect", g, 3, 1, END_JUMP, base + 8 + 64, 6);

    // c.j at lane 1, offset -2 (0xbffd)
    g = with_lane(plain_group(base, 3, 0), 1, 32'h0000_bffd);
    directed("c.j before end", g, 2, 1, END_JUMP, base + 4 - 2, 3);

    g = with_lane(plain_group(base, 3, 0), 4, enc_jal(5'd0, 2048), 1, END_CALL, base + 16 + 2048);
    directed("call predicted at jump", g, 5, 1, END_JUMP, base + 16 + 2048, 10);

    g = with_lane(plain_group(base, 3, 0), 4, enc_jal(5'd1, 2048), 1, END_COND, base + 16 + 2048);
    directed("conditional predicted at call", g, 5, 1, END_CALL, base + 16 + 2048, 10);

    g = with_lane(plain_group(base, 3, 0), 0, enc_addi(5'd1, 5'd1, 12'd4), 1, END_JUMP,
                  base + 400);
    directed("jump predicted at plain", g, 1, 1, END_FALL, base + 4, 2);

    g = with_lane(plain_group(base, 3, 0), 3, enc_branch(3'd4, 5'd1, 5'd2, -64), 1, END_JUMP,
                  base + 12 - 64);
    directed("jump predicted at conditional", g, 4, 1, END_FALL, base + 16, 8);
    if (slot[3].pred_taken !== 1'b0) fail("jump predicted at conditional: pred_taken set");

    g = with_lane(plain_group(base, 3, 0), 5, enc_addi(5'd3, 5'd3, 12'd1), 1, END_FALL,
                  base + 20 + 2);
    directed("fall-through end inside", g, 6, 1, END_FALL, base + 24, 12);

    g = with_lane(plain_group(base, 3, 0), 5, enc_addi(5'd3, 5'd3, 12'd1), 1, END_FALL,
                  base + 24);
    directed("fall-through end exact", g, 8, 0);

    // A taken end inside an instruction arrives as END_FALL with the old end as target
    g = with_lane(plain_group(base, 3, 0), 4, enc_jal(5'd1, 512), 1, END_FALL, base + 16 + 2);
    directed("stale end inside a call", g, 5, 1, END_CALL, base + 16 + 512, 10);

    g = with_lane(plain_group(base, 3, 0), 4, enc_branch(3'd5, 5'd8, 5'd9, -16), 1, END_FALL,
                  base + 16 + 2);
    directed("stale end inside a conditional", g, 5, 1, END_FALL, base + 20, 10);

    g = with_lane(plain_group(base, 3, 0), 2, enc_jalr(5'd0, 5'd7, 12'd0), 1, END_FALL,
                  base + 12);
    directed("fall-through end at indirect", g, 8, 0);

    // c.jr x1 is 0x8082
    g = with_lane(plain_group(base, 3, 0), 2, 32'h0000_8082, 1, END_RET, 48'h1234_5678_9abc);
    g.inst[2].offset = 4;
    directed("return at c.jr ra", g, 8, 0);
    if (slot[2].pred_taken !== 1'b1) fail("return at c.jr ra: pred_taken clear");

    g = with_lane(plain_group(base, 3, 0), 2, enc_jalr(5'd0, 5'd5, 12'd0), 1, END_IJUMP,
                  48'h0000_4444_0000);
    directed("indirect predicted at return", g, 3, 1, END_RET, 48'h0000_4444_0000, 6);

    g = with_lane(plain_group(base, 3, 0), 6, enc_jalr(5'd1, 5'd6, 12'd0), 1, END_CALL,
                  48'h0000_4444_0000);
    directed("call predicted at indirect call", g, 7, 1, END_ICALL, 48'h0000_4444_0000, 14);

    // c.jalr x5 links x1
    g = with_lane(plain_group(base, 3, 0), 6, 32'h0000_9282, 1, END_ICALL, 48'h0000_4444_0000);
    directed("indirect call at c.jalr t0", g, 8, 0);

    g = with_lane(plain_group(base, 3, 0), 6, enc_jalr(5'd5, 5'd1, 12'd0), 1, END_ICALL,
                  48'h0000_4444_0000);
    directed("jalr t0, ra is a call", g, 8, 0);

    g = with_lane(plain_group(base, 3, 0), 6, enc_jal(5'd5, 8), 1, END_CALL, base + 24 + 8);
    directed("jal t0 is a call", g, 8, 0);

    g = with_lane(plain_group(base, 3, 0), 1, enc_jal(5'd0, 100), 1, END_RET, base + 4 + 100);
    directed("return predicted at jump", g, 2, 1, END_JUMP, base + 4 + 100, 4);

    g = with_lane(plain_group(base, 3, 0, 0), 3, enc_branch(3'd0, 5'd1, 5'd2, 8));
    directed("unknown length holds conditional", g, 3, 0);

    g = with_lane(plain_group(base, 3, 0, 0), 0, enc_jal(5'd0, 8));
    directed("unknown length holds jump", g, 0, 0);

    g = with_lane(plain_group(base, 3, 0, 0), 0, enc_branch(3'd2, 5'd1, 5'd2, 8));
    directed("unknown length passes bad branch", g, 8, 0);

    g = with_lane(plain_group(base, 3, 0, 0), 1, enc_jal(5'd0, 8));
    g.inst[1].fault = FAULT_PAGE;
    g.inst[1].fault_upper = 1'b1;
    directed("unknown length fault on jump", g, 2, 0);

    g = plain_group(base, 3, 0);
    g.inst[2].fault = FAULT_ACCESS;
    directed("fault ends group", g, 3, 0);

    g = with_lane(plain_group(base, 3, 0), 0, enc_jal(5'd0, 8));
    g.inst[0].fault = FAULT_PAGE;
    directed("fault on jump", g, 1, 0);

    g = plain_group(base, 3, 0);
    g.valid = 1'b0;
    directed("empty group", g, 0, 0);

    g = plain_group(base, 3, 0);
    for (int lane = 5; lane < Lanes; lane++) g.inst[lane] = '0;
    directed("short group", g, 5, 0);

    g = with_lane(plain_group(48'h0000_0000_0010, 3, 0), 0, enc_jal(5'd0, -32));
    directed("target wraps", g, 1, 1, END_JUMP, 48'hffff_ffff_fff0, 2);

    g = with_lane(plain_group(base, 3, 0), 7, enc_jal(5'd1, -4096));
    directed("call in last lane", g, 8, 1, END_CALL, base + 28 - 4096, 16);

    // Nothing may end past parcel 128: the entry closes in front of the instruction there
    g = with_lane(plain_group(base, 3, 113), 7, enc_jal(5'd0, 12));
    directed("jump at parcel 128 starts the next entry", g, 7, 1, END_FALL, base + 28, 127);

    g = with_lane(plain_group(base, 3, 113), 7, enc_addi(5'd3, 5'd3, 12'd1), 1, END_FALL,
                  base + 28 + 2);
    directed("fall-through end inside at parcel 128", g, 7, 1, END_FALL, base + 28, 127);

    g = with_lane(plain_group(base, 3, 113), 7, enc_addi(5'd3, 5'd3, 12'd1), 1, END_FALL,
                  base + 28 + 4);
    directed("extended end at parcel 128", g, 7, 1, END_FALL, base + 28, 127);

    g = with_lane(plain_group(base, 3, 113), 7, enc_branch(3'd0, 5'd1, 5'd2, 64), 1, END_COND,
                  base + 28 + 64);
    directed("taken end inside at parcel 128", g, 7, 1, END_FALL, base + 28, 127);

    g = with_lane(plain_group(base, 3, 127), 0, enc_addi(5'd3, 5'd3, 12'd1), 1, END_FALL,
                  base + 4);
    directed("instruction at parcel 128 first in group", g, 0, 1, END_FALL, base, 127);

    g = with_lane(plain_group(base, 3, 127), 0, 32'h0000_0505, 1, END_FALL, base + 2);
    for (int lane = 1; lane < Lanes; lane++) g.inst[lane] = '0;
    directed("compressed instruction at parcel 128", g, 1, 0);

    g = with_lane(plain_group(base, 3, 0), 2, 32'h0000_0000, 1, END_FALL, base + 8 + 2);
    directed("reserved parcel at end", g, 8, 0);
    if (slot[2].instr !== 32'h0 || slot[2].compressed !== 1'b1) begin
      fail("reserved parcel at end: not passed zero-extended");
    end

    g = with_lane(plain_group(base, 3, 0), 2, enc_jal(5'd0, 40), 1, END_TRAP, base);
    directed("trap end is not checked", g, 8, 0);

    g = with_lane(plain_group(base, 3, 0), 2, enc_jal(5'd0, 40));
    g = with_lane(g, 5, enc_addi(5'd2, 5'd2, 12'd0), 1, END_JUMP, base);
    directed("first redirect wins", g, 3, 1, END_JUMP, base + 8 + 40, 6);

    g = with_lane(plain_group(base, 3, 0), 2, enc_branch(3'd0, 5'd1, 5'd2, 8), 1, END_FALL,
                  base + 12);
    directed("conditional at fall-through end", g, 8, 0);
    if (slot[2].pred_taken !== 1'b0) fail("conditional at fall-through end: pred_taken set");

    g = with_lane(plain_group(base, 3, 0), 2, enc_jalr(5'd1, 5'd1, 12'd0), 1, END_ICALL, base);
    g.inst[2].raw[14:12] = 3'd1;
    directed("jalr with bad funct3 is plain", g, 3, 1, END_FALL, base + 12, 6);

    // Mixed lengths: c.addi then 32-bit, fall-through end inside the second
    pc = base;
    g = plain_group(base, 3, 0);
    g.inst[0] = make_lane(32'h0000_0505, pc, 3, 0, 1, 0, END_FALL, pc + 4);
    g.inst[1] = make_lane(enc_addi(5'd4, 5'd4, 12'd1), pc + 2, 3, 1, 1, 1, END_FALL, pc + 4);
    directed("fall-through end inside after rvc", g, 2, 1, END_FALL, pc + 6, 3);
  endtask

  // Random group: one or more entries of one thread
  function automatic align_group_t random_group();
    align_group_t g;
    bit [VaW-1:0] pc;
    int index;
    int offset;
    int lane;
    g = '0;
    g.valid = $urandom_range(99) != 0;
    g.thread = TidW'($urandom);
    if ($urandom_range(9) == 0) pc = {{(VaW - 8) {1'b1}}, 8'($urandom) & 8'hfe};
    else pc = random_target();
    index = $urandom_range(FtqDepth - 1);
    offset = $urandom_range(3) == 0 ? $urandom_range(127) : 0;
    lane = 0;

    while (lane < Lanes) begin
      bit [31:0] words[$];
      bit short_forms[$];
      bit [VaW-1:0] pcs[$];
      int count;
      bit known;
      end_type_e ptype;
      bit [VaW-1:0] ptarget;
      bit [31:0] last_word;
      bit [VaW-1:0] last_pc;
      bit [VaW-1:0] fall;
      bit [VaW-1:0] direct;
      kind_e kind;

      known = $urandom_range(6) != 0;
      count = 1 + $urandom_range(8);

      // Choose the entry's instructions
      for (int k = 0; k < count; k++) begin
        int choice;
        bit short_form;
        bit [31:0] word;
        bit is_end;
        is_end = k == count - 1;
        choice = $urandom_range(99);
        short_form = $urandom_range(9) < 4;
        if (is_end ? choice < 25 : choice < 80) begin
          if (short_form) word = ($urandom_range(19) == 0) ? pick(pool_reserved) : pick(pool_plain);
          else word = random_plain32();
        end else if (is_end ? choice < 50 : choice < 88) begin
          if (short_form) word = pick(pool_cond);
          else word = enc_branch(3'($urandom_range(4, 7)), 5'($urandom), 5'($urandom),
                                 longint'($urandom_range(8191)) - 4096);
        end else if (is_end ? choice < 75 : choice < 94) begin
          if (short_form) word = pick(pool_jump);
          else word = enc_jal(random_register(), longint'($urandom_range(2097151)) - 1048576);
        end else begin
          if (short_form) begin
            case ($urandom_range(2))
              0: word = pick(pool_ijump);
              1: word = pick(pool_ret);
              default: word = pick(pool_icall);
            endcase
          end else begin
            word = enc_jalr(random_register(), random_register(), 12'($urandom));
          end
        end
        // Random upper half under a compressed parcel
        if (word[1:0] != 2'b11) word[31:16] = 16'($urandom);
        words.push_back(word);
        short_forms.push_back(word[1:0] != 2'b11);
        pcs.push_back(pc);
        pc += short_forms[k] ? 2 : 4;
      end

      // Predicted end from the last instruction
      last_word = words[count-1];
      last_pc = pcs[count-1];
      fall = last_pc + (short_forms[count-1] ? 2 : 4);
      if (short_forms[count-1]) begin
        bit legal;
        string name;
        last_word = rvc.expand(last_word[15:0], legal, name);
      end
      kind = predecode_ref::kind_of(last_word);
      direct = predecode_ref::target_of(last_word, last_pc);
      if ($urandom_range(9) < 7) begin
        case (kind)
          KIND_JAL: begin
            ptype = predecode_ref::type_of(last_word);
            ptarget = direct;
          end
          KIND_COND: begin
            ptype = $urandom_range(3) == 0 ? END_FALL : END_COND;
            ptarget = ptype == END_COND ? direct : fall;
          end
          KIND_JALR: begin
            ptype = predecode_ref::type_of(last_word);
            ptarget = random_target();
          end
          default: begin
            ptype = END_FALL;
            ptarget = fall;
          end
        endcase
      end else begin
        ptype = end_type_e'($urandom_range(7));
        case ($urandom_range(3))
          0: ptarget = direct;
          1: ptarget = fall;
          2: ptarget = last_pc + 2;
          default: ptarget = random_target();
        endcase
      end

      // Lay the entry into the lanes
      for (int k = 0; k < count && lane < Lanes; k++) begin
        fault_e fault;
        fault = FAULT_NONE;
        if ($urandom_range(59) == 0) fault = $urandom_range(1) ? FAULT_PAGE : FAULT_ACCESS;
        g.inst[lane] = make_lane(words[k], pcs[k], index, offset, known,
                                 known && (k == count - 1), ptype, ptarget, fault,
                                 fault != FAULT_NONE && !short_forms[k] && $urandom_range(1));
        g.inst[lane].self_redirect = g.inst[lane].entry_last && ($urandom_range(7) == 0);
        offset += short_forms[k] ? 1 : 2;
        lane++;
      end

      // Next entry
      if (known && predecode_ref::taken_type(ptype)) pc = {ptarget[VaW-1:1], 1'b0};
      index = (index + 1) % FtqDepth;
      offset = 0;
    end

    // Shorten the group now and then
    if ($urandom_range(4) == 0) begin
      int valid_lanes;
      valid_lanes = $urandom_range(Lanes);
      for (int k = valid_lanes; k < Lanes; k++) g.inst[k].valid = 1'b0;
    end
    return g;
  endfunction

  task automatic run_sweep();
    int reserved;
    int bad;
    int dump_file;
    string dump_name;
    dump_file = 0;
    if ($value$plusargs("rvc_dump=%s", dump_name)) begin
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) $fatal(1, "cannot open %s", dump_name);
    end
    $display("sweep of every compressed encoding");
    reserved = 0;
    bad = 0;
    for (int c = 0; c < 65536; c++) begin
      bit [31:0] want;
      bit legal;
      string name;
      if (c[1:0] == 2'b11) continue;
      sweep_parcel = 16'(c);
      #1;
      want = rvc.expand(16'(c), legal, name);
      if (!legal) begin
        reserved++;
        pool_reserved.push_back(16'(c));
      end
      case (predecode_ref::type_of(want))
        END_COND: pool_cond.push_back(16'(c));
        END_JUMP: pool_jump.push_back(16'(c));
        END_IJUMP: pool_ijump.push_back(16'(c));
        END_RET: pool_ret.push_back(16'(c));
        END_ICALL: pool_icall.push_back(16'(c));
        END_FALL: if (legal) pool_plain.push_back(16'(c));
        default: fail($sformatf("sweep: %h (%s) classifies as %s", c, name,
                                predecode_ref::type_of(want).name()));
      endcase
      if (dump_file != 0) $fdisplay(dump_file, "%04h %08h", c, sweep_instr);
      if (sweep_instr !== want) begin
        bad++;
        fail($sformatf("sweep: %04h (%s) expands to %08h, expected %08h", c, name, sweep_instr,
                       want));
      end else begin
        pass();
      end
    end
    if (dump_file != 0) $fclose(dump_file);
    $display("  %0d encodings, %0d reserved, %0d mismatches", 49152, reserved, bad);
    $display("  pools: plain %0d cond %0d jump %0d ijump %0d ret %0d icall %0d",
             pool_plain.size(), pool_cond.size(), pool_jump.size(), pool_ijump.size(),
             pool_ret.size(), pool_icall.size());
  endtask

  task automatic run_random();
    int redirects;
    int holds;
    int full;
    redirects = 0;
    holds = 0;
    full = 0;
    $display("random groups");
    for (int n = 0; n < RandomGroups; n++) begin
      align_group_t g;
      g = random_group();

      // Reset in mid-traffic changes nothing in a combinational unit
      if (n == ResetAtGroup) begin
        $display("  reset at group %0d", n);
        @(negedge clk);
        rst_n = 1'b0;
      end
      if (n == ResetAtGroup + 3) rst_n = 1'b1;

      apply(g, $sformatf("random %0d", n));
      if (redirect.valid) redirects++;
      if (int'(take) == Lanes) full++;
      if (!redirect.valid && int'(take) < Lanes && g.valid && g.inst[take].valid
          && g.inst[take].fault == FAULT_NONE) begin
        holds++;
      end
      if ((n + 1) % 10000 == 0) begin
        $display("  %0d groups, %0d redirects, %0d full, %0d holds, %0d failed", n + 1, redirects,
                 full, holds, failed);
      end
    end
  endtask

  initial begin
    report_limit = MaxReports;
    group = '0;
    sweep_parcel = '0;
    rvc = new();
    reference = new(rvc);
    void'($urandom(32'(64'd1 + seed_offset())));

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // First cycle after reset
    begin
      align_group_t g;
      g = with_lane(plain_group(48'h0000_0000_2000, 0, 0), 3, enc_jal(5'd1, 64));
      group = g;
      #1;
      check_group("first cycle after reset");
      if (!redirect.valid || int'(take) != 4) fail("first cycle after reset: call not found");
    end

    run_sweep();
    run_directed();
    run_random();

    @(negedge clk);
    group = '0;
    @(negedge clk);
    finish_test("predecode test");
  end

endmodule
