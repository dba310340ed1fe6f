// ============================================================================
// asl_model.h : transaction-level reference model of Asansol-LB
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "asl_model_skew.h"
#include "asl_regs.h"
#include "asl_shim.h"

namespace asl {

// -------------------------------------------------------------- sizes
constexpr int kLanes       = 4;
constexpr int kUplinks     = 64;
constexpr int kGroups      = 256;
constexpr int kSlots       = 256;
constexpr int kLeaves      = 1024;
constexpr int kLatency     = 16;
constexpr int kPickLatency = 6;
constexpr int kInitCycles  = 2048;
constexpr int kFltEntries  = 16384;
constexpr int kCtbQueues   = 64;
constexpr int kCtbQueueMax = 4;
constexpr int kCtbScrubSpacing = 8;  // cycle c is a scrub cycle when c mod 8 is 7
constexpr int kRing        = 32;
constexpr int kCountHistory = 64;  // cycles of counter values kept for read checks
constexpr int kCountSeen    = 4;   // an event is seen by reads taking their data this many cycles later
constexpr int kMemberMacros = 8;
constexpr int kTileRsvRun   = 5;   // K, cycles in a row of both tiles on one bank
constexpr int kTiles        = 2;

// -------------------------------------------------------------- uplink weights
constexpr int      kWeightRegs     = ASL_WEIGHT_COUNT;
constexpr int      kWeightsPerReg  = ASL_WEIGHT_PER_REG;
constexpr int      kWeightCycle    = 7;  // cycle after t of the weight vector
constexpr uint32_t kWeightReset    = ASL_WEIGHT_RESET;
static_assert(kWeightRegs * kWeightsPerReg == kUplinks, "weight fields do not cover the uplinks");

// -------------------------------------------------------------- from-leaf scrub
// SCRUB_OVR stays zero while every three age periods span more cycles than a
// pass can take (section 8.4)
constexpr int kScrubPassCycles = 1040;
constexpr int kScrubPeriods    = 3;

// -------------------------------------------------------------- flowlet write buffer
// cycles after t of the store steps, and the init clear from F (section 5.10)
constexpr int kWbufDepth     = 16;
constexpr int kBanks         = 8;
constexpr int kLookupCycle   = 3;
constexpr int kPushCycle     = 16;
constexpr int kForwardSpan   = 12;  // older descriptors whose result a lookup takes
constexpr int kClearFirst    = 3;
constexpr int kClearLast     = 2050;
static_assert(kPushCycle == kLookupCycle + kForwardSpan + 1, "write buffer stages out of order");

// -------------------------------------------------------------- flowlet sweeper
// rows of a bank, the cancel window after the read (section 5.8), and the
// most writes the engines may make before the first clear
constexpr int kBankRows         = kFltEntries / kBanks;
constexpr int kCancelFirst      = 15;
constexpr int kCancelLast       = 4;
constexpr int kStampChangesMax  = 4095;
constexpr int kResetSweepWrites = kLanes * kBanks;
constexpr int kClearAgeMin      = 2047;

// clear age A and pass limit L of a GAP value, in quanta
constexpr uint32_t sweep_clear_age(uint32_t gap) { return gap > kClearAgeMin ? gap : kClearAgeMin; }
constexpr int sweep_limit(uint32_t gap) { return static_cast<int>((4095 - sweep_clear_age(gap)) / 2); }

// -------------------------------------------------------------- cover and drop marks
// cycle after t of the slot count, the span of older descriptors counted
// with it, and the mark vector width (section 5.11)
constexpr int kCoverCycle = 7;
constexpr int kCoverSpan  = 9;
constexpr int kMarkBits   = 256;
static_assert(kCoverCycle + kCoverSpan == kPushCycle, "cover count out of step with the pushes");

// run keys: one run bit and run time per key, taken by a descriptor as they
// stand in cycle t+5, and the run states kept for that look-back
constexpr int kRunKeys    = 256;
constexpr int kRunCycle   = 5;
constexpr int kRunHistory = 8;

// run key of H0[30:0], or of an entry from its index and tag
constexpr uint8_t run_key(uint32_t h0) {
  return static_cast<uint8_t>((h0 ^ (h0 >> 8) ^ (h0 >> 16) ^ ((h0 >> 24) & 0x7F)) & 0xFF);
}
constexpr uint8_t run_key(uint32_t index, uint32_t tag) {
  return run_key((index & 0x3FFF) | ((tag & 0x1FFFF) << 14));
}
static_assert(run_key(0x7FFFFFFFu) == 0x80, "run key fold");

// the lane is settled in cycle c with no mark in c-8 to c-1 and every tracked
// descriptor of c-24 to c-8 covered, and a descriptor takes B and U of t+7
constexpr int kSettleMarks      = 8;
constexpr int kSettleCoverFirst = 24;
constexpr int kSettleCoverLast  = 8;
constexpr int kBaseCycle        = 7;
constexpr int kReserveCycle     = 8;  // a descriptor takes the closed levels of t+8
constexpr int kReserveLevels    = 4;
static_assert(kSettleCoverLast == kCoverCycle + 1, "settled rule reads a cover not yet known");
static_assert(kReserveCycle == kBaseCycle + 1, "reserve levels taken out of step with the snapshot");
static_assert(kCancelFirst == kPushCycle - 1, "sweeper cancel window out of step");

// -------------------------------------------------------------- tile stages
// cycles after t of the tile steps
constexpr int kTileRequestCycle = 8;
constexpr int kTileGrantCycle   = 9;
constexpr int kRemoteReadCycle  = 9;
constexpr int kFinishCycle      = 9;
static_assert(kFinishCycle == kTileRequestCycle + 1, "tile stages out of order");
static_assert(kTileRequestCycle - kRunCycle < kRunHistory, "run state history too short");
static_assert(kTileGrantCycle == kTileRequestCycle || kTileGrantCycle == kFinishCycle,
              "tile stages out of order");
static_assert(kRemoteReadCycle >= kTileGrantCycle && kRemoteReadCycle <= kFinishCycle,
              "tile stages out of order");

// -------------------------------------------------------------- decision kinds
enum Kind : uint8_t {
  kKeep   = 0,
  kCong   = 1,
  kHash   = 2,
  kRemap  = 3,
  kNoPath = 4,
};

enum FlowClass : uint8_t {
  kClassNone      = 0,
  kClassHit       = 1,
  kClassStart     = 2,
  kClassCollision = 3,
};

// -------------------------------------------------------------- register map
namespace reg {
constexpr uint16_t kId          = ASL_REG_ID;
constexpr uint16_t kBuild       = ASL_REG_BUILD;
constexpr uint16_t kCtrl        = ASL_REG_CTRL;
constexpr uint16_t kCmd         = ASL_REG_CMD;
constexpr uint16_t kStatus      = ASL_REG_STATUS;
constexpr uint16_t kLeafId      = ASL_REG_LEAF_ID;
constexpr uint16_t kSeed0       = ASL_REG_SEED0;
constexpr uint16_t kSeed1       = ASL_REG_SEED1;
constexpr uint16_t kClkPeriod   = ASL_REG_CLK_PERIOD;
constexpr uint16_t kQuantum     = ASL_REG_QUANTUM;
constexpr uint16_t kGap         = ASL_REG_GAP;
constexpr uint16_t kAdminLo     = ASL_REG_ADMIN_LO;
constexpr uint16_t kAdminHi     = ASL_REG_ADMIN_HI;
constexpr uint16_t kDreCfg      = ASL_REG_DRE_CFG;
constexpr uint16_t kDreThr0     = ASL_REG_DRE_THR0;
constexpr uint16_t kSpeed0      = ASL_REG_SPEED0;
constexpr uint16_t kAgePeriod   = ASL_REG_AGE_PERIOD;
constexpr uint16_t kWinAddr     = ASL_REG_WIN_ADDR;
constexpr uint16_t kWinData     = ASL_REG_WIN_DATA;
constexpr uint16_t kCommit      = ASL_REG_COMMIT;
constexpr uint16_t kCommitStat  = ASL_REG_COMMIT_STAT;
constexpr uint16_t kVersion     = ASL_REG_VERSION;
constexpr uint16_t kGroupValid0 = ASL_REG_GROUP_VALID0;
constexpr uint16_t kIrqStatus   = ASL_REG_IRQ_STATUS;
constexpr uint16_t kIrqEnable   = ASL_REG_IRQ_ENABLE;
constexpr uint16_t kWeight0     = ASL_REG_WEIGHT0;
constexpr uint16_t kCounters    = ASL_REG_CNT_DECISIONS0;
constexpr uint16_t kStampShift  = ASL_REG_STAMP_SHIFT;
constexpr uint16_t kStampEvery  = ASL_REG_STAMP_EVERY;
constexpr uint16_t kSkewWindow  = ASL_REG_SKEW_WINDOW;
constexpr uint16_t kSkewClasses = ASL_REG_SKEW_CLASSES;
constexpr uint16_t kSkewAge     = ASL_REG_SKEW_AGE;
constexpr uint16_t kGapMin      = ASL_REG_GAP_MIN;
constexpr uint16_t kGapMargin   = ASL_REG_GAP_MARGIN;
constexpr uint16_t kSkewLeaf    = ASL_REG_SKEW_LEAF;
constexpr uint16_t kSkewInfo    = ASL_REG_SKEW_INFO;
constexpr uint16_t kPathClass0  = ASL_REG_PATH_CLASS0;
}  // namespace reg

// counter indices, offset 0x100 + 4 * index
enum Counter : int {
  kCntDecisions0 = 0,
  kCntBytes0     = 4,
  kCntStarts     = 8,
  kCntHits       = 9,
  kCntCollisions = 10,
  kCntInherited  = 11,
  kCntTileOvf    = 12,
  kCntNoPath     = 13,
  kCntFltPerr    = 14,
  kCntWbDrop     = 15,
  kCntSweepOvr   = 16,
  kCntCommits    = 17,
  kCntCong       = 18,
  kCntRemaps     = 19,
  kCntCtbPerr    = 20,
  kCntCtbDrop    = 21,
  kCntShimBad    = 22,
  kCntScrubOvr   = 23,
  kCntRowReads   = 24,
  kCntFltWrites  = 25,
  kCntTileUse    = 26,
  kCntArrivals   = 27,
  kCntPicks      = 28,
  kCntPickChanged = 29,
  kCntPickRefresh = 30,
  kCntTlPerr     = 31,
  kCntTlDrop     = 32,
  kCntCommitWait = 33,
  kCntTileRsv    = 34,
  kCntSkewSamples = 35,
  kCntSkewSkip   = 36,
  kCntSkewResults = 37,
  kCntSkewLost   = 38,
  kCntStampsSent = 39,
  kCntReportsSent = 40,
  kCntReportsRecv = 41,
  kCntGapDrop    = 42,
  kCntSkewPerr   = 43,
  kNumCounters   = 44,
};

// counter list against the register header
static_assert(ASL_REG_CNT_TL_DROP == reg::kCounters + 4 * kCntTlDrop, "counter map out of step");
static_assert(ASL_REG_CNT_COMMIT_WAIT == reg::kCounters + 4 * kCntCommitWait, "counter map out of step");
static_assert(ASL_REG_CNT_TILE_RSV == reg::kCounters + 4 * kCntTileRsv, "counter map out of step");
static_assert(ASL_REG_CNT_SKEW_SAMPLES == reg::kCounters + 4 * kCntSkewSamples, "counter map out of step");
static_assert(ASL_REG_CNT_GAP_DROP == reg::kCounters + 4 * kCntGapDrop, "counter map out of step");
static_assert(ASL_REG_CNT_LAST == reg::kCounters + 4 * (kNumCounters - 1), "counter map out of step");

const char* counter_name(int index);

enum IrqBit : int {
  kIrqWbDrop     = 0,
  kIrqSweepOvr   = 1,
  kIrqFltPerr    = 2,
  kIrqCtbPerr    = 3,
  kIrqCtbDrop    = 4,
  kIrqShimBad    = 5,
  kIrqInitDone   = 6,
  kIrqCommitDone = 7,
  kIrqScrubOvr   = 8,
  kIrqTlPerr     = 9,
  kIrqTlDrop     = 10,
  kIrqGapDrop    = 11,
  kIrqSkewPerr   = 12,
  kIrqSkewLost   = 13,
  kNumIrq        = 14,
};
static_assert(kNumIrq == ASL_IRQ_W, "interrupt map out of step");

// Sets of these bits reach IRQ_STATUS one cycle after those of the other
// bits found in the same cycle. Clears take effect in W+1 for every bit.
constexpr uint32_t kIrqLate = ASL_IRQ_GAP_DROP | ASL_IRQ_SKEW_PERR | ASL_IRQ_SKEW_LOST;

// -------------------------------------------------------------- uplink weights
// one weight per uplink, 1 to 15
using Weights = std::array<uint8_t, kUplinks>;
using WeightRegs = std::array<uint32_t, kWeightRegs>;

Weights weights_of(const WeightRegs& regs);
WeightRegs weight_regs_of(const Weights& weights);
// a register as stored after the PSTRB merge, with every field of 0 taken as 1
uint32_t weight_stored(uint32_t merged);
// WEIGHT register of a byte address, or -1 outside WEIGHT0..7
int weight_reg_index(uint16_t addr);
// PATH_CLASS register of a byte address, or -1 outside PATH_CLASS0..7
int path_class_reg(uint16_t addr);
// a register of the adaptive gap, 0x200 to 0x25C
bool skew_reg(uint16_t addr);

// -------------------------------------------------------------- port records
struct Key {
  uint32_t word[4] = {0, 0, 0, 0};  // word[3] holds key[127:96]
  bool operator==(const Key& other) const {
    return word[0] == other.word[0] && word[1] == other.word[1] &&
           word[2] == other.word[2] && word[3] == other.word[3];
  }
};

struct DescIn {
  bool     valid = false;
  Key      key;
  uint8_t  group = 0;
  uint16_t leaf  = 0;
  uint16_t len   = 0;
};

struct TxIn {
  bool     valid  = false;
  uint8_t  uplink = 0;
  uint16_t bytes  = 0;
};

struct ArrIn {
  bool     valid = false;
  uint32_t shim  = 0;
};

struct PickIn {
  bool     valid  = false;  // accepted this cycle
  uint16_t leaf   = 0;
  uint8_t  uplink = 0;
  int16_t  stamp  = -1;     // pick_stamp; the testbench draws one for -1
};

struct ApbIn {
  bool     done  = false;  // access phase ends this cycle
  bool     write = false;
  uint16_t addr  = 0;
  uint32_t wdata = 0;
  uint8_t  strb  = 0xF;
  bool     observed_err = false;  // used only where the model cannot predict
  uint32_t observed_rdata = 0;      // likewise
  int64_t  setup = -1;              // setup cycle, for SKEW_INFO
};

struct ApbExpect {
  uint32_t rdata      = 0;
  uint32_t rdata_mask = 0;  // bits of rdata the model predicts
  bool     err        = false;
  bool     err_known  = true;
  bool     ranged     = false;  // rdata lies in [rdata_low, rdata_high] instead
  uint32_t rdata_low  = 0;
  uint32_t rdata_high = 0;
};

struct CycleIn {
  std::array<DescIn, kLanes> desc{};
  uint64_t                   uplink_up = ~0ull;
  std::array<TxIn, kLanes>   tx{};
  std::array<ArrIn, kLanes>  arr{};
  std::array<PickIn, kLanes> pick{};
  ApbIn                      apb{};
};

struct Decision {
  bool     valid  = false;
  uint8_t  uplink = 0;
  uint8_t  kind   = 0;
  uint16_t stamp  = 0;  // dec_stamp, st(t)
};

struct CycleOut {
  std::array<Decision, kLanes> dec{};
  std::array<bool, kLanes>     rsp_valid{};
  std::array<uint32_t, kLanes> rsp{};
  std::array<uint32_t, kLanes> rsp_mask{};  // response bits the model predicts
  std::array<bool, kLanes>     rsp_changed{};
};

// one accepted pick request, followed through read, clear and response
struct PickTrace {
  int64_t  accepted   = 0;
  int      lane       = 0;
  uint16_t leaf       = 0;
  uint8_t  uplink     = 0;
  bool     read_valid = false;
  bool     changed    = false;
  bool     bad        = false;
  uint8_t  tag        = 0;
  uint8_t  metric     = 0;
  uint8_t  pointer_in = 0;   // pointer seen by the read, after forwarding
  uint8_t  pointer_out = 0;  // pointer left by the requests of its leaf and cycle
  bool     cleared    = false;
  bool     cancelled  = false;

