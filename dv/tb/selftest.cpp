// Self-test of the testbench models

#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>
#include <memory>
#include <string>
#include <vector>

#include "axi_l2.h"
#include "backend.h"
#include "checker.h"
#include "commit_log.h"
#include "fake_frontend.h"
#include "l2_tlb.h"
#include "memory.h"
#include "program.h"
#include "ready_bounds.h"
#include "reg_driver.h"
#include "riscv.h"
#include "test_list.h"

namespace tb {

namespace {

// Expander against the assembler's own 32-bit forms, then encodings from the spec
void test_rvc(Checker& checker, const std::string& pairs_path) {
  std::printf("rvc expander\n");
  std::ifstream input(pairs_path, std::ios::binary);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(input)), std::istreambuf_iterator<char>());
  checker.check(bytes.size() >= 6 && bytes.size() % 6 == 0, "%s holds %zu bytes", pairs_path.c_str(), bytes.size());
  for (size_t offset = 0; offset + 6 <= bytes.size(); offset += 6) {
    uint16_t parcel = static_cast<uint16_t>(bytes[offset] | (bytes[offset + 1] << 8));
    uint32_t full = static_cast<uint32_t>(bytes[offset + 2]) | (static_cast<uint32_t>(bytes[offset + 3]) << 8) |
                    (static_cast<uint32_t>(bytes[offset + 4]) << 16) | (static_cast<uint32_t>(bytes[offset + 5]) << 24);
    Expansion expansion = rvc_expand(parcel);
    checker.check(expansion.legal && expansion.instr == full, "pair %zu: %04x expands to %08x, assembler says %08x",
                  offset / 6, parcel, expansion.instr, full);
  }

  // Reserved encodings
  const uint16_t reserved[] = {0x0000, 0x0004, 0x8000, 0x2001 & 0xF07F, 0x6101, 0x6001, 0x4002,
                               0x6002, 0x8002, 0x9C41, 0x9C61, 0x9C61 | 0x04};
  for (uint16_t parcel : reserved) {
    checker.check(!rvc_expand(parcel).legal, "reserved encoding %04x expands", parcel);
  }

  // Every legal expansion is a 32-bit encoding
  unsigned legal = 0;
  for (uint32_t parcel = 0; parcel < 0x10000; ++parcel) {
    if ((parcel & 3) == 3) {
      continue;
    }
    Expansion expansion = rvc_expand(static_cast<uint16_t>(parcel));
    if (expansion.legal) {
      ++legal;
      if ((expansion.instr & 3) != 3) {
        checker.fail("%04x expands to a compressed encoding %08x", parcel, expansion.instr);
      }
    }
  }
  checker.check(legal > 45000 && legal < 49152, "%u legal compressed encodings", legal);

  // Control-transfer classes
  checker.check(resolved_end_type(0x008000EF, true) == END_CALL, "jal ra is a call");
  checker.check(resolved_end_type(0x0000006F, true) == END_JUMP, "jal zero is a jump");
  checker.check(resolved_end_type(0x00008067, true) == END_RET, "jalr zero, ra is a return");
  checker.check(resolved_end_type(0x000280E7, true) == END_ICALL, "jalr ra, t0 is an indirect call");
  checker.check(resolved_end_type(0x000080E7, true) == END_ICALL, "jalr ra, ra is an indirect call");
  checker.check(resolved_end_type(0x00030067, true) == END_IJUMP, "jalr zero, t1 is an indirect jump");
  checker.check(resolved_end_type(0x00050463, true) == END_COND, "taken beqz");
  checker.check(resolved_end_type(0x00050463, false) == END_FALL, "not-taken beqz");
  checker.check(resolved_end_type(0x00150513, false) == END_FALL, "addi");
  checker.check(is_sfence_vma(0x12B58073) && is_sfence_vma(0x12000073) && !is_sfence_vma(0x30200073),
                "sfence.vma decode");
  checker.check(is_fence_i(0x0000100F) && !is_fence_i(0x0FF0000F), "fence.i decode");
}

const char* const kLogHead =
    "core   0: 0x0000000000001000 (0x00000297) auipc   t0, 0x0\n"
    "core   0: 3 0x0000000000001000 (0x00000297) x5  0x0000000000001000\n"
    "core   0: 0x0000000000001004 (0x00028067) jr      t0\n"
    "core   0: 3 0x0000000000001004 (0x00028067)\n"
    "core   0: >>>>  _start\n"
    "core   0: 0x0000000080000000 (0x00000593) li      a1, 0\n"
    "core   0: 3 0x0000000080000000 (0x00000593) x11 0x0000000000000000\n";

const char* const kLogTail =
    "core   0: 0x0000000080000100 (0x00533023) sd      t0, 0(t1)\n"
    "core   0: 3 0x0000000080000100 (0x00533023) mem 0x0000000080001000 0x0000000000000001\n"
    "core   0: 0x0000000080000104 (0x0000a001) c.j     pc + 0\n"
    "core   0: 3 0x0000000080000104 (0xa001)\n";

