// RVC expander

module mnu_rvc_expand
  import mnu_pkg::*;
(
  input  logic [     15:0] parcel_i,
  output logic [InstW-1:0] instr_o
);

  // Base opcodes
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpOpImm = 7'b0010011;
  localparam logic [6:0] OpOpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpOp = 7'b0110011;
  localparam logic [6:0] OpOp32 = 7'b0111011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [31:0] InstEbreak = 32'h0010_0073;

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  localparam logic [1:0] Quadrant0 = 2'b00;
  localparam logic [1:0] Quadrant1 = 2'b01;
  localparam logic [1:0] Quadrant2 = 2'b10;

  // Base formats
  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                        logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] imm, logic [4:0] rs1, logic [2:0] funct3);
    return {imm[12], imm[10:5], RegZero, rs1, funct3, imm[4:1], imm[11], OpBranch};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OpJal};
  endfunction

  // Register fields
  logic [1:0] quadrant;
  logic [2:0] funct3;
  logic [4:0] rd_full;
  logic [4:0] rs2_full;
  logic [4:0] rs1_short;
  logic [4:0] rs2_short;

  assign quadrant = parcel_i[1:0];
  assign funct3 = parcel_i[15:13];
  assign rd_full = parcel_i[11:7];
  assign rs2_full = parcel_i[6:2];
  assign rs1_short = {2'b01, parcel_i[9:7]};
  assign rs2_short = {2'b01, parcel_i[4:2]};

  // Immediates
  logic [ 5:0] imm6;
  logic [11:0] imm_ci;
  logic [11:0] uimm_addi4spn;
  logic [11:0] uimm_word;
  logic [11:0] uimm_double;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  logic [20:1] imm_jump;
  logic [12:1] imm_branch;
  logic [11:0] uimm_lwsp;
  logic [11:0] uimm_ldsp;
  logic [11:0] uimm_swsp;
  logic [11:0] uimm_sdsp;

  assign imm6 = {parcel_i[12], parcel_i[6:2]};
  assign imm_ci = {{6{parcel_i[12]}}, imm6};
  assign uimm_addi4spn = {2'b00, parcel_i[10:7], parcel_i[12:11], parcel_i[5], parcel_i[6], 2'b00};
  assign uimm_word = {5'b0, parcel_i[5], parcel_i[12:10], parcel_i[6], 2'b00};
  assign uimm_double = {4'b0, parcel_i[6:5], parcel_i[12:10], 3'b000};
  assign imm_addi16sp = {
    {3{parcel_i[12]}}, parcel_i[4:3], parcel_i[5], parcel_i[2], parcel_i[6], 4'b0000
  };
  assign imm_lui = {{14{parcel_i[12]}}, imm6};
  assign imm_jump = {
    {10{parcel_i[12]}},
    parcel_i[8],
    parcel_i[10:9],
    parcel_i[6],
    parcel_i[7],
    parcel_i[2],
    parcel_i[11],
    parcel_i[5:3]
  };
  assign imm_branch = {
    {5{parcel_i[12]}}, parcel_i[6:5], parcel_i[2], parcel_i[11:10], parcel_i[4:3]
  };
  assign uimm_lwsp = {4'b0, parcel_i[3:2], parcel_i[12], parcel_i[6:4], 2'b00};
  assign uimm_ldsp = {3'b0, parcel_i[4:2], parcel_i[12], parcel_i[6:5], 3'b000};
  assign uimm_swsp = {4'b0, parcel_i[8:7], parcel_i[12:9], 2'b00};
  assign uimm_sdsp = {3'b0, parcel_i[9:7], parcel_i[12:10], 3'b000};

  // Expand
  // A reserved encoding leaves the parcel zero-extended. Its low bits are not 2'b11, so the back
  // end decodes it as an illegal instruction and predecode sees no control transfer.
  always_comb begin
    instr_o = {16'b0, parcel_i};
    unique case (quadrant)
      Quadrant0: begin
        unique case (funct3)
          3'b000: begin
            if (uimm_addi4spn != '0) begin
              instr_o = enc_i(uimm_addi4spn, RegSp, 3'b000, rs2_short, OpOpImm);
            end
          end
          3'b001:  instr_o = enc_i(uimm_double, rs1_short, 3'b011, rs2_short, OpLoadFp);
          3'b010:  instr_o = enc_i(uimm_word, rs1_short, 3'b010, rs2_short, OpLoad);
          3'b011:  instr_o = enc_i(uimm_double, rs1_short, 3'b011, rs2_short, OpLoad);
          3'b101:  instr_o = enc_s(uimm_double, rs2_short, rs1_short, 3'b011, OpStoreFp);
          3'b110:  instr_o = enc_s(uimm_word, rs2_short, rs1_short, 3'b010, OpStore);
          3'b111:  instr_o = enc_s(uimm_double, rs2_short, rs1_short, 3'b011, OpStore);
          default: ;
        endcase
      end

      Quadrant1: begin
        unique case (funct3)
          3'b000:  instr_o = enc_i(imm_ci, rd_full, 3'b000, rd_full, OpOpImm);
          3'b001: begin
            if (rd_full != RegZero) begin
              instr_o = enc_i(imm_ci, rd_full, 3'b000, rd_full, OpOpImm32);
            end
          end
          3'b010:  instr_o = enc_i(imm_ci, RegZero, 3'b000, rd_full, OpOpImm);
          3'b011: begin
            if (imm6 != '0) begin
              if (rd_full == RegSp) begin
                instr_o = enc_i(imm_addi16sp, RegSp, 3'b000, RegSp, OpOpImm);
              end else begin
                instr_o = {imm_lui, rd_full, OpLui};
              end
            end
          end
          3'b100: begin
            unique case (parcel_i[11:10])
              2'b00: instr_o = enc_i({6'b000000, imm6}, rs1_short, 3'b101, rs1_short, OpOpImm);
              2'b01: instr_o = enc_i({6'b010000, imm6}, rs1_short, 3'b101, rs1_short, OpOpImm);
              2'b10: instr_o = enc_i(imm_ci, rs1_short, 3'b111, rs1_short, OpOpImm);
              default: begin
                unique case ({
                  parcel_i[12], parcel_i[6:5]
                })
                  3'b000:
                  instr_o = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OpOp);
                  3'b001:
                  instr_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b100, rs1_short, OpOp);
                  3'b010:
                  instr_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b110, rs1_short, OpOp);
                  3'b011:
                  instr_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b111, rs1_short, OpOp);
                  3'b100:
                  instr_o = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OpOp32);
                  3'b101:
                  instr_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b000, rs1_short, OpOp32);
                  default: ;
                endcase
              end
            endcase
          end
          3'b101:  instr_o = enc_j(imm_jump, RegZero);
          3'b110:  instr_o = enc_b(imm_branch, rs1_short, 3'b000);
          default: instr_o = enc_b(imm_branch, rs1_short, 3'b001);
        endcase
      end

      Quadrant2: begin
        unique case (funct3)
          3'b000:  instr_o = enc_i({6'b000000, imm6}, rd_full, 3'b001, rd_full, OpOpImm);
          3'b001:  instr_o = enc_i(uimm_ldsp, RegSp, 3'b011, rd_full, OpLoadFp);
          3'b010: begin
            if (rd_full != RegZero) begin
              instr_o = enc_i(uimm_lwsp, RegSp, 3'b010, rd_full, OpLoad);
            end
          end
          3'b011: begin
            if (rd_full != RegZero) begin
              instr_o = enc_i(uimm_ldsp, RegSp, 3'b011, rd_full, OpLoad);
            end
          end
          3'b100: begin
            if (rs2_full != RegZero) begin
              // C.MV and C.ADD
              instr_o = enc_r(7'b0000000, rs2_full, parcel_i[12] ? rd_full : RegZero, 3'b000,
                              rd_full, OpOp);
            end else if (rd_full != RegZero) begin
              // C.JR and C.JALR
              instr_o = enc_i(12'h000, rd_full, 3'b000, parcel_i[12] ? RegRa : RegZero, OpJalr);
            end else if (parcel_i[12]) begin
              instr_o = InstEbreak;
            end
          end
          3'b101:  instr_o = enc_s(uimm_sdsp, rs2_full, RegSp, 3'b011, OpStoreFp);
          3'b110:  instr_o = enc_s(uimm_swsp, rs2_full, RegSp, 3'b010, OpStore);
          default: instr_o = enc_s(uimm_sdsp, rs2_full, RegSp, 3'b011, OpStore);
        endcase
      end

      default: ;
    endcase
  end

endmodule
