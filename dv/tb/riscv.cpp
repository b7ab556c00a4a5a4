// RISC-V instruction helpers

#include "riscv.h"

#include "tb_types.h"

namespace tb {

namespace {

// Major opcodes
constexpr uint32_t kOpLoad = 0x03;
constexpr uint32_t kOpLoadFp = 0x07;
constexpr uint32_t kOpImm = 0x13;
constexpr uint32_t kOpImm32 = 0x1B;
constexpr uint32_t kOpStore = 0x23;
constexpr uint32_t kOpStoreFp = 0x27;
constexpr uint32_t kOp = 0x33;
constexpr uint32_t kOpLui = 0x37;
constexpr uint32_t kOp32 = 0x3B;
constexpr uint32_t kOpBranch = 0x63;
constexpr uint32_t kOpJalr = 0x67;
constexpr uint32_t kOpJal = 0x6F;
constexpr uint32_t kOpSystem = 0x73;
constexpr uint32_t kOpMiscMem = 0x0F;

uint32_t bit(uint32_t value, unsigned position) { return (value >> position) & 1; }
uint32_t bits(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((1u << (high - low + 1)) - 1);
}
int32_t sign_extend(uint32_t value, unsigned width) {
  uint32_t shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

uint32_t i_type(uint32_t opcode, unsigned funct3, unsigned rd, unsigned rs1, int32_t imm) {
  return (static_cast<uint32_t>(imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}
uint32_t s_type(uint32_t opcode, unsigned funct3, unsigned rs1, unsigned rs2, int32_t imm) {
  uint32_t value = static_cast<uint32_t>(imm) & 0xFFF;
  return (bits(value, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (bits(value, 4, 0) << 7) |
         opcode;
}
uint32_t r_type(uint32_t opcode, unsigned funct7, unsigned funct3, unsigned rd, unsigned rs1, unsigned rs2) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}
uint32_t b_type(unsigned funct3, unsigned rs1, unsigned rs2, int32_t offset) {
  uint32_t value = static_cast<uint32_t>(offset) & 0x1FFF;
  return (bit(value, 12) << 31) | (bits(value, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         (bits(value, 4, 1) << 8) | (bit(value, 11) << 7) | kOpBranch;
}
uint32_t j_type(unsigned rd, int32_t offset) {
  uint32_t value = static_cast<uint32_t>(offset) & 0x1FFFFF;
  return (bit(value, 20) << 31) | (bits(value, 10, 1) << 21) | (bit(value, 11) << 20) | (bits(value, 19, 12) << 12) |
         (rd << 7) | kOpJal;
}

Expansion legal(uint32_t instr) { return Expansion{true, instr}; }
Expansion illegal() { return Expansion{false, 0}; }

Expansion quadrant0(uint32_t c) {
  unsigned rd_short = 8 + bits(c, 4, 2);
  unsigned rs1_short = 8 + bits(c, 9, 7);
  uint32_t double_offset = (bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6);
  uint32_t word_offset = (bits(c, 12, 10) << 3) | (bit(c, 6) << 2) | (bit(c, 5) << 6);
  switch (bits(c, 15, 13)) {
    case 0: {
      uint32_t imm = (bits(c, 12, 11) << 4) | (bits(c, 10, 7) << 6) | (bit(c, 6) << 2) | (bit(c, 5) << 3);
      if (imm == 0) {
        return illegal();
      }
      return legal(i_type(kOpImm, 0, rd_short, 2, static_cast<int32_t>(imm)));
    }
    case 1:
      return legal(i_type(kOpLoadFp, 3, rd_short, rs1_short, static_cast<int32_t>(double_offset)));
    case 2:
      return legal(i_type(kOpLoad, 2, rd_short, rs1_short, static_cast<int32_t>(word_offset)));
    case 3:
      return legal(i_type(kOpLoad, 3, rd_short, rs1_short, static_cast<int32_t>(double_offset)));
    case 5:
      return legal(s_type(kOpStoreFp, 3, rs1_short, rd_short, static_cast<int32_t>(double_offset)));
    case 6:
      return legal(s_type(kOpStore, 2, rs1_short, rd_short, static_cast<int32_t>(word_offset)));
    case 7:
      return legal(s_type(kOpStore, 3, rs1_short, rd_short, static_cast<int32_t>(double_offset)));
    default:
      return illegal();
  }
}

Expansion quadrant1(uint32_t c) {
  unsigned rd = bits(c, 11, 7);
  unsigned rd_short = 8 + bits(c, 9, 7);
  unsigned rs2_short = 8 + bits(c, 4, 2);
  int32_t imm6 = sign_extend((bit(c, 12) << 5) | bits(c, 6, 2), 6);
  switch (bits(c, 15, 13)) {
    case 0:
      return legal(i_type(kOpImm, 0, rd, rd, imm6));
    case 1:
      if (rd == 0) {
        return illegal();
      }
      return legal(i_type(kOpImm32, 0, rd, rd, imm6));
    case 2:
      return legal(i_type(kOpImm, 0, rd, 0, imm6));
    case 3:
      if (rd == 2) {
        uint32_t imm = (bit(c, 12) << 9) | (bit(c, 6) << 4) | (bit(c, 5) << 6) | (bits(c, 4, 3) << 7) |
                       (bit(c, 2) << 5);
        if (imm == 0) {
          return illegal();
        }
        return legal(i_type(kOpImm, 0, 2, 2, sign_extend(imm, 10)));
      } else {
        if (imm6 == 0) {
          return illegal();
        }
        uint32_t upper = static_cast<uint32_t>(imm6) & 0xFFFFF;
        return legal((upper << 12) | (rd << 7) | kOpLui);
      }
    case 4: {
      unsigned shamt = (bit(c, 12) << 5) | bits(c, 6, 2);
      switch (bits(c, 11, 10)) {
        case 0:
          return legal(i_type(kOpImm, 5, rd_short, rd_short, static_cast<int32_t>(shamt)));
        case 1:
          return legal(i_type(kOpImm, 5, rd_short, rd_short, static_cast<int32_t>(shamt | 0x400)));
        case 2:
          return legal(i_type(kOpImm, 7, rd_short, rd_short, imm6));
        default: {
          static const unsigned funct3_of[4] = {0, 4, 6, 7};
          unsigned select = bits(c, 6, 5);
          if (bit(c, 12) == 0) {
            unsigned funct7 = select == 0 ? 0x20 : 0;
            return legal(r_type(kOp, funct7, funct3_of[select], rd_short, rd_short, rs2_short));
          }
          if (select == 0) {
            return legal(r_type(kOp32, 0x20, 0, rd_short, rd_short, rs2_short));
          }
          if (select == 1) {
            return legal(r_type(kOp32, 0, 0, rd_short, rd_short, rs2_short));
          }
          return illegal();
        }
      }
    }
    case 5: {
      uint32_t offset = (bit(c, 12) << 11) | (bit(c, 11) << 4) | (bits(c, 10, 9) << 8) | (bit(c, 8) << 10) |
                        (bit(c, 7) << 6) | (bit(c, 6) << 7) | (bits(c, 5, 3) << 1) | (bit(c, 2) << 5);
      return legal(j_type(0, sign_extend(offset, 12)));
    }
    default: {
      uint32_t offset = (bit(c, 12) << 8) | (bits(c, 11, 10) << 3) | (bits(c, 6, 5) << 6) | (bits(c, 4, 3) << 1) |
                        (bit(c, 2) << 5);
      unsigned funct3 = bits(c, 15, 13) == 6 ? 0 : 1;
      return legal(b_type(funct3, rd_short, 0, sign_extend(offset, 9)));
    }
  }
}

Expansion quadrant2(uint32_t c) {
  unsigned rd = bits(c, 11, 7);
  unsigned rs2 = bits(c, 6, 2);
  uint32_t double_load = (bit(c, 12) << 5) | (bits(c, 6, 5) << 3) | (bits(c, 4, 2) << 6);
  uint32_t word_load = (bit(c, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6);
  uint32_t double_store = (bits(c, 12, 10) << 3) | (bits(c, 9, 7) << 6);
  uint32_t word_store = (bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6);
  switch (bits(c, 15, 13)) {
    case 0: {
      unsigned shamt = (bit(c, 12) << 5) | bits(c, 6, 2);
      return legal(i_type(kOpImm, 1, rd, rd, static_cast<int32_t>(shamt)));
    }
    case 1:
      return legal(i_type(kOpLoadFp, 3, rd, 2, static_cast<int32_t>(double_load)));
    case 2:
      if (rd == 0) {
        return illegal();
      }
      return legal(i_type(kOpLoad, 2, rd, 2, static_cast<int32_t>(word_load)));
    case 3:
      if (rd == 0) {
        return illegal();
      }
      return legal(i_type(kOpLoad, 3, rd, 2, static_cast<int32_t>(double_load)));
    case 4:
      if (bit(c, 12) == 0) {
        if (rs2 == 0) {
          if (rd == 0) {
            return illegal();
          }
          return legal(i_type(kOpJalr, 0, 0, rd, 0));
        }
        return legal(r_type(kOp, 0, 0, rd, 0, rs2));
      }
      if (rs2 == 0) {
        if (rd == 0) {
          return legal(0x00100073);
        }
        return legal(i_type(kOpJalr, 0, 1, rd, 0));
      }
      return legal(r_type(kOp, 0, 0, rd, rd, rs2));
    case 5:
      return legal(s_type(kOpStoreFp, 3, 2, rs2, static_cast<int32_t>(double_store)));
    case 6:
      return legal(s_type(kOpStore, 2, 2, rs2, static_cast<int32_t>(word_store)));
    default:
      return legal(s_type(kOpStore, 3, 2, rs2, static_cast<int32_t>(double_store)));
  }
}

}  // namespace

Expansion rvc_expand(uint16_t parcel) {
  uint32_t c = parcel;
  switch (c & 3) {
    case 0:
      return quadrant0(c);
    case 1:
      return quadrant1(c);
    case 2:
      return quadrant2(c);
    default:
      return illegal();
  }
}

Expansion expand(uint32_t raw) {
  if (is_compressed(raw)) {
    return rvc_expand(static_cast<uint16_t>(raw));
  }
  return Expansion{true, raw};
}

bool is_jump(uint32_t instr) {
  uint32_t opcode = instr & 0x7F;
  return opcode == kOpJal || (opcode == kOpJalr && bits(instr, 14, 12) == 0);
}

bool is_branch(uint32_t instr) { return (instr & 0x7F) == kOpBranch; }

unsigned resolved_end_type(uint32_t instr, bool taken) {
  auto is_link = [](unsigned reg) { return reg == 1 || reg == 5; };
  uint32_t opcode = instr & 0x7F;
  if (opcode == kOpJal) {
    return is_link(rd_of(instr)) ? END_CALL : END_JUMP;
  }
  if (opcode == kOpJalr && bits(instr, 14, 12) == 0) {
    if (is_link(rd_of(instr))) {
      return END_ICALL;
    }
    return is_link(rs1_of(instr)) ? END_RET : END_IJUMP;
  }
  if (opcode == kOpBranch && taken) {
    return END_COND;
  }
  return END_FALL;
}

bool is_mret(uint32_t instr) { return instr == 0x30200073; }
bool is_sret(uint32_t instr) { return instr == 0x10200073; }
bool is_fence_i(uint32_t instr) { return (instr & 0x707F) == (0x1000 | kOpMiscMem); }
bool is_sfence_vma(uint32_t instr) { return (instr & 0xFE007FFF) == 0x12000073; }

}  // namespace tb