  // payload choice (section 12.3)
  uint16_t stamp      = 0;      // pick_stamp
  uint8_t  use        = kUsePair;
  uint8_t  count      = 0;      // k_j
  uint8_t  kind       = kShimNone;
  uint16_t payload    = 0;
  bool     result_error = false;  // its group read a pending result with a parity error
};

std::string describe(const PickTrace& trace);

// per-descriptor trace, kept for checkers and case reports
struct DescTrace {
  int64_t  t       = 0;
  int      lane    = 0;
  Key      key;
  uint8_t  group   = 0;
  uint16_t leaf    = 0;
  uint16_t len     = 0;
  uint32_t h0      = 0;
  uint32_t h1      = 0;
  bool     tracked = false;
  bool     window  = false;
  bool     committed = false;
  uint64_t members = 0;
  uint8_t  slot_member = 0;
  uint64_t snap    = 0;
  uint64_t base     = 0;     // B of cycle t+7 (section 6.4)
  uint64_t standing = 0;     // U of cycle t+7
  std::array<uint64_t, kReserveLevels> levels{};  // C1..Cn of cycle t+8 (section 6.4)
  int      level_count = 0;  // n
  uint64_t open_level  = 0;  // O = S & ~U & ~(C1 | .. | Cn)
  bool     uses_open   = false;  // V taken from O, so O closes in cycle t+8
  uint64_t stand_set = 0;    // V, the standing set of section 6.3
  bool     settled  = true;  // the lane was settled in cycle t+7
  int      start    = -1;    // remap start o, or -1 without a remap
  uint16_t base_weight = 0;  // W over B & members with wB, 0 when it is empty
  uint16_t base_k      = 0;  // H1[31:16] mod that W
  WeightRegs base_weights{};  // wB of cycle t+7 (section 6.5)
  uint8_t  cls     = kClassNone;
  bool     request = false;
  bool     dependent = false;
  bool     granted = false;
  bool     reserved = false;  // refused tile 1 on a reserved bank
  int      tile    = -1;
  uint32_t gap     = 0;  // G (section 12.6)
  uint32_t gap_reg = 0;  // GAP of cycle t
  bool     adapted = false;  // ADAPT_EN set and a fresh report in cycle t+1
  uint8_t  report  = 0;
  uint16_t stamp   = 0;
  int64_t  tq      = 0;
  uint32_t age     = 0;  // (T - E.ts) mod 4096 of the entry it was classified against
  bool     wrote   = false;
  bool     wrote_inherited = false;

