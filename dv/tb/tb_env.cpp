// ============================================================================
// tb_env.cpp : top-level testbench environment for asl_top
// ============================================================================
#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <limits>

#include "Vasl_top.h"
#include "tb_vpi.h"
#include "verilated.h"

namespace tb {

using asl::kLanes;
using asl::kLatency;
using asl::kUplinks;
namespace reg = asl::reg;

std::string hex(uint64_t value) {
  char text[32];
  snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// -------------------------------------------------------------- construction
Env::Env(VerilatedContext* context, bool cong, bool flowlet, uint64_t seed)
    : rng(seed),
      context_(context),
      top_(new Vasl_top(context)),
      model_(new asl::Model(cong, flowlet)),
      cong_(cong),
      flowlet_(flowlet),
      snap_hist_(kHist, ~0ull),
      valid_hist_(kHist, 0),
      down_spans_(kUplinks) {
  weight_seen_.fill(asl::kWeightReset);
  top_->clk   = 0;
  top_->rst_n = 1;
  top_->eval();
}

Env::~Env() { top_->final(); }

void Env::fail(const std::string& text) {
  errors_++;
  if (reported_ < report_limit) {
    printf("ERROR cycle %lld: %s\n", static_cast<long long>(cycle_), text.c_str());
    reported_++;
  } else if (reported_ == report_limit) {
    printf("ERROR further errors not printed\n");
    reported_++;
  }
}

Key Env::random_key() {
  Key key;
  for (auto& word : key.word) word = static_cast<uint32_t>(rng());
  return key;
}

Flow Env::new_flow(int lane, const std::vector<uint8_t>& groups, uint16_t leaves) {
  Flow flow;
  flow.key   = random_key();
  flow.group = groups[rand_below(static_cast<uint32_t>(groups.size()))];
  flow.leaf  = static_cast<uint16_t>(rand_below(leaves));
  flow.lane  = lane;
  return flow;
}

// -------------------------------------------------------------- reset
void Env::assert_reset_now() {
  top_->clk   = 0;
  top_->rst_n = 0;
  top_->eval();

  // At power-up the random state may already hold the internal reset low, so
  // no edge reaches the output registers until the first clock edge.
  if (cycle_ == -1000 && sim_cycles_ == 0) return;
  if (top_->dec_valid || top_->rsp_valid || top_->pready || top_->pick_ready || top_->irq)
    fail("outputs not low right after asynchronous reset assertion: dec_valid=" +
         hex(top_->dec_valid) + " rsp_valid=" + hex(top_->rsp_valid) + " pready=" +
         hex(top_->pready) + " pick_ready=" + hex(top_->pick_ready) + " irq=" + hex(top_->irq));
}

void Env::reset(int low_cycles) {
  assert_reset_now();
  apb_state_  = 0;
  apb_queued_ = false;

  // A unit's reset stage that powers up at 1 behind a synchronizer that
  // powers up at 0 sees no falling edge, so it is cleared only by the first
  // clock edge, where silicon clears it at once. The checkers are held off
  // over that one edge of the power-up reset.
  const bool power_up   = sim_cycles_ == 0;
  const bool asserts_on = context_->assertOn();
  for (int i = 0; i < low_cycles; i++) {
    cycle_ = -1000;
    if (power_up && i == 0) context_->assertOn(false);
    tick();
    if (power_up && i == 0) context_->assertOn(asserts_on);
  }

  // release between edges, then the synchronizer and the unit stage
  top_->rst_n = 1;
  top_->eval();
  model_.reset(new asl::Model(cong_, flowlet_));
  for (auto& queue : pick_queue_) queue.clear();
  pick_stamp_held_.fill(-1);
  flows_.clear();
  std::fill(snap_hist_.begin(), snap_hist_.end(), ~0ull);
  std::fill(valid_hist_.begin(), valid_hist_.end(), 0);
  for (auto& spans : down_spans_) spans.clear();
  status_changes_.clear();
  init_starts_.assign(1, 0);
  commit_cycles_.clear();
  gap_raises_.clear();
  gap_seen_ = 16;
  weight_seen_.fill(asl::kWeightReset);
  weight_changes_.clear();
  admin_           = 0;
  admin_next_      = 0;
  admin_effective_ = -1;
  last_snap_       = ~0ull;
  cycle_           = -3;
}

// -------------------------------------------------------------- port drive
void Env::drive(const CycleIn& in) {
  uint32_t valid = 0, tx_valid = 0, arr_valid = 0, pick_valid = 0;
  uint32_t group = 0, uplinks = 0, pick_uplink = 0;
  uint64_t leaf = 0, len = 0, tx_bytes = 0, pick_leaf = 0, pick_stamp = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    const asl::DescIn& desc = in.desc[lane];
    if (desc.valid) valid |= 1u << lane;
    for (int w = 0; w < 4; w++) top_->desc_key[lane * 4 + w] = desc.key.word[w];
    group |= static_cast<uint32_t>(desc.group) << (8 * lane);
    leaf |= static_cast<uint64_t>(desc.leaf & 0x3FF) << (10 * lane);
    len |= static_cast<uint64_t>(desc.len & 0x3FFF) << (14 * lane);

    if (in.tx[lane].valid) tx_valid |= 1u << lane;
    uplinks |= static_cast<uint32_t>(in.tx[lane].uplink & 0x3F) << (6 * lane);
    tx_bytes |= static_cast<uint64_t>(in.tx[lane].bytes & 0x3FFF) << (14 * lane);

    if (in.arr[lane].valid) arr_valid |= 1u << lane;
    top_->arr_shim[lane] = in.arr[lane].shim;

    if (in.pick[lane].valid) pick_valid |= 1u << lane;
    pick_leaf |= static_cast<uint64_t>(in.pick[lane].leaf & 0x3FF) << (10 * lane);
    pick_uplink |= static_cast<uint32_t>(in.pick[lane].uplink & 0x3F) << (6 * lane);
    pick_stamp |= static_cast<uint64_t>(in.pick[lane].stamp & asl::kStampMask) << (asl::kStampBits * lane);
  }
  top_->desc_valid  = valid;
  top_->desc_group  = group;
  top_->desc_leaf   = leaf;
  top_->desc_len    = len;
  top_->uplink_up   = in.uplink_up;
  top_->tx_valid    = tx_valid;
  top_->tx_uplink   = uplinks;
  top_->tx_bytes    = tx_bytes;
  top_->arr_valid   = arr_valid;
  top_->pick_valid  = pick_valid;
  top_->pick_leaf   = pick_leaf;
  top_->pick_uplink = pick_uplink;
  top_->pick_stamp  = pick_stamp;
}

// -------------------------------------------------------------- output checks
void Env::check_outputs() {
  if (cycle_ < 0 && sim_cycles_ == 0) return;
  if (cycle_ < 0) {
    if (top_->dec_valid || top_->rsp_valid || top_->pready || top_->pick_ready || top_->irq)
      fail("output high in reset or its three release cycles: dec_valid=" + hex(top_->dec_valid) +
           " rsp_valid=" + hex(top_->rsp_valid) + " pready=" + hex(top_->pready) +
           " pick_ready=" + hex(top_->pick_ready) + " irq=" + hex(top_->irq));
    return;
  }

  const asl::CycleOut& expect = model_->outputs();
  for (int lane = 0; lane < kLanes; lane++) {
    bool valid     = (top_->dec_valid >> lane) & 1;
    uint8_t uplink = static_cast<uint8_t>((top_->dec_uplink >> (6 * lane)) & 0x3F);
    uint8_t kind   = static_cast<uint8_t>((top_->dec_kind >> (3 * lane)) & 0x7);
    uint16_t stamp = static_cast<uint16_t>((top_->dec_stamp >> (asl::kStampBits * lane)) & asl::kStampMask);
    int64_t t      = cycle_ - kLatency;

    // latency, independent of the model
    bool sent = t >= 0 && ((valid_hist_[t % kHist] >> lane) & 1);
    if (valid != sent)
      fail("lane " + std::to_string(lane) + " decision valid " + std::to_string(valid) +
           " but descriptor 16 cycles before " + std::to_string(sent));

    const asl::Decision& want = expect.dec[lane];
    const asl::DescTrace* trace = want.valid ? model_->trace_of(t, lane) : nullptr;
    if (valid != want.valid) {
      fail("lane " + std::to_string(lane) + " decision valid " + std::to_string(valid) +
           ", model " + std::to_string(want.valid));
    } else if (valid && (uplink != want.uplink || kind != want.kind)) {
      fail("lane " + std::to_string(lane) + " decision uplink " + std::to_string(uplink) +
           " kind " + std::to_string(kind) + ", model uplink " + std::to_string(want.uplink) +
           " kind " + std::to_string(want.kind) + " | " +
           (trace ? asl::describe(*trace) : std::string("no trace")));
    }
    if (valid && want.valid && stamp != want.stamp)
      fail("lane " + std::to_string(lane) + " dec_stamp " + std::to_string(stamp) + ", model " +
           std::to_string(want.stamp) + " | " + (trace ? asl::describe(*trace) : std::string("no trace")));
    if (!valid) continue;
    stats_.decisions++;
    if (want.valid) stats_.stamps_checked++;
    if (trace && trace->adapted) stats_.adapted++;
    if (trace && trace->adapted && trace->gap < trace->gap_reg) stats_.adapted_below++;
    stats_.kinds[kind & 7]++;
    if (trace && trace->tracked) stats_.classes[trace->cls & 3]++;
    if (trace && trace->dependent) stats_.dependent++;
    if (trace && trace->window && trace->cls == asl::kClassStart) stats_.window_starts++;
    if (trace && trace->granted) stats_.granted++;
    check_decision_invariants(lane, t, uplink, kind);
    if (on_decision && trace) on_decision(*this, lane, *trace, uplink, kind);
  }

  for (int lane = 0; lane < kLanes; lane++) {
    bool valid    = (top_->rsp_valid >> lane) & 1;
    uint32_t shim = top_->rsp_shim[lane];
    const asl::PickTrace* pick =
        expect.rsp_valid[lane] ? model_->pick_trace(cycle_ - asl::kPickLatency, lane) : nullptr;
    if (valid != expect.rsp_valid[lane]) {
      fail("lane " + std::to_string(lane) + " pick response valid " + std::to_string(valid) +
           ", model " + std::to_string(expect.rsp_valid[lane]));
    } else if (valid && ((shim ^ expect.rsp[lane]) & expect.rsp_mask[lane])) {
      fail("lane " + std::to_string(lane) + " pick response " + hex(shim) + ", model " +
           hex(expect.rsp[lane]) + " | " + (pick ? asl::describe(*pick) : std::string("no trace")));
    }
    if (!valid) continue;
    stats_.picks++;
    const uint8_t rsp_kind = asl::shim_kind(expect.rsp[lane]);
    if (rsp_kind == asl::kShimStamp)
      stats_.stamps_sent++;
    else if (rsp_kind == asl::kShimReport)
      stats_.reports_sent++;
    else if (rsp_kind != asl::kShimPair)
      stats_.picks_without++;
    else if (expect.rsp_changed[lane])
      stats_.picks_changed++;
    else
      stats_.picks_refresh++;
    if (on_response) on_response(*this, lane, shim, pick);
  }
}

// -------------------------------------------------------------- invariants
uint64_t Env::snapshot_at(int64_t c) const { return snap_hist_[c % kHist]; }

bool Env::uplink_down_between(int uplink, int64_t from, int64_t to) const {
  for (const auto& span : down_spans_[uplink])
    if (span.first <= to && span.second >= from) return true;
  return false;
}

bool Env::status_change_between(int64_t from, int64_t to) const {
  auto it = std::lower_bound(status_changes_.begin(), status_changes_.end(), from);
  return it != status_changes_.end() && *it <= to;
}

bool Env::weight_change_between(int64_t from, int64_t to) const {
  auto it = std::upper_bound(weight_changes_.begin(), weight_changes_.end(), from);
  return it != weight_changes_.end() && *it <= to;
}

void Env::check_decision_invariants(int lane, int64_t t, uint8_t uplink, uint8_t kind) {
  if (kind > asl::kNoPath) {
    fail("lane " + std::to_string(lane) + " undefined kind " + std::to_string(kind));
    return;
  }
  if (kind == asl::kNoPath && uplink != 0) fail("no-path decision with uplink " + std::to_string(uplink));
  if (kind != asl::kNoPath && !((snapshot_at(t + 7) >> uplink) & 1))
    fail("lane " + std::to_string(lane) + " decision for t=" + std::to_string(t) +
         " to uplink " + std::to_string(uplink) + " that was down in its snapshot");

  const asl::DescTrace* trace = model_->trace_of(t, lane);
  if (!trace) return;
  FlowKey flow{lane, trace->key};
  uint64_t ns  = static_cast<uint64_t>(ns_hist_[t % kHist]);
  auto found   = flows_.find(flow);
  if (found != flows_.end()) {
    const LastDecision& prev = found->second;
    bool init_between = false;
    for (int64_t start : init_starts_)
      if (start > prev.t && start <= t) init_between = true;
    bool commit_between = false;
    for (const auto& commit : commit_cycles_)
      if (commit.first >= prev.t && commit.first < t && commit.second == trace->group)
        commit_between = true;
    bool usable = prev.kind != asl::kNoPath && kind != asl::kNoPath && prev.group == trace->group;

    // a gap raised after the previous packet does not cover an idle time
    // already longer than the old gap (section 5.5)
    bool raised_between = false;
    for (const auto& raise : gap_raises_)
      if (raise.first > prev.t && raise.first <= t &&
          ns - prev.ns >= (static_cast<uint64_t>(raise.second) << q_hist_[t % kHist]))
        raised_between = true;

    // reorder invariant
    // the quantum in force when the descriptor was on the pins
    uint64_t limit = static_cast<uint64_t>(trace->gap) << q_hist_[t % kHist];
    if (usable && ns - prev.ns < limit && uplink != prev.uplink) {
      stats_.flow_pairs++;
      // A remap divides by the total weight of the live members, so a new
      // status or weight vector may move a flow that no entry holds: an
      // untracked one or a collision (section 6.4). A tracked start keeps
      // its path in its entry.
      const bool unstored = prev.kind == asl::kRemap && (!prev.tracked || prev.cls == asl::kClassCollision);
      bool excused = init_between || commit_between || raised_between ||
                     uplink_down_between(prev.uplink, prev.t + 7, t + 7) ||
                     (unstored && status_change_between(prev.t + 7, t + 7)) ||
                     (unstored && weight_change_between(prev.t + 7, t + 7));
      if (excused)
        stats_.flow_pairs_excused++;
      else
        fail("reorder: lane " + std::to_string(lane) + " flow moved from uplink " +
             std::to_string(prev.uplink) + " (t=" + std::to_string(prev.t) + ") to " +
             std::to_string(uplink) + " within the gap with its path up (" +
             std::to_string(ns - prev.ns) + " ns apart, gap " + std::to_string(limit) +
             " ns, previous kind " + std::to_string(prev.kind) + " class " + std::to_string(prev.cls) +
             (prev.tracked ? "" : " untracked") + ") | " + asl::describe(*trace));
    } else if (usable && ns - prev.ns < limit) {
      stats_.flow_pairs++;
    }

    // member loss, scoped to flows on their slot member. A slot member that
    // went down and came back may no longer stand on an unsettled lane
    // (section 6.4), so its flows may take the remap path.
    if (usable && !init_between && !commit_between && prev.kind == asl::kHash &&
        !uplink_down_between(prev.uplink, prev.t + 7, t + 7) &&
        (kind == asl::kHash || kind == asl::kRemap) && ((snapshot_at(t + 7) >> prev.uplink) & 1) &&
        (kind != asl::kHash || uplink != prev.uplink))
      fail("member loss: flow on live slot member " + std::to_string(prev.uplink) +
           " moved to " + std::to_string(uplink) + " | " + asl::describe(*trace));
  }
  flows_[flow] = LastDecision{t, ns, uplink, kind, trace->group, trace->tracked, trace->cls};
}

void Env::record_cycle(const CycleIn& in) {
  const int64_t c = cycle_;
  if (admin_effective_ == c) admin_ = admin_next_;
  uint64_t snap          = in.uplink_up & ~admin_;
  snap_hist_[c % kHist]  = snap;
  uint32_t valid = 0;
  for (int lane = 0; lane < kLanes; lane++)
    if (in.desc[lane].valid) valid |= 1u << lane;
  valid_hist_[c % kHist] = static_cast<uint8_t>(valid);

  if (snap != last_snap_) {
    status_changes_.push_back(c);
    for (int m = 0; m < kUplinks; m++) {
      bool was = (last_snap_ >> m) & 1, now = (snap >> m) & 1;
      if (was && !now) down_spans_[m].push_back({c, std::numeric_limits<int64_t>::max()});
      if (!was && now && !down_spans_[m].empty()) down_spans_[m].back().second = c - 1;
    }
    last_snap_ = snap;
  }
}

// -------------------------------------------------------------- pick driver
void Env::queue_pick(int lane, uint16_t leaf, uint8_t uplink, int stamp) {
  uint16_t value = static_cast<uint16_t>(stamp < 0 ? rand_below(1u << asl::kStampBits) : stamp & asl::kStampMask);
  pick_queue_[lane & 3].push_back(PickRequest{static_cast<uint16_t>(leaf & 0x3FF),
                                              static_cast<uint8_t>(uplink & 0x3F), value});
}

// pick_ready against the model, then the model's acceptance
void Env::check_pick_ready(CycleIn& in) {
  uint8_t seen   = static_cast<uint8_t>(top_->pick_ready & 0xF);
  uint8_t expect = cycle_ >= 0 ? model_->pick_ready(in) : 0;
  bool power_up  = cycle_ < 0 && sim_cycles_ == 0;
  if (seen != expect && !power_up) {
    std::string requests;
    for (int lane = 0; lane < kLanes; lane++)
      requests += " lane" + std::to_string(lane) + "=" +
                  (in.pick[lane].valid ? std::to_string(in.pick[lane].leaf) : std::string("-"));
    fail("pick_ready " + hex(seen) + ", model " + hex(expect) + " (rank from lane " +
         std::to_string(cycle_ & 3) + ", requests" + requests + ")");
  }

  pick_accepted_ = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    if (!in.pick[lane].valid) continue;
    if (!((expect >> lane) & 1)) {
      in.pick[lane].valid = false;
      stats_.pick_held++;
      continue;
    }
    pick_accepted_ |= static_cast<uint8_t>(1u << lane);
    pick_stamp_held_[lane] = -1;
    if (pick_from_queue_[lane]) pick_queue_[lane].pop_front();
  }
  if (cycle_ < 0) {
    for (auto& pick : in.pick) pick.valid = false;
    pick_accepted_ = 0;
    return;
  }
  for (int lane = 0; lane < kLanes; lane++) {
    if (!((pick_accepted_ >> lane) & 1)) continue;
    int same = 0;
    for (int other = 0; other < kLanes; other++)
      if (((pick_accepted_ >> other) & 1) && in.pick[other].leaf == in.pick[lane].leaf) same++;
    if (same >= 2 && lane == __builtin_ctz(pick_accepted_)) stats_.pick_shared++;
    if (same == 4 && lane == 0) stats_.pick_four++;
  }
}

