// ============================================================================
// tb_chg_base.cpp : lane hash path with base, standing and reserve levels
// ============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vasl_chg_lane.h"
#include "verilated.h"

namespace {

constexpr int kUplinks = 64;
constexpr int kUplinkW = 6;
constexpr int kSlots = 256;
constexpr int kGroups = 256;
constexpr int kWeightW = 4;
constexpr int kWeightMax = 15;
constexpr int kLatency = 7;  // s8 to the s15 registers
constexpr int kRing = 16;
constexpr int kFlows = 24;
constexpr int kLevels = 4;
constexpr uint8_t kGroup = 0x5a;
constexpr uint8_t kIdleGroup = 0x21;  // never committed

constexpr int kKindHash = 2;
constexpr int kKindRemap = 3;
constexpr int kKindNoPath = 4;

using Weights = std::array<uint8_t, kUplinks>;

// ---------------------------------------------------------------- wide fields
template <class W>
void PutField(W& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1)
      wide[pos / 32] |= mask;
    else
      wide[pos / 32] &= ~mask;
  }
}

uint64_t Bit(int m) { return uint64_t(1) << m; }

uint64_t Span(int low, int high) {
  uint64_t bits = 0;
  for (int m = low; m <= high; ++m) bits |= Bit(m);
  return bits;
}

// ---------------------------------------------------------------- group table
struct Table {
  int id = 0;
  uint64_t mask = 0;
  std::array<uint8_t, kSlots> slots{};
};

// ---------------------------------------------------------------- reserve levels
// Closed levels C1 to Cn in the order in which they were closed. Each level
// keeps the number it was given when closed, so that a flow can tell that
// two packets took their standing set from the same level.
struct Level {
  uint64_t bits = 0;
  long id = 0;
};

struct Levels {
  int count = 0;
  std::array<Level, kLevels> level{};

  uint64_t any() const {
    uint64_t bits = 0;
    for (int i = 0; i < count; ++i) bits |= level[i].bits;
    return bits;
  }
};

// Source of a standing set.
constexpr long kFromNone = -3;    // uncommitted, or no member live
constexpr long kFromOpen = -2;    // O, not closed by the descriptor's use
constexpr long kFromStand = -1;   // UM
// a closed level is given by its number, from 1

// Rows of the level rules, counted in the cycles where they apply.
constexpr int kRowSettled = 0;   // settled, levels held before are cleared
constexpr int kRowKept = 1;      // unsettled, every level kept, none added
constexpr int kRowShrunk = 2;    // a level lost uplinks and was kept
constexpr int kRowCompacted = 3; // a level left empty is removed, later ones move down
constexpr int kRowRemoved = 4;   // the last level left empty is removed
constexpr int kRowAdded = 5;     // a use of O closes it as the last level
constexpr int kRowAddEmpty = 6;  // a use of O with O & S(c) empty adds nothing
constexpr int kRowFull = 7;      // a use of O with four levels adds nothing
constexpr int kRowRefill = 8;    // a removal made room for the level that a use adds
constexpr int kRows = 9;
const char* const kRowName[kRows] = {"settled and cleared", "kept", "shrunk", "compacted",
                                     "last removed", "added", "use with nothing to add",
                                     "use with four levels", "added after a removal"};

// ---------------------------------------------------------------- reference
int WalkReference(uint64_t vec, int from) {
  for (int m = from; m < kUplinks; ++m)
    if ((vec >> m) & 1) return m;
  for (int m = 0; m < kUplinks; ++m)
    if ((vec >> m) & 1) return m;
  return 0;
}

int RemapStart(uint64_t base_members, const Weights& w, uint32_t dividend, int slot_member) {
  uint32_t total = 0;
  for (int m = 0; m < kUplinks; ++m)
    if ((base_members >> m) & 1) total += w[m];
  if (total == 0) return slot_member;
  const uint32_t k = dividend % total;
  uint32_t below = 0;
  for (int m = 0; m < kUplinks; ++m) {
    if (!((base_members >> m) & 1)) continue;
    if (k < below + w[m]) return m;
    below += w[m];
  }
  return -1;
}