  // cover and drop marks (section 5.11)
  int      held     = 0;      // slots held at the start of cycle t+7
  int      older    = 0;      // tracked descriptors of the lane in t-9 to t-1
  bool     covered  = true;
  bool     marked   = false;  // in cycle t+3
  uint8_t  run_key  = 0;      // k of the entry E, from its index and E.tag
  bool     in_run   = false;  // k in a run in cycle t+5
  int64_t  run_age  = 0;      // r = T - D[k] in true quanta, when in a run
  bool     fallback = false;  // classified again by the fallback rules

  // weight vector of cycle t+7, remap and tie state
  WeightRegs weight{};
  // W and k over the live vector, which the remap divides in a settled
  // cycle; base_weight and base_k are those of the remap start
  uint16_t total_weight = 0;   // W over the live vector, 0 when it is empty
  uint16_t dividend_k   = 0;   // H1[31:16] mod W
  uint64_t tied         = 0;   // M, the live uplinks of the smallest value
  int      choice       = -1;  // tile result u, or -1
  uint8_t  tie_p_before = 0;
  uint8_t  tie_c_before = 0;
  uint8_t  tie_p_after  = 0;
  uint8_t  tie_c_after  = 0;
  uint8_t  weight_of(int uplink) const {
    return static_cast<uint8_t>((weight[(uplink >> 3) & 7] >> (4 * (uplink & 7))) & 0xF);
  }

