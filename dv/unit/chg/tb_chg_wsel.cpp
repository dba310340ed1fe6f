// ============================================================================
// tb_chg_wsel.cpp : weighted remap select against a reference
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vasl_chg_wsel_tb.h"
#include "verilated.h"

namespace {

constexpr int kPaths = 64;
constexpr int kBlock = 8;
constexpr int kBlocks = kPaths / kBlock;
constexpr int kBlockSumW = 7;
constexpr uint32_t kWeightMax = 15;
constexpr uint32_t kSumMax = kPaths * kWeightMax;
constexpr uint32_t kDividends = 1u << 16;
constexpr int kDepth = 4;
constexpr int kVectorsPerSum = 512;
constexpr int kUnitVectors = 200000;

// Which value reaches the select: the modulo result, or k or k + W put in
// place of it by the testbench.
enum Part { kPartChain, kPartLow, kPartHigh };

enum Set { kSetSums, kSetUnit, kSetSingle, kSetFull, kSetEmpty, kSets };
const char* const kSetNames[kSets] = {"constructed sums", "all weights 1", "single live member",
                                      "all live at 15", "no live member"};

struct Descriptor {
  uint64_t live;
  uint8_t weight[kPaths];
  uint32_t dividend;
  Part part;
  Set set;
};

// ---------------------------------------------------------------- reference
uint32_t TotalWeight(const Descriptor& d, int first = 0, int top = kPaths) {
  uint32_t total = 0;
  for (int m = first; m < top; ++m)
    if ((d.live >> m) & 1) total += d.weight[m];
  return total;
}

// The live member m with P(m) <= k < P(m) + w[m], or -1.
int WeightedMember(const Descriptor& d, uint32_t k) {
  uint32_t below = 0;
  for (int m = 0; m < kPaths; ++m) {
    if (!((d.live >> m) & 1)) continue;
    if (k < below + d.weight[m]) return m;
    below += d.weight[m];
  }
  return -1;
}

int KthSetBit(uint64_t live, uint32_t k) {
  uint32_t seen = 0;
  for (int m = 0; m < kPaths; ++m) {
    if (!((live >> m) & 1)) continue;
    if (seen == k) return m;
    ++seen;
  }
  return -1;
}

std::string WeightText(const Descriptor& d) {
  static const char kHex[] = "0123456789abcdef";
  std::string text;
  for (int m = kPaths - 1; m >= 0; --m) text += kHex[d.weight[m]];
  return text;
}

// ---------------------------------------------------------------- stimulus
class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  uint32_t Below(uint32_t limit) { return uint32_t(rng_() % limit); }

  void RandomWeights(Descriptor* d) {
    for (int m = 0; m < kPaths; ++m) d->weight[m] = uint8_t(1 + Below(kWeightMax));
  }

  // A dividend for total weight wsum: with k = 0 or k = W - 1 at a random
  // multiple, one of the fixed edges, or uniform.
  uint32_t Dividend(uint32_t wsum) {
    const uint32_t choice = Below(16);
    if (wsum != 0 && choice < 6) {
      const uint32_t k = choice < 3 ? 0 : wsum - 1;
      return k + wsum * Below((kDividends - 1 - k) / wsum + 1);
    }
    switch (choice) {
      case 6: return 0;
      case 7: return kDividends - 1;
      case 8: return wsum == 0 ? 0 : wsum - 1;
      case 9: return wsum;
      default: return Below(kDividends);
    }
  }

  Part PickPart() {
    const uint32_t choice = Below(4);
    return choice < 2 ? kPartChain : choice == 2 ? kPartLow : kPartHigh;
  }

  // Live members and weights whose live total is exactly wsum, with free
  // weights on the members that are down.
  Descriptor WithSum(uint32_t wsum) {
    Descriptor d{};
    d.set = kSetSums;
    RandomWeights(&d);
    const uint32_t fewest = (wsum + kWeightMax - 1) / kWeightMax;
    const uint32_t most = std::min<uint32_t>(kPaths, wsum);
    uint32_t count;
    switch (Below(4)) {
      case 0: count = fewest; break;
      case 1: count = most; break;
      default: count = fewest + Below(most - fewest + 1); break;
    }

    int order[kPaths];
    for (int m = 0; m < kPaths; ++m) order[m] = m;
    std::shuffle(order, order + kPaths, rng_);
    std::vector<int> room;
    for (uint32_t i = 0; i < count; ++i) {
      d.live |= 1ull << order[i];
      d.weight[order[i]] = 1;
      room.push_back(order[i]);
    }
    for (uint32_t spare = wsum - count; spare != 0; --spare) {
      const uint32_t pick = Below(uint32_t(room.size()));
      if (++d.weight[room[pick]] == kWeightMax) {
        room[pick] = room.back();
        room.pop_back();
      }
    }
    d.dividend = Dividend(wsum);
    d.part = PickPart();
    return d;
  }

