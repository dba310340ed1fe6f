// ============================================================================
// asl_model_pick.cpp : to-leaf table and pick port of the reference model
// ============================================================================
#include <algorithm>
#include <cstdio>

#include "asl_model.h"

namespace asl {

namespace {

constexpr int kPickRead  = 1;
constexpr int kPickClear = 4;
constexpr int kTolClearFrom = 8;    // init-relative cycles of the table clear
constexpr int kTolClearTo   = 135;
constexpr int kPickKept     = 256;  // finished picks kept for the checkers

}  // namespace

std::string describe(const PickTrace& trace) {
  static const char* const uses[] = {"pair", "stamp", "report", "?"};
  char text[400];
  snprintf(text, sizeof(text),
           "pick accepted=%lld lane=%d leaf=%u uplink=%u stamp=%u read_valid=%d pointer=%u count=%u use=%s "
           "-> %s tag=%u metric=%u parity_error=%d pointer_after=%u cleared=%d cancelled=%d kind=%u payload=%u",
           static_cast<long long>(trace.accepted), trace.lane, trace.leaf, trace.uplink, trace.stamp,
           trace.read_valid, trace.pointer_in, trace.count, uses[trace.use & 3],
           trace.changed ? "changed" : "refresh", trace.tag, trace.metric, trace.bad, trace.pointer_out,
           trace.cleared, trace.cancelled, trace.kind, trace.payload);
  return text;
}

// -------------------------------------------------------------- state access
void Model::tol_clear_all() {
  const size_t entries = static_cast<size_t>(kLeaves) * kUplinks;
  tol_.assign(entries, TolEntry());
  tol_bad_.assign(entries, false);
  choice_.assign(kLeaves, PayloadChoice());
  if (tol_arrival_at_.size() != entries) tol_arrival_at_.assign(entries, -1000);
  for (auto& queue : tol_queue_) queue.clear();
}

uint8_t Model::tol_metric(uint16_t leaf, int tag) const { return tol_[tol_index(leaf, tag)].metric; }
bool Model::tol_change(uint16_t leaf, int tag) const { return tol_[tol_index(leaf, tag)].change; }
uint8_t Model::tol_pointer(uint16_t leaf) const { return choice_[leaf & 0x3FF].stored().pointer; }

int Model::tol_waiting(uint16_t leaf, int tag) const {
  int count = 0;
  for (const TolWrite& write : tol_queue_[tol_queue_of(leaf, tag)])
    if (write.leaf == (leaf & 0x3FF) && write.tag == (tag & 0x3F)) count++;
  return count;
}

void Model::inject_tol_error(uint16_t leaf, int tag) { tol_bad_[tol_index(leaf, tag)] = true; }

void Model::inject_tol_pointer(uint16_t leaf, uint8_t value) {
  choice_[leaf & 0x3FF].stored().pointer = value & 0x3F;
}

const PickTrace* Model::pick_trace(int64_t accepted, int lane) const {
  for (const auto* list : {&picks_, &picks_done_})
    for (const PickTrace& trace : *list)
      if (trace.accepted == accepted && trace.lane == lane) return &trace;
  return nullptr;
}

// -------------------------------------------------------------- ready
// Lanes are ranked from R = c mod 4. A lane is held back by the first
// higher-ranked valid request of its leaf bank when that names another leaf.
uint8_t Model::pick_ready(const CycleIn& in) const {
  if (!cong_) return 0xF;
  const int first = static_cast<int>(cycle_ & 3);
  uint8_t ready   = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    const uint16_t leaf = in.pick[lane].leaf & 0x3FF;
    const int rank      = (lane - first) & 3;
    bool held           = false;
    for (int r = 0; r < rank; r++) {
      const PickIn& other = in.pick[(first + r) & 3];
      if (!other.valid || (other.leaf & 7) != (leaf & 7)) continue;
      held = (other.leaf & 0x3FF) != leaf;
      break;
    }
    if (!held) ready |= static_cast<uint8_t>(1u << lane);
  }
  return ready;
}

