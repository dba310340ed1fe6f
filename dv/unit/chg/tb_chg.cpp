// ============================================================================
// tb_chg.cpp : group tables, commit and hash path against a model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <algorithm>
#include <array>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vasl_chg.h"
#include "verilated.h"

namespace {

// ---------------------------------------------------------------- constants
constexpr int kLanes = 4;
constexpr int kGroups = 256;
constexpr int kSlots = 256;
constexpr int kQuads = 64;
constexpr int kKindHash = 2;
constexpr int kKindRemap = 3;
constexpr int kKindNopath = 4;
constexpr int kOpCommit = 1;
constexpr int kOpDisable = 2;
constexpr uint64_t kSwitchDelay = 8;     // reads issued from R+8 see a command
constexpr uint64_t kClearLimit = 300;    // window wait after reset
constexpr uint64_t kWindowLimit = 4;     // window wait otherwise
constexpr uint64_t kCommitWatchdog = 2000;
constexpr int kResetCycles = 16;
constexpr int kMacros = 8;
constexpr int kSlotsPerMacro = 32;
constexpr int kHotGroups[] = {3, 77, 128, 255, 5};
constexpr int kUplinks = 64;
constexpr int kWeightRegs = 8;       // eight 4-bit weights to a WEIGHT register
constexpr int kWeightReset = 1;
constexpr int kWeightMax = 15;
constexpr uint64_t kMemberRead = 8;  // the bench drives the member read of t in t+8
constexpr uint64_t kWeightTake = 7;  // a descriptor takes the vector of cycle t+7
constexpr uint64_t kTileTap = 12;    // chg_weight_s12 shows the vector of t+7 in t+12

// ---------------------------------------------------------------- expected read
struct Expect {
  uint64_t live = 0;
  uint64_t mask = 0;
  int path = 0;
  int kind = kKindNopath;
  bool ok = false;
  bool weighted = false;  // the remap member differs from the unweighted one
  int total = 0;          // live weight W
};

using Weights = std::array<uint8_t, kUplinks>;

struct Change {
  uint64_t apply;
  int group;
  bool commit;
  uint8_t slots[kSlots];
};

struct Window {
  bool active = false;
  bool write = false;
  int group = 0;
  int quad = 0;
  uint32_t wdata = 0;
  int strb = 0;
  uint64_t start = 0;
  int remaining = 0;  // accesses left in an auto-increment run
};

struct Commit {
  bool active = false;
  bool commit = false;
  int group = 0;
  uint64_t request = 0;
  bool hammered = false;
  bool blocking = false;
  int block_macro[kLanes] = {};
  int block_length[kLanes] = {};
};

// Replica writes of a commit as the lanes' reads allow them, from R+8.
struct Replicas {
  bool armed = false;
  bool serving = false;
  int group = 0;
  uint64_t start = 0;
  uint32_t done = 0;
  uint64_t release = 0;
};

struct Stats {
  uint64_t reads = 0;
  uint64_t reuses = 0;
  uint64_t wait_cycles = 0;
  uint64_t kinds[8] = {};
  uint64_t boundary_old = 0;
  uint64_t boundary_new = 0;
  uint64_t blocking_reads = 0;
  uint64_t window_reads = 0;
  uint64_t window_writes = 0;
  uint64_t partial_writes = 0;
  uint64_t commits = 0;
  uint64_t disables = 0;
  uint64_t ignored = 0;
  uint64_t commit_on_write_ack = 0;
  uint64_t commit_in_clear = 0;
  uint64_t longest_commit = 0;
  uint64_t longest_window = 0;
  uint64_t weight_writes = 0;
  uint64_t weight_runs = 0;        // writes in the cycle after another write
  uint64_t weighted_remaps = 0;    // remaps whose member the weights changed
  uint64_t remaps_across_write = 0;  // remaps with a write strobe in t+10 to t+14
  uint64_t heavy_remaps = 0;       // remaps with a total weight above 480
  uint64_t unit_remaps = 0;        // remaps with every live weight 1
};

uint64_t LaneWord(const VlWide<8>& wide, int lane) {
  return uint64_t(wide[2 * lane]) | (uint64_t(wide[2 * lane + 1]) << 32);
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(std::make_unique<Vasl_chg>(context)), rng_(seed) {}

  // ---------------------------------------------------------------- model state
  uint8_t shadow_[kGroups][kSlots] = {};
  uint8_t visible_[kGroups][kSlots] = {};
  bool valid_[kGroups] = {};
  uint64_t members_[kGroups] = {};
  std::deque<Change> pending_;
  std::deque<std::pair<uint64_t, Expect>> due_s10_[kLanes];
  std::deque<std::pair<uint64_t, Expect>> due_s15_[kLanes];
  // uplink_up & ~ADMIN_DOWN as driven in each cycle, by cycle modulo 16
  uint64_t status_[16] = {};
  // WEIGHT register value in each cycle, by cycle modulo 16, the value that
  // a strobe in the last cycle puts in it, and the strobes of the last 64
  // cycles with bit 0 for the current one
  Weights weight_hist_[16] = {};
  Weights weight_ = {};
  Weights weight_next_ = {};
  bool weight_pending_ = false;
  uint64_t weight_strobes_ = 0;
  int weight_run_ = 0;
  double weight_rate_ = 1.0 / 6;
  uint64_t up_ = ~0ull;
  uint64_t admin_ = 0;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  Window win_;
  Window held_;
  bool hold_ = false;
  Commit cmt_;
  Replicas rep_;
  bool prev_read_[kLanes] = {};
  int prev_group_[kLanes] = {};
  int prev_macro_[kLanes] = {};
  bool wait_next_ = false;
  bool wait_now_ = false;
  uint64_t last_release_ = 0;
  uint64_t wait_events_ = 0;
  Stats stats_;
  uint64_t next_window_ = 0;
  int member_pool_[kGroups][64];
  int pool_size_[kGroups] = {};

  // Directed stimulus knobs. A lane with a word period of N reads one macro
  // in every cycle and repeats its word once in every N cycles, on the
  // cycles where (cycle + phase) % N is 0.
  int hammer_lane_ = -1;
  int hammer_group_ = 0;
  int word_period_[kLanes] = {};
  uint64_t word_phase_[kLanes] = {};
  int word_groups_[kLanes][2] = {};
  int word_slot_base_ = 0;
  int word_slot_span_ = kSlotsPerMacro;
  int word_toggle_[kLanes] = {};
  double commit_rate_ = 1.0 / 120;
  int force_op_ = -1;
  int force_group_ = 0;
  uint64_t total_cycles_ = 0;

  void Error(const char* what) {
    if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what);
    ++errors_;
  }