bool parse_sample(const std::string& middle, CommitLog& log) {
  return log.parse_text(std::string(kLogHead) + middle + kLogTail, 0x80000000, 0x80001000);
}

void test_parser(Checker& checker) {
  std::printf("commit log parser\n");
  CommitLog log;

  // Accepted forms
  std::string middle =
      "core   0: 0x0000000080000004 (0x00000505) c.addi  a0, 1\n"
      "core   0: 3 0x0000000080000004 (0x0505) x10 0x0000000000000001\n"
      "core   0: 0x0000000080000006 (0x00628023) sb      t1, 0(t0)\n"
      "core   0: 3 0x0000000080000006 (0x00628023) mem 0x0000000080000108 0x88\n"
      "core   0: 0x000000008000000a (0x0062a3af) amoadd.d t2, t1, (t0)\n"
      "core   0: 3 0x000000008000000a (0x0062a3af) x7  0x5 mem 0x0000000080000108 mem 0x0000000080000108 0x6688aaccccee7810\n"
      "core   0: 0x000000008000000e (0x18059073) csrw    satp, a1\n"
      "core   0: 3 0x000000008000000e (0x18059073) c384_satp 0x8000000000080240\n"
      "core   0: 0x0000000080000012 (0x12b58073) sfence.vma a1, a1\n"
      "core   0: 3 0x0000000080000012 (0x12b58073)\n"
      "core   0: 0x0000000080000016 (0x00000073) ecall\n"
      "core   0: exception trap_machine_ecall, epc 0x0000000080000016\n"
      "core   0: >>>>  handler\n"
      "core   0: 0x0000000080000040 (0x30200073) mret\n"
      "core   0: 3 0x0000000080000040 (0x30200073) c768_mstatus 0x0000000a00000080\n"
      "core   0: 0x0000000040000ffc (0x00000001) c.nop\n"
      "core   0: 1 0x0000000040000ffc (0x0001)\n"
      "core   0: exception trap_instruction_page_fault, epc 0x0000000040000ffe\n"
      "core   0:           tval 0x0000000040001000\n"
      "core   0: 0x0000000080000044 (0x00000013) nop\n"
      "core   0: 3 0x0000000080000044 (0x00000013) f1  0x1122334455667788\n";
  bool ok = parse_sample(middle, log);
  if (checker.check(ok, "sample log rejected: %s", log.error().c_str())) {
    const std::vector<Record>& records = log.records();
    checker.check(records.size() == 12, "sample log gives %zu records", records.size());
    if (records.size() == 12) {
      checker.check(records[0].pc == 0x80000000 && records[0].priv == PRIV_M, "first record after the boot code");
      checker.check(records[1].compressed && records[1].raw == 0x0505, "compressed record");
      checker.check(records[2].stores.size() == 1 && records[2].stores[0].bytes == 1 &&
                        records[2].stores[0].data == 0x88,
                    "byte store");
      checker.check(records[3].stores.size() == 1 && records[3].stores[0].bytes == 8, "AMO store");
      checker.check(records[4].satp_write && records[4].satp == 0x8000000000080240, "satp write");
      checker.check(records[5].rs1_value == 0 && records[5].rs2_value == 0, "sfence operands from x11");
      checker.check(records[6].trap && !records[6].committed && !records[6].fetch_fault &&
                        records[6].next_priv == PRIV_M,
                    "ecall record");
      checker.check(is_mret(records[7].raw) && records[7].next_priv == PRIV_S, "mret returns to S");
      checker.check(records[8].priv == PRIV_S, "supervisor record");
      checker.check(records[9].fetch_fault && records[9].tval == 0x40001000 && records[9].priv == PRIV_S,
                    "fetch fault with tval");
      checker.check(records.back().stores.size() == 1 && records.back().stores[0].address == 0x80001000,
                    "log ends at the tohost store");
    }
  }

  // Rejected forms
  struct Bad {
    const char* text;
    const char* why;
  };
  const Bad bad[] = {
      {"core   0: 0x0000000080000004 (0x00000505) c.addi  a0, 1\n", "instruction never committed"},
      {"core   0: 3 0x0000000080000004 (0x0505) x10 0x1\n", "commit without instruction line"},
      {"warning: something\n", "foreign line"},
      {"core   1: 0x0000000080000004 (0x00000505) c.addi  a0, 1\n", "second hart"},
      {"core   0: 0x0000000080000004 (0x00000505) c.addi  a0, 1\n"
       "core   0: 3 0x0000000080000004 (0x0505) v1 0x1\n",
       "unknown write target"},
      {"core   0: 0x0000000080000004 (0x00000505) c.addi  a0, 1\n"
       "core   0: 3 0x0000000080000004 (0x00000505) x10 0x1\n",
       "encoding width differs"},
      {"core   0: interrupt #7, epc 0x0000000080000004\n", "interrupt"},
      {"core   0: exception trap_user_ecall, epc 0x0000000080000004\n", "trap without instruction"},
      {"core   0:           tval 0x0000000040001000\n", "tval without exception"},
      {"core   0: 0x0000000080000004 (0x00000505) c.addi  a0, 1\n"
       "core   0: 1 0x0000000080000004 (0x0505) x10 0x1\n",
       "privilege change without trap"},
      {"core   0: 0x0000000080000004 (0x00000505) c.addi  a0, 1\n"
       "core   0: 3 0x0000000080000004 (0x0505) mem 0x0000000080000108 0x888\n",
       "odd store width"},
  };
  for (const Bad& sample : bad) {
    CommitLog rejected;
    checker.check(!parse_sample(sample.text, rejected), "parser accepts: %s", sample.why);
  }
  CommitLog unfinished;
  checker.check(!unfinished.parse_text(kLogHead, 0x80000000, 0x80001000), "parser accepts a log without tohost");
  CommitLog failing;
  std::string fail_tail = std::string(kLogHead) +
                          "core   0: 0x0000000080000100 (0x00533023) sd      t0, 0(t1)\n"
                          "core   0: 3 0x0000000080000100 (0x00533023) mem 0x0000000080001000 0x0000000000000003\n";
  checker.check(!failing.parse_text(fail_tail, 0x80000000, 0x80001000), "parser accepts a failing program");
}

