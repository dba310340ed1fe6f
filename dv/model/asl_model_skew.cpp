// ============================================================================
// asl_model_skew.cpp : skew measurement and payload choice of the model
// ============================================================================
#include "asl_model_skew.h"

#include <algorithm>

namespace asl {

// -------------------------------------------------------------- stamps
uint16_t stamp_of(uint64_t ns, uint32_t quantum, uint32_t shift) {
  return static_cast<uint16_t>((ns >> (quantum + shift)) & kStampMask);
}

int path_class(const std::array<uint32_t, ASL_PATH_CLASS_COUNT>& regs, int tag) {
  const int field = tag & 0x3F;
  return static_cast<int>((regs[field / ASL_PATH_CLASS_PER_REG] >>
                           (ASL_PATH_CLASS_BITS * (field % ASL_PATH_CLASS_PER_REG))) &
                          ASL_PATH_CLASS_FIELD_MASK);
}

// The shifted report saturates at 4095 before the margin is added.
uint32_t adapted_gap(uint32_t gap, uint32_t report, uint32_t shift, uint32_t gap_min, uint32_t margin) {
  uint32_t skew   = std::min<uint32_t>(4095, (report & 0xFF) << (shift & 7));
  uint32_t wanted = std::max(gap_min, skew + margin);
  return std::min(gap, wanted);
}

// -------------------------------------------------------------- window entry
namespace {

constexpr int kEntryShiftLsb   = 1;
constexpr int kEntryWindowLsb  = 4;
constexpr int kEntryBaseLsb    = 19;
constexpr int kEntryLoLsb      = 28;
constexpr int kEntryHiLsb      = 37;
constexpr int kEntryClassesLsb = 46;
constexpr int kEntryParity     = 63;

int16_t signed9(uint32_t value) {
  value &= kStampMask;
  return static_cast<int16_t>(value >= 256 ? static_cast<int>(value) - 512 : static_cast<int>(value));
}

}  // namespace

uint64_t SkewEntry::word() const {
  uint64_t word = (valid ? 1ull : 0ull) |
                  (static_cast<uint64_t>(shift & 7) << kEntryShiftLsb) |
                  (static_cast<uint64_t>(window & kWindowMask) << kEntryWindowLsb) |
                  (static_cast<uint64_t>(base & kStampMask) << kEntryBaseLsb) |
                  (static_cast<uint64_t>(static_cast<uint16_t>(lo) & kStampMask) << kEntryLoLsb) |
                  (static_cast<uint64_t>(static_cast<uint16_t>(hi) & kStampMask) << kEntryHiLsb) |
                  (static_cast<uint64_t>(classes) << kEntryClassesLsb);
  return word | (static_cast<uint64_t>(__builtin_popcountll(word) & 1) << kEntryParity);
}

SkewEntry SkewEntry::from_word(uint64_t word) {
  SkewEntry entry;
  entry.valid   = word & 1;
  entry.shift   = static_cast<uint8_t>((word >> kEntryShiftLsb) & 7);
  entry.window  = static_cast<uint16_t>((word >> kEntryWindowLsb) & kWindowMask);
  entry.base    = static_cast<uint16_t>((word >> kEntryBaseLsb) & kStampMask);
  entry.lo      = signed9(static_cast<uint32_t>(word >> kEntryLoLsb));
  entry.hi      = signed9(static_cast<uint32_t>(word >> kEntryHiLsb));
  entry.classes = static_cast<uint8_t>((word >> kEntryClassesLsb) & 0xFF);
  return entry;
}

// -------------------------------------------------------------- measurement
SkewMeter::SkewMeter(int leaves)
    : entry_(static_cast<size_t>(leaves)),
      bad_(static_cast<size_t>(leaves), false),
      last_(static_cast<size_t>(leaves), -1000) {}

void SkewMeter::clear() {
  std::fill(entry_.begin(), entry_.end(), SkewEntry());
  std::fill(bad_.begin(), bad_.end(), false);
  std::fill(last_.begin(), last_.end(), -1000);
  last_error_ = false;
}

void SkewMeter::inject_error(uint16_t leaf) { bad_[leaf % bad_.size()] = true; }

std::optional<uint8_t> SkewMeter::sample(uint16_t leaf, int path_class, uint16_t x, uint16_t window,
                                         int shift, int classes_needed, int64_t cycle) {
  const size_t i  = leaf % entry_.size();
  SkewEntry& held = entry_[i];
  x               = static_cast<uint16_t>(x & kStampMask);
  window          = static_cast<uint16_t>(window & kWindowMask);

  // a sample right behind another of its leaf takes that one's state
  const bool forwarded = cycle >= 0 && cycle > last_[i] && cycle - last_[i] <= kSampleForward;
  last_error_          = bad_[i] && !forwarded;
  const bool usable    = held.valid && held.shift == (shift & 7) && !last_error_;

  std::optional<uint8_t> result;
  if (usable && held.window == window) {
    int16_t d     = signed9(static_cast<uint32_t>(x - held.base));
    held.lo       = std::min(held.lo, d);
    held.hi       = std::max(held.hi, d);
    held.classes |= static_cast<uint8_t>(1u << (path_class & 7));
  } else {
    // a finished window counts only when it is the one just before and saw enough classes
    bool last_window = held.window == ((window - 1) & kWindowMask);
    if (usable && last_window && __builtin_popcount(held.classes) >= classes_needed)
      result = static_cast<uint8_t>(std::min(kSkewMax, held.hi - held.lo));
    held         = SkewEntry();
    held.valid   = true;
    held.shift   = static_cast<uint8_t>(shift & 7);
    held.window  = window;
    held.base    = x;
    held.classes = static_cast<uint8_t>(1u << (path_class & 7));
  }
  bad_[i]  = false;
  last_[i] = cycle;
  return result;
}

// -------------------------------------------------------------- pointer word
uint32_t PointerWord::word() const {
  uint32_t checked = (static_cast<uint32_t>(result) << 11) | (static_cast<uint32_t>(shift & 7) << 19);
  uint32_t parity  = static_cast<uint32_t>(__builtin_popcount(checked) & 1);
  return (pointer & 0x3Fu) | (static_cast<uint32_t>(count & 0xF) << 6) | (pending ? 1u << 10 : 0u) |
         checked | (parity << 22);
}

// -------------------------------------------------------------- payload choice
PayloadChoice::Read PayloadChoice::read(int64_t accepted) const {
  Read view;
  view.word      = stored_;
  int64_t latest = -1;
  for (const Group& group : groups_) {
    if (group.accepted < accepted - kPointerForward || group.accepted > accepted - 1) continue;
    if (group.accepted > latest) {
      latest            = group.accepted;
      view.word.pointer = group.pointer;
      view.word.count   = group.count;
    }
    if (group.report) view.report_taken = true;
  }
  return view;
}

PayloadPlan PayloadChoice::choose(const Read& read, int requests, bool skew_en, uint32_t stamp_every,
                                  uint32_t shift) {
  PayloadPlan plan;
  plan.requests          = std::min(requests, 4);
  const bool pending_bit = read.word.pending && !read.report_taken;
  const bool pending     = pending_bit && !read.word.result_bad && read.word.shift == (shift & 7);
  plan.result_error      = pending_bit && read.word.result_bad;

  bool report_left = skew_en && pending;
  for (int j = 0; j < plan.requests; j++) {
    uint8_t k     = static_cast<uint8_t>((read.word.count + j) & 0xF);
    plan.count[j] = k;
    if (skew_en && stamp_every != 0 && k % stamp_every == 0) {
      plan.use[j] = kUseStamp;
    } else if (report_left) {
      plan.use[j] = kUseReport;
      plan.report = true;
      report_left = false;
    } else {
      plan.use[j] = kUsePair;
    }
  }
  plan.count_after = static_cast<uint8_t>((read.word.count + plan.requests) & 0xF);
  return plan;
}

void PayloadChoice::picked(int64_t accepted, uint8_t pointer_after, const PayloadPlan& plan) {
  groups_.erase(std::remove_if(groups_.begin(), groups_.end(),
                               [accepted](const Group& group) {
                                 return group.accepted < accepted - kPointerWrite;
                               }),
                groups_.end());
  groups_.push_back(Group{accepted, static_cast<uint8_t>(pointer_after & 0x3F), plan.count_after, plan.report});
}

bool PayloadChoice::has_write(int64_t c) const {
  for (const Group& group : groups_)
    if (group.accepted == c - kPointerWrite) return true;
  return false;
}

// The pointer write leaves R, its shift and parity as stored, so a result
// written after the read survives it and a result parity error stays until
// the next result write. The specification does not say which fields the
// pointer write rewrites.
bool PayloadChoice::write(int64_t c) {
  for (const Group& group : groups_) {
    if (group.accepted != c - kPointerWrite) continue;
    stored_.pointer = group.pointer;
    stored_.count   = group.count;
    bool newer      = result_at_ >= group.accepted + 1 && result_at_ <= c;
    if (group.report && !newer) stored_.pending = false;
    return true;
  }
  return false;
}

void PayloadChoice::discard(int64_t c) {
  groups_.erase(std::remove_if(groups_.begin(), groups_.end(),
                               [c](const Group& group) { return group.accepted == c - kPointerWrite; }),
                groups_.end());
}

void PayloadChoice::result(int64_t c, uint8_t value, uint8_t shift) {
  stored_.result     = value;
  stored_.shift      = static_cast<uint8_t>(shift & 7);
  stored_.result_bad = false;
  stored_.pending    = true;
  result_at_         = c;
}

void PayloadChoice::clear() {
  stored_    = PointerWord();
  groups_.clear();
  result_at_ = -1000;
}

}  // namespace asl
