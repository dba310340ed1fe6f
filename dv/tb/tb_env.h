// ============================================================================
// tb_env.h : top-level testbench environment for asl_top
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "asl_model.h"

class Vasl_top;
class VerilatedContext;

namespace tb {

using asl::CycleIn;
using asl::Key;

// -------------------------------------------------------------- flows
struct Flow {
  Key      key;
  uint8_t  group = 0;
  uint16_t leaf  = 0;
  int      lane  = 0;
};

struct FlowKey {
  int lane;
  Key key;
  bool operator<(const FlowKey& other) const {
    if (lane != other.lane) return lane < other.lane;
    for (int i = 3; i >= 0; i--)
      if (key.word[i] != other.key.word[i]) return key.word[i] < other.key.word[i];
    return false;
  }
};

// -------------------------------------------------------------- statistics
struct Stats {
  uint64_t decisions = 0;
  uint64_t kinds[8]  = {};
  uint64_t classes[4] = {};
  uint64_t picks     = 0;
  uint64_t flow_pairs = 0;
  uint64_t flow_pairs_excused = 0;
  uint64_t apb_reads = 0;
  uint64_t apb_checked_bits = 0;
  uint64_t commits_refused = 0;
  uint64_t dependent = 0;
  uint64_t window_starts = 0;
  uint64_t granted = 0;
  uint64_t picks_changed = 0;
  uint64_t picks_refresh = 0;
  uint64_t picks_without = 0;
  uint64_t pick_held = 0;       // lane cycles with a valid request and ready low
  uint64_t pick_shared = 0;     // cycles with two or more accepted picks of one leaf
  uint64_t pick_four = 0;       // cycles with four accepted picks of one leaf
  uint64_t stamps_sent = 0;     // responses of kind stamp
  uint64_t reports_sent = 0;    // responses of kind skew report
  uint64_t stamps_checked = 0;  // decisions whose dec_stamp was compared
  uint64_t adapted = 0;         // decisions with G from a fresh report
  uint64_t adapted_below = 0;   // of those, G below GAP
};

// -------------------------------------------------------------- pick driver
// Requests queued on a lane are presented until pick_ready accepts them.
struct PickRequest {
  uint16_t leaf   = 0;
  uint8_t  uplink = 0;
  uint16_t stamp  = 0;
};

// -------------------------------------------------------------- environment
class Env {
 public:
  using Traffic = std::function<void(Env&, CycleIn&)>;

  Env(VerilatedContext* context, bool cong, bool flowlet, uint64_t seed);
  ~Env();

  // clocking and reset
  void tick();
  void run(int64_t cycles);
  void run_release();  // ticks through the release cycles to cycle 0
  void reset(int low_cycles);
  void assert_reset_now();