  // ---------------------------------------------------------------- clocking
  void Edge() {
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
  }

  void Reset() {
    dut_->rst_n = 0;
    dut_->lane_mem_valid_s8 = 0;
    dut_->csr_win_req = 0;
    dut_->csr_commit_req = 0;
    dut_->uplink_up = 0;
    dut_->csr_admin_down = 0;
    weight_.fill(kWeightReset);
    DriveWeightVector(weight_);
    dut_->csr_weight_wr = 0;
    dut_->clk = 0;
    dut_->eval();
    for (int i = 0; i < kResetCycles; ++i) Edge();
    dut_->rst_n = 1;
    dut_->flt_settled = 0xf;
    dut_->eval();

    std::memset(shadow_, 0, sizeof(shadow_));
    std::memset(valid_, 0, sizeof(valid_));
    pending_.clear();
    for (int lane = 0; lane < kLanes; ++lane) {
      due_s10_[lane].clear();
      due_s15_[lane].clear();
      for (uint64_t c = 0; c < 2; ++c) due_s10_[lane].push_back({c, Expect{}});
      for (uint64_t c = 0; c < 7; ++c) due_s15_[lane].push_back({c, Expect{}});
    }
    std::memset(status_, 0, sizeof(status_));
    for (Weights& w : weight_hist_) w.fill(kWeightReset);
    weight_pending_ = false;
    weight_strobes_ = 0;
    weight_run_ = 0;
    cycle_ = 0;
    win_ = Window{};
    hold_ = false;
    cmt_ = Commit{};
    rep_ = Replicas{};
    for (int lane = 0; lane < kLanes; ++lane) prev_read_[lane] = false;
    wait_next_ = false;
    wait_now_ = false;
    next_window_ = 0;
  }

  // ---------------------------------------------------------------- reference
  // Status snapshot S of a descriptor whose member read is in this cycle
  // (t+8): the status of cycle t+7. The flops hold zero out of reset.
  uint64_t Snapshot() const { return cycle_ == 0 ? 0 : status_[(cycle_ - 1) % 16]; }

  // WEIGHT value of cycle c, for c from 16 cycles back. Cycles before the
  // first one after reset hold the reset value.
  const Weights& WeightsAt(uint64_t c) const { return weight_hist_[c % 16]; }
  const Weights& WeightsBack(uint64_t back) const {
    return WeightsAt(cycle_ + 16 - back);
  }

  // Remap member by the rule of the hash path: the uplink m of L whose
  // interval [P(m), P(m) + w[m]) holds k = dividend mod W, with P(m) the
  // weight of the live uplinks below m. Returns -1 when W is zero.
  static int WeightedMember(uint64_t live, const Weights& w, uint32_t dividend, int* total) {
    int sum = 0;
    for (int m = 0; m < kUplinks; ++m)
      if ((live >> m) & 1) sum += w[m];
    *total = sum;
    if (sum == 0) return -1;
    const int k = int(dividend % uint32_t(sum));
    int below = 0;
    for (int m = 0; m < kUplinks; ++m) {
      if (!((live >> m) & 1)) continue;
      if (k >= below && k < below + w[m]) return m;
      below += w[m];
    }
    return -1;
  }

