// ============================================================================
// tb_hash.cpp : asl_hash against zlib crc32
// ============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <zlib.h>

#include "Vasl_hash.h"
#include "verilated.h"

// ---------------------------------------------------------------- constants
static const int kLanes = 4;
static const int kKeyWords = 4;  // 32-bit words per 128-bit key
static const int kMaxErrors = 10;

struct Key {
  uint32_t word[kKeyWords];  // word 0 holds key[31:0]
};

struct Expect {
  bool valid;
  uint32_t h0;
  uint32_t h1;
};

// ---------------------------------------------------------------- reference
// Byte 0 of H0 is key[127:120]; H1 takes the same bytes in reverse order.
static uint8_t key_byte(const Key& key, int index) {
  int lsb = 120 - 8 * index;
  return (key.word[lsb / 32] >> (lsb % 32)) & 0xFF;
}

static uint32_t ref_h0(uint32_t seed, const Key& key) {
  uint8_t bytes[16];
  for (int i = 0; i < 16; i++) bytes[i] = key_byte(key, i);
  return crc32(seed, bytes, 16);
}

static uint32_t ref_h1(uint32_t seed, const Key& key) {
  uint8_t bytes[16];
  for (int i = 0; i < 16; i++) bytes[i] = key_byte(key, 15 - i);
  return crc32(seed, bytes, 16);
}

// ---------------------------------------------------------------- bench
class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vasl_hash{context}) {}
  ~Bench() { dut_->final(); }

  // Drive one cycle of inputs, clock the rising edge and check the outputs
  // of the next cycle.
  void cycle(bool rst_n, const bool valid[kLanes], const Key keys[kLanes], uint32_t seed0,
             uint32_t seed1, bool load) {
    dut_->rst_n = rst_n;
    dut_->csr_seed0 = seed0;
    dut_->csr_seed1 = seed1;
    dut_->age_seed_load = load;
    uint8_t valid_bits = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      if (valid[lane]) valid_bits |= 1 << lane;
      for (int w = 0; w < kKeyWords; w++) dut_->lane_key_s1[lane * kKeyWords + w] = keys[lane].word[w];
    }
    dut_->lane_valid_s1 = valid_bits;

    // Descriptor of this s1 cycle is from cycle t = now - 1, so it uses the
    // seeds of the loads up to the previous cycle.
    std::array<Expect, kLanes> expect{};
    for (int lane = 0; lane < kLanes; lane++) {
      expect[lane].valid = rst_n && valid[lane];
      if (expect[lane].valid) {
        expect[lane].h0 = ref_h0(active0_, keys[lane]);
        expect[lane].h1 = ref_h1(active1_, keys[lane]);
        checked_++;
      }
    }
    if (!rst_n) {
      active0_ = 0;
      active1_ = 0;
      pipe_.clear();
    } else if (load) {
      active0_ = seed0;
      active1_ = seed1;
      loads_++;
    }
    pipe_.push_back(expect);

    dut_->contextp()->timeInc(1);

    dut_->clk = 0;
    dut_->eval();
    dut_->contextp()->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    now_++;

    // outputs now show cycle now; results of s1 cycle now - 2 are due
    if (pipe_.size() > 2) pipe_.pop_front();
    if (pipe_.size() == 2 && rst_n) check(pipe_.front());
  }

  int errors() const { return errors_; }
  long checked() const { return checked_; }
  long loads() const { return loads_; }
  long now() const { return now_; }

 private:
  void check(const std::array<Expect, kLanes>& expect) {
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t h0 = dut_->hash_h0_s3[lane];
      uint32_t h1 = dut_->hash_h1_s3[lane];
      if (expect[lane].valid) {
        if (h0 != expect[lane].h0 || h1 != expect[lane].h1) {
          report("cycle %ld lane %d: H0 %08x H1 %08x, expected %08x %08x", now_, lane, h0, h1,
                 expect[lane].h0, expect[lane].h1);
        }
      } else if (have_last_[lane] && (h0 != last_h0_[lane] || h1 != last_h1_[lane])) {
        report("cycle %ld lane %d: idle lane output changed", now_, lane);
      }
      last_h0_[lane] = h0;
      last_h1_[lane] = h1;
      have_last_[lane] = true;
    }
  }

  template <typename... Args>
  void report(const char* format, Args... args) {
    if (errors_ < kMaxErrors) {
      std::printf("ERROR ");
      std::printf(format, args...);
      std::printf("\n");
    }
    errors_++;
  }

  std::unique_ptr<Vasl_hash> dut_;
  std::deque<std::array<Expect, kLanes>> pipe_;
  uint32_t active0_ = 0;
  uint32_t active1_ = 0;
  uint32_t last_h0_[kLanes] = {};
  uint32_t last_h1_[kLanes] = {};
  bool have_last_[kLanes] = {};
  int errors_ = 0;
  long checked_ = 0;
  long loads_ = 0;
  long now_ = 0;
};