  uint64_t RandomLive() {
    uint64_t live = rng_();
    switch (Below(5)) {
      case 0: live &= rng_() & rng_(); break;
      case 1: live &= rng_() & rng_() & rng_() & rng_(); break;
      case 2: live |= rng_() | rng_(); break;
      case 3: live = 1ull << Below(kPaths) | 1ull << Below(kPaths); break;
      default: break;
    }
    return live;
  }

  std::mt19937_64& Engine() { return rng_; }

 private:
  std::mt19937_64 rng_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vasl_chg_wsel_tb>(context.get());
  Stimulus stim(0x7773656cu);
  std::vector<Descriptor> descriptors;

  // ---------------------------------------------------------------- constructed sums
  for (uint32_t wsum = 1; wsum <= kSumMax; ++wsum)
    for (int i = 0; i < kVectorsPerSum; ++i) descriptors.push_back(stim.WithSum(wsum));

  // ---------------------------------------------------------------- all weights 1
  for (int i = 0; i < kUnitVectors; ++i) {
    Descriptor d{};
    d.set = kSetUnit;
    d.live = stim.RandomLive();
    std::fill(d.weight, d.weight + kPaths, uint8_t(1));
    d.dividend = stim.Dividend(uint32_t(__builtin_popcountll(d.live)));
    d.part = stim.PickPart();
    descriptors.push_back(d);
  }

  // ---------------------------------------------------------------- single live member
  for (int m = 0; m < kPaths; ++m) {
    for (uint32_t weight = 1; weight <= kWeightMax; ++weight) {
      for (int i = 0; i < 6; ++i) {
        Descriptor d{};
        d.set = kSetSingle;
        stim.RandomWeights(&d);
        d.live = 1ull << m;
        d.weight[m] = uint8_t(weight);
        d.dividend = stim.Dividend(weight);
        d.part = Part(i % 3);
        descriptors.push_back(d);
      }
    }
  }

  // ---------------------------------------------------------------- all live at 15
  // Every k at its lowest dividend and at a random multiple, each reaching
  // the select as k and as k + W.
  for (uint32_t k = 0; k < kSumMax; ++k) {
    for (int i = 0; i < 4; ++i) {
      Descriptor d{};
      d.set = kSetFull;
      d.live = ~0ull;
      std::fill(d.weight, d.weight + kPaths, uint8_t(kWeightMax));
      d.dividend = i < 2 ? k : k + kSumMax * stim.Below((kDividends - 1 - k) / kSumMax + 1);
      d.part = i % 2 == 0 ? kPartLow : kPartHigh;
      if (i == 3) d.part = kPartChain;
      descriptors.push_back(d);
    }
  }

  // ---------------------------------------------------------------- no live member
  for (int i = 0; i < 2000; ++i) {
    Descriptor d{};
    d.set = kSetEmpty;
    stim.RandomWeights(&d);
    d.dividend = stim.Dividend(0);
    d.part = kPartChain;
    descriptors.push_back(d);
  }

  // Back to back in random order, so that neighbours in the pipeline differ
  // in live vector, weights and total.
  std::shuffle(descriptors.begin(), descriptors.end(), stim.Engine());

  // ---------------------------------------------------------------- run
  const size_t count = descriptors.size();
  uint64_t errors = 0;
  uint64_t sum_checks = 0;
  uint64_t part_checks = 0;
  uint64_t select_checks = 0;
  uint64_t set_checks[kSets] = {};
  uint64_t part_kinds[3] = {};
  uint64_t kth_checks = 0;
  std::vector<uint8_t> sum_seen(kSumMax + 1, 0);
  std::vector<uint8_t> top_seen(kSumMax + 1, 0);

  auto report = [&](const Descriptor& d, const char* what, const std::string& expected,
                    const std::string& seen) {
    if (errors < 20)
      std::printf("ERROR %s: W %u live %016llx weights %s dividend %u: expected %s, seen %s\n",
                  what, TotalWeight(d), (unsigned long long)d.live, WeightText(d).c_str(),
                  d.dividend, expected.c_str(), seen.c_str());
    ++errors;
  };