  Decision result;
};

std::string describe(const DescTrace& trace);

// -------------------------------------------------------------- hashes
uint32_t hash_h0(uint32_t seed, const Key& key);
uint32_t hash_h1(uint32_t seed, const Key& key);

// -------------------------------------------------------------- model
class Model {
 public:
  Model(bool cong, bool flowlet);

  // expected outputs in the current cycle, before step()
  const CycleOut& outputs() const { return out_ring_[slot(cycle_)]; }
  const DescTrace* trace_of(int64_t t, int lane) const;

  // advance one cycle with the inputs sampled at its closing edge
  ApbExpect step(const CycleIn& in);

  int64_t  cycle() const { return cycle_; }
  uint32_t counter(int index) const { return counters_[index]; }
  bool     counter_settled(int index) const;
  // Counter value after the events of cycle c, for c in the last
  // kCountHistory cycles. A read that takes its data in cycle t shows at
  // least the value after cycle t - kCountSeen (section 9.2) and no event
  // after cycle t.
  bool     counter_after(int index, int64_t c, uint32_t* value) const;
  int64_t  counter_event(int index) const { return counter_event_[index]; }
  // Values a read taking its data in cycle t may return, for a counter that moves
  // too often to settle. FLT_WRITES also holds up to 32 sweep writes made on
  // power-up contents (section 5.8), and after a clear the writes of its last
  // five cycles may land on either side of it. The model takes those from the
  // reads it sees, so the range closes once a read falls in a quiet cycle.
  bool     counter_range(int index, int64_t t, uint32_t* low, uint32_t* high) const;
  uint32_t reg_value(uint16_t addr) const;
  // Level of irq in cycle c from IRQ_STATUS and IRQ_ENABLE as held in c-1,
  // for c in the last kIrqHistory cycles, or -1. The specification ties no
  // set to a cycle, so a set may reach the design's register a cycle after
  // the model's. Compare only spans in which no set of an enabled bit falls.
  int      irq_level(int64_t c) const;
  bool     init_busy(int64_t c) const;
  int64_t  last_init() const { return init_start_; }
  int64_t  last_commit_cycle() const { return last_commit_; }
  uint64_t admin_down() const { return admin_; }
  uint32_t gap() const { return gap_; }
  uint32_t quantum() const { return q_active_; }
  uint64_t now_ns() const { return acc_ >> 16; }
  // timestamp of this cycle, unwrapped quanta
  int64_t  quanta() const { return static_cast<int64_t>((acc_ >> 16) >> q_active_); }
  // low twelve bits, the flowlet store's timestamp
  uint32_t stamp() const { return static_cast<uint32_t>(quanta() & 0xFFF); }
  int64_t  epoch() const { return epoch_; }  // unwrapped
  // Section 8.4 bounds the scrub's pass time without fixing its timing, so
  // SCRUB_OVR and its interrupt bit are predicted as zero, and only until the
  // first epoch advance that ends three periods of at most kScrubPassCycles
  // cycles. scrub_open_at() is that advance's cycle, or -1 while the bound
  // holds, and the shortest span of three periods is -1 before the fourth
  // advance.
  bool     scrub_predicted() const { return scrub_open_at_ < 0; }
  int64_t  scrub_open_at() const { return scrub_open_at_; }
  int64_t  shortest_scrub_span() const { return scrub_span_min_; }
  uint8_t  local_metric(int uplink) const { return metric_[uplink]; }
  uint32_t active_seed(int which) const { return which ? seed1_active_ : seed0_active_; }
  uint64_t group_members(int group) const { return committed_[group] ? members_[group] : 0; }
  bool     group_committed(int group) const { return committed_[group]; }
  uint8_t  group_slot(int group, int slot) const { return slots_[group][slot]; }
  uint8_t  shadow_slot(int group, int slot) const { return shadow_[group][slot]; }
  void     note_commit_idle() { commit_idle_seen_ = true; }
  // first cycle from C+1 in which every lane has left every member macro
  // free (section 6.2), or -1 while the last commit still waits
  int64_t  commit_free_cycle() const { return commit_free_; }

