// ============================================================================
// tb_chg_base.cpp : lane hash path with base and standing vectors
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
#include <tuple>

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

// ---------------------------------------------------------------- group table
struct Table {
  int id = 0;
  uint64_t mask = 0;
  std::array<uint8_t, kSlots> slots{};
};

// ---------------------------------------------------------------- reference
// Hash path of sections 6.3 and 6.4 from the descriptor's own S, B, U, R,
// base weights and member table.
struct Expect {
  bool committed;
  int kind;
  int start;    // slot member for hash, remap start o, 0 for no path
  uint64_t vec; // UM when UM is not empty, else RM when it is not, else L
  uint64_t live;
  uint64_t mask;
};

// Standing set chosen for a committed descriptor.
constexpr int kFromStand = 0;
constexpr int kFromReserve = 1;
constexpr int kFromLive = 2;

// Rows of the reserve table.
constexpr int kRowSettled = 0;
constexpr int kRowClose = 1;
constexpr int kRowOpen = 2;
constexpr int kRowKeep = 3;
constexpr int kRowReopen = 4;
constexpr int kRows = 5;
const char* const kRowName[kRows] = {"settled", "closed by use", "open", "closed, kept",
                                     "reopened"};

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
  uint64_t reserve = 0;  // R as it stands in cycle t+8
  long reserve_epoch = 0;
  bool uses = false;     // takes its standing set from R, and closes it
  Weights weight{};
  Weights base_weight{};
  Weights prior_base_weight{};
  Table table;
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
  const uint64_t um = d.stand & members;
  const uint64_t rm = d.reserve & d.snap & members;
  e.live = live;
  e.mask = members;
  e.vec = um != 0 ? um : rm != 0 ? rm : live;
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
  uint64_t stand_empty = 0;   // remap over L because UM is empty
  uint64_t weighted = 0;      // remap with a weight other than 1 in BM
  uint64_t kept = 0;          // second packet of a flow held to its first path
  uint64_t kept_moved = 0;    // of those, with some other member lost or back
  uint64_t kept_reweighted = 0;  // of those, with a WEIGHT write in between
  uint64_t kept_reserve = 0;  // of those, both with their standing set from R
  uint64_t base_held = 0;     // remap whose start differs with w in place of wB
  uint64_t base_loaded = 0;   // remap whose start differs with the wB before the last load
  uint64_t from[3] = {};      // committed descriptors by the source of V
  uint64_t reserve_narrow = 0;  // V taken from R and unlike L
  uint64_t rows[kRows] = {};  // cycles by the row of the reserve table
  uint64_t errors = 0;
};

