// ============================================================================
// gate_block_stim.cpp : stimulus and expected outputs for gate_block
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "asl_model.h"
#include "asl_timebase.h"

namespace {

using asl::kLanes;

// ---------------------------------------------------------------- run shape
constexpr int kResetRows    = 8;
constexpr int kReleaseRows  = 3;
constexpr int kFlexAccess   = 8;   // access cycles a WIN_DATA transfer may wait
constexpr int kIrqSettle    = 4;   // cycles an exact interrupt change may take to reach irq
constexpr int kCommitSettle = 48;  // cycles a commit may take to raise COMMIT_DONE
constexpr int kTileRun      = 5;   // tile reservation run length (section 8.1)
constexpr uint32_t kSentinel = 0xA5;
constexpr int kGapBits      = 12;  // width of GAP and of G
static_assert((1u << kGapBits) - 1 == ASL_GAP_MASK, "gap width out of step");

// ---------------------------------------------------------------- row layout
// Bit offsets of the stimulus row, from bit 0.
constexpr int kStimPprot      = 0;
constexpr int kStimPstrb      = 3;
constexpr int kStimPwdata     = 7;
constexpr int kStimPaddr      = 39;
constexpr int kStimPwrite     = 51;
constexpr int kStimPenable    = 52;
constexpr int kStimPsel       = 53;
constexpr int kStimFlex       = 54;
constexpr int kStimPickUplink = 55;
constexpr int kStimPickLeaf   = 79;
constexpr int kStimPickValid  = 119;
constexpr int kStimArrShim    = 123;
constexpr int kStimArrValid   = 251;
constexpr int kStimTxBytes    = 255;
constexpr int kStimTxUplink   = 311;
constexpr int kStimTxValid    = 335;
constexpr int kStimUplinkUp   = 339;
constexpr int kStimDescLen    = 403;
constexpr int kStimDescLeaf   = 459;
constexpr int kStimDescGroup  = 499;
constexpr int kStimDescKey    = 531;
constexpr int kStimDescValid  = 1043;
constexpr int kStimRstN       = 1047;
constexpr int kStimPickStamp  = 1048;
constexpr int kStimBits       = 1088;  // padded to whole bytes for the end row

// Bit offsets of the expected row. The care bits follow the values.
constexpr int kExpIrq       = 0;
constexpr int kExpPslverr   = 1;
constexpr int kExpPrdata    = 2;
constexpr int kExpPready    = 34;
constexpr int kExpRspShim   = 35;
constexpr int kExpRspValid  = 163;
constexpr int kExpPickReady = 167;
constexpr int kExpDecKind   = 171;
constexpr int kExpDecUplink = 183;
constexpr int kExpDecValid  = 207;
constexpr int kExpDecStamp  = 211;
constexpr int kExpBits      = 247;
constexpr int kExpRowBits   = 496;  // padded to whole bytes for the end row
static_assert(kStimPickStamp + kLanes * asl::kStampBits <= kStimBits && kStimBits % 8 == 0,
              "stimulus row layout out of step");
static_assert(2 * kExpBits <= kExpRowBits && kExpRowBits % 8 == 0, "expected row layout out of step");

// ---------------------------------------------------------------- bit rows
struct Bits {
  std::vector<uint8_t> bit;
  explicit Bits(int width) : bit(static_cast<size_t>(width), 0) {}
  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) bit[static_cast<size_t>(lsb + i)] = (value >> i) & 1;
  }
  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) value |= static_cast<uint64_t>(bit[static_cast<size_t>(lsb + i)]) << i;
    return value;
  }
  std::string hex() const {
    std::string text;
    int digits = static_cast<int>(bit.size() + 3) / 4;
    for (int d = digits - 1; d >= 0; d--) {
      int value = 0;
      for (int i = 0; i < 4; i++) {
        size_t index = static_cast<size_t>(4 * d + i);
        if (index < bit.size() && bit[index]) value |= 1 << i;
      }
      text += "0123456789abcdef"[value];
    }
    return text;
  }
};

struct Row {
  Bits stim{kStimBits};
  Bits expect{kExpRowBits};
  int64_t cycle = 0;
  void want(int lsb, int width, uint64_t value, uint64_t care) {
    expect.set(lsb, width, value & care);
    expect.set(kExpBits + lsb, width, care);
  }
};

// ---------------------------------------------------------------- flows
struct Flow {
  asl::Key key;
  uint8_t  group = 0;
  uint16_t leaf  = 0;
  int64_t  last  = -100000;
};

struct Transfer {
  bool     write = false;
  uint16_t addr  = 0;
  uint32_t data  = 0;
  uint8_t  strb  = 0xF;
  bool     flex  = false;
};

struct Counts {
  uint64_t decisions = 0, responses = 0, reads = 0, reads_checked = 0, read_bits = 0, writes = 0;
  uint64_t kinds[8] = {}, classes[4] = {};
  uint64_t requests = 0, granted = 0, dependent = 0, inherited = 0, window_starts = 0;
  uint64_t picks_changed = 0, picks_refresh = 0, picks_without = 0, pick_held = 0;
  uint64_t arrivals = 0, bad_arrivals = 0, tx = 0, down_decisions = 0;
  uint64_t reserved = 0, reserved_cycles = 0, reserved_tile1_elsewhere = 0;
  int max_tile_run = 0;

  // weighted groups, from the traces and the WEIGHT transfers
  uint64_t remap_unequal = 0, remap_weighted_total = 0;
  uint64_t tied = 0, tied_unequal = 0, tie_run_held = 0, tie_run_ended = 0;
  uint64_t weight_writes = 0, weight_set = 0, weight_zero_field = 0, weight_partial = 0;
  uint64_t weight_reads = 0, weight_reads_checked = 0, weight_straddled = 0;

  // single minima and the tie state carried across them
  uint64_t single = 0, tied_after_single = 0, tied_exposed = 0;

  // adaptive gap: good arrivals and checked responses by payload kind
  uint64_t arrival_kinds[4] = {}, response_kinds[4] = {}, stamp_doubles = 0;
  uint64_t adapted = 0, adapted_below = 0, adapted_min = 0, adapted_clamped = 0, adapted_shifted = 0;
  uint64_t adapt_starts = 0, adapt_hits = 0, clear_hits = 0, rival_collisions = 0;
  uint64_t info_fresh = 0, info_stale = 0, info_unset = 0;

  // Decisions at an adaptive gap of a new flow, and of a followed flow whose
  // class would change with bit k of G flipped, by bit and lane
  std::array<uint64_t, kLanes> adapt_new{};
  std::array<std::array<uint64_t, kLanes>, kGapBits> decisive_set{}, decisive_clear{};
};

// expected data of the last read of one register
struct ReadSeen {
  bool     seen  = false;
  uint32_t value = 0;
  uint32_t mask  = 0;
};

// ---------------------------------------------------------------- writer
class Writer {
 public:
  Writer() : model_(true, true), rng_(2026), skew_rng_(1202) {}

  // one clock cycle, with the traffic callback filling the ports
  void tick();
  void run(int64_t cycles) {
    for (int64_t i = 0; i < cycles; i++) tick();
  }
  void reset_rows();

  // APB, blocking while traffic runs
  void apb_queue(const Transfer& transfer) { apb_pending_.push_back(transfer); }
  void apb_drain() {
    while (apb_state_ != 0 || !apb_pending_.empty()) tick();
  }
  void write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    apb_queue(Transfer{true, addr, data, strb, addr == asl::reg::kWinData});
    apb_drain();
  }
  void read(uint16_t addr) {
    apb_queue(Transfer{false, addr, 0, 0, addr == asl::reg::kWinData});
    apb_drain();
  }
  void write_shadow(int group, int first_quad, const std::vector<uint8_t>& uplinks);
  void commit(int group);

  bool save(const std::string& folder);
  void summary() const;

  std::function<void(Writer&, asl::CycleIn&)> traffic;
  std::mt19937_64& rng() { return rng_; }
  uint32_t below(uint32_t limit) { return limit ? static_cast<uint32_t>(rng_() % limit) : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  asl::Key random_key() {
    asl::Key key;
    for (auto& word : key.word) word = static_cast<uint32_t>(rng_());
    return key;
  }

  // Draws of the adaptive gap stimulus have their own generator, so the
  // phases before it keep their stimulus.
  uint32_t skew_below(uint32_t limit) { return limit ? static_cast<uint32_t>(skew_rng_() % limit) : 0; }

  // a STAMP_SHIFT write that completes in this cycle
  bool stamp_shift_due() const {
    return apb_state_ == 1 && apb_now_.write && !apb_now_.flex && apb_now_.addr == asl::reg::kStampShift;
  }

  // flows whose entry ages are followed, and keys of other flows on their
  // entries, each with its lane
  void add_probe(int lane, const asl::Key& key) { probes_[probe_key(lane, key)] = ProbeState(); }
  void add_rival(int lane, const asl::Key& rival, const asl::Key& owner) {
    rivals_[probe_key(lane, rival)] = probe_key(lane, owner);
  }

  asl::Model& model() { return model_; }
  int64_t cycle() const { return cycle_; }
  uint64_t uplink_up = ~0ull;
  int64_t idle_cycle = -1;  // no descriptor on any lane in this cycle
  std::array<std::deque<asl::PickIn>, kLanes> pick_queue;
  Counts counts;
  ReadSeen tile_ovf_read, tile_rsv_read;
  int failures = 0;

 private:
  void expect_outputs(Row& row, uint8_t ready);
  void note_decisions(int64_t c);
  void note_weight_access(int index, const asl::ApbExpect& expect);
  void note_skew_info(const asl::ApbExpect& expect);
  void note_probe(const asl::DescTrace& trace, const asl::Decision& decision);
  void track_tiles();

  using ProbeKey = std::array<uint32_t, 5>;
  struct ProbeState {
    bool    entry = false;  // the flow owns its entry
    int64_t tq    = 0;      // timestamp of the entry, unwrapped quanta
    uint8_t path  = 0;
  };
  static ProbeKey probe_key(int lane, const asl::Key& key) {
    return {static_cast<uint32_t>(lane), key.word[0], key.word[1], key.word[2], key.word[3]};
  }

  asl::Model model_;
  std::mt19937_64 rng_;
  std::mt19937_64 skew_rng_;
  std::vector<Row> rows_;
  std::map<ProbeKey, ProbeState> probes_;
  std::map<ProbeKey, ProbeKey> rivals_;
  int64_t cycle_ = -kReleaseRows;

  // APB master
  std::deque<Transfer> apb_pending_;
  Transfer apb_now_;
  int apb_state_  = 0;  // 0 idle, 1 setup, 2 access
  int apb_access_ = 0;
  int64_t apb_setup_ = -1;
  size_t apb_first_row_ = 0;

  // interrupt line
  std::vector<uint32_t> pending_;
  int64_t last_commit_ = -100000;

  // tile runs per bank
  std::array<int, 8> bank_run_{};
  std::vector<std::array<int, 2>> tile_bank_;

  // Per tile and group, whether the last choice had a single minimum, and
  // the tie state as it would stand had the single minima changed it
  std::array<std::array<bool, asl::kGroups>, asl::kTiles> after_single_{};
  std::array<std::array<uint8_t, asl::kGroups>, asl::kTiles> moved_pointer_{};
  std::array<std::array<uint8_t, asl::kGroups>, asl::kTiles> moved_count_{};
};