// -------------------------------------------------------------- one cycle
void Env::tick() {
  check_outputs();

  CycleIn in;
  in.uplink_up = uplink_up;
  if (traffic && (cycle_ >= 0 || traffic_in_reset)) traffic(*this, in);

  // APB master
  if (apb_state_ == 0 && apb_queued_) {
    apb_state_  = 1;
    apb_queued_ = false;
    apb_wait_   = 0;
    apb_setup_  = cycle_;
  } else if (apb_state_ == 1) {
    apb_state_ = 2;
  }
  top_->psel    = apb_state_ != 0;
  top_->penable = apb_state_ == 2;
  top_->pwrite  = apb_write_;
  top_->paddr   = apb_addr_;
  top_->pwdata  = apb_write_ ? apb_wdata_ : static_cast<uint32_t>(rng());
  top_->pstrb   = apb_write_ ? apb_strb_ : 0;
  top_->pprot   = static_cast<uint8_t>(rng() & 7);
  for (int lane = 0; lane < kLanes; lane++) {
    pick_from_queue_[lane] = !in.pick[lane].valid && !pick_queue_[lane].empty();
    if (!pick_from_queue_[lane]) continue;
    in.pick[lane].valid  = true;
    in.pick[lane].leaf   = pick_queue_[lane].front().leaf;
    in.pick[lane].uplink = pick_queue_[lane].front().uplink;
    in.pick[lane].stamp  = static_cast<int16_t>(pick_queue_[lane].front().stamp);
  }

  // a request without a stamp keeps a random one until it is accepted
  for (int lane = 0; lane < kLanes; lane++) {
    asl::PickIn& pick = in.pick[lane];
    if (!pick.valid) {
      pick_stamp_held_[lane] = -1;
      if (pick.stamp < 0) pick.stamp = 0;
      continue;
    }
    if (pick.stamp < 0) {
      if (pick_stamp_held_[lane] < 0) pick_stamp_held_[lane] = static_cast<int16_t>(rand_below(1u << asl::kStampBits));
      pick.stamp = pick_stamp_held_[lane];
    }
    pick.stamp             = static_cast<int16_t>(pick.stamp & asl::kStampMask);
    pick_stamp_held_[lane] = pick.stamp;
  }
  drive(in);
  top_->eval();
  check_pick_ready(in);

  bool completed = false;
  if (apb_state_ == 2 && top_->pready) {
    completed        = true;
    apb_rdata_       = top_->prdata;
    apb_err_         = top_->pslverr;
    in.apb.done      = cycle_ >= 0;
    in.apb.write     = apb_write_;
    in.apb.addr      = apb_addr_;
    in.apb.wdata     = apb_wdata_;
    in.apb.strb      = apb_strb_;
    in.apb.observed_err = apb_err_;
    in.apb.observed_rdata = apb_rdata_;
    in.apb.setup        = apb_setup_;
  } else if (apb_state_ == 2 && ++apb_wait_ > 2000) {
    fail("APB access to " + hex(apb_addr_) + " waited 2000 cycles for pready");
    apb_setup_ = -1;
    apb_state_ = 0;
    apb_done_  = true;
    apb_err_   = true;
  }

  if (cycle_ >= 0) {
    ns_hist_[cycle_ % kHist] = static_cast<int64_t>(model_->now_ns());
    q_hist_[cycle_ % kHist]  = model_->quantum();
    asl::ApbExpect expect = model_->step(in);
    if (cycle_ == model_->last_init() && (init_starts_.empty() || init_starts_.back() != cycle_))
      init_starts_.push_back(cycle_);
    if (completed) {
      stats_.apb_reads += apb_write_ ? 0 : 1;
      if (expect.err_known && expect.err != apb_err_)
        fail(std::string(apb_write_ ? "write " : "read ") + hex(apb_addr_) + " pslverr " +
             std::to_string(apb_err_) + ", model " + std::to_string(expect.err));
      if (!apb_write_ && ((apb_rdata_ ^ expect.rdata) & expect.rdata_mask))
        fail("read " + hex(apb_addr_) + " returned " + hex(apb_rdata_) + ", model " +
             hex(expect.rdata) + " under mask " + hex(expect.rdata_mask));
      if (!apb_write_ && expect.ranged && (apb_rdata_ < expect.rdata_low || apb_rdata_ > expect.rdata_high))
        fail("read " + hex(apb_addr_) + " returned " + std::to_string(apb_rdata_) + ", model " +
             std::to_string(expect.rdata_low) + " to " + std::to_string(expect.rdata_high));
      stats_.apb_checked_bits += __builtin_popcount(expect.rdata_mask);

      // wait states of section 9.1: none for a write, one for a read, two
      // for SKEW_INFO, and at least one for WIN_DATA
      if (apb_setup_ >= 0) {
        int64_t waits = cycle_ - apb_setup_ - 1;
        int64_t want  = apb_write_ ? 0 : (apb_addr_ == reg::kSkewInfo ? 2 : 1);
        bool reduced_info = !cong_ && apb_addr_ == reg::kSkewInfo && !apb_write_;
        if (apb_addr_ == reg::kWinData ? waits < want : (waits != want && !reduced_info))
          fail(std::string(apb_write_ ? "write " : "read ") + hex(apb_addr_) + " took " +
               std::to_string(waits) + " wait states, expected " + std::to_string(want));
      }

      // bookkeeping the harness keeps for itself
      if (apb_write_ && !apb_err_) {
        uint32_t bytes = 0;
        for (int i = 0; i < 4; i++)
          if ((apb_strb_ >> i) & 1) bytes |= 0xFFu << (8 * i);
        if (apb_addr_ == reg::kAdminLo || apb_addr_ == reg::kAdminHi) {
          uint64_t base  = admin_effective_ > cycle_ ? admin_next_ : admin_;
          uint64_t mask  = apb_addr_ == reg::kAdminLo ? uint64_t{bytes} : uint64_t{bytes} << 32;
          uint64_t value = apb_addr_ == reg::kAdminLo ? uint64_t{apb_wdata_}
                                                      : uint64_t{apb_wdata_} << 32;
          admin_next_      = (base & ~mask) | (value & mask);
          admin_effective_ = cycle_ + 1;
        }
        if (apb_addr_ == reg::kGap) {
          uint32_t value = ((gap_seen_ & ~bytes) | (apb_wdata_ & bytes)) & 0xFFF;
          if (value > gap_seen_) gap_raises_.push_back({cycle_, gap_seen_});
          gap_seen_ = value;
        }
        if (apb_addr_ == reg::kCommit) commit_cycles_.push_back({cycle_, apb_wdata_ & 0xFF});
        if (asl::weight_reg_index(apb_addr_) >= 0 && !(apb_addr_ & 3)) {
          uint32_t& stored = weight_seen_[asl::weight_reg_index(apb_addr_)];
          uint32_t value   = asl::weight_stored((stored & ~bytes) | (apb_wdata_ & bytes));
          if (value != stored) weight_changes_.push_back(cycle_ + 1);
          stored = value;
        }
      }
      if (apb_write_ && apb_addr_ == reg::kCommit && apb_err_) stats_.commits_refused++;
      if (!apb_write_ && !apb_err_ && apb_addr_ == reg::kCommitStat && !(apb_rdata_ & 1))
        model_->note_commit_idle();
      if (!apb_write_ && !apb_err_ && apb_addr_ == reg::kStatus && !(apb_rdata_ & 2))
        model_->note_commit_idle();
    }
    record_cycle(in);
  }
  if (completed) {
    apb_state_ = 0;
    apb_done_  = true;
    apb_setup_ = -1;
  }

  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  if (cycle_ > -1000) cycle_++;
  if (++sim_cycles_ > watchdog) {
    printf("ERROR cycle watchdog expired after %lld cycles\n", static_cast<long long>(sim_cycles_));
    printf("TEST FAIL watchdog\n");
    fflush(stdout);
    exit(1);
  }
}

