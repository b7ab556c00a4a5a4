// Physical memory and page-table walks

#ifndef TB_MEMORY_H
#define TB_MEMORY_H

#include <array>
#include <cstdint>
#include <memory>
#include <unordered_map>
#include <vector>

namespace tb {

// Sparse byte memory; bytes never written read as zero
class Memory {
 public:
  static constexpr uint64_t kBase = 0x80000000ull;
  static constexpr uint64_t kSize = 0x80000000ull;
  // The same span again 1 TB up, where a program's .high section lies
  static constexpr uint64_t kHighBase = kBase + 0x10000000000ull;

  static bool in_range(uint64_t address, uint64_t bytes = 1) {
    return in_window(kBase, address, bytes) || in_window(kHighBase, address, bytes);
  }

  void clear() { pages_.clear(); }
  void load(uint64_t address, const std::vector<uint8_t>& bytes);
  uint8_t read8(uint64_t address) const;
  uint64_t read(uint64_t address, unsigned bytes) const;
  void write(uint64_t address, uint64_t value, unsigned bytes);
  // True when a store has changed any byte in the range since loading
  bool modified(uint64_t address, unsigned bytes) const;

 private:
  static constexpr uint64_t kPageBytes = 4096;
  struct Page {
    std::array<uint8_t, kPageBytes> data{};
    std::array<bool, kPageBytes> modified{};
  };
  static bool in_window(uint64_t base, uint64_t address, uint64_t bytes) {
    return address >= base && address + bytes <= base + kSize && address + bytes > address;
  }
  Page& page(uint64_t address);
  const Page* find(uint64_t address) const;

  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

struct WalkResult {
  unsigned fault = 0;
  uint64_t ppn = 0;
  unsigned level = 0;
  unsigned flags = 0;
};

// Sv39/Sv48 walk of the tables in memory; permissions are not checked
WalkResult walk(const Memory& memory, uint64_t satp, uint64_t va);

// Walk plus leaf permission checks for one access
struct Translation {
  bool ok = false;
  unsigned fault = 0;
  uint64_t pa = 0;
};
Translation translate(const Memory& memory, uint64_t satp, unsigned priv, uint64_t va, bool execute);

}  // namespace tb

#endif