void Writer::reset_rows() {
  for (int i = 0; i < kResetRows; i++) {
    Row row;
    row.cycle = -1000;
    row.stim.set(kStimRstN, 1, 0);
    row.stim.set(kStimUplinkUp, 64, ~0ull);
    row.stim.set(kStimPprot, 3, rng_() & 7);
    row.want(kExpDecValid, 4, 0, 0xF);
    row.want(kExpRspValid, 4, 0, 0xF);
    row.want(kExpPickReady, 4, 0, 0xF);
    row.want(kExpPready, 1, 0, 1);
    row.want(kExpIrq, 1, 0, 1);
    rows_.push_back(row);
  }
}

// ---------------------------------------------------------------- one cycle
void Writer::tick() {
  const int64_t c = cycle_;
  Row row;
  row.cycle = c;

  asl::CycleIn in;
  in.uplink_up = uplink_up;
  if (traffic) traffic(*this, in);
  if (c == idle_cycle)
    for (auto& desc : in.desc) desc.valid = false;

  // Descriptors and picks in the release cycles must not be taken (section 10).
  if (c < 0) {
    for (auto& desc : in.desc) {
      desc.valid = rng_() & 1;
      desc.key   = random_key();
    }
    for (auto& pick : in.pick) {
      pick.valid = rng_() & 1;
      pick.leaf  = static_cast<uint16_t>(rng_() & 0x3FF);
      pick.stamp = static_cast<int16_t>(skew_below(1u << asl::kStampBits));
    }
  }

  // APB master
  if (apb_state_ == 0 && !apb_pending_.empty()) {
    apb_now_ = apb_pending_.front();
    apb_pending_.pop_front();
    apb_state_ = 1;
    apb_setup_ = c;
  } else if (apb_state_ == 1) {
    apb_state_  = 2;
    apb_access_ = 0;
    apb_first_row_ = rows_.size();
  } else if (apb_state_ == 2) {
    apb_access_++;
  }
  bool busy = apb_state_ != 0;
  row.stim.set(kStimPsel, 1, busy);
  row.stim.set(kStimPenable, 1, apb_state_ == 2);
  row.stim.set(kStimPwrite, 1, apb_now_.write);
  row.stim.set(kStimPaddr, 12, apb_now_.addr);
  row.stim.set(kStimPwdata, 32, apb_now_.write ? apb_now_.data : static_cast<uint32_t>(rng_()));
  row.stim.set(kStimPstrb, 4, apb_now_.write ? apb_now_.strb : 0);
  row.stim.set(kStimPprot, 3, rng_() & 7);
  row.stim.set(kStimFlex, 1, busy && apb_now_.flex);
  // A write completes in its first access cycle, a read in its second and a
  // SKEW_INFO read in its third (section 9.1).
  const bool info_read  = !apb_now_.write && apb_now_.addr == asl::reg::kSkewInfo;
  const int last_access = apb_now_.flex ? kFlexAccess - 1 : (apb_now_.write ? 0 : (info_read ? 2 : 1));
  bool done = apb_state_ == 2 && apb_access_ == last_access;
  if (done) {
    in.apb.done  = true;
    in.apb.write = apb_now_.write;
    in.apb.addr  = apb_now_.addr;
    in.apb.wdata = apb_now_.write ? apb_now_.data : 0;
    in.apb.strb  = apb_now_.write ? apb_now_.strb : 0;
    in.apb.setup = apb_setup_;
  }

  // Pick requests wait on their lane until taken, each with the stamp drawn
  // when it was first driven.
  for (int lane = 0; lane < kLanes; lane++) {
    if (in.pick[lane].valid || pick_queue[lane].empty()) continue;
    asl::PickIn& waiting = pick_queue[lane].front();
    if (waiting.stamp < 0) waiting.stamp = static_cast<int16_t>(skew_below(1u << asl::kStampBits));
    in.pick[lane]       = waiting;
    in.pick[lane].valid = true;
  }
  uint8_t ready = model_.pick_ready(in);

  // ports as driven
  for (int lane = 0; lane < kLanes; lane++) {
    const asl::DescIn& desc = in.desc[lane];
    row.stim.set(kStimDescValid + lane, 1, desc.valid);
    for (int w = 0; w < 4; w++)
      row.stim.set(kStimDescKey + 128 * lane + 32 * w, 32,
                   desc.valid ? desc.key.word[w] : static_cast<uint32_t>(rng_()));
    row.stim.set(kStimDescGroup + 8 * lane, 8, desc.valid ? desc.group : rng_() & 0xFF);
    row.stim.set(kStimDescLeaf + 10 * lane, 10, desc.valid ? desc.leaf : rng_() & 0x3FF);
    row.stim.set(kStimDescLen + 14 * lane, 14, desc.valid ? desc.len : rng_() & 0x3FFF);
    row.stim.set(kStimTxValid + lane, 1, in.tx[lane].valid);
    row.stim.set(kStimTxUplink + 6 * lane, 6, in.tx[lane].uplink);
    row.stim.set(kStimTxBytes + 14 * lane, 14, in.tx[lane].bytes);
    row.stim.set(kStimArrValid + lane, 1, in.arr[lane].valid);
    row.stim.set(kStimArrShim + 32 * lane, 32, in.arr[lane].shim);
    row.stim.set(kStimPickValid + lane, 1, in.pick[lane].valid);
    row.stim.set(kStimPickLeaf + 10 * lane, 10, in.pick[lane].leaf);
    row.stim.set(kStimPickUplink + 6 * lane, 6, in.pick[lane].uplink);
    row.stim.set(kStimPickStamp + 9 * lane, 9,
                 in.pick[lane].valid && in.pick[lane].stamp >= 0 ? static_cast<uint32_t>(in.pick[lane].stamp)
                                                                 : skew_below(1u << asl::kStampBits));
  }
  row.stim.set(kStimUplinkUp, 64, in.uplink_up);
  row.stim.set(kStimRstN, 1, 1);

  if (c < 0) {
    // release cycles: nothing is taken
    row.want(kExpDecValid, 4, 0, 0xF);
    row.want(kExpRspValid, 4, 0, 0xF);
    row.want(kExpPickReady, 4, 0, 0xF);
    row.want(kExpPready, 1, 0, 1);
    row.want(kExpIrq, 1, 0, 1);
    rows_.push_back(row);
    cycle_++;
    return;
  }

  expect_outputs(row, ready);

  // accepted picks only reach the model
  for (int lane = 0; lane < kLanes; lane++) {
    if (!in.pick[lane].valid) continue;
    if (!((ready >> lane) & 1)) {
      in.pick[lane].valid = false;
      counts.pick_held++;
      continue;
    }
    if (!pick_queue[lane].empty()) pick_queue[lane].pop_front();
  }
  int stamps = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    if (in.arr[lane].valid) {
      counts.arrivals++;
      const uint32_t shim = in.arr[lane].shim;
      if (asl::shim_version(shim) != asl::kShimVersion) {
        counts.bad_arrivals++;
      } else {
        counts.arrival_kinds[asl::shim_kind(shim)]++;
        if (asl::shim_kind(shim) == asl::kShimStamp) stamps++;
      }
    }
    if (in.tx[lane].valid) counts.tx++;
  }
  if (stamps > 1) counts.stamp_doubles++;

  // The specification does not say which STAMP_SHIFT a stamp of the write's
  // cycle is measured with, so the stimulus must not send one there.
  if (stamps > 0 && done && apb_now_.write && apb_now_.addr == asl::reg::kStampShift) {
    printf("stim: cycle %lld stamp arrival in the cycle of a STAMP_SHIFT write\n", static_cast<long long>(c));
    failures++;
  }

  pending_.push_back(model_.reg_value(asl::reg::kIrqStatus) & model_.reg_value(asl::reg::kIrqEnable));
  asl::ApbExpect expect = model_.step(in);
  rows_.push_back(row);
  track_tiles();

  // APB completion, patched onto the access rows of the transfer
  if (apb_state_ == 2) {
    Row& first = rows_[apb_first_row_];
    if (apb_now_.flex && apb_access_ == 0) first.want(kExpPready, 1, 0, 1);
    if (!apb_now_.flex) rows_.back().want(kExpPready, 1, done ? 1 : 0, 1);
  }
  if (done) {
    const size_t from = apb_now_.flex ? apb_first_row_ : rows_.size() - 1;
    for (size_t r = from; r < rows_.size(); r++) {
      if (expect.err_known) rows_[r].want(kExpPslverr, 1, expect.err, 1);
      if (!apb_now_.write) rows_[r].want(kExpPrdata, 32, expect.rdata, expect.rdata_mask);
    }
    const int weight_index = asl::weight_reg_index(apb_now_.addr);
    if (weight_index >= 0) note_weight_access(weight_index, expect);
    if (apb_now_.write) {
      counts.writes++;
    } else {
      counts.reads++;
      if (expect.rdata_mask) counts.reads_checked++;
      counts.read_bits += static_cast<uint64_t>(__builtin_popcount(expect.rdata_mask));
      if (apb_now_.addr == ASL_REG_CNT_TILE_OVF) tile_ovf_read = ReadSeen{true, expect.rdata, expect.rdata_mask};
      if (apb_now_.addr == ASL_REG_CNT_TILE_RSV) tile_rsv_read = ReadSeen{true, expect.rdata, expect.rdata_mask};
      if (apb_now_.addr == asl::reg::kSkewInfo) note_skew_info(expect);
    }
    if (!expect.err_known) {
      printf("stim: cycle %lld write %03x with PSLVERR not predicted\n", static_cast<long long>(c),
             apb_now_.addr);
      failures++;
    } else if (expect.err) {
      printf("stim: cycle %lld access %03x refused by the model\n", static_cast<long long>(c),
             apb_now_.addr);
      failures++;
    }
    if (apb_now_.write && apb_now_.addr == asl::reg::kCommit) {
      last_commit_ = c;
      idle_cycle   = c + 1;
    }
    apb_state_ = 0;
    apb_setup_ = -1;
  }
  cycle_++;
}

