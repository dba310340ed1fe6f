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
  char text[320];
  snprintf(text, sizeof(text),
           "pick accepted=%lld lane=%d leaf=%u uplink=%u read_valid=%d pointer=%u -> %s tag=%u "
           "metric=%u parity_error=%d pointer_after=%u cleared=%d cancelled=%d",
           static_cast<long long>(trace.accepted), trace.lane, trace.leaf, trace.uplink,
           trace.read_valid, trace.pointer_in, trace.changed ? "changed" : "refresh", trace.tag,
           trace.metric, trace.bad, trace.pointer_out, trace.cleared, trace.cancelled);
  return text;
}

// -------------------------------------------------------------- state access
void Model::tol_clear_all() {
  const size_t entries = static_cast<size_t>(kLeaves) * kUplinks;
  tol_.assign(entries, TolEntry());
  tol_bad_.assign(entries, false);
  tol_ptr_.assign(kLeaves, 0);
  if (tol_arrival_at_.size() != entries) tol_arrival_at_.assign(entries, -1000);
  for (auto& queue : tol_queue_) queue.clear();
}

uint8_t Model::tol_metric(uint16_t leaf, int tag) const { return tol_[tol_index(leaf, tag)].metric; }
bool Model::tol_change(uint16_t leaf, int tag) const { return tol_[tol_index(leaf, tag)].change; }
uint8_t Model::tol_pointer(uint16_t leaf) const { return tol_ptr_[leaf & 0x3FF]; }

int Model::tol_waiting(uint16_t leaf, int tag) const {
  int count = 0;
  for (const TolWrite& write : tol_queue_[tol_queue_of(leaf, tag)])
    if (write.leaf == (leaf & 0x3FF) && write.tag == (tag & 0x3F)) count++;
  return count;
}

void Model::inject_tol_error(uint16_t leaf, int tag) { tol_bad_[tol_index(leaf, tag)] = true; }

void Model::inject_tol_pointer(uint16_t leaf, uint8_t value) { tol_ptr_[leaf & 0x3FF] = value & 0x3F; }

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
void Model::run_pick(const CycleIn& in) {
  const int64_t c = cycle_;
  if (cong_) {
    if (c == init_start_ + kTolClearFrom) tol_clear_all();
    std::array<bool, kCtbQueues> held{};
    tol_reads(c);
    tol_clears(c, held);
    tol_queues(c, held);
  }
  tol_responses(c);
  tol_accept(in);
  if (cong_) tol_arrivals(in);
}

// Row reads of the requests accepted in c-1, one leaf at a time. The read
// sees the macros as written up to c-1, with the pointer and the reported
// changes of the same leaf's picks accepted in c-4 to c-2 forwarded.
void Model::tol_reads(int64_t c) {
  const int64_t accepted = c - kPickRead;
  const bool valid = !(c >= init_start_ + kTolClearFrom && c <= init_start_ + kTolClearTo);

  // Reads before the first init's clear see the power-up contents.
  const bool known = !(init_start_ == 0 && c < kTolClearFrom);

  std::vector<uint16_t> leaves;
  for (const PickTrace& pick : picks_)
    if (pick.accepted == accepted &&
        std::find(leaves.begin(), leaves.end(), pick.leaf) == leaves.end())
      leaves.push_back(pick.leaf);

  for (uint16_t leaf : leaves) {
    uint8_t pointer  = tol_ptr_[leaf];
    int64_t latest   = -1;
    std::array<bool, kUplinks> masked{};
    for (const PickTrace& older : picks_) {
      if (older.leaf != leaf || !older.read_valid) continue;
      if (older.accepted < accepted - 3 || older.accepted > accepted - 1) continue;
      if (older.accepted >= latest) {
        latest  = older.accepted;
        pointer = older.pointer_out;
      }
      if (older.changed) masked[older.tag] = true;
    }

    // lane order from lane 0
    uint8_t position = pointer;
    std::array<bool, kUplinks> taken{};
    std::vector<PickTrace*> group;
    for (PickTrace& pick : picks_)
      if (pick.accepted == accepted && pick.leaf == leaf) group.push_back(&pick);
    std::sort(group.begin(), group.end(),
              [](const PickTrace* a, const PickTrace* b) { return a->lane < b->lane; });
    for (PickTrace* pick : group) {
      pick->read_valid = valid;
      pick->pointer_in = pointer;
      pick->unknown    = !known;
      if (!valid) continue;
      int found = -1;
      for (int i = 0; i < kUplinks && found < 0; i++) {
        int tag       = (position + i) & 0x3F;
        size_t index  = tol_index(leaf, tag);
        bool changed  = tol_[index].change && !tol_bad_[index] && !masked[tag] && !taken[tag];
        if (changed) found = tag;
      }
      pick->changed = found >= 0;
      pick->tag     = static_cast<uint8_t>(found >= 0 ? found : position);
      size_t index  = tol_index(leaf, pick->tag);
      pick->bad     = tol_bad_[index];
      pick->metric  = pick->bad ? 0 : tol_[index].metric;
      taken[pick->tag] = true;
      position         = static_cast<uint8_t>((pick->tag + 1) & 0x3F);
    }
    for (PickTrace* pick : group) pick->pointer_out = position;
  }
}

// Clears and pointer writes of the requests accepted in c-4. A clear is
// cancelled by an arrival written to the entry in c-3 to c-1 or still
// waiting in its queue, and a clear that writes holds its macro's queue.
void Model::tol_clears(int64_t c, std::array<bool, kCtbQueues>& held) {
  const int64_t accepted = c - kPickClear;
  const bool discard = c >= init_start_ + kTolClearFrom && c <= init_start_ + kTolClearTo;
  for (PickTrace& pick : picks_) {
    if (pick.accepted != accepted || !pick.read_valid || discard) continue;
    tol_ptr_[pick.leaf] = pick.pointer_out;
    if (!pick.changed) continue;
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
    if ((shim >> 29) != 1) continue;
    TolWrite write;
    write.leaf   = static_cast<uint16_t>((shim >> 19) & 0x3FF);
    write.tag    = static_cast<uint8_t>(shim & 0x3F);
    write.metric = static_cast<uint8_t>((shim >> 6) & 0x7);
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
    uint32_t word = (1u << 29) | ((leaf_id_ & 0x3FF) << 19) |
                    (static_cast<uint32_t>(metric_[pick.uplink] & 7) << 6) | (pick.uplink & 0x3F);
    bool feedback = cong_ && pick.read_valid && !pick.bad;
    if (feedback)
      word |= (1u << 9) | (static_cast<uint32_t>(pick.tag) << 10) |
              (static_cast<uint32_t>(pick.metric & 7) << 16);
    CycleOut& out            = out_ring_[slot(c + 1)];
    out.rsp_valid[pick.lane] = true;
    out.rsp[pick.lane]       = word;
    out.rsp_mask[pick.lane]  = pick.unknown ? ~0x7FE00u : ~0u;
    out.rsp_changed[pick.lane] = feedback && pick.changed;

    if (cong_) {
      count(kCntPicks);
      if (pick.unknown) {
        counter_tainted_[kCntPickChanged] = true;
        counter_tainted_[kCntPickRefresh] = true;
        counter_tainted_[kCntTlPerr]      = true;
        irq_unknown_ |= 1u << kIrqTlPerr;
      } else if (feedback) {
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