  Expect Predict(bool valid, int group, int slot, uint32_t dividend) const {
    Expect e;
    if (!valid || !valid_[group]) return e;
    const uint64_t snap = Snapshot();
    e.ok = true;
    e.mask = members_[group];
    e.live = snap & e.mask;
    const int member = visible_[group][slot];
    if ((snap >> member) & 1) {
      e.kind = kKindHash;
      e.path = member;
      return e;
    }
    const int count = __builtin_popcountll(e.live);
    if (count == 0) return e;
    int rank = int(dividend % uint32_t(count));
    int unweighted = -1;
    for (int bit = 0; bit < 64; ++bit) {
      if ((e.live >> bit) & 1) {
        if (rank == 0) {
          unweighted = bit;
          break;
        }
        --rank;
      }
    }
    const int remap =
        WeightedMember(e.live, WeightsBack(kMemberRead - kWeightTake), dividend, &e.total);
    if (remap < 0) return e;
    e.path = remap;
    e.kind = kKindRemap;
    e.weighted = remap != unweighted;
    return e;
  }

  void ApplyPending() {
    while (!pending_.empty() && pending_.front().apply <= cycle_) {
      const Change& ch = pending_.front();
      valid_[ch.group] = ch.commit;
      if (ch.commit) {
        std::memcpy(visible_[ch.group], ch.slots, kSlots);
        members_[ch.group] = 0;
        for (int s = 0; s < kSlots; ++s) members_[ch.group] |= 1ull << ch.slots[s];
      }
      pending_.pop_front();
    }
  }

  // ---------------------------------------------------------------- weights
  void DriveWeightVector(const Weights& w) {
    for (int r = 0; r < kWeightRegs; ++r) {
      uint32_t word = 0;
      for (int i = 0; i < 8; ++i) word |= uint32_t(w[8 * r + i] & 0xf) << (4 * i);
      dut_->csr_weight[r] = word;
    }
  }

  uint8_t DrawWeight(int pattern) {
    static const uint8_t kSpeeds[] = {1, 2, 4, 8};
    switch (pattern) {
      case 0: return kWeightReset;
      case 1: return kWeightMax;
      case 2: return kSpeeds[rng_() % 4];
      case 3:
      case 4: return uint8_t(12 + rng_() % 4);
      default: return uint8_t(1 + rng_() % kWeightMax);
    }
  }

  // A write strobed in cycle W shows in the register from W+1. Runs of
  // writes in consecutive cycles are started now and then.
  void DriveWeights() {
    if (weight_pending_) {
      weight_ = weight_next_;
      weight_pending_ = false;
    }
    bool strobe = false;
    if (weight_run_ > 0) {
      --weight_run_;
      strobe = true;
    } else if (std::uniform_real_distribution<>(0, 1)(rng_) < weight_rate_) {
      strobe = true;
      if (rng_() % 8 == 0) weight_run_ = 1 + int(rng_() % 7);
    }
    if (strobe) {
      weight_next_ = weight_;
      const int reg = int(rng_() % kWeightRegs);
      const int pattern = int(rng_() % 8);
      for (int i = 0; i < 8; ++i) weight_next_[8 * reg + i] = DrawWeight(pattern);
      weight_pending_ = true;
      ++stats_.weight_writes;
      if (weight_strobes_ & 1) ++stats_.weight_runs;
    }
    weight_strobes_ = (weight_strobes_ << 1) | uint64_t(strobe);
    DriveWeightVector(weight_);
    dut_->csr_weight_wr = strobe;
    weight_hist_[cycle_ % 16] = weight_;
  }

  void CheckWeightTap() {
    const Weights& e = WeightsBack(kTileTap - kWeightTake);
    for (int r = 0; r < kWeightRegs; ++r) {
      uint32_t word = 0;
      for (int i = 0; i < 8; ++i) word |= uint32_t(e[8 * r + i]) << (4 * i);
      if (dut_->chg_weight_s12[r] != word) {
        char text[96];
        std::snprintf(text, sizeof(text), "weight s12 register %d: %08x, expected %08x", r,
                      dut_->chg_weight_s12[r], word);
        Error(text);
      }
    }
  }

  void CountRemap(const Expect& e) {
    if (e.kind != kKindRemap) return;
    if (e.weighted) ++stats_.weighted_remaps;
    if (e.total > 480) ++stats_.heavy_remaps;
    if (e.total == __builtin_popcountll(e.live)) ++stats_.unit_remaps;
    // In this cycle (t+15) bit i of the strobes is cycle t+14-i.
    if (weight_strobes_ & 0x1f) ++stats_.remaps_across_write;
  }