// -------------------------------------------------------------- one cycle
// Choices run before reads so that a read sees the pointer of the cycle
// before, and the result slots write with or around the pointer writes.
void Model::run_pick(const CycleIn& in) {
  const int64_t c = cycle_;
  if (cong_) {
    if (c == init_start_ + kTolClearFrom) tol_clear_all();
    std::array<bool, kCtbQueues> held{};
    tol_choose(c);
    tol_reads(c);
    tol_clears(c, held);
    tol_results(c);
    tol_queues(c, held);
  }
  tol_responses(c);
  tol_accept(in);
  if (cong_) tol_arrivals(in);
}

// Row reads of the requests accepted in c-1, one leaf at a time. The read
// sees the macros as written up to c-1, with the pointer word and the
// reported changes of the same leaf's picks accepted in c-4 to c-2 forwarded.
void Model::tol_reads(int64_t c) {
  const int64_t accepted = c - kPickRead;

  // After reset the rows hold power-up contents until the clear of the init
  // of cycle 0 ends, so every read up to cycle 135 is not valid.
  const bool clearing = c >= init_start_ + kTolClearFrom && c <= init_start_ + kTolClearTo;
  const bool valid    = !clearing && c > kTolClearTo;

  std::vector<uint16_t> leaves;
  for (const PickTrace& pick : picks_)
    if (pick.accepted == accepted &&
        std::find(leaves.begin(), leaves.end(), pick.leaf) == leaves.end())
      leaves.push_back(pick.leaf);

  for (uint16_t leaf : leaves) {
    PickRead row;
    row.accepted = accepted;
    row.leaf     = leaf;
    row.valid    = valid;
    row.view     = choice_[leaf].read(accepted);

    uint64_t masked = 0;
    for (const PickTrace& older : picks_) {
      if (older.leaf != leaf || !older.read_valid) continue;
      if (older.accepted < accepted - 3 || older.accepted > accepted - 1) continue;
      if (older.changed) masked |= 1ull << older.tag;
    }
    for (int tag = 0; tag < kUplinks; tag++) {
      size_t index = tol_index(leaf, tag);
      if (tol_bad_[index]) row.bad |= 1ull << tag;
      if (tol_[index].change && !tol_bad_[index] && !((masked >> tag) & 1)) row.changed |= 1ull << tag;
      row.metric[tag] = tol_bad_[index] ? 0 : tol_[index].metric;
    }
    for (PickTrace& pick : picks_) {
      if (pick.accepted != accepted || pick.leaf != leaf) continue;
      pick.read_valid = valid;
      pick.pointer_in = row.view.word.pointer;
      pick.count      = row.view.word.count;
    }
    pick_reads_.push_back(row);
  }
}

// Payload choice of the requests accepted in c-2, with STAMP_EVERY, SKEW_EN
// and STAMP_SHIFT of this cycle (section 12.3). The requests that carry
// pairs then take entries in lane order from the pointer (section 8.7).
void Model::tol_choose(int64_t c) {
  const int64_t accepted = c - 2;
  while (!pick_reads_.empty() && pick_reads_.front().accepted <= accepted) {
    PickRead row = pick_reads_.front();
    pick_reads_.pop_front();
    if (row.accepted != accepted || !row.valid) continue;

    std::vector<PickTrace*> group;
    for (PickTrace& pick : picks_)
      if (pick.accepted == accepted && pick.leaf == row.leaf) group.push_back(&pick);
    std::sort(group.begin(), group.end(),
              [](const PickTrace* a, const PickTrace* b) { return a->lane < b->lane; });

    PayloadPlan plan = PayloadChoice::choose(row.view, static_cast<int>(group.size()), skew_en(),
                                             stamp_every_, stamp_shift_);
    // A pending result with a parity error counts whatever SKEW_EN and the
    // stored shift, as the rule names only the pending bit.
    if (plan.result_error) due(accepted + kResultErrorCycle, kCntSkewPerr, kIrqSkewPerr);

    uint8_t position = row.view.word.pointer;
    uint64_t taken   = 0;
    for (size_t j = 0; j < group.size(); j++) {
      PickTrace* pick = group[j];
      pick->use       = plan.use[j];
      pick->count     = plan.count[j];
      pick->result_error = plan.result_error;
      if (pick->use == kUseStamp) {
        pick->kind    = kShimStamp;
        pick->payload = static_cast<uint16_t>(pick->stamp & kStampMask);
        continue;
      }
      if (pick->use == kUseReport) {
        pick->kind    = kShimReport;
        pick->payload = row.view.word.result;
        continue;
      }
      int found = -1;
      for (int i = 0; i < kUplinks && found < 0; i++) {
        int tag = (position + i) & 0x3F;
        if (((row.changed >> tag) & 1) && !((taken >> tag) & 1)) found = tag;
      }
      pick->changed = found >= 0;
      pick->tag     = static_cast<uint8_t>(found >= 0 ? found : position);
      pick->bad     = (row.bad >> pick->tag) & 1;
      pick->metric  = row.metric[pick->tag];
      pick->kind    = pick->bad ? kShimNone : kShimPair;
      pick->payload = pick->bad ? 0 : pair_payload(pick->tag, pick->metric);
      taken |= 1ull << pick->tag;
      position = static_cast<uint8_t>((pick->tag + 1) & 0x3F);
    }
    for (PickTrace* pick : group) pick->pointer_out = position;
    choice_[row.leaf].picked(accepted, position, plan);
  }
}

