// RISC-V instruction helpers

#ifndef TB_RISCV_H
#define TB_RISCV_H

#include <cstdint>

namespace tb {

struct Expansion {
  bool legal = false;
  uint32_t instr = 0;
};

// Expand a 16-bit RV64C instruction into its 32-bit equivalent
Expansion rvc_expand(uint16_t parcel);

inline bool is_compressed(uint32_t raw) { return (raw & 3) != 3; }

// 32-bit form of a raw instruction, compressed or not
Expansion expand(uint32_t raw);

// Control-transfer class of a 32-bit instruction; taken matters for branches
unsigned resolved_end_type(uint32_t instr, bool taken);
bool is_jump(uint32_t instr);
bool is_branch(uint32_t instr);
bool is_mret(uint32_t instr);
bool is_sret(uint32_t instr);
bool is_fence_i(uint32_t instr);
bool is_sfence_vma(uint32_t instr);

inline unsigned rd_of(uint32_t instr) { return (instr >> 7) & 31; }
inline unsigned rs1_of(uint32_t instr) { return (instr >> 15) & 31; }
inline unsigned rs2_of(uint32_t instr) { return (instr >> 20) & 31; }

}  // namespace tb

#endif