  // ---------------------------------------------------------------- output checks
  void CheckOutputs() {
    CheckWeightTap();

    if (bool(dut_->chg_ev_commit_wait) != wait_now_) Error("commit wait event differs");
    if (dut_->chg_ev_commit_wait) ++wait_events_;

    for (int g = 0; g < kGroups; ++g) {
      const bool bit = (dut_->chg_grp_valid[g / 32] >> (g % 32)) & 1;
      if (bit != valid_[g]) {
        char text[96];
        std::snprintf(text, sizeof(text), "group valid %d is %d, expected %d", g, int(bit),
                      int(valid_[g]));
        Error(text);
      }
    }

    for (int lane = 0; lane < kLanes; ++lane) {
      if (due_s10_[lane].empty() || due_s10_[lane].front().first != cycle_) {
        Error("s10 expectation queue out of step");
      } else {
        const Expect& e = due_s10_[lane].front().second;
        if (LaneWord(dut_->chg_live_s10, lane) != e.live) Error("live s10 differs");
        due_s10_[lane].pop_front();
      }
      if (due_s15_[lane].empty() || due_s15_[lane].front().first != cycle_) {
        Error("s15 expectation queue out of step");
        continue;
      }
      const Expect& e = due_s15_[lane].front().second;
      const uint64_t live = LaneWord(dut_->chg_walk_s15, lane);
      const uint64_t mask = LaneWord(dut_->chg_mask_s15, lane);
      const int path = (dut_->chg_hash_path_s15 >> (6 * lane)) & 0x3f;
      const int kind = (dut_->chg_hash_kind_s15 >> (3 * lane)) & 0x7;
      const bool ok = (dut_->chg_grp_ok_s15 >> lane) & 1;
      if (live != e.live || mask != e.mask || path != e.path || kind != e.kind || ok != e.ok) {
        char text[200];
        std::snprintf(text, sizeof(text),
                      "lane %d s15: live %016llx mask %016llx path %d kind %d ok %d, expected "
                      "%016llx %016llx %d %d %d",
                      lane, (unsigned long long)live, (unsigned long long)mask, path, kind,
                      int(ok), (unsigned long long)e.live, (unsigned long long)e.mask, e.path,
                      e.kind, int(e.ok));
        Error(text);
      }
      CountRemap(e);
      due_s15_[lane].pop_front();
    }
  }

  // ---------------------------------------------------------------- window
  uint32_t PackQuad(int group, int quad) const {
    uint32_t word = 0;
    for (int i = 0; i < 4; ++i) word |= uint32_t(shadow_[group][4 * quad + i] & 0x3f) << (8 * i);
    return word;
  }

  int DrawMember(int group) {
    if (pool_size_[group] == 0) return int(rng_() % 64);
    return member_pool_[group][rng_() % pool_size_[group]];
  }

  void NewPool(int group) {
    static const int kSizes[] = {1, 2, 3, 4, 5, 8, 17, 33, 64};
    const int size = kSizes[rng_() % (sizeof(kSizes) / sizeof(kSizes[0]))];
    std::vector<int> all(64);
    for (int i = 0; i < 64; ++i) all[i] = i;
    std::shuffle(all.begin(), all.end(), rng_);
    pool_size_[group] = size;
    for (int i = 0; i < size; ++i) member_pool_[group][i] = all[i];
  }

  uint32_t DrawWord(int group) {
    uint32_t word = 0;
    for (int i = 0; i < 4; ++i) {
      word |= uint32_t(DrawMember(group)) << (8 * i);
      word |= uint32_t(rng_() & 3) << (8 * i + 6);  // bits 7:6 are ignored
    }
    return word;
  }

  int HotGroup() {
    return kHotGroups[rng_() % (sizeof(kHotGroups) / sizeof(kHotGroups[0]))];
  }

  void WindowAck() {
    if (!dut_->chg_win_ack) return;
    if (!win_.active) {
      Error("window acknowledge without a request");
      return;
    }
    const uint64_t wait = cycle_ - win_.start;
    if (win_.start < kClearLimit) {
      if (cycle_ > std::max(kClearLimit, win_.start + kWindowLimit))
        Error("window access held past the reset clear limit");
    } else {
      if (wait > kWindowLimit) Error("window access waited too long");
      if (wait > stats_.longest_window) stats_.longest_window = wait;
    }
    if (win_.write) {
      for (int i = 0; i < 4; ++i) {
        if ((win_.strb >> i) & 1)
          shadow_[win_.group][4 * win_.quad + i] = (win_.wdata >> (8 * i)) & 0x3f;
      }
      ++stats_.window_writes;
      if (win_.strb != 0xf) ++stats_.partial_writes;
    } else {
      if (dut_->chg_win_rdata != PackQuad(win_.group, win_.quad)) {
        char text[120];
        std::snprintf(text, sizeof(text), "window read group %d quad %d: %08x, expected %08x",
                      win_.group, win_.quad, dut_->chg_win_rdata,
                      PackQuad(win_.group, win_.quad));
        Error(text);
      }
      ++stats_.window_reads;
    }
    // The request stays up through its acknowledge cycle.
    held_ = win_;
    hold_ = true;
    win_.active = false;
    win_.quad = (win_.quad + 1) % kQuads;
    next_window_ = cycle_ + 2 + rng_() % 3;
  }

