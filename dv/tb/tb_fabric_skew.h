// ============================================================================
// tb_fabric_skew.h : remote leaf clocks, stamps and skew reports
// ============================================================================
#pragma once

#include <algorithm>
#include <cstdint>

#include "asl_regs.h"

namespace tb {

// -------------------------------------------------------------- shared settings
// Every leaf of the fabric programs the same values (section 12.1).
struct SkewSetup {
  bool     skew_en      = false;
  bool     adapt_en     = false;
  uint32_t quantum      = 6;
  uint32_t stamp_shift  = ASL_STAMP_SHIFT_RESET;
  uint32_t stamp_every  = ASL_STAMP_EVERY_RESET;
  uint32_t skew_window  = ASL_SKEW_WINDOW_RESET;
  uint32_t skew_classes = ASL_SKEW_CLASSES_RESET;
  uint32_t skew_age     = ASL_SKEW_AGE_RESET;
  uint32_t gap          = ASL_GAP_RESET;
  uint32_t gap_min      = ASL_GAP_MIN_RESET;
  uint32_t gap_margin   = ASL_GAP_MARGIN_RESET;
  uint32_t path_class[8] = {0, 1, 2, 3, 4, 5, 6, 7};  // class of each spine

  uint32_t class_of(int tag) const { return path_class[(tag >> 3) & 7]; }

  // section 12.6, for a fresh report R
  uint32_t gap_of(uint32_t report) const {
    uint32_t shifted = std::min<uint32_t>(4095, report << stamp_shift);
    return std::min(gap, std::max(gap_min, shifted + gap_margin));
  }
};

// -------------------------------------------------------------- leaf clock
// A leaf's nanosecond count runs at the block's rate from its own offset.
// The block's timebase adds CLK_PERIOD, 16 fraction bits, every cycle.
struct LeafClock {
  uint64_t offset = 0;

  static uint64_t block_ns(int64_t cycle) {
    return (static_cast<uint64_t>(cycle) * ASL_CLK_PERIOD_RESET) >> ASL_CLK_PERIOD_FRAC_BITS;
  }
  uint64_t ns(int64_t cycle) const { return block_ns(cycle) + offset; }
  uint16_t stamp(int64_t cycle, const SkewSetup& setup) const {
    return static_cast<uint16_t>((ns(cycle) >> (setup.quantum + setup.stamp_shift)) & 0x1FF);
  }
  // Age ticks fall where bit 10 of the count changes, once every 1,024 ns.
  uint32_t window(int64_t cycle, const SkewSetup& setup) const {
    return static_cast<uint32_t>((ns(cycle) >> 10) / setup.skew_window) & 0x7FFF;
  }
};

// -------------------------------------------------------------- one leaf's skew state
// A remote leaf measures the stamps of the block (section 12.4), carries its
// result back by the payload choice of section 12.3, and keeps the block's
// report to it as a gap table would (section 12.5). Every stamp is measured,
// because a remote leaf here receives at most one packet a cycle from the block.
class LeafSkew {
 public:
  enum Payload { kPair, kStamp, kReport };

  // window entry of the block as a source leaf
  void sample(uint16_t stamp, uint16_t now_stamp, uint32_t klass, uint32_t window, const SkewSetup& setup) {
    int x = (now_stamp - stamp) & 0x1FF;
    samples_++;
    bool usable = valid_ && shift_ == setup.stamp_shift;
    if (usable && window_ == window) {
      int d = signed_offset(x - base_);
      lo_ = std::min(lo_, d);
      hi_ = std::max(hi_, d);
      classes_ |= 1u << klass;
      return;
    }
    if (usable && window_ == ((window - 1) & 0x7FFF) &&
        static_cast<uint32_t>(__builtin_popcount(classes_)) >= setup.skew_classes) {
      result_       = static_cast<uint32_t>(std::min(255, hi_ - lo_));
      result_shift_ = shift_;
      pending_      = true;
      results_++;
    }
    valid_   = true;
    shift_   = setup.stamp_shift;
    window_  = window;
    base_    = x;
    lo_      = 0;
    hi_      = 0;
    classes_ = 1u << klass;
  }

  // payload of the next packet to the block
  Payload choose(const SkewSetup& setup) {
    uint32_t k = count_;
    count_     = (count_ + 1) & 0xF;
    if (!setup.skew_en) return kPair;
    if (k % setup.stamp_every == 0) return kStamp;
    if (pending_ && result_shift_ == setup.stamp_shift) {
      pending_ = false;
      return kReport;
    }
    return kPair;
  }

  // the block's report to this leaf
  void take_report(uint32_t value, uint32_t window, const SkewSetup& setup) {
    report_        = std::min<uint32_t>(255, value);
    report_window_ = window;
    report_age_    = setup.skew_age;
    reports_++;
  }

  bool fresh(uint32_t window) const {
    return report_age_ > ((window - report_window_) & 0x7FFF);
  }
  uint32_t gap(uint32_t window, const SkewSetup& setup) const {
    return setup.adapt_en && fresh(window) ? setup.gap_of(report_) : setup.gap;
  }

  uint32_t result() const { return result_; }
  uint32_t report() const { return report_; }
  uint64_t samples() const { return samples_; }
  uint64_t results() const { return results_; }
  uint64_t reports() const { return reports_; }

 private:
  static int signed_offset(int value) {
    value &= 0x1FF;
    return value >= 256 ? value - 512 : value;
  }

  bool     valid_   = false;
  uint32_t shift_   = 0;
  uint32_t window_  = 0;
  int      base_    = 0;
  int      lo_      = 0;
  int      hi_      = 0;
  uint32_t classes_ = 0;

  uint32_t result_       = 0;
  uint32_t result_shift_ = 0;
  bool     pending_      = false;
  uint32_t count_        = 0;

  uint32_t report_        = 0;
  uint32_t report_window_ = 0;
  uint32_t report_age_    = 0;

  uint64_t samples_ = 0;
  uint64_t results_ = 0;
  uint64_t reports_ = 0;
};

}  // namespace tb