// Every program log of the build parses and holds what its program exercises
void test_real_logs(Checker& checker, const std::string& directory) {
  std::printf("program logs in %s\n", directory.c_str());
  const char* const names[] = {"hot_loop_a",  "hot_loop_b", "hot_loop_1c",      "hot_loop_c",       "calls_deep",
                               "ijump_table", "rvc_mixed",  "cross_boundaries", "max_stream",       "jumps_unpredicted",
                               "trap_ecall",  "vm_sv39",    "vm_sv48",          "vm_straddle",      "smc_fencei"};
  for (const char* name : names) {
    Program program;
    std::string error;
    bool loaded = program.load(directory, name, error);
    if (!checker.check(loaded, "%s: %s", name, error.c_str())) {
      continue;
    }
    const std::vector<Record>& records = program.log.records();
    unsigned compressed = 0;
    unsigned traps = 0;
    unsigned fetch_faults = 0;
    unsigned upper_faults = 0;
    unsigned fences = 0;
    unsigned sfences = 0;
    unsigned supervisor = 0;
    unsigned user = 0;
    for (const Record& record : records) {
      compressed += record.compressed;
      traps += record.trap;
      fetch_faults += record.fetch_fault;
      upper_faults += record.fetch_fault && record.tval != record.pc;
      fences += is_fence_i(record.raw);
      sfences += is_sfence_vma(record.raw);
      supervisor += record.priv == PRIV_S;
      user += record.priv == PRIV_U;
    }
    std::printf("  %-18s %6zu records, %u compressed, %u traps, %u fetch faults, %u fence.i, %u sfence.vma\n",
                name, records.size(), compressed, traps, fetch_faults, fences, sfences);
    std::string text = name;
    if (text == "vm_straddle") {
      checker.check(fetch_faults == 3 && upper_faults == 2, "vm_straddle: %u faults, %u upper", fetch_faults,
                    upper_faults);
    }
    if (text == "smc_fencei") {
      checker.check(fences >= 12, "smc_fencei: %u fence.i", fences);
    }
    if (text == "vm_sv39" || text == "vm_sv48") {
      checker.check(sfences >= 3 && supervisor > 0 && user > 0, "%s: %u sfence.vma, %u S and %u U records", name,
                    sfences, supervisor, user);
    }
    if (text == "trap_ecall") {
      checker.check(traps >= 100 && user > 0, "trap_ecall: %u traps, %u user records", traps, user);
    }
    if (text == "rvc_mixed") {
      checker.check(compressed * 2 > records.size(), "rvc_mixed: %u of %zu compressed", compressed, records.size());
    }
  }
}