  void WindowIssue() {
    if (win_.active || cycle_ < next_window_) return;
    if (win_.remaining > 0) {
      --win_.remaining;
      if (win_.write) win_.wdata = DrawWord(win_.group);
    } else {
      const int choice = int(rng_() % 10);
      win_.group = rng_() % 4 != 0 ? HotGroup() : int(rng_() % kGroups);
      win_.quad = int(rng_() % kQuads);
      win_.strb = 0xf;
      if (choice < 3) {
        // fill the whole group from a fresh member pool
        NewPool(win_.group);
        win_.write = true;
        win_.remaining = kQuads - 1;
        win_.wdata = DrawWord(win_.group);
      } else if (choice < 5) {
        // read back a run of quads, wrapping within the group
        win_.write = false;
        win_.remaining = int(rng_() % 80);
      } else if (choice < 8) {
        win_.write = true;
        win_.strb = int(rng_() % 16);
        win_.wdata = DrawWord(win_.group);
      } else {
        win_.write = false;
      }
    }
    win_.active = true;
    win_.start = cycle_;
  }

  void DriveWindow() {
    const Window& w = hold_ ? held_ : win_;
    hold_ = false;
    dut_->csr_win_req = w.active;
    dut_->csr_win_write = w.write;
    dut_->csr_win_group = w.group;
    dut_->csr_win_quad = w.quad;
    dut_->csr_win_wdata = w.wdata;
    dut_->csr_win_strb = w.strb;
  }

  // ---------------------------------------------------------------- commit
  void CommitEvent() {
    if (!dut_->chg_ev_commit) return;
    if (!cmt_.active) {
      Error("commit event without a command");
      return;
    }
    const uint64_t length = cycle_ - cmt_.request;
    if (cmt_.commit ? length < kSwitchDelay : length != kSwitchDelay)
      Error("commit event at the wrong cycle");
    if (cmt_.commit && (rep_.armed || cycle_ != rep_.release + 1))
      Error("commit event differs from the replica write prediction");
    const uint64_t waits = cmt_.commit ? cycle_ - 1 - (cmt_.request + kSwitchDelay) : 0;
    if (wait_events_ != waits) Error("commit wait events differ from the commit length");
    last_release_ = cycle_;
    if (length > stats_.longest_commit && !cmt_.hammered) stats_.longest_commit = length;
    cmt_.active = false;
  }

  void CommitIssue() {
    dut_->csr_commit_req = 0;
    int op = force_op_;
    int group = force_group_;
    force_op_ = -1;
    if (op < 0) {
      const bool rude = cmt_.active && rng_() % 300 == 0;
      const bool polite = !cmt_.active && std::uniform_real_distribution<>(0, 1)(rng_) < commit_rate_;
      if (!rude && !polite) return;
      const int draw = int(rng_() % 20);
      op = draw < 15 ? kOpCommit : draw < 19 ? kOpDisable : (rng_() % 2 ? 0 : 3);
      group = rng_() % 8 != 0 ? HotGroup() : int(rng_() % kGroups);
    }
    dut_->csr_commit_req = 1;
    dut_->csr_commit_op = op;
    dut_->csr_commit_group = group;
    if (cmt_.active || (op != kOpCommit && op != kOpDisable)) {
      ++stats_.ignored;
      return;
    }
    cmt_.active = true;
    cmt_.commit = op == kOpCommit;
    cmt_.group = group;
    cmt_.request = cycle_;
    wait_events_ = 0;
    cmt_.hammered = hammer_lane_ >= 0;
    cmt_.blocking = rng_() % 2 == 0;
    const int victim = int(rng_() % kLanes);
    for (int lane = 0; lane < kLanes; ++lane) {
      cmt_.block_macro[lane] = int(rng_() % 8);
      cmt_.block_length[lane] = lane == victim ? 2 + int(rng_() % 8) : int(rng_() % 4);
    }
    if (cmt_.commit) {
      rep_ = Replicas{};
      rep_.armed = true;
      rep_.group = group;
      rep_.start = cycle_ + kSwitchDelay;
    }
    Change ch;
    ch.apply = cycle_ + kSwitchDelay;
    ch.group = group;
    ch.commit = cmt_.commit;
    std::memcpy(ch.slots, shadow_[group], kSlots);
    pending_.push_back(ch);
    if (cmt_.commit) ++stats_.commits;
    else ++stats_.disables;
    if (dut_->chg_win_ack && win_.write) ++stats_.commit_on_write_ack;
    if (cycle_ < 256) ++stats_.commit_in_clear;
  }