// ---------------------------------------------------------------- expected outputs
void Writer::expect_outputs(Row& row, uint8_t ready) {
  const int64_t c          = cycle_;
  const asl::CycleOut& out = model_.outputs();
  for (int lane = 0; lane < kLanes; lane++) {
    const asl::Decision& dec = out.dec[lane];
    row.want(kExpDecValid + lane, 1, dec.valid, 1);
    row.want(kExpDecUplink + 6 * lane, 6, dec.uplink, dec.valid ? 0x3F : 0);
    row.want(kExpDecKind + 3 * lane, 3, dec.kind, dec.valid ? 0x7 : 0);
    row.want(kExpDecStamp + 9 * lane, 9, dec.stamp, dec.valid ? asl::kStampMask : 0);
    if (dec.valid) counts.decisions++;
    row.want(kExpRspValid + lane, 1, out.rsp_valid[lane], 1);
    row.want(kExpRspShim + 32 * lane, 32, out.rsp[lane], out.rsp_valid[lane] ? out.rsp_mask[lane] : 0);
    if (out.rsp_valid[lane]) {
      counts.responses++;
      const uint8_t kind = asl::shim_kind(out.rsp[lane]);
      const uint32_t kind_bits = 0x3u << asl::kShimKindLsb;
      if ((out.rsp_mask[lane] & kind_bits) == kind_bits) counts.response_kinds[kind]++;
      if (kind == asl::kShimNone)
        counts.picks_without++;
      else if (kind == asl::kShimPair && out.rsp_changed[lane])
        counts.picks_changed++;
      else if (kind == asl::kShimPair)
        counts.picks_refresh++;
    }
  }
  row.want(kExpPickReady, 4, ready, 0xF);
  note_decisions(c);

  // irq follows IRQ_STATUS & IRQ_ENABLE from the cycle after (section 9.3).
  // Left unchecked for a few cycles after any change, and for longer after a
  // commit, whose COMMIT_DONE the model sets in the write cycle.
  bool known = true;
  size_t now = pending_.size();
  for (int back = 0; back <= kIrqSettle && static_cast<size_t>(back) + 1 < now; back++)
    if (pending_[now - 1 - back] != pending_[now - 2 - back]) known = false;
  if (now < 1) known = false;
  if ((model_.reg_value(asl::reg::kIrqEnable) >> asl::kIrqCommitDone) & 1)
    if (c - last_commit_ <= kCommitSettle) known = false;
  uint32_t level = now ? pending_[now - 1] : 0;
  row.want(kExpIrq, 1, level != 0, known ? 1 : 0);
}

// whether every uplink of a set has one weight in the descriptor's vector
bool same_weights(const asl::DescTrace& trace, uint64_t uplinks) {
  int first = -1;
  for (int m = 0; m < asl::kUplinks; m++) {
    if (!((uplinks >> m) & 1)) continue;
    if (first < 0) first = trace.weight_of(m);
    if (trace.weight_of(m) != first) return false;
  }
  return true;
}

// decision statistics from the model's traces
void Writer::note_decisions(int64_t c) {
  const asl::CycleOut& out = model_.outputs();
  for (int lane = 0; lane < kLanes; lane++) {
    if (!out.dec[lane].valid) continue;
    counts.kinds[out.dec[lane].kind & 7]++;
    const asl::DescTrace* trace = model_.trace_of(c - asl::kLatency, lane);
    if (!trace) continue;
    if (trace->tracked && trace->committed) counts.classes[trace->cls & 3]++;
    if (trace->request) counts.requests++;
    if (trace->granted) counts.granted++;
    if (trace->reserved) counts.reserved++;
    if (trace->dependent) counts.dependent++;
    if (trace->wrote_inherited) counts.inherited++;
    if (trace->window && trace->cls == asl::kClassStart) counts.window_starts++;
    if (~trace->snap & trace->members) counts.down_decisions++;

    // adaptive gaps, with the registers as they stand at the decision
    if (trace->adapted) {
      const uint32_t gap_min = model_.reg_value(asl::reg::kGapMin);
      const uint32_t margin  = model_.reg_value(asl::reg::kGapMargin);
      const uint32_t shift   = model_.stamp_shift();
      const uint32_t raw =
          std::max(gap_min, std::min<uint32_t>(4095u, static_cast<uint32_t>(trace->report) << shift) + margin);
      counts.adapted++;
      if (trace->gap < trace->gap_reg) counts.adapted_below++;
      if (trace->gap == gap_min && raw == gap_min && gap_min < trace->gap_reg) counts.adapted_min++;
      if (trace->gap == trace->gap_reg && raw > trace->gap_reg) counts.adapted_clamped++;
      if (shift != 0 && trace->gap < trace->gap_reg) counts.adapted_shifted++;
    }
    note_probe(*trace, out.dec[lane]);

    // remaps and tie choices of the weighted groups
    const uint64_t live = trace->snap & trace->members;
    const asl::Weights taken = asl::weights_of(trace->weight);
    if (taken != model_.weights_at(trace->t) || taken != model_.weights_at(c)) counts.weight_straddled++;
    if (out.dec[lane].kind == asl::kRemap && live) {
      if (!same_weights(*trace, live)) counts.remap_unequal++;
      if (trace->total_weight != __builtin_popcountll(live)) counts.remap_weighted_total++;
    }
    if (out.dec[lane].kind == asl::kCong && __builtin_popcountll(trace->tied) >= 2) {
      counts.tied++;
      if (!same_weights(*trace, trace->tied)) counts.tied_unequal++;
      if (trace->tie_c_after > 0) counts.tie_run_held++;
      if (trace->choice == trace->tie_p_before && trace->tie_c_before > 0 && trace->tie_c_after == 0)
        counts.tie_run_ended++;
    }

    // Tile choices in grant order, with or without a decision that uses
    // them. A tied choice is exposed when it would take another uplink had
    // the single minima since the last tied choice moved the tie state.
    if (trace->tile < 0 || trace->choice < 0) continue;
    const int tile     = trace->tile & 1;
    bool& after_single = after_single_[tile][trace->group];
    uint8_t& pointer   = moved_pointer_[tile][trace->group];
    uint8_t& run       = moved_count_[tile][trace->group];
    const bool cong    = out.dec[lane].kind == asl::kCong;
    const int chosen   = trace->choice;
    if (__builtin_popcountll(trace->tied) == 1) {
      if (cong) counts.single++;
      const int next = chosen == pointer ? run + 1 : 1;
      if (next >= trace->weight_of(chosen)) {
        pointer = static_cast<uint8_t>((chosen + 1) % asl::kUplinks);
        run     = 0;
      } else {
        pointer = static_cast<uint8_t>(chosen);
        run     = static_cast<uint8_t>(next);
      }
      after_single = true;
      continue;
    }
    if (cong && after_single) {
      counts.tied_after_single++;
      int moved = -1;
      for (int i = 0; i < asl::kUplinks && moved < 0; i++)
        if ((trace->tied >> ((pointer + i) % asl::kUplinks)) & 1) moved = (pointer + i) % asl::kUplinks;
      if (moved != chosen) counts.tied_exposed++;
    }
    pointer      = trace->tie_p_after;
    run          = trace->tie_c_after;
    after_single = false;
  }
}

// Entry ages of the followed flows. The entry of a flow holds the timestamp
// of its last write, so its age at a later descriptor of the flow is the
// difference of their timestamps. An entry is fresh up to G + 1 and held up
// to GAP + 1. A start whose age lies above G + 1 and at most GAP + 1 would
// have been a hit under GAP, and a hit with ADAPT_EN clear whose age lies
// above one more than the gap that the fresh report would give would have
// been a start with ADAPT_EN set.
void Writer::note_probe(const asl::DescTrace& trace, const asl::Decision& decision) {
  if (!trace.tracked || !trace.committed) return;
  const ProbeKey key = probe_key(trace.lane, trace.key);

  // another flow on a followed entry, judged against GAP
  auto rival = rivals_.find(key);
  if (rival != rivals_.end()) {
    auto owner = probes_.find(rival->second);
    if (owner == probes_.end() || !owner->second.entry) return;
    const int64_t age = trace.tq - owner->second.tq;
    if (trace.cls == asl::kClassCollision && trace.adapted && age > trace.gap + 1 && age <= trace.gap_reg + 1)
      counts.rival_collisions++;
    return;
  }

  auto found = probes_.find(key);
  if (found == probes_.end()) return;
  ProbeState& state = found->second;
  const int64_t age = trace.tq - state.tq;
  const bool live   = state.entry && ((trace.snap & trace.members) >> state.path & 1);

  // A bit of G is decisive when flipping it moves G + 1 across the age. Only
  // classes that agree with the age are counted.
  if (trace.adapted && !state.entry) counts.adapt_new[trace.lane]++;
  if (trace.adapted && live && trace.cls == (age <= trace.gap + 1 ? asl::kClassHit : asl::kClassStart)) {
    for (int bit = 0; bit < kGapBits; bit++) {
      const int64_t flipped = trace.gap ^ (1u << bit);
      if ((age <= trace.gap + 1) == (age <= flipped + 1)) continue;
      if ((trace.gap >> bit) & 1)
        counts.decisive_set[bit][trace.lane]++;
      else
        counts.decisive_clear[bit][trace.lane]++;
    }
  }
  if (live && age <= trace.gap_reg + 1) {
    if (trace.adapted && age > trace.gap + 1 && trace.cls == asl::kClassStart) counts.adapt_starts++;
    if (trace.adapted && trace.gap < trace.gap_reg && age <= trace.gap + 1 && trace.cls == asl::kClassHit)
      counts.adapt_hits++;
    const uint32_t would = asl::adapted_gap(trace.gap_reg, trace.report, model_.stamp_shift(),
                                            model_.reg_value(asl::reg::kGapMin),
                                            model_.reg_value(asl::reg::kGapMargin));
    if (!trace.adapted && !model_.adapt_en() && model_.report_fresh(trace.leaf) && age > would + 1 &&
        trace.cls == asl::kClassHit)
      counts.clear_hits++;
  }
  if (trace.cls == asl::kClassHit || trace.wrote) {
    state.entry = true;
    state.path  = decision.uplink;
  }
  if (trace.wrote) state.tq = trace.tq;
}