void Env::run(int64_t cycles) {
  for (int64_t i = 0; i < cycles; i++) tick();
}

void Env::run_release() {
  while (cycle_ < 0 && cycle_ > -1000) tick();
}

// -------------------------------------------------------------- APB helpers
void Env::apb_start(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
  apb_queued_ = true;
  apb_write_  = write;
  apb_addr_   = addr;
  apb_wdata_  = data;
  apb_strb_   = strb;
  apb_done_   = false;
}

uint32_t Env::apb_read(uint16_t addr, bool* err) {
  while (apb_busy()) tick();
  apb_start(false, addr, 0, 0);
  while (!apb_done_) tick();
  if (err) *err = apb_err_;
  return apb_rdata_;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strb) {
  while (apb_busy()) tick();
  apb_start(true, addr, data, strb);
  while (!apb_done_) tick();
  return !apb_err_;
}

void Env::write_group_shadow(int group, const std::vector<uint8_t>& slots) {
  apb_write(reg::kWinAddr, static_cast<uint32_t>(group) << 8);
  for (int quad = 0; quad < 64; quad++) {
    uint32_t word = 0;
    for (int i = 0; i < 4; i++) word |= static_cast<uint32_t>(slots[quad * 4 + i] & 0x3F) << (8 * i);
    apb_write(reg::kWinData, word);
  }
}