  // ---------------------------------------------------------------- lanes and status
  void DriveLanes() {
    uint32_t valid = 0, groups = 0, slots = 0;
    uint64_t dividends = 0;
    // Around the switch, lanes either race reads of the committed group or
    // hold one replica macro each with reads of other groups, which delays
    // the replica writes of that lane and macro.
    const bool near = cmt_.active && cycle_ >= cmt_.request + 5 && cycle_ <= cmt_.request + 10;
    const bool racing = near && !cmt_.blocking;
    const uint64_t block_from = cmt_.request + kSwitchDelay;
    for (int lane = 0; lane < kLanes; ++lane) {
      bool v = near || rng_() % 10 != 0;
      int group, slot;
      uint32_t dividend = uint32_t(rng_() & 0xffff);
      if (rng_() % 50 == 0) dividend = rng_() % 2 ? 0 : 0xffff;
      if (word_period_[lane] > 0) {
        v = true;
        if ((cycle_ + word_phase_[lane]) % uint64_t(word_period_[lane]) != 0)
          word_toggle_[lane] ^= 1;
        group = word_groups_[lane][word_toggle_[lane]];
        slot = word_slot_base_ + int(rng_() % uint64_t(word_slot_span_));
      } else if (lane == hammer_lane_) {
        v = true;
        group = hammer_group_ + int(cycle_ % 2);  // a new word in every cycle
        slot = int(rng_() % 32);                  // always replica macro 0
      } else if (cmt_.active && cmt_.blocking && cycle_ >= block_from &&
                 cycle_ < block_from + uint64_t(cmt_.block_length[lane])) {
        v = true;
        group = HotGroup();
        if (group == cmt_.group) group = (group + 1) % kGroups;
        slot = cmt_.block_macro[lane] * 32 + int(rng_() % 32);
        ++stats_.blocking_reads;
      } else {
        if (racing && rng_() % 4 != 0) group = cmt_.group;
        else if (rng_() % 10 < 7) group = HotGroup();
        else group = int(rng_() % kGroups);
        slot = int(rng_() % kSlots);
      }
      if (v) valid |= 1u << lane;
      groups |= uint32_t(group) << (8 * lane);
      slots |= uint32_t(slot) << (8 * lane);
      dividends |= uint64_t(dividend) << (16 * lane);

      const Expect e = Predict(v, group, slot, dividend);
      due_s10_[lane].push_back({cycle_ + 2, e});
      due_s15_[lane].push_back({cycle_ + 7, e});
      if (v && valid_[group]) {
        ++stats_.reads;
        ++stats_.kinds[e.kind];
      }
      if (v && cmt_.active && group == cmt_.group) {
        if (cycle_ == cmt_.request + kSwitchDelay - 1) ++stats_.boundary_old;
        if (cycle_ == cmt_.request + kSwitchDelay) ++stats_.boundary_new;
      }
    }
    ModelReplicas(valid, groups, slots);
    dut_->lane_mem_valid_s8 = valid;
    dut_->lane_group_s8 = groups;
    dut_->lane_slot_s8 = slots;
    dut_->lane_div_s8 = dividends;
  }

  // A lane leaves a macro free when it reads another macro, reads nothing,
  // reads the buffered group or repeats the word it took from its replicas
  // in the previous cycle. The commit ends in the cycle in which the last
  // replica write goes, and a cycle in which one still waits raises the wait
  // event a cycle later.
  void ModelReplicas(uint32_t valid, uint32_t groups, uint32_t slots) {
    if (rep_.armed && cycle_ == rep_.start) rep_.serving = true;
    bool held = false;
    for (int lane = 0; lane < kLanes; ++lane) {
      const bool v = (valid >> lane) & 1;
      const int group = int((groups >> (8 * lane)) & 0xff);
      const int macro = int((slots >> (8 * lane)) & 0xff) / kSlotsPerMacro;
      const bool hit = rep_.serving && group == rep_.group;
      const bool reuse = v && !hit && prev_read_[lane] && prev_group_[lane] == group &&
                         prev_macro_[lane] == macro;
      if (reuse) ++stats_.reuses;
      if (rep_.serving) {
        for (int m = 0; m < kMacros; ++m) {
          const uint32_t bit = 1u << (lane * kMacros + m);
          if (rep_.done & bit) continue;
          const bool busy_macro = v && !hit && !reuse && macro == m;
          if (busy_macro) held = true;
          else rep_.done |= bit;
        }
      }
      prev_read_[lane] = v && !hit;
      prev_group_[lane] = group;
      prev_macro_[lane] = macro;
    }
    wait_next_ = held;
    if (held) ++stats_.wait_cycles;
    if (rep_.serving && rep_.done == 0xffffffffu) {
      rep_.serving = false;
      rep_.armed = false;
      rep_.release = cycle_;
    }
  }

  void DriveStatus() {
    const int draw = int(rng_() % 1000);
    if (draw == 0) up_ = ~0ull;
    else if (draw == 1) up_ = 0;
    else if (draw == 2) up_ = rng_() & rng_() & rng_();
    else if (draw < 10) up_ = rng_();
    else for (int i = int(rng_() % 3); i > 0; --i) up_ ^= 1ull << (rng_() % 64);
    if (rng_() % 500 == 0) admin_ = rng_() % 3 == 0 ? 0 : (rng_() & rng_() & rng_());
    dut_->uplink_up = up_;
    dut_->csr_admin_down = admin_;
  }