void test_walk(Checker& checker) {
  std::printf("page walker\n");
  Memory memory;
  const uint64_t root = 0x80010000;
  const uint64_t level1 = 0x80011000;
  const uint64_t level0 = 0x80012000;
  const uint64_t sv39 = (uint64_t(kSatpModeSv39) << 60) | (root >> 12);
  auto pointer = [](uint64_t table) { return ((table >> 12) << 10) | 1; };
  auto leaf = [](uint64_t pa, unsigned flags) { return ((pa >> 12) << 10) | flags; };

  // VA 0x40000000: root[1] -> level1[0] -> level0[0..3]
  memory.write(root + 1 * 8, pointer(level1), 8);
  memory.write(level1 + 0 * 8, pointer(level0), 8);
  memory.write(level0 + 0 * 8, leaf(0x80200000, 0xCB), 8);
  memory.write(level0 + 1 * 8, leaf(0x80201000, 0x0B), 8);
  memory.write(level0 + 2 * 8, leaf(0x80202000, 0x05), 8);
  memory.write(level1 + 1 * 8, leaf(0x80400000, 0x4B), 8);
  memory.write(level1 + 2 * 8, leaf(0x80401000, 0x4B), 8);
  memory.write(root + 2 * 8, leaf(0x80000000, 0x4B), 8);

  WalkResult page = walk(memory, sv39, 0x40000000);
  checker.check(page.fault == FAULT_NONE && page.ppn == 0x80200 && page.level == 0 && page.flags == 0xCB,
                "4 KB walk: fault %u ppn %llx level %u", page.fault, static_cast<unsigned long long>(page.ppn),
                page.level);
  WalkResult mega = walk(memory, sv39, 0x40200000);
  checker.check(mega.fault == FAULT_NONE && mega.level == 1 && mega.ppn == 0x80400, "2 MB walk");
  checker.check(walk(memory, sv39, 0x40400000).fault == FAULT_PAGE, "misaligned superpage must fault");
  checker.check(walk(memory, sv39, 0x40002000).fault == FAULT_PAGE, "write-only leaf must fault");
  checker.check(walk(memory, sv39, 0x40003000).fault == FAULT_PAGE, "invalid leaf must fault");
  checker.check(walk(memory, sv39, 0x0000004000000000ull).fault == FAULT_PAGE, "non-canonical Sv39 VA must fault");
  WalkResult giga = walk(memory, sv39, 0x80000000);
  checker.check(giga.fault == FAULT_NONE && giga.level == 2, "1 GB walk");

  Translation translation = translate(memory, sv39, PRIV_S, 0x40000ABC, true);
  checker.check(translation.ok && translation.pa == 0x80200ABC, "4 KB translation");
  translation = translate(memory, sv39, PRIV_S, 0x40201234, true);
  checker.check(translation.ok && translation.pa == 0x80401234, "2 MB translation to %llx",
                static_cast<unsigned long long>(translation.pa));
  checker.check(!translate(memory, sv39, PRIV_S, 0x40001000, true).ok, "leaf without A must fault");
  checker.check(!translate(memory, sv39, PRIV_U, 0x40201000, true).ok, "supervisor page from user mode");
  checker.check(translate(memory, sv39, PRIV_M, 0x12345678, true).pa == 0x12345678, "M mode is not translated");

  // Sv48 with a 512 GB leaf
  const uint64_t root48 = 0x80020000;
  const uint64_t sv48 = (uint64_t(kSatpModeSv48) << 60) | (root48 >> 12);
  memory.write(root48 + 16 * 8, leaf(0, 0x4B), 8);
  WalkResult tera = walk(memory, sv48, 0x0000080080621000ull);
  checker.check(tera.fault == FAULT_NONE && tera.level == 3 && tera.ppn == 0, "512 GB walk");
  translation = translate(memory, sv48, PRIV_S, 0x0000080080621004ull, true);
  checker.check(translation.ok && translation.pa == 0x80621004, "512 GB translation");
  checker.check(walk(memory, sv48, 0x0000900000000000ull).fault == FAULT_PAGE, "unmapped Sv48 VA");
  checker.check(walk(memory, (uint64_t(kSatpModeSv39) << 60) | 0x10, 0).fault == FAULT_ACCESS,
                "table outside memory gives an access fault");
}

void test_list_parser(Checker& checker) {
  std::printf("test list parser\n");
  TestCase test;
  std::string error;
  checker.check(parse_test_line("mix 7 a b c - ready=50 min_ipc=6.0", test, error) && test.seed == 7 &&
                    test.programs[3] == "-" && test.number("ready", 0) == 50,
                "good test line: %s", error.c_str());
  checker.check(!parse_test_line("mix 7 a b c", test, error), "three programs accepted");
  checker.check(!parse_test_line("mix 7 a b c d colour=5", test, error), "unknown option accepted");
  checker.check(!parse_test_line("mix seven a b c d", test, error), "bad seed accepted");
  checker.check(parse_test_line("mix 7,19,0x20 a b c d", test, error) && test.seed == 7 && test.seeds.size() == 3 &&
                    test.seeds[2] == 32,
                "seed list: %s", error.c_str());
  checker.check(!parse_test_line("mix 7,,19 a b c d", test, error), "empty seed accepted");
  checker.check(!parse_test_line("mix 7,19, a b c d", test, error), "trailing comma accepted");
  checker.check(!parse_test_line("mix 7,1x a b c d", test, error), "bad seed in a list accepted");
}