void Env::wait_commit_idle() {
  for (int i = 0; i < 2000; i++) {
    if (!(apb_read(reg::kCommitStat) & 1)) return;
  }
  fail("COMMIT_STAT.busy did not clear");
}

bool Env::commit(int group, int op) {
  wait_commit_idle();
  return apb_write(reg::kCommit, static_cast<uint32_t>(group & 0xFF) | (static_cast<uint32_t>(op) << 8));
}

void Env::program_group(int group, const std::vector<uint8_t>& slots) {
  write_group_shadow(group, slots);
  if (!commit(group, 1)) fail("commit of group " + std::to_string(group) + " refused");
  wait_commit_idle();
}

void Env::wait_init_done() {
  run(2);  // a flush written last cycle starts its init now
  int64_t end = model_->last_init() + asl::kInitCycles;
  while (cycle_ < end) tick();
  if (flowlet_ && (apb_read(reg::kStatus) & 1)) fail("STATUS.INIT_BUSY still set after the init");
}

void Env::set_admin(uint64_t mask) {
  apb_write(reg::kAdminLo, static_cast<uint32_t>(mask));
  apb_write(reg::kAdminHi, static_cast<uint32_t>(mask >> 32));
}

bool Env::flush() { return apb_write(reg::kCmd, 1); }