  // ---------------------------------------------------------------- one cycle
  void Step() {
    ApplyPending();
    CheckOutputs();
    WindowAck();
    CommitEvent();

    WindowIssue();
    DriveWindow();
    CommitIssue();
    DriveLanes();
    DriveStatus();
    status_[cycle_ % 16] = up_ & ~admin_;
    DriveWeights();
    dut_->eval();

    if (bool(dut_->chg_commit_busy) != cmt_.active) Error("commit busy differs");
    if (cmt_.active && cycle_ - cmt_.request > kCommitWatchdog) {
      Error("commit watchdog expired");
      cmt_.active = false;
    }

    Edge();
    wait_now_ = wait_next_;
    ++cycle_;
    ++total_cycles_;
  }

  // ---------------------------------------------------------------- directed commits
  void Quiet() {
    commit_rate_ = 0;
    while (cmt_.active) Step();
  }

  void StopWords() {
    for (int lane = 0; lane < kLanes; ++lane) word_period_[lane] = 0;
    commit_rate_ = 1.0 / 120;
  }

  // Every lane reads one macro at full rate and repeats its word once in
  // every `period` cycles, while another group is committed. Lane 0 repeats
  // in R+7 and R+7+period, so its write of that macro goes last, at the
  // bound. Returns the cycles from the command to the commit event.
  uint64_t WordPeriodCommit(int period, int macro, int group) {
    Quiet();
    const uint64_t request = cycle_ + 4;
    word_slot_base_ = macro * kSlotsPerMacro;
    word_slot_span_ = kSlotsPerMacro;
    for (int lane = 0; lane < kLanes; ++lane) {
      word_period_[lane] = period;
      word_groups_[lane][0] = (group + 17 + lane) % kGroups;
      word_groups_[lane][1] = (group + 41 + lane) % kGroups;
      word_phase_[lane] = lane == 0 ? (uint64_t(period) - (request + 7) % uint64_t(period)) %
                                          uint64_t(period)
                                    : rng_() % uint64_t(period);
    }
    while (cycle_ < request) Step();
    force_op_ = kOpCommit;
    force_group_ = group;
    last_release_ = 0;
    Step();
    while (cmt_.active) Step();
    StopWords();
    if (last_release_ == 0) return kCommitWatchdog;
    const uint64_t length = last_release_ - request;
    if (length > uint64_t(period) + kSwitchDelay) Error("commit busy past its bound");
    if (length != uint64_t(period) + kSwitchDelay) Error("commit did not reach its bound");
    return length;
  }

  // Every lane reads four slots of one quad of the group while a changed copy
  // of it is committed, from before the command until after the commit ends.
  // A word held from before the commit must not be reused after it.
  void SameWordThroughCommit(int group, int quad) {
    Quiet();
    force_op_ = kOpCommit;
    force_group_ = group;
    Step();
    Quiet();
    while (win_.active) Step();
    uint32_t wdata = 0;
    for (int i = 0; i < 4; ++i) {
      const int member = (visible_[group][4 * quad + i] + 1 + int(rng_() % 63)) % 64;
      wdata |= uint32_t(member) << (8 * i);
    }
    win_ = Window{true, true, group, quad, wdata, 0xf, cycle_, 0};
    while (win_.active) Step();
    Quiet();

    word_slot_base_ = 4 * quad;
    word_slot_span_ = 4;
    for (int lane = 0; lane < kLanes; ++lane) {
      word_period_[lane] = 1;
      word_phase_[lane] = 0;
      word_groups_[lane][0] = group;
      word_groups_[lane][1] = group;
    }
    for (int i = 0; i < 4; ++i) Step();
    force_op_ = kOpCommit;
    force_group_ = group;
    Step();
    while (cmt_.active) Step();
    for (int i = 0; i < 20; ++i) Step();
    StopWords();
  }