  // injected storage errors, applied from the current cycle on
  // A flowlet entry with a parity error reads as empty and is counted by
  // every lookup that reads the bank (section 5.9) until a write replaces it;
  // call only when no write to the entry is waiting.
  void inject_flt_error(int lane, uint32_t index);
  // A from-leaf entry of one copy with a parity error reads as metric 0, and
  // every row read of that copy that finds one counts once (section 8.4),
  // until an update or an init rewrites it.
  void inject_ctb_error(int copy, uint16_t leaf, int uplink);

  // to-leaf table and pick port (section 8.6 and 8.7)
  uint8_t pick_ready(const CycleIn& in) const;
  const PickTrace* pick_trace(int64_t accepted, int lane) const;
  uint8_t tol_metric(uint16_t leaf, int tag) const;
  bool    tol_change(uint16_t leaf, int tag) const;
  uint8_t tol_pointer(uint16_t leaf) const;
  int     tol_waiting(uint16_t leaf, int tag) const;
  // A to-leaf entry with a parity error reads as unchanged and a pick that
  // takes it answers without feedback, until an arrival or an init rewrites it.
  void inject_tol_error(uint16_t leaf, int tag);
  // The pointer has no parity, so a flipped pointer is simply a new value.
  void inject_tol_pointer(uint16_t leaf, uint8_t value);

  // write buffer (section 5.10): whether the write of the descriptor of
  // cycle t was dropped, over the last 65,536 drops
  bool     write_dropped(int64_t t, int lane) const;
  int      wbuf_held(int lane) const;
  int      wbuf_most(int lane) const { return wbuf_most_[lane]; }
  uint64_t wbuf_merges(int lane) const { return wbuf_merges_[lane]; }
  uint64_t wbuf_double_drains(int lane) const { return wbuf_double_[lane]; }
  // hit writes that took an expired slot, and whether slot i is expired at
  // the start of the next cycle
  uint64_t wbuf_replaced(int lane) const { return wbuf_replaced_[lane]; }
  bool     wbuf_expired(int lane, int i) const { return wbuf_[lane][i & (kWbufDepth - 1)].expired; }

  // sweeper (section 5.8): passes started after the first clear, passes over
  // their time, and sweep writes, per lane
  int64_t  sweep_passes(int lane) const { return sweep_[lane].passes; }
  int64_t  sweep_writes(int lane) const { return sweep_[lane].writes; }
  int      sweep_changes(int lane) const { return sweep_[lane].changes; }
  bool     sweep_over(int lane) const { return sweep_[lane].over; }
  // engine of one bank: the row it is on and whether it waits to read it
  int      sweep_row(int lane, int bank) const { return sweep_[lane].engine[bank].row; }
  bool     sweep_reading(int lane, int bank) const { return sweep_[lane].engine[bank].state == kSweepRead; }
  // passes counted in SWEEP_OVR, passes first over their limit in a restart
  // cycle (not counted), and the Check cycles that found an entry expired
  // but for its parity error, with the entry's index
  int64_t  sweep_overs(int lane) const { return sweep_[lane].overs; }
  int64_t  sweep_restart_overs(int lane) const { return sweep_[lane].restart_overs; }
  const std::vector<std::pair<int64_t, uint32_t>>& sweep_bad_skips(int lane) const {
    return sweep_[lane].bad_skips;
  }
  // Check cycles that found an entry expired while its index was marked,
  // with the index; marks do not hold back the clear
  const std::vector<std::pair<int64_t, uint32_t>>& sweep_marked_expiries(int lane) const {
    return sweep_[lane].marked_expiries;
  }

  // drop marks and runs (section 5.11): whether an index is marked or a run
  // key is in a run in this cycle, the timestamp of the last roll-over, and
  // the run time D[k] of a key in true quanta, which has a meaning only while
  // the key is in a run
  bool     marked(int lane, uint32_t index) const;
  bool     key_in_run(int lane, uint8_t key) const;
  uint32_t mark_rollover(int lane) const { return marks_[lane].rolled; }
  int64_t  key_run_time(int lane, uint8_t key) const { return marks_[lane].run.time[key]; }

  // uplink weights (section 6.5): the registers now, and the vector in
  // cycle c, for c from the last reset on
  uint32_t weight_reg(int index) const { return weight_regs_[index & 7]; }
  uint8_t  weight(int uplink) const;
  Weights  weights() const { return weights_of(weight_regs_); }
  Weights  weights_at(int64_t c) const;
  // cycles from which a written weight vector holds, with the vector
  const std::vector<std::pair<int64_t, WeightRegs>>& weight_history() const { return weight_hist_; }

  // tie state of one tile and group (section 8.2), as left by the choices
  // made up to the last step
  uint8_t tie_pointer(int tile, int group) const { return tie_pointer_[tile & 1][group & 0xFF]; }
  uint8_t tie_count(int tile, int group) const { return tie_count_[tile & 1][group & 0xFF]; }

  // adaptive gap (section 12): stamps, measurement, payload choice, report
  // table and the gap of a descriptor
  // The hash-only build takes q from the active quantum as the others do,
  // although QUANTUM is not read back there.
  uint16_t stamp_now() const { return stamp_of(acc_ >> 16, q_active_, cong_ ? stamp_shift_ : 0); }
  uint32_t stamp_shift() const { return stamp_shift_; }
  bool     skew_en() const { return cong_ && (ctrl_ & ASL_CTRL_SKEW_EN_MASK); }
  bool     adapt_en() const { return cong_ && (ctrl_ & ASL_CTRL_ADAPT_EN_MASK); }
  uint32_t window_number() const { return window_number_; }
  uint32_t window_ticks() const { return window_ticks_; }
  int64_t  last_window_boundary() const { return window_boundary_; }
  int      skew_rotation() const { return skew_q_; }
  const SkewMeter& skew_meter() const { return meter_; }
  const PayloadChoice& payload_choice(uint16_t leaf) const { return choice_[leaf & 0x3FF]; }
  uint32_t pointer_word(uint16_t leaf) const { return choice_[leaf & 0x3FF].stored().word(); }
  uint64_t skew_entry_word(uint16_t leaf) const { return meter_.entry(leaf & 0x3FF).word(); }
  uint8_t  gap_report(uint16_t leaf) const { return report_[leaf & 0x3FF]; }
  uint8_t  gap_age(uint16_t leaf) const { return age_[leaf & 0x3FF]; }
  bool     report_fresh(uint16_t leaf) const { return age_[leaf & 0x3FF] != 0; }
  // G for a descriptor of leaf D whose values are all those of this cycle
  uint32_t gap_of(uint16_t leaf) const;
  uint32_t skew_info() const;
  int64_t  skew_results_total() const { return results_total_; }
  int      report_queue_size() const { return static_cast<int>(report_queue_.size()); }
  bool     result_slot_held(int bank) const { return result_slot_[bank & 7].held; }
  // a result of the leaf presented or waiting in its slot, or a pick of the
  // leaf between acceptance and response
  bool     result_waiting(uint16_t leaf) const;
  bool     pick_in_flight(uint16_t leaf) const;
  // A window entry with a parity error is found by the next sample of its
  // leaf that reads it, and a result with one by every pick group of its leaf
  // that reads it pending, until a sample or a result rewrites it. Inject
  // only when no sample or result of the leaf is in flight.
  void inject_skew_entry_error(uint16_t leaf) { meter_.inject_error(leaf & 0x3FF); }
  void inject_skew_result_error(uint16_t leaf) { choice_[leaf & 0x3FF].stored().result_bad = true; }

