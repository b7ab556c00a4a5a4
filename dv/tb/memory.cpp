// Physical memory and page-table walks

#include "memory.h"

#include "tb_types.h"

namespace tb {

Memory::Page& Memory::page(uint64_t address) {
  std::unique_ptr<Page>& slot = pages_[address / kPageBytes];
  if (!slot) {
    slot = std::make_unique<Page>();
  }
  return *slot;
}

const Memory::Page* Memory::find(uint64_t address) const {
  auto found = pages_.find(address / kPageBytes);
  return found == pages_.end() ? nullptr : found->second.get();
}

void Memory::load(uint64_t address, const std::vector<uint8_t>& bytes) {
  for (size_t offset = 0; offset < bytes.size(); ++offset) {
    page(address + offset).data[(address + offset) % kPageBytes] = bytes[offset];
  }
}

uint8_t Memory::read8(uint64_t address) const {
  const Page* found = find(address);
  return found ? found->data[address % kPageBytes] : 0;
}

uint64_t Memory::read(uint64_t address, unsigned bytes) const {
  uint64_t value = 0;
  for (unsigned index = 0; index < bytes; ++index) {
    value |= static_cast<uint64_t>(read8(address + index)) << (8 * index);
  }
  return value;
}

void Memory::write(uint64_t address, uint64_t value, unsigned bytes) {
  for (unsigned index = 0; index < bytes; ++index) {
    Page& target = page(address + index);
    target.data[(address + index) % kPageBytes] = static_cast<uint8_t>(value >> (8 * index));
    target.modified[(address + index) % kPageBytes] = true;
  }
}

bool Memory::modified(uint64_t address, unsigned bytes) const {
  for (unsigned index = 0; index < bytes; ++index) {
    const Page* found = find(address + index);
    if (found && found->modified[(address + index) % kPageBytes]) {
      return true;
    }
  }
  return false;
}

WalkResult walk(const Memory& memory, uint64_t satp, uint64_t va) {
  WalkResult result;
  unsigned mode = static_cast<unsigned>(satp >> 60);
  int levels = mode == kSatpModeSv39 ? 3 : mode == kSatpModeSv48 ? 4 : 0;
  if (levels == 0) {
    result.fault = FAULT_PAGE;
    return result;
  }

  // Non-canonical addresses fault before any access
  unsigned va_bits = 12 + 9 * levels;
  uint64_t upper = va >> (va_bits - 1);
  uint64_t all_ones = (uint64_t(1) << (64 - va_bits + 1)) - 1;
  if (upper != 0 && upper != all_ones) {
    result.fault = FAULT_PAGE;
    return result;
  }

  uint64_t table = (satp & ((uint64_t(1) << 44) - 1)) << 12;
  for (int level = levels - 1; level >= 0; --level) {
    uint64_t index = (va >> (12 + 9 * level)) & 0x1FF;
    uint64_t pte_address = table + index * 8;
    // A fault reports the level of the entry that failed
    result.level = static_cast<unsigned>(level);
    if (!Memory::in_range(pte_address, 8)) {
      result.fault = FAULT_ACCESS;
      return result;
    }
    uint64_t pte = memory.read(pte_address, 8);
    bool valid = pte & 1;
    bool read = pte & 2;
    bool write = pte & 4;
    bool execute = pte & 8;
    uint64_t ppn = (pte >> 10) & ((uint64_t(1) << 44) - 1);
    if (!valid || (!read && write) || (pte >> 54) != 0) {
      result.fault = FAULT_PAGE;
      return result;
    }
    if (read || execute) {
      uint64_t low_mask = (uint64_t(1) << (9 * level)) - 1;
      if (ppn & low_mask) {
        result.fault = FAULT_PAGE;
        return result;
      }
      result.ppn = ppn;
      result.level = static_cast<unsigned>(level);
      result.flags = static_cast<unsigned>(pte & 0xFF);
      return result;
    }
    table = ppn << 12;
  }
  result.fault = FAULT_PAGE;
  return result;
}

Translation translate(const Memory& memory, uint64_t satp, unsigned priv, uint64_t va, bool execute) {
  Translation result;
  if (priv == PRIV_M || (satp >> 60) == kSatpModeBare) {
    result.ok = true;
    result.pa = va;
    return result;
  }
  WalkResult leaf = walk(memory, satp, va);
  if (leaf.fault != FAULT_NONE) {
    result.fault = leaf.fault;
    return result;
  }
  bool user_page = leaf.flags & 0x10;
  bool permitted = (leaf.flags & 0x40) && (priv == PRIV_U ? user_page : !user_page);
  if (execute) {
    permitted = permitted && (leaf.flags & 0x08);
  }
  if (!permitted) {
    result.fault = FAULT_PAGE;
    return result;
  }
  uint64_t offset_mask = (uint64_t(1) << (12 + 9 * leaf.level)) - 1;
  result.ok = true;
  result.pa = ((leaf.ppn << 12) & ~offset_mask) | (va & offset_mask);
  return result;
}

}  // namespace tb
