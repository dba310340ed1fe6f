// ============================================================================
// asl_model.cpp : transaction-level reference model of Asansol-LB
// ============================================================================
#include "asl_model.h"

#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <sstream>

namespace asl {

// -------------------------------------------------------------- names
const char* counter_name(int index) {
  static const char* const names[kNumCounters] = {
      "DECISIONS0", "DECISIONS1", "DECISIONS2", "DECISIONS3", "BYTES0",
      "BYTES1",     "BYTES2",     "BYTES3",     "STARTS",     "HITS",
      "COLLISIONS", "INHERITED",  "TILE_OVF",   "NOPATH",     "FLT_PERR",
      "WB_DROP",    "SWEEP_OVR",  "COMMITS",    "CONG",       "REMAPS",
      "CTB_PERR",   "CTB_DROP",   "SHIM_BAD",   "SCRUB_OVR",  "ROW_READS",
      "FLT_WRITES", "TILE_USE",   "ARRIVALS",   "PICKS",      "PICK_CHANGED",
      "PICK_REFRESH", "TL_PERR",  "TL_DROP",    "COMMIT_WAIT", "TILE_RSV",
      "SKEW_SAMPLES", "SKEW_SKIP", "SKEW_RESULTS", "SKEW_LOST", "STAMPS_SENT",
      "REPORTS_SENT", "REPORTS_RECV", "GAP_DROP", "SKEW_PERR"};
  return (index >= 0 && index < kNumCounters) ? names[index] : "?";
}

std::string describe(const DescTrace& trace) {
  static const char* const classes[] = {"untracked", "hit", "start", "collision"};
  static const char* const kinds[]   = {"keep", "cong", "hash", "remap", "nopath", "?", "?", "?"};
  char text[2048];
  int used = snprintf(
      text, sizeof(text),
      "t=%lld lane=%d key=%08x%08x%08x%08x group=%u leaf=%u h0=%08x h1=%08x "
      "tracked=%d window=%d committed=%d members=%016llx slot_member=%u snap=%016llx "
      "class=%s request=%d dependent=%d granted=%d reserved=%d tile=%d G=%u GAP=%u adapted=%d "
      "report=%u stamp=%u T=%lld age=%u "
      "weights=%08x%08x%08x%08x%08x%08x%08x%08x W=%u k=%u",
      static_cast<long long>(trace.t), trace.lane, trace.key.word[3], trace.key.word[2],
      trace.key.word[1], trace.key.word[0], trace.group, trace.leaf, trace.h0, trace.h1,
      trace.tracked, trace.window, trace.committed,
      static_cast<unsigned long long>(trace.members), trace.slot_member,
      static_cast<unsigned long long>(trace.snap), classes[trace.cls & 3], trace.request,
      trace.dependent, trace.granted, trace.reserved, trace.tile, trace.gap, trace.gap_reg,
      trace.adapted, trace.report, trace.stamp, static_cast<long long>(trace.tq & 0xFFF), trace.age, trace.weight[7], trace.weight[6], trace.weight[5],
      trace.weight[4], trace.weight[3], trace.weight[2], trace.weight[1], trace.weight[0],
      trace.total_weight, trace.dividend_k);
  if (trace.choice >= 0 && used > 0 && used < static_cast<int>(sizeof(text)))
    used += snprintf(text + used, sizeof(text) - used,
                     " tied=%016llx P=%u C=%u u=%d w[u]=%u P'=%u C'=%u",
                     static_cast<unsigned long long>(trace.tied), trace.tie_p_before,
                     trace.tie_c_before, trace.choice, trace.weight_of(trace.choice),
                     trace.tie_p_after, trace.tie_c_after);
  if (used > 0 && used < static_cast<int>(sizeof(text)))
    used += snprintf(text + used, sizeof(text) - used, " settled=%d B=%016llx U=%016llx n=%d",
                     trace.settled, static_cast<unsigned long long>(trace.base),
                     static_cast<unsigned long long>(trace.standing), trace.level_count);
  for (int i = 0; i < trace.level_count && i < kReserveLevels && used > 0 && used < static_cast<int>(sizeof(text)); i++)
    used += snprintf(text + used, sizeof(text) - used, " C%d=%016llx", i + 1,
                     static_cast<unsigned long long>(trace.levels[i]));
  if (used > 0 && used < static_cast<int>(sizeof(text)))
    used += snprintf(text + used, sizeof(text) - used, " O=%016llx uses_O=%d V=%016llx",
                     static_cast<unsigned long long>(trace.open_level), trace.uses_open,
                     static_cast<unsigned long long>(trace.stand_set));
  if (trace.base_weights != trace.weight && used > 0 && used < static_cast<int>(sizeof(text)))
    used += snprintf(text + used, sizeof(text) - used, " wB=%08x%08x%08x%08x%08x%08x%08x%08x",
                     trace.base_weights[7], trace.base_weights[6], trace.base_weights[5], trace.base_weights[4],
                     trace.base_weights[3], trace.base_weights[2], trace.base_weights[1], trace.base_weights[0]);
  if (trace.start >= 0 && used > 0 && used < static_cast<int>(sizeof(text)))
    used += snprintf(text + used, sizeof(text) - used, " o=%d W(BM)=%u k(BM)=%u", trace.start, trace.base_weight,
                     trace.base_k);
  if (trace.tracked && used > 0 && used < static_cast<int>(sizeof(text)))
    used += snprintf(text + used, sizeof(text) - used,
                     " held=%d older=%d covered=%d marked=%d run_key=%02x run=%d fallback=%d", trace.held,
                     trace.older, trace.covered, trace.marked, trace.run_key, trace.in_run, trace.fallback);
  if (trace.tracked && trace.in_run && used > 0 && used < static_cast<int>(sizeof(text)))
    used += snprintf(text + used, sizeof(text) - used, " r=%lld", static_cast<long long>(trace.run_age));
  if (used > 0 && used < static_cast<int>(sizeof(text)))
    snprintf(text + used, sizeof(text) - used, " -> uplink=%u kind=%s", trace.result.uplink,
             kinds[trace.result.kind & 7]);
  return text;
}

// -------------------------------------------------------------- uplink weights
Weights weights_of(const WeightRegs& regs) {
  Weights weights{};
  for (int m = 0; m < kUplinks; m++)
    weights[m] = static_cast<uint8_t>((regs[m / kWeightsPerReg] >> (4 * (m % kWeightsPerReg))) & 0xF);
  return weights;
}

WeightRegs weight_regs_of(const Weights& weights) {
  WeightRegs regs{};
  for (int m = 0; m < kUplinks; m++)
    regs[m / kWeightsPerReg] |= static_cast<uint32_t>(weights[m] & 0xF) << (4 * (m % kWeightsPerReg));
  return regs;
}

int weight_reg_index(uint16_t addr) {
  if (addr < reg::kWeight0 || addr >= reg::kWeight0 + 4 * kWeightRegs) return -1;
  return (addr - reg::kWeight0) / 4;
}

int path_class_reg(uint16_t addr) {
  if (addr < reg::kPathClass0 || addr >= reg::kPathClass0 + 4 * ASL_PATH_CLASS_COUNT || (addr & 3)) return -1;
  return (addr - reg::kPathClass0) / 4;
}

// Registers of section 12 from 0x200 to 0x25C, read as zero in a build
// without congestion. The unused words between them stay unmapped.
bool skew_reg(uint16_t addr) {
  if (addr & 3) return false;
  return (addr >= reg::kStampShift && addr <= reg::kSkewInfo) || path_class_reg(addr) >= 0;
}

uint32_t weight_stored(uint32_t merged) {
  uint32_t stored = merged;
  for (int i = 0; i < kWeightsPerReg; i++)
    if (((merged >> (4 * i)) & 0xF) == 0) stored |= 1u << (4 * i);
  return stored;
}

// -------------------------------------------------------------- hashes
uint32_t hash_h0(uint32_t seed, const Key& key) {
  unsigned char bytes[16];
  for (int i = 0; i < 16; i++) {
    int bit = 127 - 8 * i;
    bytes[i] = static_cast<unsigned char>(key.word[bit / 32] >> ((bit % 32) - 7));
  }
  return static_cast<uint32_t>(crc32(seed, bytes, 16));
}

uint32_t hash_h1(uint32_t seed, const Key& key) {
  unsigned char bytes[16];
  for (int i = 0; i < 16; i++) {
    int bit = 8 * i + 7;
    bytes[i] = static_cast<unsigned char>(key.word[bit / 32] >> ((bit % 32) - 7));
  }
  return static_cast<uint32_t>(crc32(seed, bytes, 16));
}

// Section 6.3: the remap member takes dividends P(m) to P(m) + w[m] - 1 of
// every W, counted over the live uplinks from bit 0.
uint8_t Model::remap_member(uint64_t live, uint32_t h1, const Weights& weight, uint16_t* total,
                            uint16_t* k) {
  uint32_t sum = 0;
  for (int m = 0; m < kUplinks; m++)
    if ((live >> m) & 1) sum += weight[m];
  uint32_t dividend = sum ? (h1 >> 16) % sum : 0;
  if (total) *total = static_cast<uint16_t>(sum);
  if (k) *k = static_cast<uint16_t>(dividend);

  uint32_t below = 0;
  for (int m = 0; m < kUplinks; m++) {
    if (!((live >> m) & 1)) continue;
    if (dividend < below + weight[m]) return static_cast<uint8_t>(m);
    below += weight[m];
  }
  return 0;
}

Decision Model::hash_path(uint64_t live, uint8_t slot_member, uint32_t h1, const Weights& weight) {
  Decision decision;
  decision.valid = true;
  if (live == 0) {
    decision.uplink = 0;
    decision.kind   = kNoPath;
    return decision;
  }
  if ((live >> slot_member) & 1) {
    decision.uplink = slot_member;
    decision.kind   = kHash;
    return decision;
  }
  decision.uplink = remap_member(live, h1, weight);
  decision.kind   = kRemap;
  return decision;
}

// Section 6.3: the start o divides the base over the base weights, and the
// walk goes up from o to the first member of the standing set V.
uint8_t Model::remap_walk(uint64_t walk, int start) {
  const uint64_t above = start > 0 ? walk & (~0ull << start) : walk;
  return static_cast<uint8_t>(__builtin_ctzll(above ? above : walk));
}

Decision Model::hash_path(uint64_t live, uint64_t base, uint64_t standing, uint64_t stand_set,
                          uint8_t slot_member, uint32_t h1, const Weights& weight, int* start) {
  Decision decision;
  decision.valid = true;
  if (start) *start = -1;
  if ((standing >> slot_member) & 1) {
    decision.uplink = slot_member;
    decision.kind   = kHash;
    return decision;
  }
  if (live == 0) {
    decision.uplink = 0;
    decision.kind   = kNoPath;
    return decision;
  }
  const int from  = base ? remap_member(base, h1, weight) : slot_member;
  decision.uplink = remap_walk(stand_set, from);
  decision.kind   = kRemap;
  if (start) *start = from;
  return decision;
}

Decision Model::hash_path(uint64_t live, uint8_t slot_member, uint32_t h1) {
  Weights ones;
  ones.fill(1);
  return hash_path(live, slot_member, h1, ones);
}

// -------------------------------------------------------------- construction
Model::Model(bool cong, bool flowlet)
    : cong_(cong),
      flowlet_(flowlet),
      shadow_(kGroups),
      slots_(kGroups),
      members_(kGroups, 0),
      committed_(kGroups, false),
      table_(kLanes, std::vector<Entry>(kFltEntries)),
      flt_bad_(kLanes, std::vector<bool>(kFltEntries, false)),
      ctb_(static_cast<size_t>(kLeaves) * kUplinks),
      meter_(kLeaves),
      report_(kLeaves, 0),
      age_(kLeaves, 0),
      age_set_(kLeaves, -1000) {
  path_class_.fill(ASL_PATH_CLASS_RESET);
  info_cycle_.fill(-1);
  for (auto& copy : ctb_bad_) copy.assign(static_cast<size_t>(kLeaves) * kUplinks, false);
  for (int i = 0; i < 7; i++) dre_thr_[i] = static_cast<uint32_t>((i + 1) * 0x9C40);
  for (auto& group : shadow_) group.fill(0);
  for (auto& group : slots_) group.fill(0);
  counter_event_.fill(-1000);
  flt_extra_high_ = flowlet ? kResetSweepWrites : 0;
  counter_hist_cycle_.fill(-1);
  irq_event_.fill(-1000);
  irq_hist_cycle_.fill(-1);
  weight_regs_.fill(kWeightReset);
  weight_hist_.push_back({0, weight_regs_});
  base_weights_.fill(weight_regs_);
  settled_.fill(true);
  last_marked_.fill(-1000);
  last_uncovered_.fill(-1000);
  tol_clear_all();
}

bool Model::init_busy(int64_t c) const {
  return c >= init_start_ && c < init_start_ + kInitCycles;
}

void Model::count(int index, uint32_t amount) {
  uint64_t sum = static_cast<uint64_t>(counters_[index]) + amount;
  counters_[index] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(sum);
  counter_event_[index] = cycle_;
}

void Model::set_irq(int bit) {
  irq_set_now_ |= 1u << bit;
  irq_event_[bit] = cycle_;
}

bool Model::counter_settled(int index) const {
  if (index == kCntFltWrites) return false;
  if (index == kCntScrubOvr && !scrub_predicted()) return false;
  if (counter_tainted_[index]) return false;
  if (index == kCntCommitWait && commit_waiting_) return false;
  if (index == kCntCommits && !commit_idle_seen_) return false;
  return cycle_ - counter_event_[index] > 40;
}

bool Model::counter_after(int index, int64_t c, uint32_t* value) const {
  if (index < 0 || index >= kNumCounters || c < 0 || c >= cycle_ || c < cycle_ - kCountHistory)
    return false;
  int entry = static_cast<int>(c % kCountHistory);
  if (counter_hist_cycle_[entry] != c) return false;
  *value = counter_hist_[entry][index];
  return true;
}

bool Model::counter_range(int index, int64_t t, uint32_t* low, uint32_t* high) const {
  uint32_t first = 0, last = 0, value = 0, most = 0;
  if (!counter_after(index, t - kCountSeen, &first) || !counter_after(index, t, &last)) return false;
  most = std::max(first, last);
  for (int64_t c = t - kCountSeen + 1; c < t; c++) {
    if (!counter_after(index, c, &value)) return false;
    most = std::max(most, value);
  }

  // a clear in the window lets the read show either side of it
  uint64_t bottom = std::min(first, last);
  uint64_t top    = most;
  if (index == kCntFltWrites) {
    bottom += flt_extra_low_;
    top += flt_extra_high_;
  }
  *low  = bottom > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(bottom);
  *high = top > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(top);
  return true;
}

int Model::irq_level(int64_t c) const {
  const int64_t held = c - 2;  // the step of c-2 leaves the values held in c-1
  if (held < 0) return 0;
  const size_t entry = static_cast<size_t>(held % kIrqHistory);
  if (irq_hist_cycle_[entry] != held) return -1;
  return (irq_hist_status_[entry] & irq_hist_enable_[entry]) != 0 ? 1 : 0;
}

bool Model::irq_settled(int bit) const {
  if (bit == kIrqScrubOvr && !scrub_predicted()) return false;
  if (bit == kIrqCommitDone) return commit_idle_seen_ && cycle_ - last_commit_ > 40 &&
                                    cycle_ - irq_event_[bit] > 40;
  return cycle_ - irq_event_[bit] > 40;
}

// -------------------------------------------------------------- scrub bound
// The advance seen in cycle c ends the three periods that began with the
// advance kScrubPeriods before it. A pass ends within kScrubPassCycles, so it
// cannot see a fourth advance while every such span is longer than that.
void Model::note_advance(int64_t c) {
  int64_t& oldest = advance_at_[advances_ % kScrubPeriods];
  if (advances_ >= kScrubPeriods) {
    int64_t span = c - oldest;
    if (scrub_span_min_ < 0 || span < scrub_span_min_) scrub_span_min_ = span;
    if (span <= kScrubPassCycles && scrub_open_at_ < 0) scrub_open_at_ = c;
  }
  oldest = c;
  advances_++;
}

// -------------------------------------------------------------- one cycle
ApbExpect Model::step(const CycleIn& in) {
  const int64_t c = cycle_;
  irq_set_now_    = 0;
  clear_now_      = false;

  // A CLK_PERIOD write of this cycle holds from the next, so this cycle's
  // step of the timebase takes the old value (sections 3.1 and 5.6).
  const uint32_t period = clk_period_;
  const uint32_t skew_window = skew_window_;

  // init start
  if (init_pending_ == c) {
    init_start_    = c;
    seed0_active_  = pending_seed0_;
    seed1_active_  = pending_seed1_;
    q_active_      = pending_q_;
    window_        = false;
    init_pending_  = -1;
  }

  // post-init window; reads see the flag of the cycle that takes their data
  window_setup_ = window_;
  if (c == init_start_ + kInitCycles) {
    window_    = true;
    window_t0_ = stamp();
    set_irq(kIrqInitDone);
  } else if (window_ && ((stamp() - window_t0_) & 0xFFF) > gap_) {
    // Section 5.7 names G(c) here, and section 12.6 keeps the window on
    // GAP. The flag follows GAP, which G never exceeds.
    window_ = false;
  }

  // age tick and epoch
  uint64_t ns = acc_ >> 16;
  if (c > 0 && (ns >> 10) != (prev_ns_ >> 10) && age_period_ != 0) {
    age_ticks_++;
    if (age_ticks_ >= age_period_) {
      age_ticks_ = 0;
      epoch_++;
      note_advance(c);
    }
  }

  // adaptive gap stages that see the values of this cycle
  run_due();
  if (cong_) {
    info_hist_[c % 8]  = skew_info();
    info_cycle_[c % 8] = c;
  }
  adapt_descriptors(c - 1);
  run_measure();

  ApbExpect expect;
  if (in.apb.done) expect = apb_read(in.apb);

  // decision pipeline, oldest stage first
  run_wbuf();
  run_sweeper();
  run_marks();
  tile_stages(c, kFinishCycle);
  finish_descriptors(c - kFinishCycle);
  reserve_descriptors(c - kReserveCycle);
  classify_descriptors(c - kTileRequestCycle);
  tile_stages(c, kTileRequestCycle);
  run_bases(in.uplink_up & ~admin_);
  snapshot_descriptors(c - kBaseCycle, in.uplink_up);
  accept_descriptors(in);
  commit_macros(in);

  // decision counters
  for (int lane = 0; lane < kLanes; lane++) {
    const DescTrace& trace = out_trace_[slot(c)][lane];
    if (!out_ring_[slot(c)].dec[lane].valid) continue;
    count(kCntDecisions0 + lane);
    count(kCntBytes0 + lane, trace.len);

    // Class counters follow the rule that decided, so rule 1 (uncommitted
    // group) counts in NOPATH only.
    if (trace.committed && trace.cls == kClassStart) count(kCntStarts);
    if (trace.committed && trace.cls == kClassHit) count(kCntHits);
    if (trace.committed && trace.cls == kClassCollision) count(kCntCollisions);
    if (trace.wrote_inherited) count(kCntInherited);
    if (trace.result.kind == kCong) count(kCntCong);
    if (trace.result.kind == kRemap) count(kCntRemaps);
    if (trace.result.kind == kNoPath) count(kCntNoPath);

    // A request without a tile belongs to its descriptor, so it counts with
    // the decision (section 9.2), unlike TILE_USE and TILE_RSV.
    if (trace.request && !trace.granted) count(kCntTileOvf);
  }

  run_pick(in);
  run_ctb_queues();
  run_reports(c == init_start_ || (in.apb.done && shift_write_changes(in.apb)));
  run_arrivals(in);
  run_estimators(in);

  // an age tick of this cycle, with SKEW_WINDOW of this cycle
  if (((acc_ >> 16) >> 10) != (((acc_ + period) >> 16) >> 10)) run_window(skew_window);

  if (in.apb.done && in.apb.write) apb_write(in.apb, expect);

  // counter clear wins over this cycle's increments
  if (clear_now_) {
    uint32_t before = 0;
    bool known      = counter_after(kCntFltWrites, c - kCountSeen - 1, &before);
    uint32_t slack  = known && before <= counters_[kCntFltWrites] ? counters_[kCntFltWrites] - before
                                                                  : counters_[kCntFltWrites];
    flt_extra_high_ = slack + (c - kCountSeen > kClearFirst ? 0 : flt_extra_high_);
    flt_extra_low_  = 0;
    for (int i = 0; i < kNumCounters; i++) {
      if (i != kCntDecisions0 && i != kCntDecisions0 + 1 && i != kCntDecisions0 + 2 &&
          i != kCntDecisions0 + 3 && i != kCntBytes0 && i != kCntBytes0 + 1 &&
          i != kCntBytes0 + 2 && i != kCntBytes0 + 3 && i != kCntStarts && i != kCntHits &&
          i != kCntCollisions && i != kCntCong && i != kCntRemaps && i != kCntNoPath &&
          c - counter_event_[i] < 40)
        counter_tainted_[i] = true;
      else
        counter_tainted_[i] = false;
      counters_[i] = 0;
    }
  }
  // a set wins over a clear that takes effect in the same cycle
  irq_status_ |= (irq_set_now_ & ~kIrqLate) | irq_set_late_;
  irq_set_late_ = irq_set_now_ & kIrqLate;
  irq_hist_status_[c % kIrqHistory] = irq_status_;
  irq_hist_enable_[c % kIrqHistory] = irq_enable_;
  irq_hist_cycle_[c % kIrqHistory]  = c;
  counter_hist_[c % kCountHistory]       = counters_;
  counter_hist_cycle_[c % kCountHistory] = c;

  // timebase
  prev_ns_ = ns;
  acc_ += period;

  out_ring_[slot(c)]  = CycleOut();
  out_trace_[slot(c)] = std::array<DescTrace, kLanes>();
  cycle_++;
  return expect;
}

// -------------------------------------------------------------- descriptors
void Model::accept_descriptors(const CycleIn& in) {
  const int64_t c = cycle_;
  for (int lane = 0; lane < kLanes; lane++) {
    Flight& flight = flight_[slot(c)][lane];
    flight         = Flight();
    const DescIn& desc = in.desc[lane];
    if (!desc.valid) continue;
    flight.valid   = true;
    flight.cong_en = cong_ && (ctrl_ & 1);
    DescTrace& trace = flight.trace;
    trace.t       = c;
    trace.lane    = lane;
    trace.key     = desc.key;
    trace.group   = desc.group;
    trace.leaf    = desc.leaf & 0x3FF;
    trace.len     = desc.len & 0x3FFF;
    trace.h0      = hash_h0(seed0_active_, desc.key);
    trace.h1      = hash_h1(seed1_active_, desc.key);
    trace.tracked = flowlet_ && !init_busy(c);
    trace.window  = window_;
    trace.gap     = gap_;
    trace.gap_reg = gap_;
    trace.stamp   = stamp_now();
    trace.tq      = quanta();
    trace.committed   = committed_[desc.group];
    trace.members     = committed_[desc.group] ? members_[desc.group] : 0;
    trace.slot_member = slots_[desc.group][trace.h1 & 0xFF];
    flight.index = trace.h0 & 0x3FFF;
    flight.tag   = (trace.h0 >> 14) & 0x1FFFF;
  }
}

// A commit's write to a lane macro waits for a cycle in which the lane
// leaves that macro free. COMMIT_WAIT counts C+9 to F+7 (section 6.2).
void Model::commit_macros(const CycleIn& in) {
  const int64_t c = cycle_;
  std::array<MacroUse, kLanes> now{};
  for (int lane = 0; lane < kLanes; lane++) {
    if (!in.desc[lane].valid) continue;
    now[lane].valid = true;
    now[lane].group = in.desc[lane].group;
    now[lane].macro = static_cast<int>((flight_[slot(c)][lane].trace.h1 & 0xFF) >> 5);
  }

  if (commit_waiting_ && commit_free_ < 0 && c > last_commit_) {
    bool all_free = true;
    for (int lane = 0; lane < kLanes; lane++) {
      const MacroUse& use  = now[lane];
      const MacroUse& prev = macro_prev_[lane];
      bool reuse = use.valid && prev.valid && prev.group == use.group && prev.macro == use.macro;
      for (int m = 0; m < kMemberMacros; m++) {
        bool free = !use.valid || use.macro != m || use.group == commit_group_ || reuse;
        if (free) commit_pending_[lane] &= static_cast<uint8_t>(~(1u << m));
      }
      all_free = all_free && commit_pending_[lane] == 0;
    }
    if (all_free) commit_free_ = c;
  }
  if (commit_waiting_ && c >= last_commit_ + 9 && (commit_free_ < 0 || c <= commit_free_ + 7))
    count(kCntCommitWait);
  if (commit_waiting_ && commit_free_ >= 0 && c >= commit_free_ + 7 && c >= last_commit_ + 8)
    commit_waiting_ = false;
  macro_prev_ = now;
}

// Settled rule of section 5.11, the vectors of section 6.4 and the base
// weights of section 6.5 for this cycle, and the reserve for the next. The
// cover and the reserve use of the descriptor of c-8 are known from this
// cycle's classification, and this cycle's marks count from the next cycle.
void Model::run_bases(uint64_t snap) {
  const int64_t c = cycle_;
  for (int lane = 0; lane < kLanes; lane++) {
    settled_[lane] = !flowlet_ || (last_marked_[lane] < c - kSettleMarks &&
                                   last_uncovered_[lane] < c - kSettleCoverFirst);
    if (settled_[lane]) {
      base_[lane]         = snap;
      standing_[lane]     = snap;
      base_weights_[lane] = weight_regs_;
    } else {
      standing_[lane] &= snap;
    }
    if (marked_now_[lane]) last_marked_[lane] = c;

    // closed levels lose what went down and close up, and a use of O adds
    // it as the last level
    Levels& levels = levels_[lane];
    if (settled_[lane]) {
      levels = Levels();
    } else {
      Levels kept;
      for (int i = 0; i < levels.count; i++)
        if (levels.level[i] & snap) kept.level[kept.count++] = levels.level[i] & snap;
      if (open_used_[lane] && kept.count < kReserveLevels && (open_taken_[lane] & snap))
        kept.level[kept.count++] = open_taken_[lane] & snap;
      levels = kept;
    }
    open_used_[lane]  = false;
    open_taken_[lane] = 0;
  }
}

void Model::snapshot_descriptors(int64_t t, uint64_t uplink_up) {
  if (t < 0) return;
  for (int lane = 0; lane < kLanes; lane++) {
    Flight& flight = flight_[slot(t)][lane];
    if (!flight.valid || flight.trace.t != t) continue;
    flight.trace.base     = base_[lane];
    flight.trace.standing = standing_[lane];
    flight.trace.settled  = settled_[lane];
    flight.trace.snap   = uplink_up & ~admin_;
    flight.trace.weight = weight_regs_;
    flight.weight       = weights_of(weight_regs_);
    flight.trace.base_weights = base_weights_[lane];
    flight.base_weight        = weights_of(base_weights_[lane]);
  }
}

// Standing set of every valid descriptor of t, with the closed levels as
// they stand in this cycle, t+8. A use of O closes it in the same cycle
// (section 6.4).
void Model::reserve_descriptors(int64_t t) {
  if (t < 0) return;
  for (int lane = 0; lane < kLanes; lane++) {
    Flight& flight = flight_[slot(t)][lane];
    if (!flight.valid || flight.trace.t != t) continue;
    DescTrace& trace     = flight.trace;
    const Levels& levels = levels_[lane];
    uint64_t closed      = 0;
    trace.level_count    = levels.count;
    for (int i = 0; i < levels.count; i++) {
      trace.levels[i] = levels.level[i];
      closed |= levels.level[i];
    }
    trace.open_level = trace.snap & ~trace.standing & ~closed;

    // first of UM, Ci & S & members in order, and O & members
    uint64_t stand = trace.standing & trace.members;
    for (int i = 0; i < levels.count && stand == 0; i++) stand = levels.level[i] & trace.snap & trace.members;
    const uint64_t open = trace.open_level & trace.members;
    trace.uses_open = trace.committed && stand == 0 && open != 0;
    trace.stand_set = stand ? stand : open;
    if (trace.uses_open) {
      open_used_[lane]  = true;
      open_taken_[lane] = trace.open_level;
    }
  }
}

void Model::classify_descriptors(int64_t t) {
  if (t < 0) return;

  // classification per lane
  for (int lane = 0; lane < kLanes; lane++) {
    Flight& flight = flight_[slot(t)][lane];
    if (!flight.valid || flight.trace.t != t || !flight.trace.tracked) continue;
    DescTrace& trace = flight.trace;

    // entry in the order of section 5.10: an older descriptor in flight,
    // then the write pushed in the lookup cycle, then what the lookup saw
    const Flight* source = nullptr;
    for (int back = 1; back <= kForwardSpan && !source; back++) {
      const Flight& older = flight_[slot(t - back)][lane];
      if (older.valid && older.trace.t == t - back && older.trace.tracked && older.index == flight.index)
        source = &older;
    }
    const Flight& pushed = flight_[slot(t - kForwardSpan - 1)][lane];
    if (!source && pushed.valid && pushed.trace.t == t - kForwardSpan - 1 && pushed.writes &&
        pushed.index == flight.index)
      source = &pushed;
    if (source) {
      flight.before = source->after;
    } else {
      flight.before = flight.looked_up;
      if (flight.bank_bad) {
        count(kCntFltPerr);
        set_irq(kIrqFltPerr);
      }
    }
    const Entry& entry = flight.before;

    // the flow's own entry is judged by G, another flow's by GAP (section 5.3)
    const int64_t age = (trace.tq - entry.ts) & 0xFFF;
    trace.age    = static_cast<uint32_t>(age);
    bool fresh   = entry.valid && age <= static_cast<int64_t>(trace.gap);
    bool held    = entry.valid && age <= static_cast<int64_t>(trace.gap_reg);
    bool tag_eq  = entry.tag == flight.tag;
    // the entry's path must stand (sections 5.3 and 6.3)
    bool up      = (trace.stand_set >> entry.path) & 1;
    bool member  = (trace.members >> entry.path) & 1;
    if (fresh && tag_eq && member)
      trace.cls = up ? kClassHit : kClassStart;
    else if ((held && !tag_eq) || (fresh && tag_eq))
      trace.cls = kClassCollision;
    else
      trace.cls = kClassStart;
    // the request is judged on the snapshot, before the standing set is known
    const bool snap_up  = (trace.snap >> entry.path) & 1;
    uint8_t unchecked = (fresh && tag_eq) ? (snap_up ? kClassHit : kClassStart)
                        : (held && !tag_eq) ? kClassCollision
                                            : kClassStart;

    // run of the entry's key as it stood in cycle t+5, aged in true quanta
    // from the latest dropped hit write of that key (section 5.11)
    trace.run_key = run_key(flight.index, entry.tag);
    const Runs* runs = run_state(lane, t + kRunCycle);
    trace.in_run  = runs && runs->in_run(trace.run_key);
    trace.run_age = trace.in_run ? trace.tq - runs->time[trace.run_key] : 0;

    // cover and marks; a start whose write may be lost takes the path its
    // entry gives while the entry's key is in a run, so the flow's next
    // packet finds it again, and neither run test looks at E.ts or E.valid
    trace.older = 0;
    for (int back = 1; back <= kCoverSpan; back++) {
      const Flight& older = flight_[slot(t - back)][lane];
      if (older.valid && older.trace.t == t - back && older.trace.tracked) trace.older++;
    }
    trace.covered = trace.held + trace.older <= kWbufDepth - 1;
    if (!trace.covered) last_uncovered_[lane] = t;
    if (trace.cls == kClassStart && (!trace.covered || trace.marked)) {
      trace.fallback = true;
      const bool own_run   = trace.in_run && trace.run_age <= static_cast<int64_t>(trace.gap);
      const bool other_run = trace.in_run && trace.run_age <= static_cast<int64_t>(trace.gap_reg);
      if (tag_eq && member && up && own_run)
        trace.cls = kClassHit;
      else if (!tag_eq && (held || other_run))
        trace.cls = kClassCollision;
    }

    for (int back = 1; back <= 8; back++) {
      const Flight& older = flight_[slot(t - back)][lane];
      if (older.valid && older.trace.t == t - back && older.trace.tracked &&
          older.index == flight.index)
        trace.dependent = true;
    }
    trace.request = flight.cong_en && !trace.window && !trace.dependent &&
                    unchecked == kClassStart && !entry.contended && trace.covered && !trace.marked;
  }
}

// A stage in the finish cycle runs before the finish and one in the request
// cycle after the classification, so both see the macros and the epoch of
// their own cycle.
void Model::tile_stages(int64_t c, int after) {
  if (kTileGrantCycle == after) grant_descriptors(c - after);
  if (kRemoteReadCycle == after) read_remote(c - after);
}

void Model::grant_descriptors(int64_t t) {
  if (t < 0) return;

  // banks reserved for the scrub in this cycle
  std::array<bool, 8> reserved{};
  for (int bank = 0; bank < 8; bank++) reserved[bank] = bank_run_[bank] >= kTileRsvRun;

  // tile arbitration
  int next_tile = 0;
  int last      = -1;
  std::array<int, 2> bank_read{-1, -1};
  for (int i = 0; i < kLanes; i++) {
    int lane       = (rotate_ + i) % kLanes;
    Flight& flight = flight_[slot(t)][lane];
    if (!flight.valid || flight.trace.t != t || !flight.trace.request) continue;
    int bank = flight.trace.leaf & 7;
    if (next_tile == 1 && reserved[bank]) {
      flight.trace.reserved = true;
      next_tile             = 2;
      count(kCntTileRsv);
    } else if (next_tile < 2) {
      flight.trace.granted = true;
      flight.trace.tile    = next_tile;
      bank_read[next_tile] = bank;
      next_tile++;
      last = lane;
      count(kCntTileUse);
    }
  }
  if (last >= 0) rotate_ = (last + 1) % kLanes;

  // run of cycles with both tiles on one bank
  for (int bank = 0; bank < 8; bank++) {
    bool both       = bank_read[0] == bank && bank_read[1] == bank;
    bank_run_[bank] = both ? std::min(bank_run_[bank] + 1, kTileRsvRun) : 0;
  }
}

void Model::read_remote(int64_t t) {
  if (t < 0) return;
  for (int lane = 0; lane < kLanes; lane++) {
    Flight& flight = flight_[slot(t)][lane];
    if (!flight.valid || flight.trace.t != t || !flight.trace.granted) continue;
    count(kCntRowReads);
    bool perr = false;
    for (int m = 0; m < kUplinks; m++) {
      if (ctb_bad_[flight.trace.tile][static_cast<size_t>(flight.trace.leaf) * kUplinks + m]) {
        flight.remote[m] = 0;
        perr             = true;
      } else {
        flight.remote[m] = remote_read(flight.trace.leaf, m);
      }
    }
    if (perr) {
      count(kCntCtbPerr);
      set_irq(kIrqCtbPerr);
    }
  }
}

void Model::finish_descriptors(int64_t t) {
  if (t < 0) return;
  for (int lane = 0; lane < kLanes; lane++) {
    Flight& flight = flight_[slot(t)][lane];
    if (!flight.valid || flight.trace.t != t) continue;
    DescTrace& trace = flight.trace;

    const uint64_t live     = trace.snap & trace.members;
    const uint64_t base     = trace.base & trace.members;
    const uint64_t standing = trace.standing & trace.members;
    Decision hash     = hash_path(live, base, standing, trace.stand_set, trace.slot_member, trace.h1,
                                  flight.base_weight, &trace.start);
    Decision decision = hash;
    if (live != 0) remap_member(live, trace.h1, flight.weight, &trace.total_weight, &trace.dividend_k);
    if (base != 0) remap_member(base, trace.h1, flight.base_weight, &trace.base_weight, &trace.base_k);

    // tile choice over the standing set, whether or not the class uses it,
    // with the tie rule on w (section 8.2)
    bool found  = false;
    uint8_t choice = 0;
    if (trace.granted && live != 0) {
      choice = tile_choose(trace.tile, trace.stand_set, flight);
      found  = true;
    }

    if (!trace.committed) {
      decision        = Decision();
      decision.valid  = true;
      decision.kind   = kNoPath;
      decision.uplink = 0;
    } else if (!trace.tracked) {
      decision = hash;
    } else if (trace.cls == kClassHit) {
      decision.uplink = flight.before.path;
      decision.kind   = kKeep;
    } else if (trace.cls == kClassCollision) {
      decision = hash;
    } else if (found) {
      decision.uplink = choice;
      decision.kind   = kCong;
    }
    decision.valid = true;
    decision.stamp = trace.stamp;

    // flowlet write
    flight.after = flight.before;
    if (trace.tracked && decision.kind != kNoPath) {
      Entry entry = flight.before;
      bool write  = false;
      if (trace.cls == kClassHit) {
        if (((entry.ts ^ trace.tq) & 0xFFF) != 0 || !entry.valid) {
          entry.ts    = trace.tq;
          entry.valid = true;
          write       = true;
        }
      } else if (trace.cls == kClassCollision) {
        if (!entry.contended) {
          entry.contended = true;
          write           = true;
        }
      } else {
        entry.valid     = true;
        entry.tag       = flight.tag;
        entry.path      = decision.uplink;
        entry.ts        = trace.tq;
        entry.contended = false;
        entry.inherited = decision.kind != kCong;
        write           = true;
      }
      flight.writes = write;
      flight.after  = write ? entry : flight.before;
      if (write) {
        trace.wrote           = true;
        trace.wrote_inherited = trace.cls == kClassStart && entry.inherited;
      }
    }

    trace.result = decision;
    out_ring_[slot(t + kLatency)].dec[lane]   = decision;
    out_trace_[slot(t + kLatency)][lane]      = trace;
  }
}

const DescTrace* Model::trace_of(int64_t t, int lane) const {
  const DescTrace& trace = out_trace_[slot(t + kLatency)][lane];
  if (!out_ring_[slot(t + kLatency)].dec[lane].valid || trace.t != t) return nullptr;
  return &trace;
}

// -------------------------------------------------------------- injected errors
void Model::inject_flt_error(int lane, uint32_t index) {
  flt_bad_[lane][index & (kFltEntries - 1)] = true;
}

// -------------------------------------------------------------- write buffer
// One cycle of every lane's buffer (section 5.10): the lookup of the
// descriptor of c-3, the push of the write of c-16 and the drains, all
// judged on the slots as they stand at the start of the cycle, and the
// expiry of each slot for the start of the next.
void Model::run_wbuf() {
  const int64_t c = cycle_;

  // drops of last cycle's pushes count in this one
  if (wbuf_drops_due_ != 0) {
    count(kCntWbDrop, wbuf_drops_due_);
    set_irq(kIrqWbDrop);
    wbuf_drops_due_ = 0;
  }

  // bank writes and sweep overruns of last cycle count in this one
  if (flt_writes_due_ != 0) count(kCntFltWrites, flt_writes_due_);
  if (sweep_over_due_ != 0) {
    count(kCntSweepOvr, sweep_over_due_);
    set_irq(kIrqSweepOvr);
  }
  flt_writes_due_ = 0;
  sweep_over_due_ = 0;
  if (!flowlet_) return;

  const bool clearing = c >= init_start_ + kClearFirst && c <= init_start_ + kClearLast;
  if (c == init_start_ + kClearFirst) {
    for (int lane = 0; lane < kLanes; lane++) {
      std::fill(table_[lane].begin(), table_[lane].end(), Entry());
      std::fill(flt_bad_[lane].begin(), flt_bad_[lane].end(), false);
    }
  }

  for (int lane = 0; lane < kLanes; lane++) {
    auto& slots = wbuf_[lane];
    int held_count = 0;
    for (int i = 0; i < kWbufDepth; i++) held_count += slots[i].held ? 1 : 0;
    auto held_at = [&slots](uint32_t index) {
      for (int i = 0; i < kWbufDepth; i++)
        if (slots[i].held && slots[i].index == index) return i;
      return -1;
    };

    // slot count of the cover rule (section 5.11)
    const int64_t covering = c - kCoverCycle;
    Flight& cover          = flight_[slot(covering)][lane];
    if (covering >= 0 && cover.valid && cover.trace.t == covering && cover.trace.tracked)
      cover.trace.held = held_count;

    // lookup
    int read_bank     = -1;
    const int64_t t   = c - kLookupCycle;
    Flight& look      = flight_[slot(t)][lane];
    if (t >= 0 && look.valid && look.trace.t == t && look.trace.tracked) {
      look.trace.marked = marked(lane, look.index);
      bool forwarded = false;
      for (int back = 1; back <= kForwardSpan; back++) {
        const Flight& older = flight_[slot(t - back)][lane];
        if (older.valid && older.trace.t == t - back && older.trace.tracked && older.index == look.index)
          forwarded = true;
      }
      const Flight& pushed = flight_[slot(t - kForwardSpan - 1)][lane];
      if (pushed.valid && pushed.trace.t == t - kForwardSpan - 1 && pushed.writes && pushed.index == look.index)
        forwarded = true;
      int held = held_at(look.index);
      if (held >= 0) {
        look.looked_up = slots[held].entry;
      } else if (!forwarded) {
        look.bank_read = true;
        look.bank_bad  = flt_bad_[lane][look.index];
        look.looked_up = look.bank_bad ? Entry() : table_[lane][look.index];
        read_bank      = static_cast<int>(look.index & 7);
      }
    }

    // push; only a hit's write may take an expired slot
    int merge = -1, take = -1, replace = -1;
    const int64_t w = c - kPushCycle;
    Flight& done    = flight_[slot(w)][lane];
    bool push       = w >= 0 && done.valid && done.trace.t == w && done.writes && !clearing;
    if (push) {
      const bool hit = done.trace.cls == kClassHit;
      merge = held_at(done.index);
      for (int i = 0; i < kWbufDepth && merge < 0 && take < 0; i++)
        if (!slots[i].held) take = i;
      for (int i = 0; i < kWbufDepth && hit && merge < 0 && take < 0 && replace < 0; i++)
        if (slots[i].expired) replace = i;
      if (merge < 0 && take < 0 && replace < 0) {
        push = false;
        wbuf_drops_due_++;
        marks_[lane].dropped.push_back(
            Marks::Drop{done.index, hit, run_key(done.index, done.after.tag), done.trace.tq});
        dropped_.push_back({w, lane});
        if (dropped_.size() > 65536) dropped_.pop_front();
      }
    }

    // Drains, one for banks 0 to 3 and one for banks 4 to 7, chosen from the
    // slots at the start of the cycle. A slot that the push merges into does
    // not drain. A slot that the push replaces still drains its old entry.
    int drains = 0;
    uint8_t& used = bank_use_[lane];
    used          = clearing ? 0xFF : 0;
    if (read_bank >= 0) used |= static_cast<uint8_t>(1u << read_bank);
    for (int half = 0; half < 2 && !clearing; half++) {
      for (int i = 0; i < kWbufDepth; i++) {
        WbufSlot& one = slots[i];
        int bank      = static_cast<int>(one.index & 7);
        if (!one.held || bank / 4 != half || bank == read_bank || i == merge) continue;
        table_[lane][one.index]   = one.entry;
        flt_bad_[lane][one.index] = false;
        one.held                  = false;
        used |= static_cast<uint8_t>(1u << bank);
        sweep_drained(lane, one.index);
        drains++;
        break;
      }
    }
    if (drains == 2) wbuf_double_[lane]++;
    flt_writes_due_ += clearing ? kBanks : static_cast<uint32_t>(drains);

    if (push && merge >= 0) wbuf_merges_[lane]++;
    if (push && merge >= 0) slots[merge].entry = done.after;
    if (push && take >= 0) slots[take] = WbufSlot{true, done.index, done.after};
    if (push && replace >= 0) slots[replace] = WbufSlot{true, done.index, done.after};
    if (push && replace >= 0) wbuf_replaced_[lane]++;
    wbuf_most_[lane] = std::max(wbuf_most_[lane], wbuf_held(lane));

    // expiry at the start of the next cycle, on T and GAP of this one; a
    // slot whose index a tracked descriptor of c-15 to c-2 looked up, or is
    // about to, is kept for that descriptor's write
    for (int i = 0; i < kWbufDepth; i++) {
      const bool pushed = push && (i == merge || i == take || i == replace);
      bool in_flight    = false;
      for (int64_t back = c + 1 - kPushCycle; back <= c + 1 - kLookupCycle && slots[i].held && !in_flight; back++) {
        const Flight& older = flight_[slot(back)][lane];
        in_flight = back >= 0 && older.valid && older.trace.t == back && older.trace.tracked &&
                    older.index == slots[i].index;
      }
      slots[i].expired = slots[i].held && !pushed && !in_flight &&
                         static_cast<uint32_t>((quanta() - slots[i].entry.ts) & 0xFFF) > gap_;
    }
  }

  // slots held at the start of the first clear cycle are free from the next
  if (c == init_start_ + kClearFirst)
    for (int lane = 0; lane < kLanes; lane++) wbuf_[lane].fill(WbufSlot());
}

// -------------------------------------------------------------- sweeper
// One cycle of every lane's sweeper (section 5.8), after the lookups and
// drains of the cycle have marked their banks.
void Model::run_sweeper() {
  const int64_t c = cycle_;
  if (!flowlet_) return;

  const uint32_t now     = stamp();
  const bool     changed = c > 0 && now != prev_stamp_;
  prev_stamp_            = now;
  const uint32_t age_max = sweep_clear_age(gap_);
  const int      limit   = sweep_limit(gap_);
  const bool     clearing = c >= init_start_ + kClearFirst && c <= init_start_ + kClearLast;

  for (int lane = 0; lane < kLanes; lane++) {
    Sweeper& sweeper = sweep_[lane];
    bool all_done    = true;
    for (const SweepEngine& engine : sweeper.engine) all_done = all_done && engine.state == kSweepDone;

    // restart cycle; a pass that would first go over its limit here is not counted
    if (clearing || all_done) {
      if (all_done) sweeper.passes++;
      if (!sweeper.over && sweeper.changes > limit) sweeper.restart_overs++;
      for (SweepEngine& engine : sweeper.engine) engine = SweepEngine();
      sweeper.changes = 0;
      sweeper.over    = false;
      continue;
    }

    if (!sweeper.over && sweeper.changes > limit) {
      sweeper.over = true;
      sweeper.overs++;
      sweep_over_due_++;
    }

    for (int bank = 0; bank < kBanks; bank++) {
      SweepEngine& engine = sweeper.engine[bank];
      const uint32_t index = static_cast<uint32_t>(engine.row * kBanks + bank);
      const bool free      = !((bank_use_[lane] >> bank) & 1);
      bool next_row        = false;
      switch (engine.state) {
        case kSweepRead:
          if (!free) break;
          engine.state      = kSweepCheck;
          engine.read_at    = c;
          engine.read_stamp = now;
          engine.drained_at = -1;
          engine.bad        = flt_bad_[lane][index];
          engine.entry      = table_[lane][index];
          break;
        case kSweepCheck: {
          // the power-up row of cycle 1 is unknown, and its write lands before the first clear
          bool old_enough = c >= kClearFirst && engine.entry.valid &&
                            ((engine.read_stamp - static_cast<uint32_t>(engine.entry.ts)) & 0xFFF) > age_max;
          bool expired    = old_enough && !engine.bad;
          if (old_enough && engine.bad) sweeper.bad_skips.push_back({c, static_cast<uint32_t>(index)});
          if (expired && marked(lane, index))
            sweeper.marked_expiries.push_back({c, static_cast<uint32_t>(index)});
          if (expired)
            engine.state = kSweepWrite;
          else
            next_row = true;
          break;
        }
        case kSweepWrite:
          if (sweep_cancelled(lane, index, engine)) {
            next_row = true;
          } else if (free) {
            table_[lane][index].valid = false;
            sweeper.writes++;
            flt_writes_due_++;
            next_row = true;
          }
          break;
        case kSweepDone: break;
      }
      if (next_row) {
        engine.state = engine.row + 1 < kBankRows ? kSweepRead : kSweepDone;
        engine.row   = engine.row + 1 < kBankRows ? engine.row + 1 : engine.row;
      }
    }

    if (changed) sweeper.changes = std::min(sweeper.changes + 1, kStampChangesMax);
  }
}

// -------------------------------------------------------------- drop marks
// Roll-over, the marks and runs of this cycle's drops and their run times
// take effect from the next cycle, after the lookups, the drops and the
// sweeper have tested the vectors of this one (section 5.11). The run state
// of this cycle is kept for the classification three cycles on.
void Model::run_marks() {
  const int64_t c = cycle_;
  if (!flowlet_) return;
  const uint32_t now      = stamp();
  const bool     clearing = c >= init_start_ + kClearFirst && c <= init_start_ + kClearLast;
  for (int lane = 0; lane < kLanes; lane++) {
    uint64_t any = 0;
    for (int word = 0; word < kMarkBits / 64; word++) any |= marks_[lane].current[word] | marks_[lane].previous[word];
    marked_now_[lane] = any != 0;
  }
  for (Marks& lane : marks_) {
    lane.history[c % kRunHistory]       = lane.run;
    lane.history_cycle[c % kRunHistory] = c;
    if (clearing) {
      lane.current.fill(0);
      lane.previous.fill(0);
      lane.run.current.fill(0);
      lane.run.previous.fill(0);
      lane.rolled = now;
    } else if (lane.roll_next) {
      lane.previous     = lane.current;
      lane.run.previous = lane.run.current;
      lane.current.fill(0);
      lane.run.current.fill(0);
      lane.rolled = lane.last_now;
    }
    // the roll-over of the next cycle, on this cycle's T and GAP against
    // the roll time that the next cycle holds
    lane.roll_next = !clearing && ((now - lane.rolled) & 0xFFF) > gap_;
    lane.last_now  = now;
    // every drop marks its index, and a dropped hit write puts its key in a
    // run with its descriptor's timestamp
    for (const Marks::Drop& drop : lane.dropped) {
      const uint32_t bit = (drop.index >> 3) & (kMarkBits - 1);
      lane.current[bit / 64] |= 1ull << (bit % 64);
      if (!drop.hit) continue;
      lane.run.current[drop.key / 64] |= 1ull << (drop.key % 64);
      lane.run.time[drop.key] = drop.stamp;
    }
    lane.dropped.clear();
  }
}

bool Model::marked(int lane, uint32_t index) const {
  const uint32_t bit = (index >> 3) & (kMarkBits - 1);
  const Marks& marks = marks_[lane];
  return ((marks.current[bit / 64] | marks.previous[bit / 64]) >> (bit % 64)) & 1;
}

bool Model::key_in_run(int lane, uint8_t key) const { return marks_[lane].run.in_run(key); }

const Model::Runs* Model::run_state(int lane, int64_t c) const {
  const Marks& marks = marks_[lane];
  const int entry    = static_cast<int>(c % kRunHistory);
  return c >= 0 && marks.history_cycle[entry] == c ? &marks.history[entry] : nullptr;
}

// A write waits on the entry as read, so a lookup, a push or a drain of the
// index after the read cancels it (section 5.8). A slot that only holds the
// index does not.
bool Model::sweep_cancelled(int lane, uint32_t index, const SweepEngine& engine) const {
  const int64_t c = cycle_;
  for (int64_t t = c - kCancelFirst; t <= c - kCancelLast; t++) {
    if (t < 0) continue;
    const Flight& older = flight_[slot(t)][lane];
    if (older.valid && older.trace.t == t && older.trace.tracked && older.index == index) return true;
  }
  const Flight& pushed = flight_[slot(c - kPushCycle)][lane];
  if (c >= kPushCycle && pushed.valid && pushed.trace.t == c - kPushCycle && pushed.trace.tracked &&
      pushed.writes && pushed.index == index)
    return true;
  return engine.drained_at > engine.read_at && engine.drained_at < c;
}

void Model::sweep_drained(int lane, uint32_t index) {
  SweepEngine& engine = sweep_[lane].engine[index & (kBanks - 1)];
  bool waiting = engine.state == kSweepCheck || engine.state == kSweepWrite;
  if (waiting && engine.row == static_cast<int>(index / kBanks) && engine.drained_at < 0 &&
      cycle_ > engine.read_at)
    engine.drained_at = cycle_;
}

int Model::wbuf_held(int lane) const {
  int held = 0;
  for (const WbufSlot& one : wbuf_[lane]) held += one.held ? 1 : 0;
  return held;
}

bool Model::write_dropped(int64_t t, int lane) const {
  return std::binary_search(dropped_.begin(), dropped_.end(), std::make_pair(t, lane));
}

void Model::inject_ctb_error(int copy, uint16_t leaf, int uplink) {
  ctb_bad_[copy & 1][static_cast<size_t>(leaf & 0x3FF) * kUplinks + (uplink & 0x3F)] = true;
}

// -------------------------------------------------------------- selector tiles
// Section 8.2: u is the first tied uplink at or after P[g]. Only a tie of
// two or more moves the state, and u is taken w[u] times in a row.
uint8_t Model::tile_choose(int tile, uint64_t live, Flight& flight) {
  DescTrace& trace = flight.trace;
  std::array<uint8_t, kUplinks> value{};
  uint8_t best = 0xFF;
  for (int m = 0; m < kUplinks; m++) {
    if (!((live >> m) & 1)) continue;
    value[m] = std::max(metric_[m], flight.remote[m]);
    best     = std::min(best, value[m]);
  }
  uint64_t tied = 0;
  for (int m = 0; m < kUplinks; m++)
    if (((live >> m) & 1) && value[m] == best) tied |= 1ull << m;

  uint8_t& pointer = tie_pointer_[tile][trace.group];
  uint8_t& run     = tie_count_[tile][trace.group];
  trace.tied         = tied;
  trace.tie_p_before = pointer;
  trace.tie_c_before = run;
  int chosen = 0;
  for (int i = 0; i < kUplinks; i++) {
    int m = (pointer + i) % kUplinks;
    if ((tied >> m) & 1) {
      chosen = m;
      break;
    }
  }

  if (__builtin_popcountll(tied) >= 2) {
    uint32_t next = chosen == pointer ? run + 1u : 1u;
    if (next >= flight.weight[chosen]) {
      pointer = static_cast<uint8_t>((chosen + 1) % kUplinks);
      run     = 0;
    } else {
      pointer = static_cast<uint8_t>(chosen);
      run     = static_cast<uint8_t>(next);
    }
  }
  trace.choice      = chosen;
  trace.tie_p_after = pointer;
  trace.tie_c_after = run;
  return static_cast<uint8_t>(chosen);
}

// -------------------------------------------------------------- from-leaf table
uint8_t Model::remote_read(uint16_t leaf, int uplink) const {
  const CtbEntry& entry = ctb_[static_cast<size_t>(leaf) * kUplinks + uplink];
  if (!entry.written) return 0;
  int64_t age = epoch_ - entry.epoch;
  if (age <= 1) return entry.metric;
  int64_t value = static_cast<int64_t>(entry.metric) - (age - 1);
  return static_cast<uint8_t>(value < 0 ? 0 : value);
}

void Model::run_ctb_queues() {
  const int64_t c = cycle_;
  if (!cong_) return;

  if (c == init_start_ + 8) {
    std::fill(ctb_.begin(), ctb_.end(), CtbEntry());
    for (auto& copy : ctb_bad_) std::fill(copy.begin(), copy.end(), false);
    for (auto& queue : ctb_queue_) queue.clear();
  }

  // drain the oldest write of every queue, except in scrub cycles
  bool scrub_cycle = c % kCtbScrubSpacing == kCtbScrubSpacing - 1;
  for (auto& queue : ctb_queue_) {
    if (queue.empty() || scrub_cycle) continue;
    const CtbWrite& write = queue.front();
    size_t index    = static_cast<size_t>(write.leaf) * kUplinks + write.uplink;
    CtbEntry& entry = ctb_[index];
    for (auto& copy : ctb_bad_) copy[index] = false;
    entry.metric  = write.metric;
    entry.epoch   = write.epoch;
    entry.written = true;
    queue.pop_front();
  }

  // then take this cycle's writes in lane order
  bool discard = c >= init_start_ + 8 && c <= init_start_ + 135;
  for (CtbWrite write : ctb_entering_) {
    if (discard) continue;
    write.epoch = epoch_;
    auto& queue = ctb_queue_[(write.leaf & 7) * 8 + (write.uplink >> 3)];
    bool merged = false;
    for (auto& waiting : queue) {
      if (waiting.leaf == write.leaf && waiting.uplink == write.uplink) {
        waiting = write;
        merged  = true;
      }
    }
    if (merged) continue;
    if (queue.size() < static_cast<size_t>(kCtbQueueMax)) {
      queue.push_back(write);
    } else {
      count(kCntCtbDrop);
      set_irq(kIrqCtbDrop);
    }
  }
  ctb_entering_.clear();
}

void Model::run_arrivals(const CycleIn& in) {
  if (!cong_) return;
  for (int lane = 0; lane < kLanes; lane++) {
    if (!in.arr[lane].valid) continue;
    uint32_t shim = in.arr[lane].shim;
    if (shim_version(shim) != kShimVersion) {
      count(kCntShimBad);
      set_irq(kIrqShimBad);
      continue;
    }
    count(kCntArrivals);
    const uint8_t kind = shim_kind(shim);
    if (kind == kShimStamp) {
      uint16_t x = skew_sample(stamp_now(), shim_payload(shim));
      stamp_arrivals_.push_back(StampArrival{lane, shim_leaf(shim), shim_tag(shim), x});
    } else if (kind == kShimReport) {
      // Reports are received and queued whatever SKEW_EN, which section 12.5
      // does not name. The event cycle is not given, so REPORTS_RECV counts
      // with ARRIVALS in cycle a.
      count(kCntReportsRecv);
      uint16_t value = std::min<uint16_t>(shim_payload(shim), kSkewMax);
      report_entering_.push_back(ReportWrite{shim_leaf(shim), static_cast<uint8_t>(value)});
    }
    if (kind != kShimPair) continue;
    CtbWrite write;
    write.leaf   = shim_leaf(shim);
    write.uplink = shim_ftag(shim);
    write.metric = shim_fmetric(shim);
    ctb_entering_.push_back(write);
  }
}

// -------------------------------------------------------------- estimators
void Model::run_estimators(const CycleIn& in) {
  if (!cong_) return;
  const int64_t c = cycle_;
  int port   = static_cast<int>(c % kUplinks);
  int shift  = static_cast<int>(dre_cfg_ & 0xF);
  uint32_t decay = bytes_[port] >> shift;
  int speed  = static_cast<int>((speed_[port / 16] >> (2 * (port % 16))) & 3);
  uint64_t scaled = static_cast<uint64_t>(bytes_[port] - decay) << speed;
  uint8_t level = 0;
  for (int i = 0; i < 7; i++)
    if (dre_thr_[i] <= scaled) level++;

  std::array<uint64_t, kUplinks> added{};
  for (const TxIn& tx : tx_prev_)
    if (tx.valid) added[tx.uplink & 0x3F] += tx.bytes & 0x3FFF;
  for (int p = 0; p < kUplinks; p++) {
    uint64_t next = static_cast<uint64_t>(bytes_[p]) - (p == port ? decay : 0) + added[p];
    bytes_[p]     = next > 0xFFFFFFull ? 0xFFFFFFu : static_cast<uint32_t>(next);
  }
  metric_[port] = level;
  tx_prev_      = in.tx;
}

// -------------------------------------------------------------- registers
uint32_t Model::reg_value(uint16_t addr) const {
  switch (addr) {
    case reg::kCtrl: return ctrl_;
    case reg::kLeafId: return leaf_id_;
    case reg::kSeed0: return seed0_;
    case reg::kSeed1: return seed1_;
    case reg::kClkPeriod: return clk_period_;
    case reg::kQuantum: return quantum_;
    case reg::kGap: return gap_;
    case reg::kAdminLo: return static_cast<uint32_t>(admin_);
    case reg::kAdminHi: return static_cast<uint32_t>(admin_ >> 32);
    case reg::kDreCfg: return dre_cfg_;
    case reg::kAgePeriod: return age_period_;
    case reg::kWinAddr: return (win_group_ << 8) | win_quad_;
    case reg::kIrqEnable: return irq_enable_;
    case reg::kIrqStatus: return irq_status_;
    case reg::kStampShift: return stamp_shift_;
    case reg::kStampEvery: return stamp_every_;
    case reg::kSkewWindow: return skew_window_;
    case reg::kSkewClasses: return skew_classes_;
    case reg::kSkewAge: return skew_age_;
    case reg::kGapMin: return gap_min_;
    case reg::kGapMargin: return gap_margin_;
    case reg::kSkewLeaf: return skew_leaf_;
    case reg::kSkewInfo: return skew_info();
    default: break;
  }
  if (path_class_reg(addr) >= 0) return path_class_[path_class_reg(addr)];
  if (addr >= reg::kDreThr0 && addr < reg::kDreThr0 + 28) return dre_thr_[(addr - reg::kDreThr0) / 4];
  if (addr >= reg::kSpeed0 && addr < reg::kSpeed0 + 16) return speed_[(addr - reg::kSpeed0) / 4];
  if (weight_reg_index(addr) >= 0) return weight_regs_[weight_reg_index(addr)];
  if (addr >= reg::kCounters && addr < reg::kCounters + 4 * kNumCounters)
    return counters_[(addr - reg::kCounters) / 4];
  return 0;
}

uint8_t Model::weight(int uplink) const {
  return static_cast<uint8_t>((weight_regs_[(uplink >> 3) & 7] >> (4 * (uplink & 7))) & 0xF);
}

Weights Model::weights_at(int64_t c) const {
  auto later = std::upper_bound(weight_hist_.begin(), weight_hist_.end(), c,
                                [](int64_t cycle, const std::pair<int64_t, WeightRegs>& entry) {
                                  return cycle < entry.first;
                                });
  if (later == weight_hist_.begin()) return weights_of(weight_hist_.front().second);
  return weights_of(std::prev(later)->second);
}

ApbExpect Model::apb_read(const ApbIn& apb) {
  ApbExpect expect;
  const int64_t c = cycle_;
  uint16_t addr   = apb.addr & 0xFFC;
  if (apb.write) return expect;

  // section 9.1: an unaligned address is unmapped
  if (apb.addr & 3) {
    expect.rdata      = 0;
    expect.rdata_mask = 0xFFFFFFFFu;
    expect.err        = true;
    return expect;
  }

  auto rw = [&](uint32_t value, uint32_t mask, bool known) {
    expect.rdata      = value & mask;
    expect.rdata_mask = known ? mask : 0;
  };

  if (addr == reg::kId) {
    rw(ASL_ID_VALUE, 0xFFFFFFFFu, true);
  } else if (addr == reg::kVersion) {
    rw(ASL_VERSION_VALUE, 0xFFFFFFFFu, true);
  } else if (addr == reg::kBuild) {
    rw((cong_ ? 1u : 0u) | (flowlet_ ? 2u : 0u), 0x3, true);
  } else if (addr == reg::kCtrl) {
    rw(cong_ ? ctrl_ : 0u, 0x7, true);
  } else if (addr == reg::kCmd || addr == reg::kCommit) {
    expect.err_known = false;
  } else if (addr == reg::kStatus) {
    uint32_t value = (init_busy(c - 1) ? 1u : 0u) | (window_setup_ ? 4u : 0u);
    uint32_t mask  = flowlet_ ? 0x5u : 0u;
    if (commit_idle_seen_) mask |= 0x2;
    rw(value, mask, true);
  } else if (addr == reg::kLeafId) {
    rw(leaf_id_, 0x3FF, cong_);
  } else if (addr == reg::kSeed0 || addr == reg::kSeed1) {
    rw(addr == reg::kSeed0 ? seed0_ : seed1_, 0xFFFFFFFFu, true);
  } else if (addr == reg::kClkPeriod) {
    rw(clk_period_, 0xFFFFFF, true);
  } else if (addr == reg::kQuantum) {
    rw(quantum_, 0xF, flowlet_);
  } else if (addr == reg::kGap) {
    rw(gap_, 0xFFF, flowlet_);
  } else if (addr == reg::kAdminLo || addr == reg::kAdminHi) {
    rw(reg_value(addr), 0xFFFFFFFFu, true);
  } else if (addr == reg::kDreCfg) {
    rw(dre_cfg_, 0xF, cong_);
  } else if (addr >= reg::kDreThr0 && addr < reg::kDreThr0 + 28) {
    rw(reg_value(addr), 0xFFFFFFF, cong_);
  } else if (addr >= reg::kSpeed0 && addr < reg::kSpeed0 + 16) {
    rw(reg_value(addr), 0xFFFFFFFFu, cong_);
  } else if (addr == reg::kAgePeriod) {
    rw(age_period_, ASL_AGE_PERIOD_MASK, cong_);
  } else if (addr == reg::kWinAddr) {
    rw((win_group_ << 8) | win_quad_, 0xFF3F, true);
  } else if (addr == reg::kWinData) {
    uint32_t value = 0;
    for (int i = 0; i < 4; i++)
      value |= static_cast<uint32_t>(shadow_[win_group_][win_quad_ * 4 + i] & 0x3F) << (8 * i);
    rw(value, 0xFFFFFFFFu, true);
    win_quad_ = (win_quad_ + 1) & 0x3F;
  } else if (addr == reg::kCommitStat) {
    rw(commit_last_group_ << 8, 0xFF01, commit_idle_seen_);
  } else if (addr >= reg::kGroupValid0 && addr < reg::kGroupValid0 + 32) {
    int base       = (addr - reg::kGroupValid0) / 4 * 32;
    uint32_t value = 0;
    for (int i = 0; i < 32; i++)
      if (committed_[base + i]) value |= 1u << i;
    rw(value, 0xFFFFFFFFu, commit_idle_seen_);
  } else if (addr == reg::kIrqStatus) {
    uint32_t mask = 0;
    for (int bit = 0; bit < kNumIrq; bit++)
      if (irq_settled(bit)) mask |= 1u << bit;
    rw(irq_status_, mask, true);
  } else if (addr == reg::kIrqEnable) {
    rw(irq_enable_, ASL_IRQ_ALL, true);
  } else if (skew_reg(addr) && !cong_) {
    rw(0, 0xFFFFFFFFu, true);
  } else if (addr == reg::kSkewInfo) {
    // the value of the cycle after setup
    const int64_t at = apb.setup >= 0 ? apb.setup + 1 : c - 2;
    const bool known = at >= 0 && info_cycle_[at % 8] == at;
    rw(known ? info_hist_[at % 8] : 0u, ASL_SKEW_INFO_REPORT_MASK | ASL_SKEW_INFO_AGE_MASK | ASL_SKEW_INFO_GAP_MASK,
       known);
  } else if (skew_reg(addr)) {
    rw(reg_value(addr), 0xFFFFFFFFu, true);
  } else if (weight_reg_index(addr) >= 0) {
    rw(reg_value(addr), 0xFFFFFFFFu, true);
  } else if (addr >= reg::kCounters && addr < reg::kCounters + 4 * kNumCounters) {
    int index = (addr - reg::kCounters) / 4;
    rw(counters_[index], 0xFFFFFFFFu, counter_settled(index));

    // FLT_WRITES moves in most cycles, so its read is held to the events up
    // to s-4 and those up to s, plus what a clear may have let through
    uint32_t low = 0, high = 0;
    if (index == kCntFltWrites && counter_range(index, c - 1, &low, &high)) {
      expect.rdata_mask = 0;
      expect.ranged     = true;
      expect.rdata_low  = low;
      expect.rdata_high = high;

      // a read inside the range pins the writes the model cannot count
      const uint32_t seen = apb.observed_rdata;
      if (seen >= low && seen <= high) {
        const uint32_t counted_low  = low - flt_extra_low_;
        const uint32_t counted_high = high - flt_extra_high_;
        if (seen > counted_high) flt_extra_low_ = std::max(flt_extra_low_, seen - counted_high);
        flt_extra_high_ = std::min(flt_extra_high_, seen - counted_low);
      }
    }
  } else {
    expect.rdata      = 0;
    expect.rdata_mask = 0xFFFFFFFFu;
    expect.err        = true;
  }
  return expect;
}

void Model::apb_write(const ApbIn& apb, ApbExpect& expect) {
  const int64_t c = cycle_;
  uint16_t addr   = apb.addr & 0xFFC;
  uint32_t bytes  = 0;
  for (int i = 0; i < 4; i++)
    if ((apb.strb >> i) & 1) bytes |= 0xFFu << (8 * i);
  auto merged = [&](uint32_t old) { return (old & ~bytes) | (apb.wdata & bytes); };
  expect.err       = false;
  expect.err_known = true;

  // unaligned, read-only and unmapped
  if (apb.addr & 3) {
    expect.err = true;
    return;
  }
  bool read_only = addr == reg::kId || addr == reg::kBuild || addr == reg::kStatus ||
                   addr == reg::kCommitStat || addr == reg::kVersion ||
                   (addr >= reg::kGroupValid0 && addr < reg::kGroupValid0 + 32) ||
                   (addr >= reg::kCounters && addr < reg::kCounters + 4 * kNumCounters);
  if (read_only) {
    expect.err = true;
    return;
  }

  switch (addr) {
    case reg::kCtrl: ctrl_ = merged(ctrl_) & 7; return;
    case reg::kLeafId: leaf_id_ = merged(leaf_id_) & 0x3FF; return;
    case reg::kSeed0: seed0_ = merged(seed0_); return;
    case reg::kSeed1: seed1_ = merged(seed1_); return;
    case reg::kClkPeriod: {
      uint32_t value = merged(clk_period_) & 0xFFFFFF;
      if (value == 0) expect.err = true;
      else clk_period_ = value;
      return;
    }
    case reg::kQuantum: {
      uint32_t value = merged(quantum_) & 0xF;
      if (value < 6 || value > 12) expect.err = true;
      else quantum_ = value;
      return;
    }
    case reg::kGap: {
      uint32_t value = merged(gap_) & 0xFFF;
      if (value < 1 || value > 3072) expect.err = true;
      else gap_ = value;
      return;
    }
    case reg::kAdminLo:
      admin_ = (admin_ & 0xFFFFFFFF00000000ull) | merged(static_cast<uint32_t>(admin_));
      return;
    case reg::kAdminHi:
      admin_ = (admin_ & 0xFFFFFFFFull) |
               (static_cast<uint64_t>(merged(static_cast<uint32_t>(admin_ >> 32))) << 32);
      return;
    case reg::kDreCfg: dre_cfg_ = merged(dre_cfg_) & 0xF; return;
    case reg::kAgePeriod: {
      // a period of one tick would let a scrub pass overrun, so 1 stores 2
      uint32_t value = merged(age_period_) & ASL_AGE_PERIOD_MASK;
      age_period_    = value == 1 ? ASL_AGE_PERIOD_MIN : value;
      return;
    }
    case reg::kWinAddr: {
      uint32_t value = merged((win_group_ << 8) | win_quad_);
      win_group_     = (value >> 8) & 0xFF;
      win_quad_      = value & 0x3F;
      return;
    }
    case reg::kWinData:
      for (int i = 0; i < 4; i++)
        if ((apb.strb >> i) & 1)
          shadow_[win_group_][win_quad_ * 4 + i] = static_cast<uint8_t>((apb.wdata >> (8 * i)) & 0x3F);
      win_quad_ = (win_quad_ + 1) & 0x3F;
      return;
    case reg::kIrqStatus: {
      uint32_t clear = apb.wdata & bytes & ASL_IRQ_ALL;
      irq_status_ &= ~clear;
      return;
    }
    case reg::kIrqEnable: irq_enable_ = merged(irq_enable_) & ASL_IRQ_ALL; return;
    case reg::kCmd: {
      bool flush = apb.wdata & 1;
      if (flush && (init_busy(c) || init_pending_ > c)) {
        expect.err = true;
        return;
      }
      if (flush) {
        init_pending_  = c + 1;
        pending_seed0_ = seed0_;
        pending_seed1_ = seed1_;
        pending_q_     = quantum_;
      }
      if (apb.wdata & 2) clear_now_ = true;
      return;
    }
    case reg::kCommit: {
      uint32_t op    = (apb.wdata >> 8) & 3;
      uint32_t group = apb.wdata & 0xFF;
      if (op != 1 && op != 2) {
        expect.err = true;
        return;
      }
      if (!commit_idle_seen_) {
        expect.err_known = false;
        if (apb.observed_err) return;
      }
      if (op == 1) {
        commit_waiting_ = true;
        commit_group_   = static_cast<uint8_t>(group);
        commit_pending_.fill(static_cast<uint8_t>((1u << kMemberMacros) - 1));
        commit_free_    = -1;
        slots_[group]     = shadow_[group];
        uint64_t members  = 0;
        for (int s = 0; s < kSlots; s++) members |= 1ull << (slots_[group][s] & 0x3F);
        members_[group]   = members;
        committed_[group] = true;
      } else {
        committed_[group] = false;
      }
      commit_last_group_ = group;
      last_commit_       = c;
      commit_idle_seen_  = false;
      count(kCntCommits);
      irq_event_[kIrqCommitDone] = c;
      irq_set_now_ |= 1u << kIrqCommitDone;
      return;
    }
    default: break;
  }
  if (addr >= reg::kDreThr0 && addr < reg::kDreThr0 + 28) {
    uint32_t& value = dre_thr_[(addr - reg::kDreThr0) / 4];
    value           = merged(value) & 0xFFFFFFF;
    return;
  }
  if (addr >= reg::kSpeed0 && addr < reg::kSpeed0 + 16) {
    uint32_t& value = speed_[(addr - reg::kSpeed0) / 4];
    value           = merged(value);
    return;
  }

  // adaptive gap registers; a build without congestion ignores writes to
  // the read-write ones, and SKEW_INFO stays read-only (section 9.1)
  if (skew_reg(addr)) {
    if (!cong_) {
      if (addr == reg::kSkewInfo) expect.err = true;
      return;
    }
    auto ranged = [&](uint32_t& field, uint32_t mask, uint32_t low, uint32_t high) {
      uint32_t value = merged(field) & mask;
      if (value < low || value > high) expect.err = true;
      else field = value;
    };
    switch (addr) {
      case reg::kStampShift: stamp_shift_ = merged(stamp_shift_) & ASL_STAMP_SHIFT_MASK; return;
      case reg::kStampEvery: {
        uint32_t value = merged(stamp_every_) & ASL_STAMP_EVERY_MASK;
        if (value != 2 && value != 4 && value != 8 && value != 16) expect.err = true;
        else stamp_every_ = value;
        return;
      }
      case reg::kSkewWindow: ranged(skew_window_, ASL_SKEW_WINDOW_MASK, 1, 65535); return;
      case reg::kSkewClasses:
        ranged(skew_classes_, ASL_SKEW_CLASSES_MASK, ASL_SKEW_CLASSES_MIN, ASL_SKEW_CLASSES_MAX);
        return;
      case reg::kSkewAge: ranged(skew_age_, ASL_SKEW_AGE_MASK, 1, 7); return;
      case reg::kGapMin: ranged(gap_min_, ASL_GAP_MIN_MASK, 1, ASL_GAP_MAX); return;
      case reg::kGapMargin: ranged(gap_margin_, ASL_GAP_MARGIN_MASK, 0, ASL_GAP_MARGIN_MAX); return;
      case reg::kSkewLeaf: skew_leaf_ = merged(skew_leaf_) & ASL_SKEW_LEAF_MASK; return;
      case reg::kSkewInfo: expect.err = true; return;
      default: break;
    }
    uint32_t& value = path_class_[path_class_reg(addr)];
    value           = merged(value) & 0x77777777u;
    return;
  }

  // weights hold from the next cycle, in every build
  if (weight_reg_index(addr) >= 0) {
    uint32_t& value = weight_regs_[weight_reg_index(addr)];
    uint32_t stored = weight_stored(merged(value));
    if (stored != value) {
      value = stored;
      if (weight_hist_.back().first == c + 1)
        weight_hist_.back().second = weight_regs_;
      else
        weight_hist_.push_back({c + 1, weight_regs_});
    }
    return;
  }
  expect.err = true;
}

// -------------------------------------------------------------- adaptive gap
void Model::due(int64_t when, int counter, int irq) { due_.push_back(DueEvent{when, counter, irq}); }

// counts and interrupts whose event cycle lies after the step that found them
void Model::run_due() {
  const int64_t c = cycle_;
  for (auto it = due_.begin(); it != due_.end();) {
    if (it->when > c) {
      ++it;
      continue;
    }
    if (it->when == c) {
      if (it->counter >= 0) count(it->counter);
      if (it->irq >= 0) set_irq(it->irq);
    }
    it = due_.erase(it);
  }
}

uint32_t Model::gap_of(uint16_t leaf) const {
  const uint16_t d = leaf & 0x3FF;
  if (!adapt_en() || age_[d] == 0) return gap_;
  return adapted_gap(gap_, report_[d], stamp_shift_, gap_min_, gap_margin_);
}

uint32_t Model::skew_info() const {
  if (!cong_) return 0;
  const uint16_t d = skew_leaf_ & 0x3FF;
  // The report field reads 0 while the report is not fresh (section 9.1).
  const uint32_t report = age_[d] != 0 ? report_[d] : 0;
  return report << ASL_SKEW_INFO_REPORT_SHIFT |
         static_cast<uint32_t>(age_[d] & 7) << ASL_SKEW_INFO_AGE_SHIFT |
         (gap_of(d) & 0xFFF) << ASL_SKEW_INFO_GAP_SHIFT;
}

// G of the descriptors of cycle t, from the values of cycle t+1 and GAP of
// cycle t (section 12.6). The classification in t+8 uses it.
void Model::adapt_descriptors(int64_t t) {
  if (t < 0 || !cong_) return;
  for (int lane = 0; lane < kLanes; lane++) {
    Flight& flight = flight_[slot(t)][lane];
    if (!flight.valid || flight.trace.t != t) continue;
    DescTrace& trace = flight.trace;
    const uint16_t d = trace.leaf;
    trace.adapted    = adapt_en() && age_[d] != 0;
    trace.report     = report_[d];
    trace.gap        = trace.adapted
                           ? adapted_gap(trace.gap_reg, report_[d], stamp_shift_, gap_min_, gap_margin_)
                           : trace.gap_reg;
  }
}

// Stamp arrivals of the last cycle, measured in this one (section 12.4).
// At most one is measured, the first in the rotating lane order from Q.
void Model::run_measure() {
  const int64_t m = cycle_;
  // Entries read as 0 after an init. No stamp is measured in F+1 to F+135,
  // so clearing them in F+1 is as good as any cycle of that span.
  if (m == init_start_ + kSkipFirst) meter_.clear();
  std::vector<StampArrival> arrivals;
  arrivals.swap(stamp_arrivals_);
  if (!cong_ || !skew_en() || arrivals.empty()) return;

  if (m >= init_start_ + kSkipFirst && m <= init_start_ + kSkipLast) {
    count(kCntSkewSkip, static_cast<uint32_t>(arrivals.size()));
    return;
  }

  const StampArrival* first = nullptr;
  for (int i = 0; i < kLanes && !first; i++)
    for (const StampArrival& arrival : arrivals)
      if (arrival.lane == (skew_q_ + i) % kLanes) first = &arrival;
  skew_q_ = (first->lane + 1) % kLanes;
  count(kCntSkewSamples);
  if (arrivals.size() > 1) count(kCntSkewSkip, static_cast<uint32_t>(arrivals.size() - 1));

  // x took the stamp of cycle a, and the window stores STAMP_SHIFT of cycle
  // m. The two differ only for a STAMP_SHIFT write in cycle a, which the
  // specification does not settle.
  std::optional<uint8_t> result =
      meter_.sample(first->leaf, path_class(path_class_, first->tag), first->x,
                    static_cast<uint16_t>(window_number_), static_cast<int>(stamp_shift_),
                    static_cast<int>(skew_classes_), m);
  if (meter_.last_parity_error()) due(m + kEntryErrorCycle, kCntSkewPerr, kIrqSkewPerr);
  if (!result) return;
  SkewResult presented;
  presented.held  = true;
  presented.leaf  = first->leaf;
  presented.value = *result;
  presented.shift = static_cast<uint8_t>(stamp_shift_);
  presented_.push_back({m + kResultCycle, presented});
  results_total_++;
  due(m + kResultCycle, kCntSkewResults);
}

// Report queue of section 12.5: the oldest report writes, then the reports
// of the last cycle's arrivals enter in lane order. An init start or a
// STAMP_SHIFT change empties it and clears every age counter instead.
void Model::run_reports(bool emptied) {
  const int64_t c = cycle_;
  std::vector<ReportWrite> entering;
  entering.swap(report_entering_);
  if (!cong_) return;

  // The reports that would enter in this cycle are lost without a GAP_DROP
  // count, and the report values stay, only the age counters clear.
  if (emptied) {
    report_queue_.clear();
    std::fill(age_.begin(), age_.end(), 0);
    return;
  }

  if (!report_queue_.empty()) {
    const ReportWrite& oldest = report_queue_.front();
    report_[oldest.leaf]      = oldest.value;
    age_[oldest.leaf]         = static_cast<uint8_t>(skew_age_);
    age_set_[oldest.leaf]     = c;
    report_queue_.pop_front();
  }

  for (const ReportWrite& report : entering) {
    bool merged = false;
    for (ReportWrite& waiting : report_queue_) {
      if (waiting.leaf != report.leaf) continue;
      waiting.value = report.value;
      merged        = true;
    }
    if (merged) continue;
    if (report_queue_.size() < static_cast<size_t>(kReportQueue)) {
      report_queue_.push_back(report);
    } else {
      count(kCntGapDrop);
      set_irq(kIrqGapDrop);
    }
  }
}

// An age tick in this cycle advances the window tick count. A boundary
// steps down every age counter not set in the same cycle.
void Model::run_window(uint32_t limit) {
  const int64_t c = cycle_;
  window_ticks_++;
  if (window_ticks_ < limit) return;
  window_ticks_    = 0;
  window_number_   = (window_number_ + 1) & kWindowMask;
  window_boundary_ = c;
  for (int d = 0; d < kLeaves; d++)
    if (age_[d] != 0 && age_set_[d] != c) age_[d]--;
}

bool Model::result_waiting(uint16_t leaf) const {
  const SkewResult& held = result_slot_[leaf & 7];
  if (held.held && held.leaf == (leaf & 0x3FF)) return true;
  for (const auto& presented : presented_)
    if (presented.second.leaf == (leaf & 0x3FF)) return true;
  return false;
}

bool Model::pick_in_flight(uint16_t leaf) const {
  for (const PickTrace& pick : picks_)
    if (pick.leaf == (leaf & 0x3FF)) return true;
  return false;
}

bool Model::shift_write_changes(const ApbIn& apb) const {
  if (!cong_ || !apb.write || apb.addr != reg::kStampShift) return false;
  uint32_t bytes = 0;
  for (int i = 0; i < 4; i++)
    if ((apb.strb >> i) & 1) bytes |= 0xFFu << (8 * i);
  uint32_t value = ((stamp_shift_ & ~bytes) | (apb.wdata & bytes)) & ASL_STAMP_SHIFT_MASK;
  return value != stamp_shift_;
}

}  // namespace asl