  // hash-path helpers shared with the checkers; the three-argument form
  // takes every weight as 1
  static Decision hash_path(uint64_t live, uint8_t slot_member, uint32_t h1);
  static Decision hash_path(uint64_t live, uint8_t slot_member, uint32_t h1, const Weights& weight);
  // remap member of a non-empty live vector, with W and k when asked
  static uint8_t remap_member(uint64_t live, uint32_t h1, const Weights& weight,
                              uint16_t* total = nullptr, uint16_t* k = nullptr);
  // hash path of section 6.3 from the live vector, the base and standing
  // vectors and the standing set V, all four masked by the members, with
  // the base weights and the remap start o when asked
  static Decision hash_path(uint64_t live, uint64_t base, uint64_t standing, uint64_t stand_set,
                            uint8_t slot_member, uint32_t h1, const Weights& weight, int* start = nullptr);
  // remap member from a start and the walk vector, non-empty
  static uint8_t remap_walk(uint64_t walk, int start);

  // base and standing vectors and base weights of a lane as left by the
  // last step, and whether that step's cycle was settled (sections 5.11,
  // 6.4 and 6.5); the closed reserve levels are those of the next cycle
  uint64_t lane_base(int lane) const { return base_[lane & 3]; }
  uint64_t lane_standing(int lane) const { return standing_[lane & 3]; }
  bool     lane_settled(int lane) const { return settled_[lane & 3]; }
  const WeightRegs& lane_base_weights(int lane) const { return base_weights_[lane & 3]; }
  int      lane_level_count(int lane) const { return levels_[lane & 3].count; }
  uint64_t lane_level(int lane, int i) const { return levels_[lane & 3].level[i & (kReserveLevels - 1)]; }

 private:
  struct Entry {
    bool     valid     = false;
    bool     contended = false;
    bool     inherited = false;
    uint8_t  path      = 0;
    uint32_t tag       = 0;
    int64_t  ts        = 0;  // unwrapped quanta
  };

  struct Flight {
    bool      valid = false;
    uint32_t  index = 0;
    uint32_t  tag   = 0;
    bool      cong_en = false;
    Entry     before;
    Entry     after;              // entry as left by this descriptor
    bool      writes    = false;
    bool      bank_read = false;
    bool      bank_bad  = false;
    Entry     looked_up;          // slot or bank entry seen in cycle t+3
    std::array<uint8_t, kUplinks> remote{};
    Weights   weight{};
    Weights   base_weight{};
    DescTrace trace;
  };

  enum SweepState : uint8_t { kSweepRead, kSweepCheck, kSweepWrite, kSweepDone };

  struct SweepEngine {
    SweepState state   = kSweepRead;
    int        row     = 0;
    int64_t    read_at = 0;
    uint32_t   read_stamp = 0;   // timestamp of the read cycle, which ages the entry
    int64_t    drained_at = -1;  // first drain of the row's index after the read
    Entry      entry;
    bool       bad     = false;
  };

  struct Sweeper {
    std::array<SweepEngine, kBanks> engine{};
    int     changes = 0;  // timestamp changes since the last restart
    bool    over    = false;
    int64_t passes  = 0;
    int64_t writes  = 0;
    int64_t overs   = 0;
    int64_t restart_overs = 0;
    std::vector<std::pair<int64_t, uint32_t>> bad_skips;        // Check cycle and index
    std::vector<std::pair<int64_t, uint32_t>> marked_expiries;  // likewise
  };

  // run vectors, one bit per key, and the run times D in true quanta
  struct Runs {
    std::array<uint64_t, kRunKeys / 64> current{};
    std::array<uint64_t, kRunKeys / 64> previous{};
    std::array<int64_t, kRunKeys> time{};  // D, never cleared
    bool in_run(uint8_t key) const { return ((current[key / 64] | previous[key / 64]) >> (key % 64)) & 1; }
  };

  struct Marks {
    std::array<uint64_t, kMarkBits / 64> current{};
    std::array<uint64_t, kMarkBits / 64> previous{};
    Runs     run;
    uint32_t rolled    = 0;                 // R
    bool     roll_next = false;             // roll-over decided for the next cycle
    uint32_t last_now  = 0;                 // T of the cycle before
    // index of the drops of this cycle, and for a hit's write its run key
    // and the timestamp of its descriptor
    struct Drop {
      uint32_t index = 0;
      bool     hit   = false;
      uint8_t  key   = 0;
      int64_t  stamp = 0;
    };
    std::vector<Drop> dropped;
    // run states as they stood in the last cycles, by cycle
    std::array<Runs, kRunHistory> history{};
    std::array<int64_t, kRunHistory> history_cycle{};
  };

  // closed reserve levels of a lane (section 6.4)
  struct Levels {
    std::array<uint64_t, kReserveLevels> level{};
    int count = 0;
  };

  struct WbufSlot {
    bool     held    = false;
    uint32_t index   = 0;
    Entry    entry;
    bool     expired = false;  // at the start of the next cycle (section 5.10)
  };