// SKEW_INFO reads under the full mask, fresh with a gap below GAP, stale
// over a stored report, and stale for a leaf never reported
void Writer::note_skew_info(const asl::ApbExpect& expect) {
  const uint32_t fields = ASL_SKEW_INFO_REPORT_MASK | ASL_SKEW_INFO_AGE_MASK | ASL_SKEW_INFO_GAP_MASK;
  if ((expect.rdata_mask & fields) != fields) return;
  const uint32_t age = (expect.rdata & ASL_SKEW_INFO_AGE_MASK) >> ASL_SKEW_INFO_AGE_SHIFT;
  const uint32_t gap = (expect.rdata & ASL_SKEW_INFO_GAP_MASK) >> ASL_SKEW_INFO_GAP_SHIFT;
  const uint16_t leaf = static_cast<uint16_t>(model_.reg_value(asl::reg::kSkewLeaf));
  if (age != 0 && gap < model_.gap())
    counts.info_fresh++;
  else if (age == 0 && model_.gap_report(leaf) != 0)
    counts.info_stale++;
  else if (age == 0)
    counts.info_unset++;
}

// WEIGHT transfers, with the register as the model holds it after a write
void Writer::note_weight_access(int index, const asl::ApbExpect& expect) {
  if (!apb_now_.write) {
    counts.weight_reads++;
    if (expect.rdata_mask == 0xFFFFFFFFu) counts.weight_reads_checked++;
    return;
  }
  counts.weight_writes++;
  if (model_.weight_reg(index) != asl::kWeightReset) counts.weight_set++;
  if (apb_now_.strb != 0xF) counts.weight_partial++;
  for (int field = 0; field < asl::kWeightsPerReg; field++)
    if (((apb_now_.strb >> (field / 2)) & 1) && ((apb_now_.data >> (4 * field)) & 0xF) == 0) {
      counts.weight_zero_field++;
      break;
    }
}

// Runs of cycles with both tiles on one from-leaf bank, from the grants in
// the traces. The reservation must end every run at 5 cycles (section 8.1).
void Writer::track_tiles() {
  int64_t t = model_.cycle() - 1 - asl::kTileGrantCycle;
  std::array<int, 2> bank = {-1, -1};
  for (int lane = 0; lane < kLanes && t >= 0; lane++) {
    const asl::DescTrace* trace = model_.trace_of(t, lane);
    if (trace && trace->granted && trace->tile >= 0) bank[trace->tile] = trace->leaf & 7;
  }
  for (int b = 0; b < 8; b++) {
    if (t >= 0 && bank_run_[b] >= kTileRun) {
      counts.reserved_cycles++;
      if (bank[1] >= 0 && bank[1] != b) counts.reserved_tile1_elsewhere++;
    }
    bank_run_[b] = (bank[0] == b && bank[1] == b) ? bank_run_[b] + 1 : 0;
    if (bank_run_[b] > counts.max_tile_run) counts.max_tile_run = bank_run_[b];
  }
}

// ---------------------------------------------------------------- group helpers
void Writer::write_shadow(int group, int first_quad, const std::vector<uint8_t>& uplinks) {
  write(asl::reg::kWinAddr, static_cast<uint32_t>(group << 8) | static_cast<uint32_t>(first_quad));
  for (size_t i = 0; i < uplinks.size(); i += 4) {
    uint32_t word = 0;
    for (size_t k = 0; k < 4 && i + k < uplinks.size(); k++)
      word |= static_cast<uint32_t>(uplinks[i + k] & 0x3F) << (8 * k);
    write(asl::reg::kWinData, word);
  }
}

// Commit with every lane idle in the next cycle, so that busy clears in
// cycle C+10 (section 6.2). COMMIT_STAT is then read and checked as idle.
void Writer::commit(int group) {
  write(asl::reg::kCommit, static_cast<uint32_t>(group) | (1u << 8));
  int64_t clear_by = last_commit_ + 10;
  while (cycle_ < clear_by + 2) tick();
  model_.note_commit_idle();
  read(asl::reg::kCommitStat);
}

// ---------------------------------------------------------------- output files
bool Writer::save(const std::string& folder) {
  std::string stim_name = folder + "/stim.hex", expect_name = folder + "/expect.hex";
  std::string meta_name = folder + "/meta.hex";
  FILE* stim   = fopen(stim_name.c_str(), "w");
  FILE* expect = fopen(expect_name.c_str(), "w");
  FILE* meta   = fopen(meta_name.c_str(), "w");
  if (!stim || !expect || !meta) {
    printf("stim: cannot write into %s\n", folder.c_str());
    return false;
  }
  fprintf(stim, "// Generated by dv/gate/gate_block_stim.cpp, one row a cycle\n");
  fprintf(expect, "// Generated by dv/gate/gate_block_stim.cpp, care bits above values\n");
  for (const Row& row : rows_) {
    fprintf(stim, "%s\n", row.stim.hex().c_str());
    fprintf(expect, "%s\n", row.expect.hex().c_str());
  }
  Bits stim_end(kStimBits), expect_end(kExpRowBits);
  for (int i = 0; i < kStimBits; i += 8) stim_end.set(i, 8, kSentinel);
  for (int i = 0; i < kExpRowBits; i += 8) expect_end.set(i, 8, kSentinel);
  fprintf(stim, "%s\n", stim_end.hex().c_str());
  fprintf(expect, "%s\n", expect_end.hex().c_str());

  fprintf(meta, "// Generated by dv/gate/gate_block_stim.cpp\n");
  fprintf(meta, "%08x\n", 0x67617465u);
  fprintf(meta, "%08x\n", static_cast<unsigned>(rows_.size()));
  fprintf(meta, "%08x\n", static_cast<unsigned>(kResetRows + kReleaseRows));
  fprintf(meta, "%08x\n", static_cast<unsigned>(counts.decisions));
  fprintf(meta, "%08x\n", static_cast<unsigned>(counts.responses));
  fprintf(meta, "%08x\n", static_cast<unsigned>(counts.reads_checked));
  fprintf(meta, "%08x\n", kSentinel);
  fclose(stim);
  fclose(expect);
  fclose(meta);
  return true;
}

void Writer::summary() const {
  uint64_t irq_rows = 0, ready_rows = 0;
  for (const Row& row : rows_) {
    irq_rows += row.expect.get(kExpBits + kExpIrq, 1);
    ready_rows += row.expect.get(kExpBits + kExpPready, 1);
  }
  printf("stim: irq checked in %llu rows, PREADY in %llu rows\n", (unsigned long long)irq_rows,
         (unsigned long long)ready_rows);
  printf("stim: rows=%zu cycles=%lld decisions=%llu responses=%llu reads=%llu (%llu with data checked) "
         "read_bits=%llu writes=%llu\n",
         rows_.size(), static_cast<long long>(cycle_), (unsigned long long)counts.decisions,
         (unsigned long long)counts.responses, (unsigned long long)counts.reads,
         (unsigned long long)counts.reads_checked,
         (unsigned long long)counts.read_bits, (unsigned long long)counts.writes);
  printf("stim: keep=%llu cong=%llu hash=%llu remap=%llu nopath=%llu hit=%llu start=%llu "
         "collision=%llu inherited=%llu window_starts=%llu requests=%llu granted=%llu dependent=%llu "
         "down_member=%llu\n",
         (unsigned long long)counts.kinds[0], (unsigned long long)counts.kinds[1],
         (unsigned long long)counts.kinds[2], (unsigned long long)counts.kinds[3],
         (unsigned long long)counts.kinds[4], (unsigned long long)counts.classes[1],
         (unsigned long long)counts.classes[2], (unsigned long long)counts.classes[3],
         (unsigned long long)counts.inherited, (unsigned long long)counts.window_starts,
         (unsigned long long)counts.requests, (unsigned long long)counts.granted,
         (unsigned long long)counts.dependent, (unsigned long long)counts.down_decisions);
  printf("stim: arrivals=%llu bad_version=%llu tx=%llu pick_changed=%llu pick_refresh=%llu "
         "pick_without=%llu pick_held=%llu tile_run_max=%d reserved_cycles=%llu reserved=%llu "
         "tile1_elsewhere=%llu\n",
         (unsigned long long)counts.arrivals, (unsigned long long)counts.bad_arrivals,
         (unsigned long long)counts.tx, (unsigned long long)counts.picks_changed,
         (unsigned long long)counts.picks_refresh, (unsigned long long)counts.picks_without,
         (unsigned long long)counts.pick_held, counts.max_tile_run, (unsigned long long)counts.reserved_cycles,
         (unsigned long long)counts.reserved, (unsigned long long)counts.reserved_tile1_elsewhere);
  printf("stim: weight_writes=%llu weight_set=%llu weight_zero_field=%llu weight_partial=%llu "
         "weight_reads=%llu (%llu checked) remap_unequal=%llu remap_weighted_total=%llu tied=%llu "
         "tied_unequal=%llu tie_run_held=%llu tie_run_ended=%llu weight_straddled=%llu\n",
         (unsigned long long)counts.weight_writes, (unsigned long long)counts.weight_set,
         (unsigned long long)counts.weight_zero_field, (unsigned long long)counts.weight_partial,
         (unsigned long long)counts.weight_reads, (unsigned long long)counts.weight_reads_checked,
         (unsigned long long)counts.remap_unequal, (unsigned long long)counts.remap_weighted_total,
         (unsigned long long)counts.tied, (unsigned long long)counts.tied_unequal,
         (unsigned long long)counts.tie_run_held, (unsigned long long)counts.tie_run_ended,
         (unsigned long long)counts.weight_straddled);
  printf("stim: single=%llu tied_after_single=%llu tied_exposed=%llu\n", (unsigned long long)counts.single,
         (unsigned long long)counts.tied_after_single, (unsigned long long)counts.tied_exposed);
  printf("stim: arrivals none=%llu pair=%llu stamp=%llu report=%llu stamp_doubles=%llu responses none=%llu "
         "pair=%llu stamp=%llu report=%llu results=%lld\n",
         (unsigned long long)counts.arrival_kinds[0], (unsigned long long)counts.arrival_kinds[1],
         (unsigned long long)counts.arrival_kinds[2], (unsigned long long)counts.arrival_kinds[3],
         (unsigned long long)counts.stamp_doubles, (unsigned long long)counts.response_kinds[0],
         (unsigned long long)counts.response_kinds[1], (unsigned long long)counts.response_kinds[2],
         (unsigned long long)counts.response_kinds[3], static_cast<long long>(model_.skew_results_total()));
  printf("stim: adapted=%llu below_gap=%llu at_gap_min=%llu clamped=%llu shifted=%llu adapt_starts=%llu "
         "adapt_hits=%llu clear_hits=%llu rival_collisions=%llu info_fresh=%llu info_stale=%llu "
         "info_unset=%llu\n",
         (unsigned long long)counts.adapted, (unsigned long long)counts.adapted_below,
         (unsigned long long)counts.adapted_min, (unsigned long long)counts.adapted_clamped,
         (unsigned long long)counts.adapted_shifted, (unsigned long long)counts.adapt_starts,
         (unsigned long long)counts.adapt_hits, (unsigned long long)counts.clear_hits,
         (unsigned long long)counts.rival_collisions, (unsigned long long)counts.info_fresh,
         (unsigned long long)counts.info_stale, (unsigned long long)counts.info_unset);
  uint64_t adapt_new = 0;
  for (uint64_t n : counts.adapt_new) adapt_new += n;
  printf("stim: adapt_new=%llu decisive by G bit, set/clear:", (unsigned long long)adapt_new);
  for (int bit = 0; bit < kGapBits; bit++) {
    uint64_t set = 0, clear = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      set += counts.decisive_set[bit][lane];
      clear += counts.decisive_clear[bit][lane];
    }
    printf(" %d:%llu/%llu", bit, (unsigned long long)set, (unsigned long long)clear);
  }
  printf("\n");
  printf("stim: counters");
  for (int i = 0; i < asl::kNumCounters; i++)
    printf(" %s=%u", asl::counter_name(i), model_.counter(i));
  printf("\n");
}

