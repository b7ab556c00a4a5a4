// Testbench port types

#ifndef TB_TYPES_H
#define TB_TYPES_H

#include <cstdint>
#include <string>

#include "mnu_regs.h"

namespace tb {

// Sizes of the default build
constexpr unsigned kThreads = 4;
constexpr unsigned kLanes = 8;
constexpr unsigned kFetchPorts = 2;
constexpr unsigned kFtqDepth = 16;
constexpr unsigned kMaxStreamParcels = 128;
constexpr unsigned kRasDepth = 32;
constexpr unsigned kHistBits = 20;
constexpr unsigned kAxiIds = 8;
constexpr unsigned kWalkIds = 2;
constexpr uint64_t kVaMask = (uint64_t(1) << 48) - 1;

enum EndType : unsigned {
  END_FALL = 0,
  END_COND = 1,
  END_JUMP = 2,
  END_CALL = 3,
  END_IJUMP = 4,
  END_ICALL = 5,
  END_RET = 6,
  END_TRAP = 7
};

enum Cause : unsigned {
  CAUSE_MISPREDICT = 0,
  CAUSE_TRAP = 1,
  CAUSE_TRAP_RETURN = 2,
  CAUSE_FENCE_I = 3,
  CAUSE_SFENCE_VMA = 4,
  CAUSE_THREAD_START = 5,
  CAUSE_THREAD_STOP = 6
};

enum Fault : unsigned { FAULT_NONE = 0, FAULT_PAGE = 1, FAULT_ACCESS = 2 };

enum Priv : unsigned { PRIV_U = 0, PRIV_S = 1, PRIV_M = 3 };

enum SlotKind : unsigned { SLOT_IDLE = 0, SLOT_PREDICT = 1, SLOT_TRAIN_READ = 2, SLOT_TRAIN_WRITE = 3 };

constexpr unsigned kSatpModeBare = 0;
constexpr unsigned kSatpModeSv39 = 8;
constexpr unsigned kSatpModeSv48 = 9;

// Register map
constexpr unsigned kRegCtrl = 0x00;
constexpr unsigned kRegThreadEnable = 0x04;
constexpr unsigned kRegAgingLimit = 0x08;
constexpr unsigned kRegThreadStatus = 0x0C;
constexpr unsigned kRegTrainDrops = 0x10;

// Register fields
constexpr unsigned kCtrlPredPolicyShift = 0;
constexpr unsigned kCtrlPredPolicyMask = 0x3;
constexpr unsigned kCtrlFetchPolicyShift = 2;
constexpr unsigned kCtrlFetchPolicyMask = 0x1;
constexpr unsigned kCtrlBits = (kCtrlPredPolicyMask << kCtrlPredPolicyShift) |
                               (kCtrlFetchPolicyMask << kCtrlFetchPolicyShift);

enum PredPolicy : unsigned {
  PRED_POLICY_ROUND_ROBIN = 0,
  PRED_POLICY_ICOUNT = 1,
  PRED_POLICY_FTQ_ENTRIES = 2,
  PRED_POLICY_FTQ_PARCELS = 3
};

enum FetchPolicy : unsigned { FETCH_POLICY_ICOUNT = 0, FETCH_POLICY_ROUND_ROBIN = 1 };

constexpr unsigned kThreadEnableMask = (1u << kThreads) - 1;

constexpr unsigned kAgingLimitMask = 0xF;
constexpr unsigned kAgingLimitReset = 8;
constexpr unsigned kAgingLimitMin = 1;
constexpr unsigned kAgingLimitMax = 11;

// Fixed wait at which a thread turns urgent for the fetch pick, and the wait count's ceiling
constexpr unsigned kUrgentWait = 8;
constexpr unsigned kWaitMax = 31;

constexpr unsigned kStatusBitsPerThread = 4;
constexpr unsigned kStatusRunning = 0x1;
constexpr unsigned kStatusFaultStop = 0x2;
constexpr unsigned kStatusFillWait = 0x4;
constexpr unsigned kStatusWalkWait = 0x8;

constexpr unsigned kTrainDropsMask = 0xFFFF;

// Refuse a software register header that differs from the map above
static_assert(MNU_REG_CTRL == kRegCtrl, "register header: CTRL offset");
static_assert(MNU_REG_THREAD_ENABLE == kRegThreadEnable, "register header: THREAD_ENABLE offset");
static_assert(MNU_REG_AGING_LIMIT == kRegAgingLimit, "register header: AGING_LIMIT offset");
static_assert(MNU_REG_THREAD_STATUS == kRegThreadStatus, "register header: THREAD_STATUS offset");
static_assert(MNU_REG_TRAIN_DROPS == kRegTrainDrops, "register header: TRAIN_DROPS offset");
static_assert(MNU_CTRL_PRED_POLICY_SHIFT == kCtrlPredPolicyShift &&
                  MNU_CTRL_PRED_POLICY_MASK == kCtrlPredPolicyMask,
              "register header: CTRL prediction policy field");
static_assert(MNU_CTRL_FETCH_POLICY_SHIFT == kCtrlFetchPolicyShift &&
                  MNU_CTRL_FETCH_POLICY_MASK == kCtrlFetchPolicyMask,
              "register header: CTRL fetch policy field");
static_assert(MNU_PRED_POLICY_ROUND_ROBIN == PRED_POLICY_ROUND_ROBIN &&
                  MNU_PRED_POLICY_ICOUNT == PRED_POLICY_ICOUNT &&
                  MNU_PRED_POLICY_FTQ_ENTRIES == PRED_POLICY_FTQ_ENTRIES &&
                  MNU_PRED_POLICY_FTQ_PARCELS == PRED_POLICY_FTQ_PARCELS,
              "register header: prediction policy values");
static_assert(MNU_FETCH_POLICY_ICOUNT == FETCH_POLICY_ICOUNT &&
                  MNU_FETCH_POLICY_ROUND_ROBIN == FETCH_POLICY_ROUND_ROBIN,
              "register header: fetch policy values");
static_assert(MNU_THREAD_ENABLE_MASK == kThreadEnableMask, "register header: THREAD_ENABLE field");
static_assert(MNU_AGING_LIMIT_MASK == kAgingLimitMask && MNU_AGING_LIMIT_RESET == kAgingLimitReset &&
                  MNU_AGING_LIMIT_MIN == kAgingLimitMin && MNU_AGING_LIMIT_MAX == kAgingLimitMax,
              "register header: AGING_LIMIT field, reset or clamp");
static_assert(MNU_STATUS_SHIFT(0) == 0 && MNU_STATUS_SHIFT(1) == kStatusBitsPerThread &&
                  MNU_STATUS_SHIFT(kThreads - 1) == kStatusBitsPerThread * (kThreads - 1),
              "register header: THREAD_STATUS layout");
static_assert(MNU_STATUS_RUNNING == kStatusRunning && MNU_STATUS_FAULT_STOP == kStatusFaultStop &&
                  MNU_STATUS_FILL_WAIT == kStatusFillWait && MNU_STATUS_WALK_WAIT == kStatusWalkWait,
              "register header: THREAD_STATUS bits");
static_assert(MNU_TRAIN_DROPS_MASK == kTrainDropsMask, "register header: TRAIN_DROPS field");

struct Slot {
  bool valid = false;
  uint32_t instr = 0;
  bool compressed = false;
  uint64_t pc = 0;
  unsigned thread = 0;
  unsigned ftq_index = 0;
  bool pred_taken = false;
  unsigned fault = FAULT_NONE;
  bool fault_upper = false;
};

struct Redirect {
  bool valid = false;
  unsigned thread = 0;
  unsigned ftq_index = 0;
  uint64_t target = 0;
  unsigned cause = CAUSE_MISPREDICT;
  unsigned end_type = END_FALL;
  unsigned length = 0;
  bool sfence_addr_valid = false;
  uint64_t sfence_addr = 0;
  bool sfence_asid_valid = false;
  unsigned sfence_asid = 0;
};

struct Retire {
  bool valid = false;
  unsigned thread = 0;
  unsigned ftq_index = 0;
  unsigned length = 0;
  uint64_t target = 0;
  unsigned end_type = END_FALL;
};

struct ArRequest {
  bool valid = false;
  unsigned id = 0;
  uint64_t addr = 0;
  unsigned len = 0;
  unsigned size = 0;
  unsigned burst = 0;
  unsigned prot = 0;
};

struct RBeat {
  bool valid = false;
  unsigned id = 0;
  uint64_t data[2] = {0, 0};
  unsigned resp = 0;
  bool last = false;
};

struct PtwRequest {
  bool valid = false;
  unsigned id = 0;
  unsigned thread = 0;
  uint64_t vpn = 0;
  uint64_t satp = 0;
};

struct PtwResponse {
  bool valid = false;
  unsigned id = 0;
  unsigned fault = FAULT_NONE;
  uint64_t ppn = 0;
  unsigned level = 0;
  unsigned flags = 0;
};

struct RegRequest {
  bool valid = false;
  bool write = false;
  unsigned addr = 0;
  uint32_t wdata = 0;
};

// Observation nets of the top
struct Squash {
  bool valid = false;
  bool backend = false;
  bool flush = false;
  bool stop = false;
  unsigned index = 0;
  unsigned length = 0;
  unsigned end_type = 0;
  uint64_t target = 0;
};

struct PredRequest {
  unsigned kind = SLOT_IDLE;
  bool restart = false;
  unsigned thread = 0;
  unsigned index = 0;
  uint64_t start = 0;
  unsigned history = 0;
  bool train_forced = false;
  uint64_t train_start = 0;
  unsigned train_history = 0;
  bool train_l1_write = false;
  bool train_l2_write = false;
};

struct PredResult {
  bool valid = false;
  bool restart = false;
  unsigned thread = 0;
  unsigned index = 0;
  uint64_t start = 0;
  unsigned history = 0;
  unsigned length = 0;
  uint64_t target = 0;
  unsigned end_type = 0;
};

struct FetchRequest {
  bool valid = false;
  unsigned thread = 0;
  unsigned index = 0;
  uint64_t window = 0;
  bool restart = false;
  bool speculative = false;
};

// Inputs of the selection policies
struct WindowOffer {
  bool valid = false;
  unsigned index = 0;
  uint64_t window = 0;
};

// An extension that the FTQ takes: entry index grows by a parcel and the next one moves up
struct Extension {
  bool valid = false;
  unsigned thread = 0;
  unsigned index = 0;
};

struct PolicyInputs {
  unsigned icount[kThreads] = {0, 0, 0, 0};
  bool train_valid = false;
  bool train_write = false;
  bool train_forced = false;
  WindowOffer first[kThreads];
  WindowOffer second[kThreads];
  unsigned issued = 0;
  unsigned issue_count[kThreads] = {0, 0, 0, 0};
  unsigned align_free[kThreads] = {0, 0, 0, 0};
  unsigned fault_stop = 0;
  unsigned fill_wait = 0;
  unsigned walk_wait = 0;
  bool fill_valid = false;
  unsigned fill_bank = 0;
  bool fill_grant = false;
  // fetch_stall of each port
  bool stall_valid[kFetchPorts] = {false, false};
  unsigned stall_thread[kFetchPorts] = {0, 0};
  Extension extend[kFetchPorts];
};

struct Observation {
  unsigned pred_eligible = 0;
  PredRequest pred_req;
  PredResult pred_result;
  Squash squash[kThreads];
  unsigned fetchable = 0;
  FetchRequest fetch_req[kFetchPorts];
  PolicyInputs policy;
};

const char* end_type_name(unsigned end_type);
const char* cause_name(unsigned cause);
std::string hex(uint64_t value);

}  // namespace tb

#endif