  struct CtbEntry {
    uint8_t metric  = 0;
    int64_t epoch   = 0;
    bool    written = false;
  };

  struct CtbWrite {
    uint16_t leaf   = 0;
    uint8_t  uplink = 0;
    uint8_t  metric = 0;
    int64_t  epoch  = 0;
  };

  struct TolEntry {
    uint8_t metric = 0;
    bool    change = false;
  };

  struct TolWrite {
    uint16_t leaf   = 0;
    uint8_t  tag    = 0;
    uint8_t  metric = 0;
  };

  struct StampArrival {
    int      lane = 0;
    uint16_t leaf = 0;
    uint8_t  tag  = 0;
    uint16_t x    = 0;
  };

  struct SkewResult {
    bool     held  = false;
    uint16_t leaf  = 0;
    uint8_t  value = 0;
    uint8_t  shift = 0;
  };

  struct DueEvent {
    int64_t  when    = 0;
    int      counter = -1;
    int      irq     = -1;
  };

  // row of one leaf as read by the picks of one cycle
  struct PickRead {
    int64_t  accepted = 0;
    uint16_t leaf     = 0;
    bool     valid    = false;
    PayloadChoice::Read view;
    uint64_t changed  = 0;  // reads as changed, after forwarding
    uint64_t bad      = 0;
    std::array<uint8_t, kUplinks> metric{};
  };

  static int slot(int64_t c) { return static_cast<int>(((c % kRing) + kRing) % kRing); }

  // cycle stages
  void run_wbuf();
  void run_sweeper();
  void run_marks();
  // run state of a lane as it stood in cycle c, for the last kRunHistory cycles
  const Runs* run_state(int lane, int64_t c) const;
  void sweep_drained(int lane, uint32_t index);
  bool sweep_cancelled(int lane, uint32_t index, const SweepEngine& engine) const;
  void reserve_descriptors(int64_t t);
  void finish_descriptors(int64_t t);
  void classify_descriptors(int64_t t);
  void grant_descriptors(int64_t t);
  void read_remote(int64_t t);
  void tile_stages(int64_t c, int after);
  void run_bases(uint64_t snap);
  void snapshot_descriptors(int64_t t, uint64_t uplink_up);
  void accept_descriptors(const CycleIn& in);
  void commit_macros(const CycleIn& in);
  void run_pick(const CycleIn& in);
  void tol_clear_all();
  void tol_reads(int64_t c);
  void tol_choose(int64_t c);
  void tol_results(int64_t c);
  void tol_clears(int64_t c, std::array<bool, kCtbQueues>& held);
  void tol_queues(int64_t c, const std::array<bool, kCtbQueues>& held);
  void tol_responses(int64_t c);
  void tol_accept(const CycleIn& in);
  void tol_arrivals(const CycleIn& in);
  static int tol_queue_of(uint16_t leaf, int tag) { return (leaf & 7) * 8 + ((tag >> 3) & 7); }
  static size_t tol_index(uint16_t leaf, int tag) {
    return static_cast<size_t>(leaf & 0x3FF) * kUplinks + (tag & 0x3F);
  }
  void run_arrivals(const CycleIn& in);
  void run_due();
  void due(int64_t when, int counter, int irq = -1);
  void adapt_descriptors(int64_t t);
  void run_measure();
  void run_reports(bool emptied);
  void run_window(uint32_t limit);
  bool shift_write_changes(const ApbIn& apb) const;
  void run_ctb_queues();
  void run_estimators(const CycleIn& in);
  void run_timebase();
  void note_advance(int64_t c);
  ApbExpect apb_read(const ApbIn& apb);
  void apb_write(const ApbIn& apb, ApbExpect& expect);
  void count(int index, uint32_t amount = 1);
  void set_irq(int bit);
  bool irq_settled(int bit) const;

  uint8_t remote_read(uint16_t leaf, int uplink) const;
  uint8_t tile_choose(int tile, uint64_t live, Flight& flight);

  bool cong_;
  bool flowlet_;
  int64_t cycle_ = 0;

  // registers
  uint32_t ctrl_ = 0, leaf_id_ = 0, seed0_ = 0, seed1_ = 0;
  uint32_t clk_period_ = 0x032000, quantum_ = 6, gap_ = 16;
  uint64_t admin_ = 0;
  uint32_t dre_cfg_ = 4;
  std::array<uint32_t, 7> dre_thr_{};
  std::array<uint32_t, 4> speed_{};
  uint32_t age_period_ = ASL_AGE_PERIOD_RESET;
  uint32_t win_group_ = 0, win_quad_ = 0;
  uint32_t irq_status_ = 0, irq_enable_ = 0;
  WeightRegs weight_regs_{};
  std::vector<std::pair<int64_t, WeightRegs>> weight_hist_;
  uint32_t commit_last_group_ = 0;
  std::array<uint32_t, kNumCounters> counters_{};
  std::array<int64_t, kNumCounters> counter_event_{};
  std::array<int64_t, kNumIrq> irq_event_{};
  std::array<bool, kNumCounters> counter_tainted_{};
  std::array<std::array<uint32_t, kNumCounters>, kCountHistory> counter_hist_{};
  std::array<int64_t, kCountHistory> counter_hist_cycle_{};
  uint32_t irq_set_now_ = 0;
  uint32_t irq_set_late_ = 0;
  static constexpr int kIrqHistory = 64;
  std::array<uint32_t, kIrqHistory> irq_hist_status_{}, irq_hist_enable_{};
  std::array<int64_t, kIrqHistory> irq_hist_cycle_{};
  bool clear_now_ = false;

  // timebase, init and window
  uint64_t acc_ = 0;
  uint32_t q_active_ = 6;
  uint32_t seed0_active_ = 0, seed1_active_ = 0;
  int64_t  init_start_ = 0;
  int64_t  init_pending_ = -1;
  uint32_t pending_seed0_ = 0, pending_seed1_ = 0, pending_q_ = 6;
  bool     window_ = false;
  bool     window_setup_ = false;
  uint32_t window_t0_ = 0;
  int64_t  age_ticks_ = 0;
  int64_t  epoch_ = 0;
  uint64_t prev_ns_ = 0;

  // epoch advances seen by the scrub bound
  std::array<int64_t, kScrubPeriods> advance_at_{};
  int64_t  advances_       = 0;
  int64_t  scrub_open_at_  = -1;
  int64_t  scrub_span_min_ = -1;