// ---------------------------------------------------------------- phases
struct Stimulus {
  std::mt19937_64 rng;
  uint32_t seed0 = 0;
  uint32_t seed1 = 0;

  explicit Stimulus(uint64_t seed) : rng(seed) {}

  Key key() {
    Key k;
    for (int w = 0; w < kKeyWords; w++) k.word[w] = static_cast<uint32_t>(rng());
    // sparse and extreme keys now and then
    switch (rng() % 16) {
      case 0:
        for (int w = 0; w < kKeyWords; w++) k.word[w] = 0;
        break;
      case 1:
        for (int w = 0; w < kKeyWords; w++) k.word[w] = 0xFFFFFFFFu;
        break;
      case 2:
        for (int w = 0; w < kKeyWords; w++) k.word[w] = 0;
        k.word[rng() % kKeyWords] = 1u << (rng() % 32);
        break;
      default:
        break;
    }
    return k;
  }

  bool chance(unsigned percent) { return rng() % 100 < percent; }
};

static void run(Bench& bench, Stimulus& stim, int cycles, unsigned valid_pct, unsigned load_pct,
                unsigned seed_change_pct) {
  for (int i = 0; i < cycles; i++) {
    bool valid[kLanes];
    Key keys[kLanes];
    for (int lane = 0; lane < kLanes; lane++) {
      valid[lane] = stim.chance(valid_pct);
      keys[lane] = stim.key();
    }
    if (stim.chance(seed_change_pct)) stim.seed0 = static_cast<uint32_t>(stim.rng());
    if (stim.chance(seed_change_pct)) stim.seed1 = static_cast<uint32_t>(stim.rng());
    bench.cycle(true, valid, keys, stim.seed0, stim.seed1, stim.chance(load_pct));
  }
}

static void reset(Bench& bench, Stimulus& stim, int cycles) {
  for (int i = 0; i < cycles; i++) {
    bool valid[kLanes];
    Key keys[kLanes];
    for (int lane = 0; lane < kLanes; lane++) {
      valid[lane] = stim.chance(50);
      keys[lane] = stim.key();
    }
    bench.cycle(false, valid, keys, static_cast<uint32_t>(stim.rng()),
                static_cast<uint32_t>(stim.rng()), stim.chance(50));
  }
}

// Back-to-back descriptors on every lane around loads in cycles F, F+1 and
// F+5, each with new seeds.
static void boundary(Bench& bench, Stimulus& stim) {
  const bool all[kLanes] = {true, true, true, true};
  for (int round = 0; round < 200; round++) {
    for (int i = 0; i < 12; i++) {
      Key keys[kLanes];
      for (int lane = 0; lane < kLanes; lane++) keys[lane] = stim.key();
      bool load = (i == 3 || i == 4 || i == 8);
      stim.seed0 = static_cast<uint32_t>(stim.rng());
      stim.seed1 = static_cast<uint32_t>(stim.rng());
      bench.cycle(true, all, keys, stim.seed0, stim.seed1, load);
    }
  }
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  Stimulus stim(0x5eed0001u);

  // reset values of the seeds hold until the first load
  reset(bench, stim, 5);
  run(bench, stim, 300, 90, 0, 20);

  run(bench, stim, 20000, 85, 2, 10);
  boundary(bench, stim);
  run(bench, stim, 5000, 100, 30, 50);

  // reset in mid-traffic returns to the zero seeds
  reset(bench, stim, 3);
  run(bench, stim, 300, 90, 0, 20);
  run(bench, stim, 5000, 60, 5, 10);

  if (bench.errors() != 0) {
    std::printf("TEST FAIL hash: %d errors in %ld hashed descriptors\n", bench.errors(),
                bench.checked());
    return 1;
  }
  std::printf("TEST PASS hash: %ld descriptors, %ld seed loads, %ld cycles\n", bench.checked(),
              bench.loads(), bench.now());
  return 0;
}