// -------------------------------------------------------------- weight helpers
bool Env::write_weight_reg(int index, uint32_t value, uint8_t strb) {
  return apb_write(static_cast<uint16_t>(ASL_REG_WEIGHT(index & 7)), value, strb);
}

bool Env::set_weights(const asl::Weights& weights) {
  asl::WeightRegs regs = asl::weight_regs_of(weights);
  bool ok = true;
  for (int i = 0; i < asl::kWeightRegs; i++) ok = write_weight_reg(i, regs[i]) && ok;
  return ok;
}

// The other fields of the register are written back as the model holds them.
bool Env::set_weight(int uplink, int weight) {
  while (apb_busy()) tick();
  const int index = (uplink >> 3) & 7;
  const int shift = 4 * (uplink & 7);
  uint32_t value  = model_->weight_reg(index);
  value = (value & ~(0xFu << shift)) | (static_cast<uint32_t>(weight & 0xF) << shift);
  return write_weight_reg(index, value);
}

void Env::start_weight_write(int index, uint32_t value, uint8_t strb) {
  apb_start(true, static_cast<uint16_t>(ASL_REG_WEIGHT(index & 7)), value, strb);
}

void Env::check_counters(const char* where) {
  printf("counters %s:", where);
  for (int i = 0; i < asl::kNumCounters; i++) {
    uint32_t value = apb_read(static_cast<uint16_t>(reg::kCounters + 4 * i));
    uint32_t low = 0, high = 0;
    printf(" %s=%u", asl::counter_name(i), value);
    bool ranged    = i == asl::kCntFltWrites && model_->counter_range(i, cycle_ - 2, &low, &high);
    if (ranged && low == high)
      printf("(model %u)", low);
    else if (ranged)
      printf("(model %u to %u)", low, high);
    else if (i == asl::kCntScrubOvr && model_->scrub_predicted() && model_->shortest_scrub_span() >= 0)
      printf("(model 0, three age periods at least %lld cycles)",
             static_cast<long long>(model_->shortest_scrub_span()));
    else if (i == asl::kCntScrubOvr && model_->scrub_predicted())
      printf("(model 0, fewer than four epoch advances)");
    else if (i == asl::kCntScrubOvr)
      printf("(unchecked, three age periods within %d cycles at cycle %lld)", asl::kScrubPassCycles,
             static_cast<long long>(model_->scrub_open_at()));
    else if (!model_->counter_settled(i))
      printf("(unchecked)");
  }
  printf("\n");
  apb_read(reg::kIrqStatus);
  for (int i = 0; i < 8; i++) apb_read(static_cast<uint16_t>(reg::kGroupValid0 + 4 * i));
}