  // APB master, blocking; traffic keeps running
  uint32_t apb_read(uint16_t addr, bool* err = nullptr);
  bool     apb_write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  void     apb_start(bool write, uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  bool     apb_busy() const { return apb_state_ != 0 || apb_queued_; }

  // configuration helpers
  void write_group_shadow(int group, const std::vector<uint8_t>& slots);
  bool commit(int group, int op = 1);
  void wait_commit_idle();
  void program_group(int group, const std::vector<uint8_t>& slots);
  void wait_init_done();
  void set_admin(uint64_t mask);
  bool flush();

  // uplink weights, written through APB; a field of 0 is stored as 1
  bool write_weight_reg(int index, uint32_t value, uint8_t strb = 0xF);
  bool set_weights(const asl::Weights& weights);
  bool set_weight(int uplink, int weight);
  void start_weight_write(int index, uint32_t value, uint8_t strb = 0xF);
  void check_counters(const char* where);

  // adaptive gap, written through APB; the setters return false on PSLVERR
  bool set_ctrl(bool cong_en, bool skew_en, bool adapt_en);
  bool set_stamp_shift(uint32_t shift);
  bool set_stamp_every(uint32_t every);
  bool set_skew_window(uint32_t ticks);
  bool set_skew_classes(uint32_t classes);
  bool set_skew_age(uint32_t windows);
  bool set_gap_min(uint32_t quanta);
  bool set_gap_margin(uint32_t quanta);
  bool set_path_class(int tag, int path_class);
  bool set_path_classes(const std::array<uint8_t, asl::kUplinks>& classes);
  // SKEW_INFO of one leaf: report, age counter and G
  struct SkewInfo {
    uint8_t  report = 0;
    uint8_t  age    = 0;
    uint32_t gap    = 0;
  };
  SkewInfo read_skew_info(uint16_t leaf);

  // Stored-bit faults, flipped in the RAM through VPI and told to the model.
  // Window entry bits are 0 to 63 of the leaf's word (section 12.4), and a
  // result parity error takes a bit from 11 to 22 of the pointer word.
  bool inject_skew_entry_error(uint16_t leaf, int bit);
  bool inject_skew_result_error(uint16_t leaf, int bit);
  bool read_skew_entry(uint16_t leaf, uint64_t& word);
  bool read_pointer_word(uint16_t leaf, uint64_t& word);

  // traffic
  Traffic traffic;
  uint64_t uplink_up = ~0ull;
  bool traffic_in_reset = true;

  // random source and flows
  std::mt19937_64 rng;
  uint64_t rand64() { return rng(); }
  uint32_t rand_below(uint32_t limit) { return limit ? static_cast<uint32_t>(rng() % limit) : 0; }
  bool     chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  Key      random_key();
  Flow     new_flow(int lane, const std::vector<uint8_t>& groups, uint16_t leaves);

  // checks
  void fail(const std::string& text);
  int  errors() const { return errors_; }
  bool finish(const char* test_name);

  int64_t cycle() const { return cycle_; }
  bool in_reset() const { return cycle_ < 0; }
  asl::Model& model() { return *model_; }
  const Stats& stats() const { return stats_; }
  bool cong() const { return cong_; }
  bool flowlet() const { return flowlet_; }

  // pick requests held on their lane until accepted; a stamp of -1 is drawn
  // at random
  void queue_pick(int lane, uint16_t leaf, uint8_t uplink, int stamp = -1);
  size_t picks_queued(int lane) const { return pick_queue_[lane].size(); }
  uint8_t pick_accepted() const { return pick_accepted_; }

  // optional per-response hook for tests: lane, design word and the model's trace
  std::function<void(Env&, int lane, uint32_t word, const asl::PickTrace*)> on_response;

  // optional per-decision hook for tests
  std::function<void(Env&, int lane, const asl::DescTrace&, uint8_t uplink, uint8_t kind)>
      on_decision;

  int64_t watchdog = 2000000;
  int report_limit = 40;

 private:
  void drive(const CycleIn& in);
  void check_pick_ready(CycleIn& in);
  void check_outputs();
  void check_decision_invariants(int lane, int64_t t, uint8_t uplink, uint8_t kind);
  void record_cycle(const CycleIn& in);
  uint64_t snapshot_at(int64_t c) const;
  bool uplink_down_between(int uplink, int64_t from, int64_t to) const;
  bool status_change_between(int64_t from, int64_t to) const;
  bool weight_change_between(int64_t from, int64_t to) const;

  VerilatedContext* context_;
  std::unique_ptr<Vasl_top> top_;
  std::unique_ptr<asl::Model> model_;
  bool cong_, flowlet_;
  int64_t cycle_ = -1000;
  int64_t sim_cycles_ = 0;
  int errors_ = 0;
  int reported_ = 0;
  Stats stats_;

  // APB driver
  int apb_state_ = 0;  // 0 idle, 1 setup, 2 access
  int64_t apb_setup_ = -1;
  bool apb_queued_ = false;
  bool apb_write_ = false;
  uint16_t apb_addr_ = 0;
  uint32_t apb_wdata_ = 0;
  uint8_t apb_strb_ = 0xF;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_err_ = false;
  int64_t apb_wait_ = 0;

  // independent history for the invariants
  static constexpr int kHist = 1 << 12;
  std::vector<uint64_t> snap_hist_;     // uplink_up & ~admin per cycle
  std::vector<uint8_t> valid_hist_;     // desc_valid per cycle
  std::vector<int64_t> ns_hist_ = std::vector<int64_t>(kHist, 0);
  std::vector<uint32_t> q_hist_ = std::vector<uint32_t>(kHist, 6);
  uint64_t admin_ = 0;
  int64_t admin_effective_ = 0;
  uint64_t admin_next_ = 0;
  std::vector<std::vector<std::pair<int64_t, int64_t>>> down_spans_;  // per uplink
  std::vector<int64_t> status_changes_;
  std::vector<int64_t> init_starts_;
  std::vector<std::pair<int64_t, int>> commit_cycles_;
  std::vector<std::pair<int64_t, uint32_t>> gap_raises_;
  asl::WeightRegs weight_seen_{};
  std::vector<int64_t> weight_changes_;  // first cycle of each new vector
  uint32_t gap_seen_ = 16;
  uint64_t last_snap_ = ~0ull;

  // pick driver
  std::array<std::deque<PickRequest>, asl::kLanes> pick_queue_;
  std::array<bool, asl::kLanes> pick_from_queue_{};
  std::array<int16_t, asl::kLanes> pick_stamp_held_{-1, -1, -1, -1};
  uint8_t pick_accepted_ = 0;

  struct LastDecision {
    int64_t t;
    uint64_t ns;
    uint8_t uplink;
    uint8_t kind;
    uint8_t group;
    bool tracked;
    uint8_t cls;
  };
  std::map<FlowKey, LastDecision> flows_;
};

std::string hex(uint64_t value);

}  // namespace tb