// ---------------------------------------------------------------- traffic
constexpr int kPool = 24;
const uint16_t kLeaves[] = {5, 13, 21, 42, 58, 77, 99, 130, 151, 200, 333, 404};
constexpr int kLeafCount = sizeof(kLeaves) / sizeof(kLeaves[0]);

struct Scene {
  std::array<std::vector<Flow>, kLanes> pool;
  std::array<std::vector<Flow>, kLanes> rivals;  // same index, other tag
  bool descriptors = false;
  bool events      = false;
  double load      = 0.7;
  double fresh     = 0.04;
  uint64_t group1_uplinks = 0;

  // fresh starts towards one from-leaf bank
  int bank     = -1;
  double stray = 0;  // share of leaves in other banks

  // fresh starts on every lane, over all banks
  bool starts = false;

  // destination leaves of the starts and uplinks of the transmit events,
  // where set, and feedback sent one a cycle in place of the random arrivals
  std::vector<uint16_t> leaves;
  std::vector<uint8_t> loaded;
  std::deque<uint32_t> feedback;

  // Adaptive gap: stamp sources with their clock offsets and path tags, the
  // path class of each tag, reports sent one a cycle, leaves whose picks
  // carry stamps and reports, and the descriptors of followed flows by cycle
  struct StampSource {
    uint16_t leaf   = 0;
    uint16_t offset = 0;
    std::vector<uint8_t> tags;
  };
  std::vector<StampSource> stamp_sources;
  std::array<uint8_t, asl::kUplinks> path_class{};
  std::deque<uint32_t> reports;
  std::vector<uint16_t> pick_leaves;
  std::map<int64_t, std::vector<std::pair<int, Flow>>> planned;

  // Flows sent by timestamp: each waits for its due quantum (at once when
  // -1), and the next idle time then sets the next due quantum.
  struct Timed {
    int lane = 0;
    Flow flow;
    std::deque<int64_t> idles;
    int64_t due = -1;
  };
  std::vector<Timed> timed;
};

Flow make_flow(Writer& writer, uint8_t group) {
  Flow flow;
  flow.key   = writer.random_key();
  flow.group = group;
  flow.leaf  = kLeaves[writer.below(kLeafCount)];
  return flow;
}

// A key whose H0 index equals the flow's and whose tag differs, found by
// search over random keys (seeds are 0 after reset).
Flow make_rival(Writer& writer, const Flow& flow) {
  uint32_t h0 = asl::hash_h0(0, flow.key);
  for (;;) {
    asl::Key key = writer.random_key();
    uint32_t other = asl::hash_h0(0, key);
    if ((other & 0x3FFF) == (h0 & 0x3FFF) && ((other ^ h0) & 0x7FFFC000u)) {
      Flow rival = flow;
      rival.key  = key;
      return rival;
    }
  }
}

uint8_t pick_group(Writer& writer) {
  uint32_t roll = writer.below(100);
  if (roll < 55) return 1;
  if (roll < 95) return 2;
  return 3;  // never committed
}

void fill_pool(Writer& writer, Scene& scene, int lane) {
  scene.pool[lane].clear();
  scene.rivals[lane].clear();
  for (int i = 0; i < kPool; i++) scene.pool[lane].push_back(make_flow(writer, pick_group(writer)));
  for (int i = 0; i < 3; i++) scene.rivals[lane].push_back(make_rival(writer, scene.pool[lane][i]));
}

// A new key on every lane in every cycle, so that every descriptor is a start
// that requests a tile. Half the leaves are those of the arrivals.
void drive_bank(Writer& writer, Scene& scene, asl::CycleIn& in) {
  std::vector<uint16_t> known;
  for (uint16_t leaf : kLeaves)
    if (scene.bank < 0 || (leaf & 7) == scene.bank) known.push_back(leaf);
  for (int lane = 0; lane < kLanes; lane++) {
    if (!scene.leaves.empty()) {
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = writer.random_key();
      desc.group = static_cast<uint8_t>(1 + writer.below(2));
      desc.leaf  = scene.leaves[writer.below(static_cast<uint32_t>(scene.leaves.size()))];
      desc.len   = static_cast<uint16_t>(64 + writer.below(9000));
      continue;
    }
    int bank = scene.bank < 0 ? static_cast<int>(writer.below(8)) : scene.bank;
    if (writer.chance(scene.stray)) bank = (bank + 1 + static_cast<int>(writer.below(7))) & 7;
    uint16_t leaf = static_cast<uint16_t>(bank + 8 * writer.below(128));
    if ((scene.bank < 0 || bank == scene.bank) && !known.empty() && writer.chance(0.5))
      leaf = known[writer.below(static_cast<uint32_t>(known.size()))];
    asl::DescIn& desc = in.desc[lane];
    desc.valid = true;
    desc.key   = writer.random_key();
    desc.group = static_cast<uint8_t>(1 + writer.below(2));
    desc.leaf  = leaf;
    desc.len   = static_cast<uint16_t>(64 + writer.below(9000));
  }
}

// a good arrival from a leaf with one feedback pair
uint32_t feedback_shim(Writer& writer, uint16_t leaf, int uplink, int metric) {
  const uint8_t tag  = static_cast<uint8_t>(writer.below(64));
  const uint8_t cong = static_cast<uint8_t>(writer.below(8));
  return asl::shim_pair(leaf, tag, cong, static_cast<uint8_t>(uplink), static_cast<uint8_t>(metric));
}