struct BackendRun {
  uint64_t failures = 0;
  uint64_t mispredictions = 0;
  uint64_t retirements = 0;
  uint64_t defects = 0;
  uint64_t off_path_checked = 0;
  bool finished = false;
};

BackendRun run_backend(const std::vector<const Program*>& programs, uint64_t seed, Defect defect, bool quiet) {
  Checker local(defect == Defect::None ? 20 : 1000);
  local.set_quiet(quiet);
  Memory memory;
  BackendConfig config;
  Backend backend(local, seed, memory, config);
  FakeFrontend frontend(local, seed + 1, memory, defect);
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Program* program = thread < programs.size() ? programs[thread] : nullptr;
    if (program) {
      memory.load(program->base, program->image);
      memory.load(program->high_base, program->high_image);
    }
    backend.assign(thread, program);
    frontend.assign(thread, program);
  }
  backend.reset(0);
  BackendRun run;
  for (uint64_t cycle = 0; cycle < 2000000 && !backend.finished(); ++cycle) {
    BackendDrive drive;
    backend.drive(cycle, drive);
    Slot slots[kLanes];
    frontend.step(cycle, drive, slots);
    backend.observe(cycle, slots, kLanes);
    if (cycle > backend.last_progress() + 5000) {
      local.fail("back end makes no progress");
      break;
    }
    if (local.exhausted()) {
      break;
    }
  }
  run.failures = local.failed();
  run.mispredictions = frontend.mispredictions();
  run.retirements = frontend.retirements();
  run.defects = frontend.defects_made();
  run.finished = backend.finished();
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    run.off_path_checked += backend.stats(thread).wrong_checked;
  }
  return run;
}

void test_backend(Checker& checker, const std::string& directory) {
  std::printf("back-end model against a front-end stand-in\n");
  const std::vector<std::vector<std::string>> sets = {
      {"calls_deep", "trap_ecall", "vm_straddle", "smc_fencei"},
      {"vm_sv39", "vm_sv48", "rvc_mixed", "ijump_table"},
      {"max_stream", "cross_boundaries", "jumps_unpredicted", "hot_loop_1c"},
      {"sfence_512g", "hot_loop_a", "hot_loop_b", "hot_loop_c"}};
  std::vector<std::unique_ptr<Program>> loaded;
  uint64_t seed = 11;
  for (const std::vector<std::string>& set : sets) {
    std::vector<const Program*> programs;
    for (const std::string& name : set) {
      auto program = std::make_unique<Program>();
      std::string error;
      bool ok = program->load(directory, name, error);
      if (!checker.check(ok, "%s", error.c_str())) {
        return;
      }
      programs.push_back(program.get());
      loaded.push_back(std::move(program));
    }
    BackendRun run = run_backend(programs, seed++, Defect::None, false);
    std::printf("  %s, %s, %s, %s: %llu mispredictions, %llu retirements, %llu off-path slots checked, "
                "%llu failures\n",
                set[0].c_str(), set[1].c_str(), set[2].c_str(), set[3].c_str(),
                static_cast<unsigned long long>(run.mispredictions), static_cast<unsigned long long>(run.retirements),
                static_cast<unsigned long long>(run.off_path_checked), static_cast<unsigned long long>(run.failures));
    checker.check(run.failures == 0 && run.finished, "clean front end: %llu failures, finished %d",
                  static_cast<unsigned long long>(run.failures), run.finished);
    checker.check(run.mispredictions > 10 && run.retirements > 100 && run.off_path_checked > 100,
                  "stand-in exercised too little");
  }

  // Each defect must be reported
  struct Case {
    Defect defect;
    const char* name;
  };
  const Case cases[] = {{Defect::DropSlot, "dropped slot"},
                        {Defect::CorruptInstr, "corrupt instruction"},
                        {Defect::WrongCompressed, "wrong compressed flag"},
                        {Defect::WrongIndex, "entry index kept after a taken end"},
                        {Defect::SlotAfterFault, "slot after a fault"},
                        {Defect::CorruptOffPath, "off-path instruction differs from memory"}};
  std::vector<const Program*> programs;
  for (size_t index = 0; index < 4; ++index) {
    programs.push_back(loaded[index].get());
  }
  for (const Case& test : cases) {
    BackendRun run = run_backend(programs, seed++, test.defect, true);
    std::printf("  %s: %llu made, %llu failures reported\n", test.name, static_cast<unsigned long long>(run.defects),
                static_cast<unsigned long long>(run.failures));
    checker.check(run.defects > 0 && run.failures > 0, "%s not reported", test.name);
  }
}