// -------------------------------------------------------------- adaptive gap helpers
bool Env::set_ctrl(bool cong_en, bool skew_en, bool adapt_en) {
  uint32_t value = (cong_en ? ASL_CTRL_CONG_EN_MASK : 0u) | (skew_en ? ASL_CTRL_SKEW_EN_MASK : 0u) |
                   (adapt_en ? ASL_CTRL_ADAPT_EN_MASK : 0u);
  return apb_write(reg::kCtrl, value);
}

bool Env::set_stamp_shift(uint32_t shift) { return apb_write(reg::kStampShift, shift); }
bool Env::set_stamp_every(uint32_t every) { return apb_write(reg::kStampEvery, every); }
bool Env::set_skew_window(uint32_t ticks) { return apb_write(reg::kSkewWindow, ticks); }
bool Env::set_skew_classes(uint32_t classes) { return apb_write(reg::kSkewClasses, classes); }
bool Env::set_skew_age(uint32_t windows) { return apb_write(reg::kSkewAge, windows); }
bool Env::set_gap_min(uint32_t quanta) { return apb_write(reg::kGapMin, quanta); }
bool Env::set_gap_margin(uint32_t quanta) { return apb_write(reg::kGapMargin, quanta); }

// The other fields of the register are written back as the model holds them.
bool Env::set_path_class(int tag, int path_class) {
  while (apb_busy()) tick();
  const int index = (tag & 0x3F) / static_cast<int>(ASL_PATH_CLASS_PER_REG);
  const int shift = static_cast<int>(ASL_PATH_CLASS_BITS) * ((tag & 0x3F) % static_cast<int>(ASL_PATH_CLASS_PER_REG));
  uint16_t addr   = static_cast<uint16_t>(ASL_REG_PATH_CLASS(index));
  uint32_t value  = model_->reg_value(addr);
  value = (value & ~(0xFu << shift)) | (static_cast<uint32_t>(path_class & 7) << shift);
  return apb_write(addr, value);
}