void drive_traffic(Writer& writer, Scene& scene, asl::CycleIn& in) {
  const int64_t c = writer.cycle();
  if (scene.descriptors && (scene.bank >= 0 || scene.starts)) {
    drive_bank(writer, scene, in);
  } else if (scene.descriptors) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (!writer.chance(scene.load)) continue;
      Flow* flow = nullptr;
      uint32_t roll = writer.below(1000);
      if (roll < 25) {
        flow = &scene.rivals[lane][writer.below(static_cast<uint32_t>(scene.rivals[lane].size()))];
      } else if (roll < 25 + static_cast<uint32_t>(scene.fresh * 1000)) {
        scene.pool[lane][writer.below(kPool)] = make_flow(writer, pick_group(writer));
        flow = &scene.pool[lane][writer.below(kPool)];
      } else {
        flow = &scene.pool[lane][writer.below(kPool)];
      }
      flow->last = c;
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = flow->key;
      desc.group = flow->group;
      desc.leaf  = flow->leaf;
      desc.len   = static_cast<uint16_t>(64 + writer.below(9000));
    }
  }

  // followed flows take their lanes in their cycles
  auto planned = scene.planned.find(c);
  if (planned != scene.planned.end()) {
    for (const auto& [lane, flow] : planned->second) {
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = flow.key;
      desc.group = flow.group;
      desc.leaf  = flow.leaf;
      desc.len   = static_cast<uint16_t>(64 + writer.skew_below(9000));
    }
    scene.planned.erase(planned);
  }

  // timed flows, the oldest first on each lane
  uint8_t sent = 0;
  const int64_t now = writer.model().quanta();
  for (auto it = scene.timed.begin(); it != scene.timed.end();) {
    if (((sent >> it->lane) & 1) || it->due > now) {
      ++it;
      continue;
    }
    asl::DescIn& desc = in.desc[it->lane];
    desc.valid = true;
    desc.key   = it->flow.key;
    desc.group = it->flow.group;
    desc.leaf  = it->flow.leaf;
    desc.len   = static_cast<uint16_t>(64 + writer.skew_below(9000));
    sent |= static_cast<uint8_t>(1u << it->lane);
    if (it->idles.empty()) {
      it = scene.timed.erase(it);
      continue;
    }
    it->due = now + it->idles.front();
    it->idles.pop_front();
    ++it;
  }
  if (!scene.events) return;

  // transmit events, weighted towards the low members of group 1
  for (int lane = 0; lane < kLanes; lane++) {
    if (!writer.chance(0.8)) continue;
    in.tx[lane].valid  = true;
    in.tx[lane].uplink = static_cast<uint8_t>(writer.chance(0.6) ? 1 + writer.below(1 + 2 * lane)
                                                                 : writer.below(64));
    if (!scene.loaded.empty())
      in.tx[lane].uplink = scene.loaded[writer.below(static_cast<uint32_t>(scene.loaded.size()))];
    in.tx[lane].bytes  = static_cast<uint16_t>(64 + writer.below(16000));
  }

  // Queued feedback goes alone, at most one write a cycle, so that no
  // from-leaf queue overflows.
  const bool fed = !scene.feedback.empty();
  if (fed) {
    const int lane     = static_cast<int>(c % kLanes);
    in.arr[lane].valid = true;
    in.arr[lane].shim  = scene.feedback.front();
    scene.feedback.pop_front();
  }

  // Fabric arrivals from the descriptors' leaves, some with a bad version,
  // most with a feedback pair and the rest without a payload
  static const uint32_t kBadVersions[] = {0, 1, 3};
  for (int lane = 0; lane < kLanes && !fed; lane++) {
    if (!writer.chance(0.3)) continue;
    const uint16_t leaf  = kLeaves[writer.below(kLeafCount)];
    const uint8_t ftag   = static_cast<uint8_t>(1 + writer.below(16));
    const bool bad       = writer.chance(0.03);
    const uint32_t version = bad ? kBadVersions[writer.below(6) % 3] : asl::kShimVersion;
    const uint8_t tag    = static_cast<uint8_t>(writer.below(64));
    const uint8_t cong   = static_cast<uint8_t>(writer.below(8));
    const uint8_t kind   = writer.chance(0.85) ? asl::kShimPair : asl::kShimNone;
    const uint8_t metric = static_cast<uint8_t>(writer.below(8));
    in.arr[lane].valid = true;
    in.arr[lane].shim  = asl::shim_word(leaf, tag, cong, kind,
                                        kind == asl::kShimPair ? asl::pair_payload(ftag, metric) : 0, version);
  }

  // Queued skew reports go one a cycle, and stamps from the sources in about
  // every second cycle, sometimes two in one cycle, each on a lane of its
  // own. A stamp is sent as the sender's clock minus the path delay, which
  // grows with the path class.
  uint8_t taken = 0;
  if (!scene.reports.empty()) {
    const int lane     = static_cast<int>(c % kLanes);
    in.arr[lane].valid = true;
    in.arr[lane].shim  = scene.reports.front();
    scene.reports.pop_front();
    taken |= static_cast<uint8_t>(1u << lane);
  }
  if (!scene.stamp_sources.empty() && !writer.stamp_shift_due() && writer.skew_below(2) == 0) {
    int lane         = static_cast<int>(writer.skew_below(kLanes));
    const int stamps = writer.skew_below(12) == 0 ? 2 : 1;
    for (int sent = 0; sent < stamps; lane = (lane + 1) % kLanes) {
      if ((taken >> lane) & 1) continue;
      const auto& source =
          scene.stamp_sources[writer.skew_below(static_cast<uint32_t>(scene.stamp_sources.size()))];
      const uint8_t tag    = source.tags[writer.skew_below(static_cast<uint32_t>(source.tags.size()))];
      const uint32_t delay = 2u * scene.path_class[tag] + writer.skew_below(2);
      const uint16_t stamp = static_cast<uint16_t>((writer.model().stamp_now() - source.offset - delay) &
                                                   asl::kStampMask);
      in.arr[lane].valid = true;
      in.arr[lane].shim  = asl::shim_stamp(source.leaf, tag, static_cast<uint8_t>(writer.skew_below(8)), stamp);
      taken |= static_cast<uint8_t>(1u << lane);
      sent++;
    }
  }

  // Pick requests, with pairs of one bank on different leaves, so that
  // pick_ready holds some back.
  if (c % 5 == 0) {
    int lane  = static_cast<int>(writer.below(kLanes));
    uint16_t leaf = kLeaves[writer.below(kLeafCount)];
    writer.pick_queue[lane].push_back(asl::PickIn{true, leaf, static_cast<uint8_t>(writer.below(64))});
    if (writer.chance(0.5)) {
      int other = (lane + 1 + static_cast<int>(writer.below(3))) % kLanes;
      uint16_t same_bank = static_cast<uint16_t>((leaf + 8 * (1 + writer.below(20))) & 0x3FF);
      uint16_t pick      = writer.chance(0.5) ? leaf : same_bank;
      writer.pick_queue[other].push_back(asl::PickIn{true, pick, static_cast<uint8_t>(writer.below(64))});
    }
  }

  // picks of the stamp sources, which carry their stamps and reports
  if (!scene.pick_leaves.empty() && c % 5 == 2) {
    const int lane      = static_cast<int>(writer.skew_below(kLanes));
    const uint16_t leaf = scene.pick_leaves[writer.skew_below(static_cast<uint32_t>(scene.pick_leaves.size()))];
    writer.pick_queue[lane].push_back(asl::PickIn{true, leaf, static_cast<uint8_t>(writer.skew_below(64))});
  }
}

// ---------------------------------------------------------------- followed flows
// Idle times in quanta of the adaptive gap phase, against GAP 40 and the
// adapted gaps of 6, 14 and 16 of its reported leaves
constexpr int kShortIdle = 3;
constexpr int kLongIdle  = 24;

// A followed descriptor in the first cycle from `at` in which its lane has
// no other, returning that cycle
int64_t plan(Scene& scene, int lane, int64_t at, const Flow& flow) {
  for (;; at++) {
    auto& list = scene.planned[at];
    bool busy  = false;
    for (const auto& planned : list) busy = busy || planned.first == lane;
    if (!busy) {
      list.push_back({lane, flow});
      return at;
    }
  }
}

// One new flow a lane for each leaf, each with a start, a packet after a
// short idle time, one after a long idle time and one after a short one.
// Flows to the rival leaves then see a flow of another tag on their entry
// after another long idle time. Returns the last planned cycle.
int64_t plan_batch(Writer& writer, Scene& scene, const std::vector<uint16_t>& leaves,
                   const std::vector<uint16_t>& rival_leaves) {
  const int64_t start     = writer.cycle() + 4;
  const double per_quantum = asl::cycles_per_quantum(static_cast<int>(writer.model().quantum()),
                                                     writer.model().reg_value(asl::reg::kClkPeriod));
  const int64_t brief      = static_cast<int64_t>(std::ceil(kShortIdle * per_quantum));
  const int64_t idle       = static_cast<int64_t>(std::ceil(kLongIdle * per_quantum));
  int64_t last        = start;
  int index           = 0;
  for (uint16_t leaf : leaves) {
    for (int lane = 0; lane < kLanes; lane++, index++) {
      Flow flow;
      flow.key   = writer.random_key();
      flow.group = static_cast<uint8_t>(1 + index % 2);
      flow.leaf  = leaf;
      writer.add_probe(lane, flow.key);
      int64_t at = plan(scene, lane, start + 3 * index, flow);
      at         = plan(scene, lane, at + brief, flow);
      at         = plan(scene, lane, at + idle, flow);
      at         = plan(scene, lane, at + brief, flow);
      if (std::find(rival_leaves.begin(), rival_leaves.end(), leaf) != rival_leaves.end()) {
        const Flow rival = make_rival(writer, flow);
        writer.add_rival(lane, rival.key, flow.key);
        at = plan(scene, lane, at + idle, rival);
      }
      last = std::max(last, at);
    }
  }
  return last;
}

}  // namespace