// Clears of the requests accepted in c-4. A clear is cancelled by an arrival
// written to the entry in c-3 to c-1 or still waiting in its queue, and a
// clear that writes holds its macro's queue.
void Model::tol_clears(int64_t c, std::array<bool, kCtbQueues>& held) {
  const int64_t accepted = c - kPickClear;
  const bool discard = c >= init_start_ + kTolClearFrom && c <= init_start_ + kTolClearTo;
  for (PickTrace& pick : picks_) {
    if (pick.accepted != accepted || !pick.read_valid || discard) continue;
    if (!pick.changed || pick.use != kUsePair) continue;
    size_t index = tol_index(pick.leaf, pick.tag);
    int64_t written = tol_arrival_at_[index];
    if ((written >= c - 3 && written <= c - 1) || tol_waiting(pick.leaf, pick.tag) > 0) {
      pick.cancelled = true;
      continue;
    }
    tol_[index].metric = pick.metric;
    tol_[index].change = false;
    tol_bad_[index]    = false;
    held[tol_queue_of(pick.leaf, pick.tag)] = true;
    pick.cleared = true;
  }
}

// Pointer macro port of every bank in cycle c (section 12.4): the init
// clear, then the pointer write of the picks of c-4, then the result slot,
// which also writes with a pointer write of its own leaf. A result presented
// in c then loads the slot, replacing one that did not write.
void Model::tol_results(int64_t c) {
  const bool clearing = c >= init_start_ + kTolClearFrom && c <= init_start_ + kTolClearTo;
  if (c == init_start_ + kSlotDiscard)
    for (SkewResult& held : result_slot_) held = SkewResult();

  std::array<int, kBanks> writer{};
  writer.fill(-1);
  for (const PickTrace& pick : picks_)
    if (!clearing && pick.accepted == c - kPointerWrite && pick.read_valid) writer[pick.leaf & 7] = pick.leaf;

  for (int bank = 0; bank < kBanks; bank++) {
    SkewResult& held = result_slot_[bank];
    if (!held.held || clearing) continue;
    if (writer[bank] >= 0 && writer[bank] != held.leaf) continue;
    choice_[held.leaf].result(c, held.value, held.shift);
    held.held = false;
  }
  for (int bank = 0; bank < kBanks; bank++) {
    if (writer[bank] >= 0) choice_[writer[bank]].write(c);
  }

  for (auto it = presented_.begin(); it != presented_.end();) {
    if (it->first != c) {
      ++it;
      continue;
    }
    SkewResult& held = result_slot_[it->second.leaf & 7];
    if (held.held && held.leaf != it->second.leaf) due(c + 1, kCntSkewLost, kIrqSkewLost);
    held = it->second;
    it   = presented_.erase(it);
  }
}