// A well-behaved master against the L2 model, then two protocol faults
void test_axi(Checker& checker) {
  std::printf("L2 model\n");
  Memory memory;
  for (uint64_t address = 0x80000000; address < 0x80001000; address += 8) {
    memory.write(address, address * 0x9E3779B97F4A7C15ull, 8);
  }
  Checker local;
  AxiL2Config config;
  config.error_percent = 30;
  AxiL2 l2(local, 5, memory, config);
  l2.reset();
  std::vector<uint64_t> addresses;
  for (unsigned index = 0; index < 40; ++index) {
    addresses.push_back(0x80000000 + index * 64 + (index % 4) * 16);
  }
  size_t issued = 0;
  unsigned beats_per_id[kAxiIds] = {};
  uint64_t address_of_id[kAxiIds] = {};
  bool busy[kAxiIds] = {};
  unsigned errors = 0;
  unsigned checked = 0;
  ArRequest request;
  for (uint64_t cycle = 0; cycle < 5000 && (issued < addresses.size() || !l2.idle()); ++cycle) {
    bool error_beat = false;
    uint64_t error_address = 0;
    bool arready = false;
    RBeat beat;
    l2.drive(cycle, arready, beat);
    // A request holds until accepted
    int free_id = -1;
    for (unsigned id = 0; id < kAxiIds && !request.valid; ++id) {
      if (!busy[id]) {
        free_id = static_cast<int>(id);
        break;
      }
    }
    if (!request.valid && issued < addresses.size() && free_id >= 0) {
      request.valid = true;
      request.id = static_cast<unsigned>(free_id);
      request.addr = addresses[issued];
      request.len = 3;
      request.size = 4;
      request.burst = 2;
      request.prot = 4;
    }
    if (beat.valid) {
      uint64_t line = address_of_id[beat.id] & ~uint64_t(63);
      uint64_t expected_address = line | ((address_of_id[beat.id] + 16 * beats_per_id[beat.id]) & 63);
      if (beat.resp == 0) {
        local.check(beat.data[0] == memory.read(expected_address, 8) &&
                        beat.data[1] == memory.read(expected_address + 8, 8),
                    "beat data for %llx", static_cast<unsigned long long>(expected_address));
        ++checked;
      } else {
        ++errors;
        error_beat = true;
        error_address = expected_address;
      }
      local.check(beat.last == (beats_per_id[beat.id] == 3), "RLAST on beat %u", beats_per_id[beat.id]);
      if (++beats_per_id[beat.id] == 4) {
        busy[beat.id] = false;
        beats_per_id[beat.id] = 0;
      }
    }
    l2.observe(cycle, request, true);
    if (error_beat) {
      local.check(l2.errored(error_address), "error beat at %llx not recorded",
                  static_cast<unsigned long long>(error_address));
    }
    if (request.valid && arready) {
      busy[request.id] = true;
      address_of_id[request.id] = request.addr;
      ++issued;
      request = ArRequest();
    }
  }
  checker.check(local.failed() == 0 && issued == addresses.size() && l2.idle(),
                "L2 model with a clean master: %llu failures, %zu issued",
                static_cast<unsigned long long>(local.failed()), issued);
  checker.check(checked > 100 && errors > 0, "L2 model: %u beats checked, %u errors", checked, errors);
  checker.check(l2.stats().max_outstanding > 2, "L2 model kept %u bursts outstanding", l2.stats().max_outstanding);

  // ID reuse and a wrong burst type are reported
  Checker faults;
  faults.set_quiet(true);
  AxiL2Config quiet_config;
  quiet_config.arready_percent = 100;
  AxiL2 strict(faults, 6, memory, quiet_config);
  strict.reset();
  for (uint64_t cycle = 0; cycle < 2; ++cycle) {
    bool arready = false;
    RBeat beat;
    strict.drive(cycle, arready, beat);
    ArRequest request;
    request.valid = true;
    request.id = 1;
    request.addr = 0x80000000 + cycle * 64;
    request.len = 3;
    request.size = 4;
    request.burst = cycle == 0 ? 2 : 1;
    request.prot = 4;
    strict.observe(cycle, request, true);
  }
  checker.check(faults.failed() >= 2, "L2 model missed ID reuse or a wrong burst type");
}

void test_tlb(Checker& checker) {
  std::printf("L2 TLB model\n");
  Memory memory;
  const uint64_t root = 0x80010000;
  memory.write(root + 2 * 8, ((0x80000000ull >> 12) << 10) | 0xCF, 8);
  const uint64_t satp = (uint64_t(kSatpModeSv39) << 60) | (root >> 12);
  Checker local;
  L2TlbConfig config;
  L2Tlb tlb(local, 9, memory, config);
  tlb.reset();
  unsigned answered = 0;
  unsigned sent = 0;
  bool outstanding[kWalkIds] = {};
  for (uint64_t cycle = 0; cycle < 2000 && answered < 20; ++cycle) {
    bool ready = false;
    PtwResponse response;
    tlb.drive(cycle, ready, response);
    if (response.valid) {
      ++answered;
      outstanding[response.id] = false;
      bool odd = response.id == 1;
      local.check(odd ? response.fault == FAULT_PAGE
                      : response.fault == FAULT_NONE && response.level == 2 && response.ppn == 0x80000,
                  "walk response id %u fault %u level %u", response.id, response.fault, response.level);
    }
    PtwRequest request;
    for (unsigned id = 0; id < kWalkIds && sent < 20; ++id) {
      if (!outstanding[id]) {
        request.valid = true;
        request.id = id;
        request.satp = satp;
        request.vpn = id == 0 ? (0x80123000ull >> 12) : (0x40000000ull >> 12);
        break;
      }
    }
    tlb.observe(cycle, request);
    if (request.valid && ready) {
      outstanding[request.id] = true;
      ++sent;
    }
  }
  checker.check(local.failed() == 0 && answered == 20, "L2 TLB model: %u answers, %llu failures", answered,
                static_cast<unsigned long long>(local.failed()));
}