struct Descriptor {
  bool valid = false;
  bool committed = false;
  uint8_t group = 0;
  uint8_t slot = 0;
  uint16_t dividend = 0;
  int flow = -1;
  int weight_version = 0;
  long snap_cycle = 0;
  long last_settled = -1;
  std::array<long, kUplinks> last_down{};
  uint64_t snap = 0;
  uint64_t base = 0;
  uint64_t stand = 0;
  Levels levels;        // closed levels as they stand in cycle t+8
  uint64_t open = 0;    // O = S & ~U & ~(C1 | .. | Cn)
  uint64_t vec = 0;     // standing set V
  long source = kFromNone;
  int level_index = -1; // i - 1 when V is taken from Ci
  bool uses = false;    // V taken from O, which the descriptor closes
  long closed_id = kFromOpen;  // number of the level that its use of O added
  Weights weight{};
  Weights base_weight{};
  Weights prior_base_weight{};
  Table table;
};

// Standing set of sections 6.3 and 6.4: UM, then the first Ci & S &
// members that is not empty, then O & members. The descriptor uses O when
// V is taken from it, so an empty V uses nothing.
void Stand(Descriptor& d) {
  const uint64_t members = d.table.mask;
  const uint64_t um = d.stand & members;
  d.open = d.snap & ~d.stand & ~d.levels.any();
  d.level_index = -1;
  d.uses = false;
  if (!d.committed) {
    d.vec = 0;
    d.source = kFromNone;
    return;
  }
  if (um != 0) {
    d.vec = um;
    d.source = kFromStand;
    return;
  }
  for (int i = 0; i < d.levels.count; ++i) {
    const uint64_t ci = d.levels.level[i].bits & d.snap & members;
    if (ci != 0) {
      d.vec = ci;
      d.source = d.levels.level[i].id;
      d.level_index = i;
      return;
    }
  }
  d.vec = d.open & members;
  d.uses = d.vec != 0;
  d.source = d.uses ? kFromOpen : kFromNone;
}

struct Expect {
  bool committed;
  int kind;
  int start;  // slot member for hash, remap start o, 0 for no path
  uint64_t vec;
  uint64_t live;
  uint64_t mask;
};

Expect Reference(const Descriptor& d) {
  Expect e{};
  e.committed = d.committed;
  if (!d.committed) {
    e.kind = kKindNoPath;
    return e;
  }
  const uint64_t members = d.table.mask;
  const int s = d.table.slots[d.slot];
  const uint64_t live = d.snap & members;
  const uint64_t bm = d.base & members;
  e.live = live;
  e.mask = members;
  e.vec = d.vec;
  if ((d.stand >> s) & 1) {
    e.kind = kKindHash;
    e.start = s;
  } else if (live != 0) {
    e.kind = kKindRemap;
    e.start = RemapStart(bm, d.base_weight, d.dividend, s);
  } else {
    e.kind = kKindNoPath;
    e.start = 0;
  }
  return e;
}

// ---------------------------------------------------------------- coverage
struct Counts {
  uint64_t checked = 0;
  uint64_t uncommitted = 0;
  uint64_t hash = 0;
  uint64_t remap = 0;
  uint64_t nopath = 0;
  uint64_t unsettled = 0;
  uint64_t base_differs = 0;  // remap with BM != L
  uint64_t start_down = 0;    // remap whose start is not live
  uint64_t walked = 0;        // remap whose path is not the start
  uint64_t wrapped = 0;       // remap whose path lies below the start
  uint64_t base_empty = 0;    // remap with BM empty, start at the slot member
  uint64_t stand_empty = 0;   // remap with UM empty
  uint64_t weighted = 0;      // remap with a weight other than 1 in BM
  uint64_t kept = 0;          // second packet of a flow held to its first path
  uint64_t kept_moved = 0;    // of those, with some other member lost or back
  uint64_t kept_reweighted = 0;  // of those, with a WEIGHT write in between
  uint64_t kept_level = 0;    // of those, both from one closed level
  uint64_t kept_closed = 0;   // of those, the first from O that it closed
  uint64_t base_held = 0;     // remap whose start differs with w in place of wB
  uint64_t base_loaded = 0;   // remap whose start differs with the wB before the last load
  uint64_t from_stand = 0;    // committed descriptors with V from UM
  uint64_t from_level[kLevels] = {};  // from Ci
  uint64_t from_open = 0;     // uses of O
  uint64_t open_unclosed = 0; // uses of O while four levels were held
  uint64_t level_narrow = 0;  // V from a level and unlike L
  uint64_t later_level = 0;   // V from a level after an earlier one that holds
                              // live uplinks of other groups
  uint64_t rows[kRows] = {};
  int most_levels = 0;
  uint64_t errors = 0;
};