// Column queues: the oldest write goes to the macro unless a clear holds it,
// then the arrivals of c-1 enter in lane order, merging with a waiting write
// of the same entry.
void Model::tol_queues(int64_t c, const std::array<bool, kCtbQueues>& held) {
  const bool discard = c >= init_start_ + kTolClearFrom && c <= init_start_ + kTolClearTo;
  for (int q = 0; q < kCtbQueues; q++) {
    auto& queue = tol_queue_[q];
    if (held[q] || queue.empty()) continue;
    const TolWrite& write = queue.front();
    size_t index          = tol_index(write.leaf, write.tag);
    tol_[index].metric    = write.metric;
    tol_[index].change    = true;
    tol_bad_[index]       = false;
    tol_arrival_at_[index] = c;
    queue.pop_front();
  }

  for (const TolWrite& write : tol_entering_) {
    if (discard) continue;
    auto& queue = tol_queue_[tol_queue_of(write.leaf, write.tag)];
    bool merged = false;
    for (auto& waiting : queue) {
      if (waiting.leaf == write.leaf && waiting.tag == write.tag) {
        waiting = write;
        merged  = true;
      }
    }
    if (merged) continue;
    if (queue.size() < static_cast<size_t>(kCtbQueueMax)) {
      queue.push_back(write);
    } else {
      count(kCntTlDrop);
      set_irq(kIrqTlDrop);
    }
  }
  tol_entering_.clear();
}

// Every good arrival writes its path congestion with the change bit set.
void Model::tol_arrivals(const CycleIn& in) {
  for (int lane = 0; lane < kLanes; lane++) {
    if (!in.arr[lane].valid) continue;
    uint32_t shim = in.arr[lane].shim;
    if (shim_version(shim) != kShimVersion) continue;
    TolWrite write;
    write.leaf   = shim_leaf(shim);
    write.tag    = shim_tag(shim);
    write.metric = shim_cong(shim);
    tol_entering_.push_back(write);
  }
}

void Model::tol_accept(const CycleIn& in) {
  for (int lane = 0; lane < kLanes; lane++) {
    if (!in.pick[lane].valid) continue;
    PickTrace pick;
    pick.accepted = cycle_;
    pick.lane     = lane;
    pick.leaf     = in.pick[lane].leaf & 0x3FF;
    pick.uplink   = in.pick[lane].uplink & 0x3F;
    pick.stamp    = static_cast<uint16_t>(in.pick[lane].stamp & kStampMask);
    picks_.push_back(pick);
  }
}

// Responses of the requests accepted in c-5, valid in c+1. LEAF_ID and the
// local metric are the values held in c.
void Model::tol_responses(int64_t c) {
  const int64_t accepted = c - (kPickLatency - 1);
  while (!picks_.empty() && picks_.front().accepted <= accepted) {
    PickTrace pick = picks_.front();
    picks_.pop_front();
    if (pick.accepted != accepted) continue;
    if (!cong_ || !pick.read_valid) {
      pick.kind    = kShimNone;
      pick.payload = 0;
    }
    uint32_t word = shim_word(static_cast<uint16_t>(leaf_id_), pick.uplink, metric_[pick.uplink], pick.kind,
                              pick.payload);
    bool pair     = pick.kind == kShimPair;
    CycleOut& out            = out_ring_[slot(c + 1)];
    out.rsp_valid[pick.lane] = true;
    out.rsp[pick.lane]       = word;
    out.rsp_mask[pick.lane]  = ~0u;
    out.rsp_changed[pick.lane] = pair && pick.changed;

    // STAMPS_SENT and REPORTS_SENT have no event cycle of their own, so they
    // count with PICKS.
    if (cong_) {
      count(kCntPicks);
      if (pick.kind == kShimStamp) {
        count(kCntStampsSent);
      } else if (pick.kind == kShimReport) {
        count(kCntReportsSent);
      } else if (pair) {
        count(pick.changed ? kCntPickChanged : kCntPickRefresh);
      } else if (pick.read_valid && pick.bad) {
        count(kCntTlPerr);
        set_irq(kIrqTlPerr);
      }
    }
    picks_done_.push_back(pick);
    if (picks_done_.size() > static_cast<size_t>(kPickKept)) picks_done_.pop_front();
  }
}

}  // namespace asl