// Register block stand-in: correct, then without the aging clamp
void test_regs(Checker& checker) {
  std::printf("register driver\n");
  for (bool clamp : {true, false}) {
    Checker local;
    local.set_quiet(!clamp);
    RegDriverConfig config;
    config.access_percent = 30;
    RegDriver driver(local, clamp ? 3 : 4, config);
    driver.reset();
    uint32_t ctrl = 0;
    uint32_t enable = 0xF;
    uint32_t aging = 8;
    bool rvalid = false;
    uint32_t rdata = 0;
    for (uint64_t cycle = 0; cycle < 3000; ++cycle) {
      // Hold off the first cycle after reset, as the block does
      bool ready = cycle > 0;
      RegRequest request;
      driver.drive(cycle, false, request);
      driver.observe(cycle, false, ready, rvalid, rdata);
      rvalid = false;
      if (!request.valid || !ready) {
        continue;
      }
      if (request.write) {
        if (request.addr == kRegCtrl) {
          ctrl = request.wdata & kCtrlBits;
        } else if (request.addr == kRegThreadEnable) {
          enable = request.wdata & kThreadEnableMask;
        } else if (request.addr == kRegAgingLimit) {
          uint32_t value = request.wdata & kAgingLimitMask;
          aging = clamp ? std::min(std::max(value, kAgingLimitMin), kAgingLimitMax) : value;
        }
      } else {
        rvalid = true;
        rdata = request.addr == kRegCtrl ? ctrl
                : request.addr == kRegThreadEnable ? enable
                : request.addr == kRegAgingLimit ? aging
                                                 : 0;
      }
    }
    if (clamp) {
      checker.check(local.failed() == 0 && driver.accesses() > 500, "register driver: %llu failures",
                    static_cast<unsigned long long>(local.failed()));
    } else {
      checker.check(local.failed() > 0, "register driver missed an unclamped aging limit");
    }
  }

  // Flag a port that is ready in the first cycle after reset
  Checker local;
  local.set_quiet(true);
  RegDriver driver(local, 5, RegDriverConfig());
  driver.reset();
  driver.observe(0, false, true, false, 0);
  checker.check(local.failed() > 0, "register driver missed ready in the first cycle after reset");
}

// Port activity of one cycle for the bounds judge
struct PortCycle {
  unsigned on_port = 0;
  unsigned ready = 0;
  Squash squash[kThreads];
  std::array<unsigned, kThreads> waits{};
};

// Failures of the bounds judge over a made-up port, one cycle at a time from cycle 0
template <typename Step>
uint64_t judge_port(const BoundsSetup& setup, uint64_t cycles, Step step) {
  Checker local;
  local.set_quiet(true);
  ReadyBounds bounds(local, setup);
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    PortCycle port;
    step(cycle, port);
    Slot slots[kLanes];
    unsigned lane = 0;
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      if ((port.on_port >> thread) & 1) {
        slots[lane].valid = true;
        slots[lane].thread = thread;
        slots[lane].pc = 0x1000 * (thread + 1) + 4 * cycle;
        ++lane;
      }
    }
    bounds.observe(cycle, slots, port.ready, port.squash, port.waits, kAgingLimitReset);
  }
  bounds.report(cycles);
  return local.failed();
}