  // groups
  std::vector<std::array<uint8_t, kSlots>> shadow_;
  std::vector<std::array<uint8_t, kSlots>> slots_;
  std::vector<uint64_t> members_;
  std::vector<bool> committed_;
  int64_t last_commit_ = -100000;
  bool commit_idle_seen_ = true;

  // flowlet banks and write buffers
  std::vector<std::vector<Entry>> table_;
  std::vector<std::vector<bool>> flt_bad_;
  std::array<std::array<WbufSlot, kWbufDepth>, kLanes> wbuf_{};
  std::array<int, kLanes> wbuf_most_{};
  std::array<uint64_t, kLanes> wbuf_merges_{};
  std::array<uint64_t, kLanes> wbuf_double_{};  // cycles with a drain in each half
  std::array<uint64_t, kLanes> wbuf_replaced_{};  // expired slots taken by hit writes
  std::array<uint8_t, kLanes> bank_use_{};       // banks read or written this cycle
  std::array<Sweeper, kLanes> sweep_{};
  std::array<Marks, kLanes> marks_{};

  // settled rule and the base and standing vectors (sections 5.11 and 6.4)
  std::array<uint64_t, kLanes> base_{};
  std::array<uint64_t, kLanes> standing_{};
  std::array<bool, kLanes> settled_{};
  std::array<WeightRegs, kLanes> base_weights_{};
  std::array<Levels, kLanes> levels_{};          // closed levels of the next cycle
  std::array<bool, kLanes> open_used_{};         // by the descriptor of c-8
  std::array<uint64_t, kLanes> open_taken_{};    // O as that descriptor took it
  std::array<bool, kLanes> marked_now_{};          // any index of the lane marked in this cycle
  std::array<int64_t, kLanes> last_marked_{};      // last cycle with an index of the lane marked
  std::array<int64_t, kLanes> last_uncovered_{};   // last tracked descriptor not covered
  uint32_t prev_stamp_ = 0;
  uint32_t sweep_over_due_ = 0;                  // counted in the next cycle
  uint32_t flt_writes_due_ = 0;                  // counted in the next cycle
  // FLT_WRITES less the model's count: the sweep writes on power-up contents
  // and the writes a clear may have let through, narrowed by every read
  uint32_t flt_extra_low_  = 0;
  uint32_t flt_extra_high_ = 0;
  uint32_t wbuf_drops_due_ = 0;                  // counted in the next cycle
  std::deque<std::pair<int64_t, int>> dropped_;  // descriptor cycle and lane

  // selection
  int rotate_ = 0;
  std::array<std::array<uint8_t, kGroups>, kTiles> tie_pointer_{};
  std::array<std::array<uint8_t, kGroups>, kTiles> tie_count_{};
  std::array<int, 8> bank_run_{};

  // member macro use of the last commit
  struct MacroUse {
    bool    valid = false;
    uint8_t group = 0;
    int     macro = 0;
  };
  std::array<MacroUse, kLanes> macro_prev_{};
  bool     commit_waiting_ = false;
  uint8_t  commit_group_   = 0;
  std::array<uint8_t, kLanes> commit_pending_{};
  int64_t  commit_free_    = -1;

  // estimators
  std::array<uint32_t, kUplinks> bytes_{};
  std::array<uint8_t, kUplinks> metric_{};
  std::array<TxIn, kLanes> tx_prev_{};

  // from-leaf table
  std::vector<CtbEntry> ctb_;
  std::array<std::vector<bool>, 2> ctb_bad_;
  std::array<std::deque<CtbWrite>, kCtbQueues> ctb_queue_;
  std::vector<CtbWrite> ctb_entering_;
  std::vector<CtbWrite> ctb_arriving_;

  // pipelines
  std::array<std::array<Flight, kLanes>, kRing> flight_{};
  std::array<CycleOut, kRing> out_ring_{};
  std::array<std::array<DescTrace, kLanes>, kRing> out_trace_{};
  std::deque<PickTrace> picks_;
  std::deque<PickTrace> picks_done_;

  // to-leaf table
  std::vector<TolEntry> tol_;
  std::vector<bool> tol_bad_;
  std::vector<int64_t> tol_arrival_at_;
  std::array<std::deque<TolWrite>, kCtbQueues> tol_queue_;
  std::vector<TolWrite> tol_entering_;
  std::deque<PickRead> pick_reads_;

  // adaptive gap registers
  uint32_t stamp_shift_  = ASL_STAMP_SHIFT_RESET;
  uint32_t stamp_every_  = ASL_STAMP_EVERY_RESET;
  uint32_t skew_window_  = ASL_SKEW_WINDOW_RESET;
  uint32_t skew_classes_ = ASL_SKEW_CLASSES_RESET;
  uint32_t skew_age_     = ASL_SKEW_AGE_RESET;
  uint32_t gap_min_      = ASL_GAP_MIN_RESET;
  uint32_t gap_margin_   = ASL_GAP_MARGIN_RESET;
  uint32_t skew_leaf_    = 0;
  std::array<uint32_t, ASL_PATH_CLASS_COUNT> path_class_{};

  // windows, measurement and result slots
  uint32_t window_ticks_    = 0;
  uint32_t window_number_   = 0;
  int64_t  window_boundary_ = -1;
  int      skew_q_          = 0;
  SkewMeter meter_;
  std::vector<PayloadChoice> choice_;
  std::vector<StampArrival> stamp_arrivals_;  // arrivals of the last cycle
  std::vector<std::pair<int64_t, SkewResult>> presented_;  // cycle p and result
  std::array<SkewResult, kBanks> result_slot_{};
  std::vector<DueEvent> due_;
  int64_t results_total_ = 0;

  // report queue, gap table and age counters
  std::deque<ReportWrite> report_queue_;
  std::vector<ReportWrite> report_entering_;
  std::vector<uint8_t> report_;
  std::vector<uint8_t> age_;
  std::vector<int64_t> age_set_;

  // SKEW_INFO of the last cycles, for the read of the cycle after setup
  std::array<uint32_t, 8> info_hist_{};
  std::array<int64_t, 8> info_cycle_{};
};

}  // namespace asl