bool Env::set_path_classes(const std::array<uint8_t, asl::kUplinks>& classes) {
  bool ok = true;
  for (int i = 0; i < static_cast<int>(ASL_PATH_CLASS_COUNT); i++) {
    uint32_t value = 0;
    for (int j = 0; j < static_cast<int>(ASL_PATH_CLASS_PER_REG); j++)
      value |= static_cast<uint32_t>(classes[i * ASL_PATH_CLASS_PER_REG + j] & 7) << (ASL_PATH_CLASS_BITS * j);
    ok = apb_write(static_cast<uint16_t>(ASL_REG_PATH_CLASS(i)), value) && ok;
  }
  return ok;
}

Env::SkewInfo Env::read_skew_info(uint16_t leaf) {
  apb_write(reg::kSkewLeaf, leaf & ASL_SKEW_LEAF_MASK);
  uint32_t word = apb_read(reg::kSkewInfo);
  SkewInfo info;
  info.report = static_cast<uint8_t>((word & ASL_SKEW_INFO_REPORT_MASK) >> ASL_SKEW_INFO_REPORT_SHIFT);
  info.age    = static_cast<uint8_t>((word & ASL_SKEW_INFO_AGE_MASK) >> ASL_SKEW_INFO_AGE_SHIFT);
  info.gap    = (word & ASL_SKEW_INFO_GAP_MASK) >> ASL_SKEW_INFO_GAP_SHIFT;
  return info;
}