void test_bounds(Checker& checker) {
  std::printf("delivery bounds judge\n");

  // Thread 0 always ready beside three idle threads: a gap of 40 cycles fails, unless thread 1 restarts across it
  BoundsSetup frequent;
  frequent.to = 400;
  frequent.programs = 0x3;
  frequent.always_ready = 0x3;
  auto gap = [](bool restart) {
    return [restart](uint64_t cycle, PortCycle& port) {
      port.ready = 0x3;
      port.on_port = (cycle >= 100 && cycle < 140) ? 0x2 : 0x3;
      if (restart && cycle == 95) {
        port.squash[1].valid = true;
        port.squash[1].backend = true;
        port.squash[1].target = 0xdead0;
      }
    };
  };
  checker.check(judge_port(frequent, 400, gap(false)) > 0, "bounds: a 40-cycle gap of a ready thread passed");
  checker.check(judge_port(frequent, 400, gap(true)) == 0, "bounds: a gap while another thread restarts failed");

  // A wait count at the aging limit leaves the cycle out as well
  checker.check(judge_port(frequent, 400, [](uint64_t cycle, PortCycle& port) {
                  port.ready = 0x3;
                  port.on_port = (cycle >= 100 && cycle < 140) ? 0x2 : 0x3;
                  port.waits[1] = (cycle >= 98 && cycle < 142) ? kAgingLimitReset : 0;
                }) == 0,
                "bounds: a gap while another thread is aged failed");

  // Thread 3 ready once in 20 beside three ready threads, from cycle 140 (lambda(20) = 5) on each ready
  BoundsSetup lone;
  lone.to = 1000;
  lone.programs = 0xF;
  lone.always_ready = 0x7;
  lone.period[3] = 20;
  auto slow = [](uint64_t missed) {
    return [missed](uint64_t cycle, PortCycle& port) {
      const bool ready = cycle % 20 == 0;
      port.ready = 0x7 | (ready ? 0x8 : 0);
      port.on_port = (1u << cycle % 3) | (cycle != missed ? 0x8 : 0);
    };
  };
  checker.check(judge_port(lone, 1000, slow(0)) == 0, "bounds: a slow thread served in each ready cycle failed");
  checker.check(judge_port(lone, 1000, slow(500)) > 0, "bounds: a slow thread that missed a ready cycle passed");
  checker.check(judge_port(lone, 1000, slow(100)) == 0, "bounds: a ready cycle missed before the warm-up failed");

  // Threads 2 and 3 ready once in 10 and 12 beside two ready threads: a transfer in every 86 cycles
  BoundsSetup pair = lone;
  pair.always_ready = 0x3;
  pair.period = {0, 0, 10, 12};
  auto pairs = [](uint64_t quiet_from) {
    return [quiet_from](uint64_t cycle, PortCycle& port) {
      port.ready = 0x3 | (cycle % 10 == 0 ? 0x4 : 0) | (cycle % 12 == 0 ? 0x8 : 0);
      port.on_port = (1u << cycle % 2) | ((cycle >= quiet_from && cycle < quiet_from + 90) ? 0 : 0xC);
    };
  };
  checker.check(judge_port(pair, 1000, pairs(1000)) == 0, "bounds: slow threads served in each ready cycle failed");
  checker.check(judge_port(pair, 1000, pairs(700)) > 0, "bounds: slow threads without a transfer for 90 cycles passed");

  // Thread 3 held low: holds of 8 and 16 offers each followed by seven times as long a pause meet the bound, and
  // longer stays on the port, or a last hold over its level, do not
  BoundsSetup held;
  held.to = 600;
  held.programs = 0xF;
  held.always_ready = 0x7;
  held.held_low = 0x8;
  auto holds = [](uint64_t on_first, uint64_t off_first, uint64_t on_last) {
    return [=](uint64_t cycle, PortCycle& port) {
      port.ready = 0x7;
      port.on_port = 1u << cycle % 3;
      const uint64_t first_end = on_first + off_first;
      if (cycle < on_first || (cycle >= first_end && cycle < first_end + on_last)) {
        port.on_port |= 0x8;
      }
    };
  };
  checker.check(judge_port(held, 600, holds(8, 57, 16)) == 0, "bounds: holds with their pauses failed");
  checker.check(judge_port(held, 600, holds(16, 57, 8)) > 0, "bounds: a hold over one eighth passed");
  checker.check(judge_port(held, 600, holds(8, 57, 40)) > 0, "bounds: a last hold over its level passed");
  checker.check(judge_port(held, 600, holds(600, 0, 0)) > 0, "bounds: a thread held low and never paused passed");
}

}  // namespace

}  // namespace tb

int main(int argc, char** argv) {
  std::string programs = "build/tests";
  std::string pairs = "build/tb/rvc_pairs.bin";
  for (int index = 1; index + 1 < argc; index += 2) {
    if (std::strcmp(argv[index], "--programs") == 0) {
      programs = argv[index + 1];
    } else if (std::strcmp(argv[index], "--rvc-pairs") == 0) {
      pairs = argv[index + 1];
    }
  }
  tb::Checker checker(1000);
  tb::test_rvc(checker, pairs);
  tb::test_parser(checker);
  tb::test_real_logs(checker, programs);
  tb::test_walk(checker);
  tb::test_list_parser(checker);
  tb::test_backend(checker, programs);
  tb::test_axi(checker);
  tb::test_tlb(checker);
  tb::test_regs(checker);
  tb::test_bounds(checker);
  std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(checker.passed()),
              static_cast<unsigned long long>(checker.failed()));
  return checker.failed() == 0 ? 0 : 1;
}