// ---------------------------------------------------------------- scenario
int main(int argc, char** argv) {
  if (argc != 2) {
    printf("usage: %s OUTPUT_FOLDER\n", argv[0]);
    return 2;
  }
  namespace reg = asl::reg;
  Writer writer;
  Scene scene;
  writer.traffic = [&scene](Writer& w, asl::CycleIn& in) { drive_traffic(w, scene, in); };

  writer.reset_rows();
  writer.run(kReleaseRows);

  // setup during the init sweep
  writer.run(4);
  writer.read(reg::kId);
  writer.read(reg::kStatus);
  writer.write(reg::kCtrl, 1);
  writer.write(reg::kLeafId, 0x2B5);
  writer.write(reg::kGap, 4);
  writer.write(reg::kAgePeriod, 2);
  for (int i = 0; i < 7; i++) writer.write(static_cast<uint16_t>(reg::kDreThr0 + 4 * i), 6000u * (i + 1));
  writer.write(reg::kSpeed0, 0x0000E4E4u);
  writer.write(reg::kIrqEnable, 0x7FF);
  writer.read(reg::kIrqEnable);

  // the shadow clear holds WIN_DATA for up to 300 cycles after reset
  while (writer.cycle() < 320) writer.tick();
  std::vector<uint8_t> group1(256), group2(256);
  for (int s = 0; s < 256; s++) {
    group1[s] = static_cast<uint8_t>(1 + (s * 7) % 8);
    group2[s] = static_cast<uint8_t>(41 + (s * 5) % 8);
  }
  writer.write_shadow(1, 0, group1);
  writer.commit(1);
  writer.write_shadow(2, 0, group2);
  writer.commit(2);
  writer.read(reg::kGroupValid0);
  writer.read(reg::kStatus);
  writer.run(kCommitSettle);
  writer.write(reg::kIrqStatus, 1u << asl::kIrqCommitDone);

  // traffic from the last cycles of the init, untracked until cycle 2048
  scene.events = true;
  while (writer.cycle() < 1990) writer.tick();
  for (int lane = 0; lane < kLanes; lane++) fill_pool(writer, scene, lane);
  scene.descriptors = true;
  while (writer.cycle() < 2060) writer.tick();
  writer.read(reg::kStatus);
  writer.read(reg::kIrqStatus);
  writer.run(150);
  writer.write(reg::kIrqStatus, 1u << asl::kIrqInitDone);
  writer.read(reg::kIrqStatus);

  // hits and collisions, then a new pool so that earlier flows restart
  writer.run(500);
  for (int lane = 0; lane < kLanes; lane++) fill_pool(writer, scene, lane);
  writer.run(150);

  // new slots for part of group 1 and a commit with traffic running
  std::vector<uint8_t> moved(32);
  for (int s = 0; s < 32; s++) moved[s] = static_cast<uint8_t>(s % 2 ? 20 : 21);
  writer.write_shadow(1, 8, moved);
  writer.commit(1);
  writer.read(reg::kGroupValid0);
  writer.run(60);
  writer.write(reg::kIrqStatus, 1u << asl::kIrqCommitDone);

  // uplink 3 of group 1 goes down, and uplink 44 of group 2 is taken down
  // by ADMIN_DOWN, then both come back
  writer.run(100);
  writer.uplink_up = ~(1ull << 3);
  writer.run(250);
  writer.write(reg::kAdminHi, 1u << (44 - 32));

  // with the congestion choice off, new flows whose slot member is down remap
  writer.write(reg::kCtrl, 0);
  for (int lane = 0; lane < kLanes; lane++) fill_pool(writer, scene, lane);
  writer.run(250);
  writer.write(reg::kCtrl, 1);
  for (int lane = 0; lane < kLanes; lane++) fill_pool(writer, scene, lane);
  writer.run(150);
  writer.uplink_up = ~0ull;
  writer.write(reg::kAdminHi, 0);
  writer.run(200);

  // Bursts of starts on one bank, which both tiles then read in every cycle
  // until the reservation refuses tile 1. Stray leaves in the later bursts
  // break some runs and meet reserved cycles as the second request.
  for (int burst = 0; burst < 4; burst++) {
    scene.bank  = burst % 2 ? 2 : 5;
    scene.stray = burst < 2 ? 0 : 0.15;
    writer.run(60);
    scene.bank = -1;
    writer.run(40);
  }

  // Weights of 1 to 15 within each group, written under traffic. The first
  // write holds two fields of 0 (stored as 1), and the next two write one
  // byte each. Group 1 holds uplinks 1 to 8, 20 and 21, group 2 41 to 48.
  auto weight_addr = [](int index) { return static_cast<uint16_t>(ASL_REG_WEIGHT(index)); };
  scene.stray = 0;
  writer.write(weight_addr(0), 0x03F84210u);
  writer.write(weight_addr(1), 0xFFFFFF05u, 0x1);
  writer.write(weight_addr(2), 0x00B60000u, 0x4);
  writer.write(weight_addr(5), 0x12F48121u);
  writer.write(weight_addr(6), 0x11111113u);
  writer.read(weight_addr(0));
  writer.read(weight_addr(1));
  writer.read(weight_addr(2));

  // Starts on every lane, so that both tiles choose in every cycle and the
  // tied members of a group run through their weights
  for (int burst = 0; burst < 3; burst++) {
    scene.starts = true;
    writer.run(60);
    scene.starts = false;
    writer.run(40);
    if (burst == 0) writer.write(weight_addr(5), 0x00000300u, 0x2);
  }
  writer.read(weight_addr(5));

  // With the congestion choice off, starts whose slot member is down remap
  // by the weights of the live members. Uplink 5 is written in the middle.
  writer.uplink_up = ~((1ull << 4) | (1ull << 43));
  writer.write(reg::kAdminLo, 1u << 2);
  writer.write(reg::kCtrl, 0);
  for (int burst = 0; burst < 3; burst++) {
    scene.starts = true;
    writer.run(60);
    scene.starts = false;
    writer.run(40);
    if (burst == 1) writer.write(weight_addr(0), 0x00780000u, 0x4);
  }
  writer.read(weight_addr(0));
  writer.write(reg::kCtrl, 1);
  writer.uplink_up = ~0ull;
  writer.write(reg::kAdminLo, 0);
  writer.write(weight_addr(5), 0);
  writer.read(weight_addr(5));
  writer.run(100);

  // Single minima between tied choices of the same group and tile. A decay
  // shift of 0 empties every estimator within 64 cycles, and with a shift of
  // 1 only the loaded uplinks rise again. Each round the single leaves report
  // all spare members but one in each group as congested, and the tied
  // leaves report nothing, so they tie over the spare members by weight.
  const std::vector<uint16_t> single_leaves = {512, 521, 530, 539, 548, 557};
  const std::vector<uint16_t> tied_leaves   = {614, 623, 632, 641};
  std::vector<std::vector<uint8_t>> spare   = {{1, 3, 4, 6, 7, 8, 20}, {47, 48}};
  scene.loaded = {2, 5, 21, 41, 42, 43, 44, 45, 46};
  writer.write(reg::kDreCfg, 0);
  writer.write(weight_addr(0), 0x52241231u);
  writer.write(weight_addr(5), 0x42131211u);
  writer.read(reg::kDreCfg);
  writer.run(70);
  writer.write(reg::kDreCfg, 1);
  scene.leaves = single_leaves;
  scene.leaves.insert(scene.leaves.end(), tied_leaves.begin(), tied_leaves.end());
  for (int round = 0; round < 5; round++) {
    // uplink 7 takes load from the third round
    if (round == 2) {
      scene.loaded.push_back(7);
      spare[0].erase(std::find(spare[0].begin(), spare[0].end(), 7));
    }
    const int low = round % 3 == 2 ? 1 : 0;
    for (size_t i = 0; i < single_leaves.size(); i++) {
      for (const auto& members : spare) {
        const size_t least = (i + static_cast<size_t>(round)) % members.size();
        for (size_t m = 0; m < members.size(); m++) {
          const int metric = m == least ? low : low + 1 + static_cast<int>((m + i + round) % 4);
          scene.feedback.push_back(feedback_shim(writer, single_leaves[i], members[m], metric));
        }
      }
    }
    writer.run(70);
    scene.starts = true;
    writer.run(60);
    scene.starts = false;
    writer.run(20);
  }
  scene.leaves.clear();
  scene.loaded.clear();
  writer.read(weight_addr(0));

  // ---------------------------------------------------------------- adaptive gap
  // Tag p has class (3p + p/8) mod 8. Three stamp sources send on tags of
  // classes 0 to 4 and one on class 6 only, whose windows never hold the
  // three classes a result needs. GAP_MIN 6 and GAP_MARGIN 2 give the
  // reported leaves gaps at GAP_MIN, between GAP_MIN and GAP, and clamped to
  // GAP from a payload above 255.
  constexpr uint32_t kAdaptGap = 40;
  const uint16_t leaf_min = 260, leaf_mid = 269, leaf_clamp = 278, leaf_none = 287, leaf_short = 296;
  const uint32_t skew_on  = ASL_CTRL_CONG_EN_MASK | ASL_CTRL_SKEW_EN_MASK;
  const uint32_t adapt_on = skew_on | ASL_CTRL_ADAPT_EN_MASK;
  auto report = [&writer, &scene](uint16_t leaf, uint16_t skew) {
    scene.reports.push_back(asl::shim_report(leaf, static_cast<uint8_t>(writer.skew_below(64)),
                                             static_cast<uint8_t>(writer.skew_below(8)), skew));
  };
  auto skew_info = [&writer](uint16_t leaf) {
    writer.write(reg::kSkewLeaf, leaf);
    writer.read(reg::kSkewInfo);
  };
  auto finish_batch = [&writer, &scene](int64_t last) {
    while (!scene.planned.empty() || writer.cycle() <= last + asl::kLatency) writer.tick();
  };

  scene.load = 0.5;
  writer.write(reg::kIrqEnable, ASL_IRQ_ALL);
  writer.write(reg::kGap, kAdaptGap);
  for (int tag = 0; tag < asl::kUplinks; tag++) scene.path_class[tag] = static_cast<uint8_t>((3 * tag + tag / 8) % 8);
  for (int index = 0; index < static_cast<int>(ASL_PATH_CLASS_COUNT); index++) {
    uint32_t value = 0;
    for (int field = 0; field < static_cast<int>(ASL_PATH_CLASS_PER_REG); field++)
      value |= static_cast<uint32_t>(scene.path_class[index * ASL_PATH_CLASS_PER_REG + field])
               << (ASL_PATH_CLASS_BITS * field);
    writer.write(static_cast<uint16_t>(ASL_REG_PATH_CLASS(index)), value);
  }
  writer.write(reg::kStampEvery, 4);
  writer.write(reg::kSkewWindow, 1);
  writer.write(reg::kSkewClasses, 3);
  writer.write(reg::kSkewAge, 7);
  writer.write(reg::kGapMin, 6);
  writer.write(reg::kGapMargin, 2);
  writer.read(reg::kSkewClasses);
  writer.read(static_cast<uint16_t>(ASL_REG_PATH_CLASS(5)));
  writer.write(reg::kCtrl, skew_on);

  std::vector<uint8_t> spread_tags, single_tags;
  for (uint8_t tag = 0; tag < asl::kUplinks; tag++) {
    if (scene.path_class[tag] <= 4 && spread_tags.size() < 16) spread_tags.push_back(tag);
    if (scene.path_class[tag] == 6) single_tags.push_back(tag);
  }
  scene.stamp_sources = {{700, 137, spread_tags}, {717, 301, spread_tags}, {734, 455, spread_tags},
                         {751, 60, single_tags}};
  scene.pick_leaves   = {700, 717, 734, 751};

  // two window boundaries of stamps before the reports, so that results are
  // stored and picks carry them
  writer.run(720);
  report(leaf_min, 1);
  report(leaf_mid, 12);
  report(leaf_clamp, 300);
  writer.run(12);
  writer.write(reg::kCtrl, adapt_on);
  skew_info(leaf_min);
  skew_info(leaf_mid);
  skew_info(leaf_clamp);
  skew_info(leaf_none);

  // With ADAPT_EN set the long idle time starts a new flowlet for the
  // leaves whose G lies below it, and a flow of another tag on such an
  // entry still collides. A report written with SKEW_AGE 1 goes stale at
  // the next window boundary.
  int64_t last = plan_batch(writer, scene, {leaf_min, leaf_mid, leaf_clamp, leaf_none}, {leaf_min, leaf_mid});
  writer.write(reg::kSkewAge, 1);
  report(leaf_short, 9);
  writer.run(8);
  writer.write(reg::kSkewAge, 7);
  skew_info(leaf_short);
  finish_batch(last);
  for (uint16_t addr = ASL_REG_CNT_SKEW_SAMPLES; addr <= ASL_REG_CNT_SKEW_PERR; addr += 4) writer.read(addr);
  skew_info(leaf_short);

  // with ADAPT_EN clear and the reports fresh again, the same idle time hits
  writer.write(reg::kCtrl, skew_on);
  report(leaf_min, 1);
  report(leaf_mid, 12);
  report(leaf_clamp, 300);
  writer.run(12);
  skew_info(leaf_mid);
  last = plan_batch(writer, scene, {leaf_min, leaf_mid, leaf_clamp, leaf_none}, {});
  finish_batch(last);

  // A STAMP_SHIFT change leaves every report stale. New reports then count
  // in units of two quanta.
  writer.write(reg::kStampShift, 1);
  skew_info(leaf_min);
  report(leaf_mid, 7);
  report(leaf_min, 1);
  writer.run(12);
  writer.write(reg::kCtrl, adapt_on);
  skew_info(leaf_mid);
  last = plan_batch(writer, scene, {leaf_mid, leaf_min}, {});
  finish_batch(last);
  scene.stamp_sources.clear();
  scene.pick_leaves.clear();

  // ---------------------------------------------------------------- gap bits
  // With GAP_MARGIN 1900 and GAP_MIN 1950 the reports give G of 2047 and
  // 2048, which hold every bit of G set in one and clear in the other, and
  // 1950, 1985 and 2155. A flow idle for exactly G + 1 quanta hits and one
  // idle for G + 2 starts, and each would change class with any set bit of G
  // stuck at 0 or any clear bit stuck at 1.
  //
  // Such ages take about 42,000 cycles at the reset clock period, so
  // CLK_PERIOD is raised while the flows wait, and set to one quantum a
  // cycle while they are sent, which makes every age exact. AGE_PERIOD 0
  // stops the epochs meanwhile, because three age periods of a few dozen
  // cycles would leave SCRUB_OVR unpredicted. A window of 65535 ticks keeps
  // the reports fresh.
  constexpr uint32_t kSlowPeriod = 0x400000;  // 64 ns
  constexpr uint32_t kFastPeriod = 0xFF0000;  // 255 ns
  constexpr int kNearAges        = 40;
  constexpr int kSlowQuanta      = 48;
  const std::vector<std::pair<uint16_t, uint16_t>> gap_leaves = {
      {305, 147}, {314, 148}, {323, 10}, {332, 255}, {341, 85}};
  writer.write(reg::kAgePeriod, 0);
  writer.write(reg::kSkewWindow, 65535);
  writer.write(reg::kStampShift, 0);
  writer.write(reg::kGap, ASL_GAP_MAX);
  writer.write(reg::kGapMin, 1950);
  writer.write(reg::kGapMargin, 1900);
  for (const auto& [leaf, skew] : gap_leaves) report(leaf, skew);
  writer.run(12);
  for (const auto& [leaf, skew] : gap_leaves) skew_info(leaf);
  writer.write(reg::kClkPeriod, kSlowPeriod);

  // Four new flows a leaf on every lane, idle for G + 1, G + 2, a little
  // less than G + 1 and a little more than G + 2, then for three quanta
  int index = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    for (const auto& [leaf, skew] : gap_leaves) {
      const int64_t gap = writer.model().gap_of(leaf);
      const int64_t ages[] = {gap + 1, gap + 2, gap - writer.skew_below(kNearAges),
                              gap + 3 + writer.skew_below(kNearAges)};
      for (int64_t age : ages) {
        Scene::Timed timed;
        timed.lane       = lane;
        timed.flow.key   = writer.random_key();
        timed.flow.group = static_cast<uint8_t>(1 + index++ % 2);
        timed.flow.leaf  = leaf;
        timed.idles      = {age, 3};
        writer.add_probe(lane, timed.flow.key);
        scene.timed.push_back(timed);
      }
    }
  }
  auto waiting_first = [&scene]() {
    for (const auto& timed : scene.timed)
      if (timed.due < 0) return true;
    return false;
  };
  while (waiting_first()) writer.tick();
  writer.write(reg::kClkPeriod, kFastPeriod);
  int64_t first_due = INT64_MAX;
  for (const auto& timed : scene.timed) first_due = std::min(first_due, timed.due);
  while (writer.model().quanta() < first_due - kSlowQuanta) writer.tick();
  writer.write(reg::kClkPeriod, kSlowPeriod);
  while (!scene.timed.empty()) writer.tick();
  writer.run(asl::kLatency);
  writer.write(reg::kClkPeriod, ASL_CLK_PERIOD_RESET);
  writer.write(reg::kAgePeriod, 2);
  scene.load = 0.7;

  // drain, then read back the state and every counter of section 9.2
  scene.descriptors = false;
  scene.events      = false;
  writer.run(100);
  writer.read(reg::kStatus);
  writer.read(reg::kIrqStatus);
  writer.read(reg::kCommitStat);
  writer.read(reg::kGroupValid0);
  for (uint16_t addr = ASL_REG_CNT_DECISIONS0; addr <= ASL_REG_CNT_LAST; addr += 4) writer.read(addr);
  writer.read(reg::kId);
  writer.run(8);

  writer.summary();
  const Counts& counts = writer.counts;
  auto need = [&writer](bool ok, const char* what) {
    if (!ok) {
      printf("stim: stimulus lacks %s\n", what);
      writer.failures++;
    }
  };
  need(counts.classes[asl::kClassHit] > 0, "hits");
  need(counts.classes[asl::kClassStart] > 0, "starts");
  need(counts.classes[asl::kClassCollision] > 0, "collisions");
  need(counts.inherited > 0, "inherited installs");
  need(counts.kinds[asl::kCong] > 0, "congestion decisions");
  need(counts.kinds[asl::kRemap] > 0, "remap decisions");
  need(counts.kinds[asl::kNoPath] > 0, "no-path decisions");
  need(counts.picks_changed > 0 && counts.picks_refresh > 0, "changed and refresh picks");
  need(counts.pick_held > 0, "held pick requests");
  need(counts.bad_arrivals > 0, "bad arrivals");
  need(counts.granted < counts.requests, "refused tile requests");
  need(counts.max_tile_run == kTileRun, "tile runs of the reservation length");
  need(counts.reserved > 0, "reservation refusals");
  need(counts.reserved_tile1_elsewhere > 0, "tile 1 grants on another bank in reserved cycles");
  need(counts.weight_set > 0, "WEIGHT writes of a value other than the reset value");
  need(counts.weight_zero_field > 0 && counts.weight_partial > 0,
       "WEIGHT writes with a field of 0 and a partial PSTRB");
  need(counts.weight_reads_checked > 0, "checked WEIGHT reads");
  need(counts.remap_unequal > 0, "remap decisions among live members of unequal weight");
  need(counts.remap_weighted_total > 0, "remap decisions with a total weight other than the live count");
  need(counts.tied_unequal > 0, "tied congestion choices among members of unequal weight");
  need(counts.tie_run_held > 0 && counts.tie_run_ended > 0, "tie runs held and ended by the run count");
  need(counts.single >= 100, "100 congestion choices with a single minimum");
  need(counts.tied_after_single >= 100, "100 tied choices that follow a single minimum of their group and tile");
  need(counts.tied_exposed >= 50, "50 tied choices whose uplink depends on the single minima leaving the tie state");
  need(counts.arrival_kinds[asl::kShimNone] > 0 && counts.arrival_kinds[asl::kShimPair] > 0 &&
           counts.arrival_kinds[asl::kShimStamp] > 0 && counts.arrival_kinds[asl::kShimReport] > 0,
       "good arrivals of every payload kind");
  need(counts.stamp_doubles > 0, "cycles with two stamp arrivals");
  need(counts.response_kinds[asl::kShimStamp] > 0, "stamp responses");
  need(counts.response_kinds[asl::kShimReport] > 0, "skew report responses");
  need(writer.model().skew_results_total() > 0, "skew results stored by a finished window");
  need(counts.adapted_min > 0 && counts.adapted_clamped > 0 && counts.adapted_shifted > 0,
       "adapted gaps at GAP_MIN, clamped to GAP, and with a STAMP_SHIFT of 1");
  need(counts.adapt_starts > 0, "starts after an idle time above G and at most GAP");
  need(counts.adapt_hits > 0, "hits inside an adapted gap below GAP");
  need(counts.clear_hits > 0, "hits with ADAPT_EN clear after an idle time above the adapted gap");
  need(counts.rival_collisions > 0, "collisions with another flow's entry older than the descriptor's G");
  need(counts.info_fresh > 0, "a fresh SKEW_INFO read with a gap below GAP");
  need(counts.info_stale > 0, "a stale SKEW_INFO read over a stored report");
  auto every_lane = [](const std::array<uint64_t, kLanes>& by_lane) {
    return std::all_of(by_lane.begin(), by_lane.end(), [](uint64_t n) { return n > 0; });
  };
  need(every_lane(counts.adapt_new), "decisions of new flows at an adaptive gap on every lane");
  for (int bit = 0; bit < kGapBits; bit++) {
    const std::string name = "G bit " + std::to_string(bit);
    need(every_lane(counts.decisive_set[bit]), (name + " set and decisive on every lane").c_str());
    need(every_lane(counts.decisive_clear[bit]), (name + " clear and decisive on every lane").c_str());
  }
  auto checked = [](const ReadSeen& read) { return read.seen && read.mask == 0xFFFFFFFFu && read.value != 0; };
  need(checked(writer.tile_ovf_read), "a checked non-zero TILE_OVF read");
  need(checked(writer.tile_rsv_read), "a checked non-zero TILE_RSV read");

  // cross-checks of the model's counters against its traces
  if (counts.max_tile_run > kTileRun) {
    printf("stim: both tiles read one bank for %d cycles in a row\n", counts.max_tile_run);
    writer.failures++;
  }
  if (writer.tile_rsv_read.value != counts.reserved ||
      writer.tile_ovf_read.value != counts.requests - counts.granted) {
    printf("stim: TILE_RSV %u and TILE_OVF %u against %llu reserved and %llu refused in the traces\n",
           writer.tile_rsv_read.value, writer.tile_ovf_read.value, (unsigned long long)counts.reserved,
           (unsigned long long)(counts.requests - counts.granted));
    writer.failures++;
  }
  if (writer.failures) {
    printf("stim: FAIL, %d problems, no files written\n", writer.failures);
    return 1;
  }
  if (!writer.save(argv[1])) return 1;
  printf("stim: written to %s\n", argv[1]);
  return 0;
}