bool Env::read_skew_entry(uint16_t leaf, uint64_t& word) {
  return read_word(skew_window_ram(leaf & 7), (leaf & 0x3FF) >> 3, word);
}

bool Env::read_pointer_word(uint16_t leaf, uint64_t& word) {
  return read_word(pointer_ram(leaf & 7), (leaf & 0x3FF) >> 3, word);
}

bool Env::inject_skew_entry_error(uint16_t leaf, int bit) {
  uint64_t word = 0;
  if (!read_skew_entry(leaf, word)) {
    fail("no VPI access to " + skew_window_ram(leaf & 7));
    return false;
  }
  write_word(skew_window_ram(leaf & 7), (leaf & 0x3FF) >> 3, word ^ (1ull << (bit & 63)));
  model_->inject_skew_entry_error(leaf);
  return true;
}

bool Env::inject_skew_result_error(uint16_t leaf, int bit) {
  if (bit < 11 || bit > 22) {
    fail("result fault bit " + std::to_string(bit) + " outside the checked bits 22:11");
    return false;
  }
  uint64_t word = 0;
  if (!read_pointer_word(leaf, word)) {
    fail("no VPI access to " + pointer_ram(leaf & 7));
    return false;
  }
  write_word(pointer_ram(leaf & 7), (leaf & 0x3FF) >> 3, word ^ (1ull << bit));
  model_->inject_skew_result_error(leaf);
  return true;
}

// -------------------------------------------------------------- end of test
bool Env::finish(const char* test_name) {
  traffic = nullptr;
  uplink_up = ~0ull;
  run(80);
  wait_commit_idle();
  check_counters("at end");
  run(4);
  printf("stats: cycles=%lld decisions=%llu keep=%llu cong=%llu hash=%llu remap=%llu nopath=%llu "
         "hit=%llu start=%llu collision=%llu picks=%llu flow_pairs=%llu excused=%llu "
         "apb_reads=%llu commits_refused=%llu dependent=%llu window_starts=%llu granted=%llu "
         "pick_changed=%llu pick_refresh=%llu pick_without=%llu pick_held=%llu pick_shared=%llu "
         "pick_four=%llu stamps_sent=%llu reports_sent=%llu dec_stamps=%llu adapted=%llu "
         "adapted_below_gap=%llu\n",
         static_cast<long long>(sim_cycles_), (unsigned long long)stats_.decisions,
         (unsigned long long)stats_.kinds[0], (unsigned long long)stats_.kinds[1],
         (unsigned long long)stats_.kinds[2], (unsigned long long)stats_.kinds[3],
         (unsigned long long)stats_.kinds[4], (unsigned long long)stats_.classes[1],
         (unsigned long long)stats_.classes[2], (unsigned long long)stats_.classes[3],
         (unsigned long long)stats_.picks, (unsigned long long)stats_.flow_pairs,
         (unsigned long long)stats_.flow_pairs_excused, (unsigned long long)stats_.apb_reads,
         (unsigned long long)stats_.commits_refused, (unsigned long long)stats_.dependent,
         (unsigned long long)stats_.window_starts, (unsigned long long)stats_.granted,
         (unsigned long long)stats_.picks_changed, (unsigned long long)stats_.picks_refresh,
         (unsigned long long)stats_.picks_without, (unsigned long long)stats_.pick_held,
         (unsigned long long)stats_.pick_shared, (unsigned long long)stats_.pick_four,
         (unsigned long long)stats_.stamps_sent, (unsigned long long)stats_.reports_sent,
         (unsigned long long)stats_.stamps_checked, (unsigned long long)stats_.adapted,
         (unsigned long long)stats_.adapted_below);
  if (context_->gotError()) fail("simulation reported an error");
  if (errors_ == 0) {
    printf("TEST PASS %s\n", test_name);
    return true;
  }
  printf("TEST FAIL %s errors=%d\n", test_name, errors_);
  return false;
}

}  // namespace tb