  dut->clk = 0;
  dut->eval();
  for (size_t cycle = 0; cycle < count + kDepth; ++cycle) {
    Descriptor idle{};
    const Descriptor& in = cycle < count ? descriptors[cycle] : idle;
    dut->chg_live_s10 = in.live;
    for (int word = 0; word < kPaths / 8; ++word) {
      uint32_t bits = 0;
      for (int i = 0; i < 8; ++i) bits |= uint32_t(in.weight[word * 8 + i]) << (4 * i);
      dut->chg_weight_s10[word] = bits;
    }
    dut->chg_div_s10 = in.dividend;

    // ---------------------------------------------------------------- part for s14
    const bool at_s14 = cycle >= kDepth && cycle - kDepth < count;
    const Descriptor* d = at_s14 ? &descriptors[cycle - kDepth] : nullptr;
    uint32_t wsum = 0;
    uint32_t k = 0;
    if (d != nullptr) {
      wsum = TotalWeight(*d);
      k = wsum == 0 ? 0 : d->dividend % wsum;
    }
    dut->chg_part_force_s14 = d != nullptr && d->part != kPartChain && wsum != 0;
    dut->chg_part_value_s14 = d != nullptr && d->part == kPartHigh ? k + wsum : k;
    dut->eval();

    // ---------------------------------------------------------------- sums at s11
    if (cycle >= 1 && cycle - 1 < count) {
      const Descriptor& s11 = descriptors[cycle - 1];
      const uint32_t want = TotalWeight(s11);
      if (dut->chg_wsum_s11 != want)
        report(s11, "wsum", std::to_string(want), std::to_string(dut->chg_wsum_s11));
      for (int b = 0; b < kBlocks; ++b) {
        const uint32_t want_block = TotalWeight(s11, b * kBlock, b * kBlock + kBlock);
        const uint32_t got_block =
            uint32_t(dut->chg_bsum_s11 >> (b * kBlockSumW)) & ((1u << kBlockSumW) - 1);
        if (got_block != want_block)
          report(s11, ("block " + std::to_string(b) + " sum").c_str(), std::to_string(want_block),
                 std::to_string(got_block));
      }
      ++sum_checks;
    }

    // ---------------------------------------------------------------- modulo and select at s14
    if (d != nullptr) {
      const uint32_t part = dut->chg_part_s14;
      const bool part_good =
          wsum == 0 ? part == 0 : (part % wsum == k && part < 2 * wsum);
      if (!part_good)
        report(*d, "part",
               wsum == 0 ? std::string("0") : "below 2W and congruent to " + std::to_string(k),
               std::to_string(part));
      ++part_checks;

      const int want = WeightedMember(*d, k);
      const bool found = dut->chg_found_s14;
      const uint32_t path = dut->chg_path_s14;
      const bool select_good = want < 0 ? !found : (found && path == uint32_t(want));
      if (!select_good)
        report(*d,
               d->part == kPartChain ? "select of modulo result"
               : d->part == kPartLow ? "select of k"
                                     : "select of k + W",
               want < 0 ? std::string("not found") : "path " + std::to_string(want),
               found ? "path " + std::to_string(path) : std::string("not found"));

      if (d->set == kSetUnit && KthSetBit(d->live, k) != want)
        report(*d, "testbench references", std::to_string(KthSetBit(d->live, k)),
               std::to_string(want));
      if (d->set == kSetUnit) ++kth_checks;

      ++select_checks;
      ++set_checks[d->set];
      ++part_kinds[dut->chg_part_force_s14 ? d->part : kPartChain];
      sum_seen[wsum] = 1;
      if (wsum != 0 && k == wsum - 1) top_seen[wsum] = 1;
    }

    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
  }
  dut->final();

  // ---------------------------------------------------------------- summary
  uint32_t sums = 0;
  uint32_t tops = 0;
  for (uint32_t wsum = 1; wsum <= kSumMax; ++wsum) {
    sums += sum_seen[wsum];
    tops += top_seen[wsum];
  }
  std::printf("checked %llu descriptors back to back, %llu errors\n",
              (unsigned long long)select_checks, (unsigned long long)errors);
  for (int s = 0; s < kSets; ++s)
    std::printf("  %-20s %llu\n", kSetNames[s], (unsigned long long)set_checks[s]);
  std::printf("  select of modulo result %llu, of k %llu, of k + W %llu\n",
              (unsigned long long)part_kinds[kPartChain], (unsigned long long)part_kinds[kPartLow],
              (unsigned long long)part_kinds[kPartHigh]);
  std::printf("  wsum and block sums %llu, modulo results %llu, k-th set bit %llu\n",
              (unsigned long long)sum_checks, (unsigned long long)part_checks,
              (unsigned long long)kth_checks);
  std::printf("  totals W from 1 to %u seen %u, with k = W - 1 %u\n", kSumMax, sums, tops);
  if (errors != 0 || select_checks != count || sums != kSumMax || tops != kSumMax) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
