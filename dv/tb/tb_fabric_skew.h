// ============================================================================
// tb_fabric_skew.h : remote leaf clocks, stamps and skew reports
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>

#include "asl_model_skew.h"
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
  std::array<uint32_t, ASL_PATH_CLASS_COUNT> path_class{};  // register values

  int class_of(int tag) const { return asl::path_class(path_class, tag); }
  uint32_t gap_of(uint32_t report) const {
    return asl::adapted_gap(gap, report, stamp_shift, gap_min, gap_margin);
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
    return asl::stamp_of(ns(cycle), setup.quantum, setup.stamp_shift);
  }
  // Age ticks fall where bit 10 of the count changes, once every 1,024 ns.
  uint32_t window(int64_t cycle, const SkewSetup& setup) const {
    return static_cast<uint32_t>((ns(cycle) >> 10) / setup.skew_window) & asl::kWindowMask;
  }
};

// -------------------------------------------------------------- one leaf's skew state
// A remote leaf measures the stamps of the block with the model's window
// rules, chooses the payload of its packets to the block with the model's
// payload choice, and keeps the block's report to it as a gap table does
// (section 12.5). Its pointer words are written four cycles after their
// packets, as in the block, and applied before the next read or result.
class LeafSkew {
 public:
  void sample(uint16_t source, int klass, uint16_t x, uint32_t window, int64_t now, const SkewSetup& setup) {
    close_group();
    write_due(now - 1);
    samples_++;
    auto result = meter_.sample(source, klass, x, static_cast<uint16_t>(window), static_cast<int>(setup.stamp_shift),
                                static_cast<int>(setup.skew_classes));
    if (!result) return;
    choice_.result(now, *result, static_cast<uint8_t>(setup.stamp_shift));
    results_++;
  }

  // Use of the next packet to the block, decided in cycle now. The packets
  // of one cycle form one group, and the use of packet j does not depend on
  // the packets after it, so the group is planned again as each one joins.
  uint8_t next_use(int64_t now, const SkewSetup& setup) {
    if (!open_ || group_at_ != now) {
      close_group();
      write_due(now);
      read_     = choice_.read(now);
      group_at_ = now;
      members_  = 0;
      open_     = true;
    }
    members_++;
    plan_ = asl::PayloadChoice::choose(read_, members_, setup.skew_en, setup.stamp_every, setup.stamp_shift);
    return members_ <= 4 ? plan_.use[members_ - 1] : static_cast<uint8_t>(asl::kUsePair);
  }
  // R as the group's read saw it, the payload of a report
  uint8_t carried() const { return read_.word.result; }

  // the block's report to this leaf
  void take_report(uint32_t value, uint32_t window, const SkewSetup& setup) {
    report_        = std::min<uint32_t>(asl::kSkewMax, value);
    report_window_ = window;
    report_age_    = setup.skew_age;
    reports_++;
  }
  bool fresh(uint32_t window) const { return report_age_ > ((window - report_window_) & asl::kWindowMask); }
  uint32_t gap(uint32_t window, const SkewSetup& setup) const {
    return setup.adapt_en && fresh(window) ? setup.gap_of(report_) : setup.gap;
  }

  uint32_t result() const { return choice_.stored().result; }
  uint32_t report() const { return report_; }
  uint64_t samples() const { return samples_; }
  uint64_t results() const { return results_; }
  uint64_t reports() const { return reports_; }

 private:
  void close_group() {
    if (!open_) return;
    choice_.picked(group_at_, 0, plan_);
    due_.push_back(group_at_ + asl::kPointerWrite);
    open_ = false;
  }

  void write_due(int64_t upto) {
    while (!due_.empty() && due_.front() <= upto) {
      choice_.write(due_.front());
      due_.pop_front();
    }
  }

  asl::SkewMeter      meter_{1};
  asl::PayloadChoice  choice_;
  std::deque<int64_t> due_;
  asl::PayloadChoice::Read read_;
  asl::PayloadPlan    plan_;
  bool                open_     = false;
  int64_t             group_at_ = 0;
  int                 members_  = 0;

  uint32_t report_        = 0;
  uint32_t report_window_ = 0;
  uint32_t report_age_    = 0;

  uint64_t samples_ = 0;
  uint64_t results_ = 0;
  uint64_t reports_ = 0;
};

}  // namespace tb