  VerilatedContext* context_;
  std::unique_ptr<Vasl_chg> dut_;
  std::mt19937_64 rng_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get(), 0x63686775u);

  // ---------------------------------------------------------------- reset and clear
  // A window read is pending from cycle 0 and group 5 is committed in cycle 2.
  // The read must wait for the clear and the commit loads the cleared shadow.
  for (int pass = 0; pass < 2; ++pass) {
    bench.Reset();
    bench.win_ = Window{true, false, 5, 9, 0, 0xf, 0, 0};
    bench.Step();
    bench.Step();
    bench.force_op_ = kOpCommit;
    bench.force_group_ = 5;
    bench.Step();

    // ---------------------------------------------------------------- random traffic
    // The second pass keeps the reset weights, every one 1, for its first
    // half and then writes them as the first pass does.
    if (pass == 0) {
      for (int i = 0; i < 150000; ++i) bench.Step();
    } else {
      bench.weight_rate_ = 0;
      for (int i = 0; i < 30000; ++i) bench.Step();
      bench.weight_rate_ = 1.0 / 6;
      for (int i = 0; i < 30000; ++i) bench.Step();
      break;
    }

    // ---------------------------------------------------------------- one word at full rate
    // Each lane reads one word of another group in one macro in every cycle,
    // or changes its word in all but one cycle of every N.
    static const int kPeriods[] = {1, 2, 5, 16};
    for (int period : kPeriods) {
      const int macro = int(bench.rng_() % kMacros);
      const uint64_t length = bench.WordPeriodCommit(period, macro, 3);
      char busy[32];
      if (length >= kCommitWatchdog) std::snprintf(busy, sizeof(busy), "watchdog expired");
      else std::snprintf(busy, sizeof(busy), "busy %llu cycles", (unsigned long long)length);
      std::printf("lanes repeat a word once in %d cycles on macro %d: %s, bound %llu\n", period,
                  macro, busy, (unsigned long long)(period + kSwitchDelay));
    }
    bench.SameWordThroughCommit(3, int(bench.rng_() % kQuads));
    bench.SameWordThroughCommit(77, int(bench.rng_() % kQuads));

    // ---------------------------------------------------------------- starved replica write
    // Lane 0 reads groups 77 and 78 in turn from replica macro 0 while group 3
    // is committed, so the macro 0 write of lane 0 has to wait for it to stop.
    bench.Quiet();
    bench.hammer_lane_ = 0;
    bench.hammer_group_ = 77;
    bench.force_op_ = kOpCommit;
    bench.force_group_ = 3;
    bench.Step();
    for (int i = 0; i < 100; ++i) bench.Step();
    std::printf("commit with lane 0 on one macro for 100 cycles: %s\n",
                bench.cmt_.active ? "still busy" : "complete");
    if (!bench.cmt_.active) bench.Error("commit ended while a lane held its macro");
    bench.hammer_lane_ = -1;
    const uint64_t stop = bench.cycle_;
    while (bench.cmt_.active && bench.cycle_ < stop + 20) bench.Step();
    if (bench.cmt_.active) bench.Error("commit did not finish after the lane moved on");
    bench.commit_rate_ = 1.0 / 120;
  }

  // ---------------------------------------------------------------- summary
  const Stats& s = bench.stats_;
  std::printf("reads %llu (hash %llu, remap %llu, no path %llu)\n", (unsigned long long)s.reads,
              (unsigned long long)s.kinds[kKindHash], (unsigned long long)s.kinds[kKindRemap],
              (unsigned long long)s.kinds[kKindNopath]);
  std::printf("boundary reads R+7 %llu, R+8 %llu, macro-holding reads %llu\n",
              (unsigned long long)s.boundary_old, (unsigned long long)s.boundary_new,
              (unsigned long long)s.blocking_reads);
  std::printf("window reads %llu, writes %llu (partial %llu), longest wait %llu\n",
              (unsigned long long)s.window_reads, (unsigned long long)s.window_writes,
              (unsigned long long)s.partial_writes, (unsigned long long)s.longest_window);
  std::printf("commits %llu, disables %llu, ignored %llu, on write ack %llu, in clear %llu\n",
              (unsigned long long)s.commits, (unsigned long long)s.disables,
              (unsigned long long)s.ignored, (unsigned long long)s.commit_on_write_ack,
              (unsigned long long)s.commit_in_clear);
  std::printf("longest commit outside the starved case %llu cycles\n",
              (unsigned long long)s.longest_commit);
  std::printf("reused words %llu, commit wait cycles %llu\n", (unsigned long long)s.reuses,
              (unsigned long long)s.wait_cycles);
  std::printf("weight writes %llu (%llu in the cycle after another)\n",
              (unsigned long long)s.weight_writes, (unsigned long long)s.weight_runs);
  std::printf("remaps: weights changed the member %llu, strobe in t+10 to t+14 %llu, "
              "total above 480 %llu, every weight 1 %llu\n",
              (unsigned long long)s.weighted_remaps, (unsigned long long)s.remaps_across_write,
              (unsigned long long)s.heavy_remaps, (unsigned long long)s.unit_remaps);

  // Every stimulus class must have occurred for the run to count.
  const bool covered = s.kinds[kKindHash] > 1000 && s.kinds[kKindRemap] > 1000 &&
                       s.kinds[kKindNopath] > 100 && s.boundary_old > 50 &&
                       s.boundary_new > 50 && s.blocking_reads > 1000 && s.partial_writes > 100 && s.disables > 20 &&
                       s.ignored > 5 && s.commit_on_write_ack > 0 && s.commit_in_clear >= 2 &&
                       s.reuses > 1000 && s.wait_cycles > 100 && s.weight_writes > 1000 &&
                       s.weight_runs > 100 && s.weighted_remaps > 1000 &&
                       s.remaps_across_write > 1000 && s.heavy_remaps > 10 &&
                       s.unit_remaps > 1000;
  if (!covered) bench.Error("stimulus did not reach every case");

  bench.dut_->final();
  std::printf("%llu cycles, %llu errors\n", (unsigned long long)bench.total_cycles_,
              (unsigned long long)bench.errors_);
  if (bench.errors_ != 0) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
