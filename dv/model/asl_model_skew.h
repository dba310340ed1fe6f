// ============================================================================
// asl_model_skew.h : skew measurement and payload choice of the model
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <vector>

#include "asl_regs.h"

namespace asl {

// -------------------------------------------------------------- stamps
constexpr int      kStampBits    = 9;
constexpr uint32_t kStampMask    = (1u << kStampBits) - 1;
constexpr int      kSkewMax      = 255;
constexpr int      kWindowBits   = 15;
constexpr uint32_t kWindowMask   = (1u << kWindowBits) - 1;
constexpr int      kPathClasses  = 8;
constexpr int      kReportQueue  = 4;
constexpr int      kSkewLeaves   = 1024;

// cycles after the arrival a, the sample m and the pick acceptance a
constexpr int kSampleCycle      = 1;  // m = a + 1
constexpr int kResultCycle      = 2;  // result presented in m + 2
constexpr int kEntryErrorCycle  = 1;  // SKEW_PERR of an entry in m + 1
constexpr int kSampleForward    = 2;  // samples of m-1 and m-2 are forwarded
constexpr int kResultErrorCycle = 6;  // SKEW_PERR of a result in a + 6
constexpr int kPointerForward   = 3;  // picks of a-3 to a-1 are forwarded
constexpr int kPointerWrite     = 4;  // pointer word written in a + 4
constexpr int kSkipFirst        = 1;  // no stamp measured in F+1 to F+135
constexpr int kSkipLast         = 135;
constexpr int kSlotDiscard      = 8;  // results in a slot at F+8 are dropped

// stamp of a cycle: ns >> (q + s), modulo 512
uint16_t stamp_of(uint64_t ns, uint32_t quantum, uint32_t shift);
// sample of a stamp arrival: own stamp of the arrival cycle less the sender's
inline uint16_t skew_sample(uint16_t own, uint16_t sent) {
  return static_cast<uint16_t>((own - sent) & kStampMask);
}
// class of a path tag in the PATH_CLASS registers
int path_class(const std::array<uint32_t, ASL_PATH_CLASS_COUNT>& regs, int tag);
// gap of a descriptor with a fresh report R (section 12.6), before the
// ADAPT_EN and freshness test
uint32_t adapted_gap(uint32_t gap, uint32_t report, uint32_t shift, uint32_t gap_min, uint32_t margin);

// -------------------------------------------------------------- window entry
// 64-bit word in the window RAM of the leaf's bank
struct SkewEntry {
  bool     valid   = false;
  uint8_t  shift   = 0;
  uint16_t window  = 0;
  uint16_t base    = 0;
  int16_t  lo      = 0;  // -256 to 255
  int16_t  hi      = 0;
  uint8_t  classes = 0;

  uint64_t word() const;
  static SkewEntry from_word(uint64_t word);
};

// Window rules of one destination leaf for every source leaf. A sample
// returns the result of the window it finishes, when that window counts.
class SkewMeter {
 public:
  explicit SkewMeter(int leaves = kSkewLeaves);

  // init: every entry 0 and no sample in flight
  void clear();

  // Samples of one leaf apply in cycle order. When cycle is given, a sample
  // takes the state of a sample of its leaf in the two cycles before it in
  // place of the stored entry, so only a sample that reads the entry finds
  // its parity error.
  std::optional<uint8_t> sample(uint16_t leaf, int path_class, uint16_t x, uint16_t window, int shift,
                                int classes_needed = ASL_SKEW_CLASSES_RESET, int64_t cycle = -1);

  // whether the last sample read an entry with a parity error
  bool last_parity_error() const { return last_error_; }

  // the stored entry of a leaf fails parity until a sample rewrites it
  void inject_error(uint16_t leaf);
  bool entry_bad(uint16_t leaf) const { return bad_[leaf % bad_.size()]; }
  const SkewEntry& entry(uint16_t leaf) const { return entry_[leaf % entry_.size()]; }
  int64_t last_sample(uint16_t leaf) const { return last_[leaf % last_.size()]; }

 private:
  std::vector<SkewEntry> entry_;
  std::vector<bool>      bad_;
  std::vector<int64_t>   last_;
  bool                   last_error_ = false;
};

// -------------------------------------------------------------- pointer word
// word of one destination leaf in the to-leaf pointer macro
struct PointerWord {
  uint8_t pointer    = 0;
  uint8_t count      = 0;  // K, responses modulo 16
  bool    pending    = false;
  uint8_t result     = 0;  // R
  uint8_t shift      = 0;  // STAMP_SHIFT of R
  bool    result_bad = false;

  uint32_t word() const;  // [5:0] pointer, [9:6] K, [10] pending, [18:11] R, [21:19] shift, [22] parity
};

enum PayloadUse : uint8_t {
  kUsePair   = 0,  // takes a to-leaf entry
  kUseStamp  = 1,
  kUseReport = 2,
};

// use of each valid request of one leaf in one cycle, in lane order
struct PayloadPlan {
  std::array<uint8_t, 4> use{};
  std::array<uint8_t, 4> count{};  // k_j
  int     requests     = 0;
  uint8_t count_after  = 0;
  bool    report       = false;  // one request carries the report
  bool    result_error = false;  // pending result read with a parity error
};

// Payload choice of one destination leaf (section 12.3). The read of the
// requests accepted in cycle a sees the stored word with the pointer, count
// and report of the same leaf's groups of a-3 to a-1 forwarded, and each
// group writes its word in a+4.
class PayloadChoice {
 public:
  struct Read {
    PointerWord word;
    bool        report_taken = false;  // a forwarded group carried the report
  };

  // stored word as written up to cycle a, with the forwarding of section 8.7
  Read read(int64_t accepted) const;

  // uses of n valid requests, with STAMP_EVERY, SKEW_EN and STAMP_SHIFT of a+2
  static PayloadPlan choose(const Read& read, int requests, bool skew_en, uint32_t stamp_every,
                            uint32_t shift);

  // the group of cycle a with the pointer it leaves, written in a+4
  void picked(int64_t accepted, uint8_t pointer_after, const PayloadPlan& plan);

  // the word write of cycle c, for the group accepted in c-4; a report is
  // cleared unless a result was written in a+1 to a+4. Returns whether a
  // group wrote.
  bool write(int64_t c);
  // a group accepted in c-4 whose write is discarded (init clear)
  void discard(int64_t c);

  // a result written in cycle c, before or with that cycle's pointer write
  void result(int64_t c, uint8_t value, uint8_t shift);

  void clear();
  const PointerWord& stored() const { return stored_; }
  PointerWord&       stored() { return stored_; }
  bool has_write(int64_t c) const;

 private:
  struct Group {
    int64_t accepted = 0;
    uint8_t pointer  = 0;
    uint8_t count    = 0;
    bool    report   = false;
  };
  PointerWord        stored_;
  std::vector<Group> groups_;  // groups of the last few cycles
  int64_t            result_at_ = -1000;
};

// -------------------------------------------------------------- report queue
struct ReportWrite {
  uint16_t leaf  = 0;
  uint8_t  value = 0;
};

}  // namespace asl