std::string Hex(uint64_t value) {
  char text[20];
  std::snprintf(text, sizeof text, "%016llx", (unsigned long long)value);
  return text;
}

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
  uint64_t up = ~uint64_t(0);
  bool settled = true;
  long run_left = 0;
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
  table = new_table(table_count++);
  next_table = table;

  // ---------------------------------------------------------------- reference state
  // B, U, wB and R as sections 6.4 and 6.5 state them, in the cycles of the
  // snapshot that the RTL sees. The snapshot and settled flag given in RTL
  // cycle x are S and settled of cycle x-1, and a descriptor at s8 in cycle
  // x takes them with the R of cycle x. The weights of cycle x reach the
  // s10 pins two cycles later and the s14 pins six cycles later.
  uint64_t ref_base = 0;
  uint64_t ref_stand = 0;
  Weights ones;
  ones.fill(1);
  Weights ref_base_weight = ones;
  Weights prior_base_weight = ones;
  uint64_t ref_reserve = 0;
  bool reserve_open = true;
  long reserve_epoch = 0;
  long last_settled = -1;
  std::array<long, kUplinks> last_down{};
  last_down.fill(-1);
  std::array<Weights, kRing> weight_at{};
  for (auto& w : weight_at) w = weight;

  Descriptor pipe[kRing];
  Counts counts;

  // first path of each flow since its table last changed
  struct First {
    int path;
    int kind;
    long cycle;
    uint64_t snap;
    int weight_version;
    bool uses;
    long epoch;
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

  for (int g = 0; g < kGroups; ++g) PutField(dut->chg_grp_valid, g, 1, g == kGroup);
  dut->chg_serve_q = 1;
  dut->chg_buf_group_q = kGroup;
  dut->chg_wr_pend = 0;
  dut->lane_mem_valid_s8 = 0;
  dut->flt_settled = 1;
  dut->chg_snap = 0;
  drive_table(table);
  drive_weights_s10(weight);
  drive_weights_s14(weight);

  // ---------------------------------------------------------------- reset
  // Reset is applied at the start and again halfway, each time followed by
  // an unsettled run so that the cleared vectors are seen.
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
    ref_reserve = 0;
    reserve_open = true;
    ++reserve_epoch;
    for (auto& d : pipe) d.valid = false;
    first.clear();
    settled = false;
    run_left = 20 + long(rng() % 60);
  };

  apply_reset();

  // ---------------------------------------------------------------- run
  for (long x = 0; x < cycles; ++x) {
    if (x == cycles / 2) apply_reset();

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

    const uint64_t snap = up;

    // weights and tables change now and then
    if (chance(3)) new_weights();
    if (chance(1)) {
      const int m = int(rng() % kUplinks);
      weight[m] = uint8_t(1 + rng() % kWeightMax);
      ++weight_version;
    }
    table = next_table;
    if (chance(1)) next_table = new_table(table_count++);

    // reference vectors for the snapshot cycle x
    if (settled) {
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

    // R and its flag for the descriptor of this cycle, by the first row of
    // the reserve table that applies in the cycle before
    const Descriptor& before = pipe[(x + kRing - 1) % kRing];
    int row = kRowKeep;
    if (settled) {
      row = kRowSettled;
    } else if (reserve_open && before.valid && before.uses) {
      row = kRowClose;
    } else if (reserve_open) {
      row = kRowOpen;
    } else if ((ref_reserve & snap) == 0) {
      row = kRowReopen;
    }
    if (row == kRowClose || row == kRowKeep) {
      ref_reserve &= snap;
      reserve_open = false;
    } else {
      ref_reserve = snap;
      reserve_open = true;
      ++reserve_epoch;
    }
    ++counts.rows[row];
    for (int m = 0; m < kUplinks; ++m)
      if (!((snap >> m) & 1)) last_down[m] = x;

    // descriptor at s8, reading the buffer in cycle x+1
    Descriptor& d = pipe[x % kRing];
    d = Descriptor();
    d.valid = chance(850);
    if (d.valid) {
      d.committed = !chance(20);
      d.group = d.committed ? kGroup : kIdleGroup;
      if (chance(700)) {
        d.flow = int(rng() % kFlows);
        d.slot = flows[d.flow].first;
        d.dividend = flows[d.flow].second;
      } else {
        d.slot = uint8_t(rng() % kSlots);
        d.dividend = uint16_t(rng());
      }
      d.snap_cycle = x;
      d.last_settled = last_settled;
      d.last_down = last_down;
      d.snap = snap;
      d.base = ref_base;
      d.stand = ref_stand;
      d.reserve = ref_reserve;
      d.reserve_epoch = reserve_epoch;
      d.weight = weight;
      d.base_weight = ref_base_weight;
      d.prior_base_weight = prior_base_weight;
      d.weight_version = weight_version;
      d.table = next_table;
      const uint64_t members = d.table.mask;
      d.uses = d.committed && (d.stand & members) == 0 && (d.reserve & d.snap & members) != 0;
    }

    // pins of cycle x
    dut->chg_snap = snap;
    dut->flt_settled = settled;
    dut->lane_mem_valid_s8 = d.valid;
    dut->lane_group_s8 = d.valid ? d.group : uint8_t(rng());
    dut->lane_slot_s8 = d.valid ? d.slot : uint8_t(rng());
    dut->lane_div_s8 = d.valid ? d.dividend : uint16_t(rng());
    drive_table(table);
    drive_weights_s10(weight_at[(x + kRing - 2) % kRing]);
    drive_weights_s14(weight_at[(x + kRing - 6) % kRing]);
    tick();

    // ---------------------------------------------------------------- check s15
    if (x < kLatency - 1) continue;
    const Descriptor& c = pipe[(x + kRing - (kLatency - 1)) % kRing];
    if (!c.valid) continue;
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
    const uint64_t rm = c.reserve & c.snap & members;
    if (e.committed && um != 0) {
      ++counts.from[kFromStand];
    } else if (e.committed && rm != 0) {
      ++counts.from[kFromReserve];
      if (rm != e.live) ++counts.reserve_narrow;
    } else if (e.committed && e.live != 0) {
      ++counts.from[kFromLive];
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
      if (counts.errors < 10)
        std::printf("ERROR cycle %ld slot %u div %u: ok %d kind %d start %d vec %s, expected ok "
                    "%d kind %d start %d vec %s live %s (S %s B %s U %s R %s members %s)\n",
                    c.snap_cycle, c.slot, c.dividend, grp_ok, kind, start, Hex(vec).c_str(),
                    e.committed, e.kind, e.start, Hex(e.vec).c_str(), Hex(e.live).c_str(),
                    Hex(c.snap).c_str(), Hex(c.base).c_str(), Hex(c.stand).c_str(),
                    Hex(c.reserve).c_str(), Hex(c.table.mask).c_str());
      ++counts.errors;
      continue;
    }

    if (!e.committed) {
      ++counts.uncommitted;
      continue;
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
    // throughout, whatever WEIGHT writes came between, while UM is not
    // empty, or while both packets take their standing set from one R that
    // has not opened again since the first.
    if (c.flow < 0 || kind == kKindNoPath) continue;
    const auto key = std::make_pair(c.table.id, int(c.slot) << 16 | c.dividend);
    const auto it = first.find(key);
    if (it != first.end()) {
      const First& f = it->second;
      const bool reserve = um == 0 && f.uses && c.uses && c.reserve_epoch == f.epoch;
      const bool held = c.last_settled <= f.cycle && c.last_down[f.path] < f.cycle &&
                        (um != 0 || reserve);
      if (held) {
        ++counts.kept;
        if (((c.snap ^ f.snap) & members) != 0) ++counts.kept_moved;
        if (c.weight_version != f.weight_version) ++counts.kept_reweighted;
        if (reserve) ++counts.kept_reserve;
        if (path != f.path || kind != f.kind) {
          if (counts.errors < 10)
            std::printf("ERROR cycle %ld slot %u div %u: path %d kind %d, first path %d kind %d "
                        "in cycle %ld with no settled cycle since\n",
                        c.snap_cycle, c.slot, c.dividend, path, kind, f.path, f.kind, f.cycle);
          ++counts.errors;
        }
      }
    }
    first[key] = First{path, kind, c.snap_cycle, c.snap, c.weight_version, c.uses, c.reserve_epoch};
  }
  dut->final();

  // ---------------------------------------------------------------- summary
  std::printf("checked %llu descriptors: %llu uncommitted, %llu hash, %llu remap, %llu no path, "
              "%llu with B or U unlike S\n",
              (unsigned long long)counts.checked, (unsigned long long)counts.uncommitted,
              (unsigned long long)counts.hash, (unsigned long long)counts.remap,
              (unsigned long long)counts.nopath, (unsigned long long)counts.unsettled);
  std::printf("remap: %llu with BM unlike L, %llu start down, %llu walked, %llu wrapped, "
              "%llu BM empty, %llu UM empty, %llu weighted\n",
              (unsigned long long)counts.base_differs, (unsigned long long)counts.start_down,
              (unsigned long long)counts.walked, (unsigned long long)counts.wrapped,
              (unsigned long long)counts.base_empty, (unsigned long long)counts.stand_empty,
              (unsigned long long)counts.weighted);
  std::printf("base weights: %llu remaps whose start differs under w, %llu under the wB before "
              "the last load\n",
              (unsigned long long)counts.base_held, (unsigned long long)counts.base_loaded);
  std::printf("standing set from U %llu, from R %llu (%llu unlike L), from L %llu\n",
              (unsigned long long)counts.from[kFromStand],
              (unsigned long long)counts.from[kFromReserve],
              (unsigned long long)counts.reserve_narrow,
              (unsigned long long)counts.from[kFromLive]);
  std::printf("reserve rows:");
  for (int r = 0; r < kRows; ++r)
    std::printf(" %s %llu%s", kRowName[r], (unsigned long long)counts.rows[r],
                r + 1 < kRows ? "," : "\n");
  std::printf("flows: %llu later packets held to their first path, %llu of them after a member "
              "of the group fell or came back, %llu across a WEIGHT write, %llu through R; %llu "
              "errors\n",
              (unsigned long long)counts.kept, (unsigned long long)counts.kept_moved,
              (unsigned long long)counts.kept_reweighted, (unsigned long long)counts.kept_reserve,
              (unsigned long long)counts.errors);
  bool rows_reached = true;
  for (int r = 0; r < kRows; ++r) rows_reached = rows_reached && counts.rows[r] > 0;
  const bool reached = counts.uncommitted && counts.hash && counts.remap && counts.nopath &&
                       counts.base_differs && counts.start_down && counts.walked &&
                       counts.wrapped && counts.base_empty && counts.stand_empty &&
                       counts.weighted && counts.kept_moved && counts.kept_reweighted &&
                       counts.kept_reserve && counts.base_held && counts.base_loaded &&
                       counts.from[kFromReserve] && counts.reserve_narrow &&
                       counts.from[kFromLive] && rows_reached;
  if (!reached) std::printf("ERROR a counted case was never reached\n");
  if (counts.errors != 0 || !reached) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