std::string Hex(uint64_t value) {
  char text[20];
  std::snprintf(text, sizeof text, "%016llx", (unsigned long long)value);
  return text;
}

// One cycle of stimulus: status, settled flag and the descriptor at s8.
struct Stimulus {
  uint64_t up = ~uint64_t(0);
  bool settled = true;
  bool valid = false;
  bool committed = true;
  uint8_t slot = 0;
  uint16_t dividend = 0;
  int flow = -1;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vasl_chg_lane>(context.get());

  long cycles = 400000;
  uint32_t seed = 0x62617365u;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+cycles=", 8) == 0) cycles = std::atol(argv[i] + 8);
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = uint32_t(std::atol(argv[i] + 6));
  }
  std::mt19937_64 rng(seed);
  auto chance = [&](int per_mille) { return int(rng() % 1000) < per_mille; };

  // ---------------------------------------------------------------- stimulus state
  Table table;
  Table next_table;
  Weights weight;
  weight.fill(1);
  int weight_version = 0;
  std::array<std::pair<uint8_t, uint16_t>, kFlows> flows{};

  auto new_table = [&](int id) {
    Table t;
    t.id = id;
    int count = 1 + int(rng() % 16);
    if (chance(150)) count = 32 + int(rng() % 33);
    uint64_t chosen = 0;
    while (__builtin_popcountll(chosen) < count) chosen |= Bit(int(rng() % kUplinks));
    int list[kUplinks];
    int n = 0;
    for (int m = 0; m < kUplinks; ++m)
      if ((chosen >> m) & 1) list[n++] = m;
    for (int s = 0; s < kSlots; ++s) t.slots[s] = uint8_t(list[s < n ? s : rng() % n]);
    t.mask = 0;
    for (int s = 0; s < kSlots; ++s) t.mask |= Bit(t.slots[s]);
    for (auto& f : flows) f = {uint8_t(rng() % kSlots), uint16_t(rng())};
    return t;
  };

  // Members 0 to 7, each on 32 slots.
  auto fixed_table = [&](int id) {
    Table t;
    t.id = id;
    for (int s = 0; s < kSlots; ++s) t.slots[s] = uint8_t(s % 8);
    t.mask = Span(0, 7);
    for (auto& f : flows) f = {uint8_t(rng() % kSlots), uint16_t(rng())};
    return t;
  };

  auto new_weights = [&]() {
    const int style = int(rng() % 4);
    for (int m = 0; m < kUplinks; ++m) {
      if (style == 0)
        weight[m] = 1;
      else if (style == 1)
        weight[m] = uint8_t(1u << (rng() % 4));
      else
        weight[m] = uint8_t(1 + rng() % kWeightMax);
    }
    ++weight_version;
  };

  int table_count = 0;

  // ---------------------------------------------------------------- reference state
  // B, U, wB and the closed levels as sections 6.4 and 6.5 state them, in
  // the cycles of the snapshot that the RTL sees. The snapshot and settled
  // flag given in RTL cycle x are S and settled of cycle x-1, and a
  // descriptor at s8 in cycle x takes them with the levels of cycle x. The
  // weights of cycle x reach the s10 pins two cycles later and the s14
  // pins six cycles later.
  uint64_t ref_base = 0;
  uint64_t ref_stand = 0;
  Weights ones;
  ones.fill(1);
  Weights ref_base_weight = ones;
  Weights prior_base_weight = ones;
  Levels levels;
  long next_level_id = 1;
  long last_settled = -1;
  std::array<long, kUplinks> last_down{};
  last_down.fill(-1);
  std::array<Weights, kRing> weight_at{};
  for (auto& w : weight_at) w = weight;

  Descriptor pipe[kRing];
  Counts counts;
  long x = 0;

  // first path of each flow since its table last changed
  struct First {
    int path;
    int kind;
    long cycle;
    uint64_t snap;
    int weight_version;
    long source;
    bool closed;  // took V from O and closed it as a level
  };
  std::map<std::pair<int, int>, First> first;

  // ---------------------------------------------------------------- pins
  auto drive_table = [&](const Table& t) {
    dut->chg_buf_mask_q = t.mask;
    for (int s = 0; s < kSlots; ++s) PutField(dut->chg_buf_slots_q, s * kUplinkW, kUplinkW, t.slots[s]);
  };
  auto drive_weights_s10 = [&](const Weights& w) {
    for (int m = 0; m < kUplinks; ++m) PutField(dut->chg_weight_s10, m * kWeightW, kWeightW, w[m]);
  };
  auto drive_weights_s14 = [&](const Weights& w) {
    for (int m = 0; m < kUplinks; ++m) PutField(dut->chg_weight_s14, m * kWeightW, kWeightW, w[m]);
  };
  // Inputs settle before the rising edge, because the bound checkers sample
  // the values of the last evaluation before it.
  auto tick = [&]() {
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
  };

  // ---------------------------------------------------------------- reset
  // Reset clears B, U and the levels, and every flow starts afresh.
  auto apply_reset = [&]() {
    dut->rst_n = 0;
    dut->lane_mem_valid_s8 = 0;
    dut->clk = 0;
    dut->eval();
    for (int i = 0; i < 4; ++i) tick();
    dut->rst_n = 1;
    dut->eval();
    ref_base = 0;
    ref_stand = 0;
    ref_base_weight = ones;
    prior_base_weight = ones;
    levels = Levels();
    for (auto& d : pipe) d.valid = false;
    first.clear();
  };

  // ---------------------------------------------------------------- level rules
  // Levels of cycle x+1 from those of cycle x, S and settled of cycle x and
  // the descriptor of cycle x-1, which took the levels of cycle x.
  auto step_levels = [&](uint64_t snap, bool settled, Descriptor& before) {
    if (settled) {
      if (levels.count > 0) ++counts.rows[kRowSettled];
      levels = Levels();
      return;
    }
    Levels next;
    bool shrunk = false;
    bool removed = false;
    for (int i = 0; i < levels.count; ++i) {
      Level l = levels.level[i];
      uint64_t bits = l.bits & snap;
      shrunk = shrunk || (bits != 0 && bits != l.bits);
      if (bits == 0) {
        removed = true;
        ++counts.rows[i + 1 < levels.count ? kRowCompacted : kRowRemoved];
        continue;
      }
      l.bits = bits;
      next.level[next.count++] = l;
    }
    if (shrunk) ++counts.rows[kRowShrunk];
    bool added = false;
    if (before.valid && before.uses) {
      const uint64_t add = before.open & snap;
      if (next.count >= kLevels) {
        ++counts.rows[kRowFull];
      } else if (add == 0) {
        ++counts.rows[kRowAddEmpty];
      } else {
        Level l;
        l.bits = add;
        l.id = next_level_id++;
        before.closed_id = l.id;
        next.level[next.count++] = l;
        added = true;
        ++counts.rows[kRowAdded];
        if (levels.count >= kLevels) ++counts.rows[kRowRefill];
      }
    }
    if (!shrunk && !removed && !added) ++counts.rows[kRowKept];
    levels = next;
    if (levels.count > counts.most_levels) counts.most_levels = levels.count;
  };

  // ---------------------------------------------------------------- one cycle
  auto step = [&](const Stimulus& in) {
    const uint64_t snap = in.up;

    // reference vectors for the snapshot cycle x
    if (in.settled) {
      ref_base = snap;
      ref_stand = snap;
      last_settled = x;
      if (ref_base_weight != weight) {
        prior_base_weight = ref_base_weight;
        ref_base_weight = weight;
      }
    } else {
      ref_stand &= snap;
    }
    weight_at[x % kRing] = weight;
    step_levels(snap, in.settled, pipe[(x + kRing - 1) % kRing]);
    for (int m = 0; m < kUplinks; ++m)
      if (!((snap >> m) & 1)) last_down[m] = x;

    // descriptor at s8, reading the buffer in cycle x+1
    Descriptor& d = pipe[x % kRing];
    d = Descriptor();
    d.valid = in.valid;
    if (d.valid) {
      d.committed = in.committed;
      d.group = d.committed ? kGroup : kIdleGroup;
      d.flow = in.flow;
      d.slot = in.slot;
      d.dividend = in.dividend;
      d.snap_cycle = x;
      d.last_settled = last_settled;
      d.last_down = last_down;
      d.snap = snap;
      d.base = ref_base;
      d.stand = ref_stand;
      d.levels = levels;
      d.weight = weight;
      d.base_weight = ref_base_weight;
      d.prior_base_weight = prior_base_weight;
      d.weight_version = weight_version;
      d.table = next_table;
      Stand(d);
    }

    // pins of cycle x
    dut->chg_snap = snap;
    dut->flt_settled = in.settled;
    dut->lane_mem_valid_s8 = d.valid;
    dut->lane_group_s8 = d.valid ? d.group : uint8_t(rng());
    dut->lane_slot_s8 = d.valid ? d.slot : uint8_t(rng());
    dut->lane_div_s8 = d.valid ? d.dividend : uint16_t(rng());
    drive_table(table);
    drive_weights_s10(weight_at[(x + kRing - 2) % kRing]);
    drive_weights_s14(weight_at[(x + kRing - 6) % kRing]);
    tick();
    ++x;
    table = next_table;

    // ---------------------------------------------------------------- check s15
    if (x < kLatency) return;
    const Descriptor& c = pipe[(x - kLatency) % kRing];
    if (!c.valid) return;
    const Expect e = Reference(c);
    const bool grp_ok = dut->chg_grp_ok_s15;
    const int kind = dut->chg_hash_kind_s15;
    const int start = dut->chg_hash_path_s15;
    const uint64_t vec = dut->chg_walk_s15;
    const uint64_t mask = dut->chg_mask_s15;

    // cases of the reference, counted whatever the design gives
    const uint64_t members = c.table.mask;
    const uint64_t bm = c.base & members;
    const uint64_t um = c.stand & members;
    if (c.source == kFromStand) ++counts.from_stand;
    if (c.level_index >= 0) {
      ++counts.from_level[c.level_index];
      if (c.vec != e.live) ++counts.level_narrow;
      for (int i = 0; i < c.level_index; ++i)
        if (c.levels.level[i].bits & c.snap) ++counts.later_level;
    }
    if (c.uses) {
      ++counts.from_open;
      if (c.levels.count >= kLevels) ++counts.open_unclosed;
    }
    if (e.committed && e.kind == kKindRemap) {
      const int s = c.table.slots[c.slot];
      if (RemapStart(bm, c.weight, c.dividend, s) != e.start) ++counts.base_held;
      if (RemapStart(bm, c.prior_base_weight, c.dividend, s) != e.start) ++counts.base_loaded;
    }

    bool good = grp_ok == e.committed && kind == e.kind && start == e.start;
    if (e.committed) good = good && vec == e.vec && mask == e.mask;
    ++counts.checked;
    if (!good) {
      if (counts.errors < 10) {
        std::string held;
        for (int i = 0; i < c.levels.count; ++i) held += " C" + std::to_string(i + 1) + " " +
                                                         Hex(c.levels.level[i].bits);
        std::printf("ERROR cycle %ld slot %u div %u: ok %d kind %d start %d vec %s, expected ok "
                    "%d kind %d start %d vec %s live %s (S %s B %s U %s O %s%s members %s)\n",
                    c.snap_cycle, c.slot, c.dividend, grp_ok, kind, start, Hex(vec).c_str(),
                    e.committed, e.kind, e.start, Hex(e.vec).c_str(), Hex(e.live).c_str(),
                    Hex(c.snap).c_str(), Hex(c.base).c_str(), Hex(c.stand).c_str(),
                    Hex(c.open).c_str(), held.c_str(), Hex(c.table.mask).c_str());
      }
      ++counts.errors;
      return;
    }

    if (!e.committed) {
      ++counts.uncommitted;
      return;
    }
    if (c.base != c.snap || c.stand != c.snap) ++counts.unsettled;
    int path = start;
    if (kind == kKindHash) ++counts.hash;
    if (kind == kKindNoPath) ++counts.nopath;
    if (kind == kKindRemap) {
      ++counts.remap;
      path = WalkReference(vec, start);
      if (bm != e.live) ++counts.base_differs;
      if (!((e.live >> start) & 1)) ++counts.start_down;
      if (path != start) ++counts.walked;
      if (path < start) ++counts.wrapped;
      if (bm == 0) ++counts.base_empty;
      if (um == 0) ++counts.stand_empty;
      for (int m = 0; m < kUplinks; ++m)
        if (((bm >> m) & 1) && c.base_weight[m] != 1) {
          ++counts.weighted;
          break;
        }
    }

    // ---------------------------------------------------------------- flow stability
    // A flow's later packet with the same table and hash keeps the first
    // path when no cycle in between was settled and the path stayed up
    // throughout, whatever WEIGHT writes came between, when the first took
    // its standing set from UM, from a closed level, or from O that its use
    // closed as a level. A use of O while four levels are held closes
    // nothing, and its flows may move.
    if (c.flow < 0 || kind == kKindNoPath) return;
    const long source = c.uses ? c.closed_id : c.source;
    const auto key = std::make_pair(c.table.id, int(c.slot) << 16 | c.dividend);
    const auto it = first.find(key);
    if (it != first.end()) {
      const First& f = it->second;
      const bool stable = f.source == kFromStand || f.source > 0;
      const bool held = c.last_settled <= f.cycle && c.last_down[f.path] < f.cycle && stable;
      if (held) {
        ++counts.kept;
        if (((c.snap ^ f.snap) & members) != 0) ++counts.kept_moved;
        if (c.weight_version != f.weight_version) ++counts.kept_reweighted;
        if (f.source > 0) ++counts.kept_level;
        if (f.closed) ++counts.kept_closed;
        if (path != f.path || kind != f.kind) {
          if (counts.errors < 10)
            std::printf("ERROR cycle %ld slot %u div %u: path %d kind %d, first path %d kind %d "
                        "in cycle %ld with no settled cycle since\n",
                        c.snap_cycle, c.slot, c.dividend, path, kind, f.path, f.kind, f.cycle);
          ++counts.errors;
        }
      }
    }
    first[key] = First{path, kind, c.snap_cycle, c.snap, c.weight_version, source,
                       c.uses && source > 0};
  };

  // ---------------------------------------------------------------- directed levels
  // Group of members 0 to 7 on a lane that settles with every uplink up and
  // then stays unsettled. The members fall, and each level is closed by a
  // use of O while one member is up and held up by a non-member that went
  // down and came back. Four levels are then held, and a use of O adds
  // none, so a member that comes up joins the set that the group takes from
  // O. A level whose only uplink falls is removed and the later ones move
  // down, and the next use of O adds the fourth level again. The group then
  // keeps its standing set from that level when another member comes up,
  // and the levels clear when the lane settles.
  struct Probe {
    long cycle;
    int count;
    uint64_t vec;
  };
  std::vector<Probe> probes;
  uint64_t up = ~uint64_t(0);
  bool settled = true;
  auto hold = [&](int n) {
    for (int i = 0; i < n; ++i) {
      Stimulus in;
      in.up = up;
      in.settled = settled;
      in.valid = true;
      in.flow = int(rng() % kFlows);
      in.slot = flows[in.flow].first;
      in.dividend = flows[in.flow].second;
      step(in);
    }
  };
  // Levels and the standing set of the last descriptor, once the
  // descriptor and the level it closed have been checked.
  auto probe = [&]() {
    hold(kLatency + 2);
    const Descriptor& d = pipe[(x + kRing - 1) % kRing];
    probes.push_back(Probe{x, levels.count, d.vec});
  };
  auto bounce = [&](int m) {
    up &= ~Bit(m);
    hold(2);
    up |= Bit(m);
    hold(2);
  };

  for (int g = 0; g < kGroups; ++g) PutField(dut->chg_grp_valid, g, 1, g == kGroup);
  dut->chg_serve_q = 1;
  dut->chg_buf_group_q = kGroup;
  dut->chg_wr_pend = 0;
  dut->lane_mem_valid_s8 = 0;
  dut->flt_settled = 1;
  dut->chg_snap = 0;
  next_table = fixed_table(table_count++);
  table = next_table;
  drive_table(table);
  drive_weights_s10(weight);
  drive_weights_s14(weight);
  apply_reset();

  const uint64_t errors_before = counts.errors;
  hold(20);
  settled = false;
  up &= ~Span(0, 7);
  bounce(40);
  up |= Bit(0);
  probe();  // 0: C1 = {0, 40}
  up &= ~Bit(0);
  bounce(48);
  up |= Bit(1);
  probe();  // 1: C2 = {1, 48}
  up &= ~Bit(1);
  bounce(49);
  up |= Bit(2);
  probe();  // 2: C3 = {2, 49}
  up &= ~Bit(2);
  bounce(50);
  up |= Bit(3);
  probe();  // 3: C4 = {3, 50}
  up &= ~Bit(3);
  bounce(51);
  up |= Bit(4);
  probe();  // 4: four levels, V = {4} from O, nothing added
  up |= Bit(5);
  probe();  // 5: V = {4, 5} from O
  up &= ~Bit(48);
  probe();  // 6: C2 removed, C3 and C4 moved down, {4, 5, 51} added
  up |= Bit(6);
  probe();  // 7: V = {4, 5} from the new C4
  up |= Span(0, 7);
  settled = true;
  probe();  // 8: cleared, V = UM
  const uint64_t directed_errors = counts.errors - errors_before;
  uint64_t directed_rows[kRows];
  for (int r = 0; r < kRows; ++r) directed_rows[r] = counts.rows[r];
  const bool directed =
      probes.size() == 9 && probes[0].count == 1 && probes[0].vec == Bit(0) &&
      probes[1].count == 2 && probes[1].vec == Bit(1) && probes[2].count == 3 &&
      probes[2].vec == Bit(2) && probes[3].count == 4 && probes[3].vec == Bit(3) &&
      probes[4].count == 4 && probes[4].vec == Bit(4) && probes[5].count == 4 &&
      probes[5].vec == (Bit(4) | Bit(5)) && probes[6].count == 4 &&
      probes[7].count == 4 && probes[7].vec == (Bit(4) | Bit(5)) && probes[8].count == 0 &&
      probes[8].vec == Span(0, 7) && counts.rows[kRowCompacted] > 0 && counts.rows[kRowFull] > 0 &&
      counts.rows[kRowRefill] > 0;
  std::printf("directed levels:");
  for (const Probe& p : probes) std::printf(" [%d %s]", p.count, Hex(p.vec).c_str());
  std::printf("; %llu errors\n", (unsigned long long)directed_errors);

  // ---------------------------------------------------------------- random run
  // Reset is applied at the start and again halfway, each time followed by
  // an unsettled run so that the cleared vectors are seen.
  apply_reset();
  next_table = new_table(table_count++);
  up = ~uint64_t(0);
  settled = false;
  long run_left = 20 + long(rng() % 60);
  const long random_start = x;
  for (long n = 0; n < cycles; ++n) {
    if (n == cycles / 2) {
      apply_reset();
      settled = false;
      run_left = 20 + long(rng() % 60);
    }

    // settled and unsettled runs
    if (run_left == 0) {
      settled = !settled;
      run_left = settled ? 1 + long(rng() % 40) : 1 + long(rng() % 400);
    }
    --run_left;

    // member status: falls and returns, mostly of this group's members
    if (chance(40)) {
      int m = int(rng() % kUplinks);
      if (chance(800)) {
        do m = int(rng() % kUplinks);
        while (!((table.mask >> m) & 1));
      }
      up ^= Bit(m);
    }
    if (chance(2)) up &= ~table.mask;                   // every member down
    if (chance(3)) up |= table.mask;                    // every member back
    if (chance(1)) up = rng();                          // anything
    if (chance(3)) up &= table.mask & (rng() & rng());  // few standing
    if (chance(2)) up |= ~table.mask & rng();           // other uplinks back
    if (chance(4)) up &= ~(~table.mask & rng() & rng()); // other uplinks fall

    // weights and tables change now and then
    if (chance(3)) new_weights();
    if (chance(1)) {
      const int m = int(rng() % kUplinks);
      weight[m] = uint8_t(1 + rng() % kWeightMax);
      ++weight_version;
    }
    if (chance(1)) next_table = new_table(table_count++);

    Stimulus in;
    in.up = up;
    in.settled = settled;
    in.valid = chance(850);
    in.committed = !chance(20);
    if (chance(700)) {
      in.flow = int(rng() % kFlows);
      in.slot = flows[in.flow].first;
      in.dividend = flows[in.flow].second;
    } else {
      in.slot = uint8_t(rng() % kSlots);
      in.dividend = uint16_t(rng());
    }
    step(in);
  }
  dut->final();

  // ---------------------------------------------------------------- summary
  std::printf("checked %llu descriptors in %ld cycles: %llu uncommitted, %llu hash, %llu remap, "
              "%llu no path, %llu with B or U unlike S\n",
              (unsigned long long)counts.checked, x - random_start,
              (unsigned long long)counts.uncommitted, (unsigned long long)counts.hash,
              (unsigned long long)counts.remap, (unsigned long long)counts.nopath,
              (unsigned long long)counts.unsettled);
  std::printf("remap: %llu with BM unlike L, %llu start down, %llu walked, %llu wrapped, "
              "%llu BM empty, %llu UM empty, %llu weighted\n",
              (unsigned long long)counts.base_differs, (unsigned long long)counts.start_down,
              (unsigned long long)counts.walked, (unsigned long long)counts.wrapped,
              (unsigned long long)counts.base_empty, (unsigned long long)counts.stand_empty,
              (unsigned long long)counts.weighted);
  std::printf("base weights: %llu remaps whose start differs under w, %llu under the wB before "
              "the last load\n",
              (unsigned long long)counts.base_held, (unsigned long long)counts.base_loaded);
  std::printf("standing set from UM %llu, from C1 to C4 %llu %llu %llu %llu (%llu unlike L, %llu "
              "past a level held up by other uplinks), from O %llu (%llu with four levels "
              "held); at most %d levels\n",
              (unsigned long long)counts.from_stand, (unsigned long long)counts.from_level[0],
              (unsigned long long)counts.from_level[1], (unsigned long long)counts.from_level[2],
              (unsigned long long)counts.from_level[3], (unsigned long long)counts.level_narrow,
              (unsigned long long)counts.later_level, (unsigned long long)counts.from_open,
              (unsigned long long)counts.open_unclosed, counts.most_levels);
  std::printf("level rules, directed phase and random run:");
  for (int r = 0; r < kRows; ++r)
    std::printf(" %s %llu and %llu%s", kRowName[r], (unsigned long long)directed_rows[r],
                (unsigned long long)(counts.rows[r] - directed_rows[r]), r + 1 < kRows ? "," : "\n");
  std::printf("flows: %llu later packets held to their first path, %llu of them after a member "
              "of the group fell or came back, %llu across a WEIGHT write, %llu through a closed "
              "level (%llu from the O that the first packet closed); %llu errors\n",
              (unsigned long long)counts.kept, (unsigned long long)counts.kept_moved,
              (unsigned long long)counts.kept_reweighted, (unsigned long long)counts.kept_level,
              (unsigned long long)counts.kept_closed, (unsigned long long)counts.errors);
  bool rows_reached = true;
  for (int r = 0; r < kRows; ++r) rows_reached = rows_reached && counts.rows[r] > 0;
  bool levels_reached = counts.from_open > 0 && counts.level_narrow > 0 && counts.later_level > 0;
  for (int i = 0; i < kLevels; ++i) levels_reached = levels_reached && counts.from_level[i] > 0;
  const bool reached = counts.uncommitted && counts.hash && counts.remap && counts.nopath &&
                       counts.base_differs && counts.start_down && counts.walked &&
                       counts.wrapped && counts.base_empty && counts.stand_empty &&
                       counts.weighted && counts.kept_moved && counts.kept_reweighted &&
                       counts.kept_level && counts.kept_closed && counts.base_held &&
                       counts.base_loaded && counts.from_stand && levels_reached && rows_reached;
  if (!directed) std::printf("ERROR directed levels did not reach every planned state\n");
  if (!reached) std::printf("ERROR a counted case was never reached\n");
  if (counts.errors != 0 || !reached || !directed) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
