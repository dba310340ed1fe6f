// ============================================================================
// tb_latency.cpp : decision latency and reset behaviour of asl_top
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "../../model/asl_shim.h"
#include "Vasl_top.h"
#include "verilated.h"

// ---------------------------------------------------------------- constants
static const int kLanes = 4;
static const int kLatency = 16;
static const int kFlowsPerLane = 96;
static const int kApbTimeout = 2000;
static const int kMaxErrors = 20;
static const uint32_t kIdValue = 0x41534C01u;

// register offsets
static const uint16_t kRegId = 0x000;
static const uint16_t kRegCtrl = 0x008;
static const uint16_t kRegCmd = 0x00C;
static const uint16_t kRegWinAddr = 0x068;
static const uint16_t kRegWinData = 0x06C;
static const uint16_t kRegCommit = 0x070;

struct Flow {
  uint32_t key[4];
  uint8_t group;
  uint16_t leaf;
};

struct ApbOp {
  bool write;
  uint16_t addr;
  uint32_t data;
  bool check_id;
};

enum class Traffic { kNone, kRandom, kFull };

// ---------------------------------------------------------------- bench
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : dut_(new Vasl_top{context}), rng_(seed) {
    for (int lane = 0; lane < kLanes; lane++) {
      for (int f = 0; f < kFlowsPerLane; f++) {
        Flow& flow = flows_[lane][f];
        for (int w = 0; w < 4; w++) flow.key[w] = static_cast<uint32_t>(rng_());
        flow.group = rng_() % 4;
        flow.leaf = rng_() % 1024;
      }
    }
    // Power-up: a falling rst_n edge, then two clock edges in reset before any
    // check. Flops hold their random initial value until the simulator sees
    // an edge, which silicon with a level-sensitive reset does not do.
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();

    // A reset stage that powers up at 1 behind a synchronizer at 0 sees no
    // falling edge and is cleared only by the first clock edge, so the
    // checkers are held off over that edge.
    const bool asserts_on = dut_->contextp()->assertOn();
    for (int i = 0; i < 2; i++) {
      if (i == 0) dut_->contextp()->assertOn(false);
      dut_->contextp()->timeInc(1);
      dut_->clk = 1;
      dut_->eval();
      dut_->contextp()->timeInc(1);
      dut_->clk = 0;
      dut_->eval();
      if (i == 0) dut_->contextp()->assertOn(asserts_on);
    }
  }
  ~Bench() { dut_->final(); }

  // ---------------------------------------------------------------- controls
  void set_reset(bool asserted) {
    if (asserted && rst_n_) {
      // Descriptors in flight get no decision, and a transfer is abandoned.
      due_.clear();
      apb_state_ = 0;
    }
    if (!asserted && !rst_n_) cycle0_ = now_ + 3;
    rst_n_ = !asserted;
  }
  void set_traffic(Traffic traffic) { traffic_ = traffic; }
  void apb(bool write, uint16_t addr, uint32_t data) { apb_ops_.push_back({write, addr, data, false}); }
  void read_id_at_cycle0() { id_pending_ = true; }
  bool apb_idle() const { return apb_ops_.empty() && apb_state_ == 0; }

  void run(long cycles) {
    for (long i = 0; i < cycles; i++) step();
  }

  // ---------------------------------------------------------------- results
  int errors() const { return errors_; }
  long descriptors() const { return descriptors_; }
  long decisions() const { return decisions_; }
  long id_reads() const { return id_reads_; }
  // decision kinds, printed for information only
  void print_kinds() const {
    std::printf("kinds: keep %ld, congestion %ld, hash %ld, remap %ld, no path %ld, other %ld\n",
                kinds_[0], kinds_[1], kinds_[2], kinds_[3], kinds_[4],
                kinds_[5] + kinds_[6] + kinds_[7]);
  }
  long pending() const { return static_cast<long>(due_.size()); }

 private:
  bool out_of_reset() const { return rst_n_ && now_ >= cycle0_; }

  // One cycle: drive inputs, check the outputs of this cycle, then clock.
  void step() {
    dut_->rst_n = rst_n_;
    uint8_t valid = drive_descriptors();
    drive_side_ports();
    drive_apb();
    dut_->contextp()->timeInc(1);
    dut_->clk = 0;
    dut_->eval();

    check_outputs();
    if (out_of_reset() && valid != 0) {
      due_[now_ + kLatency] |= valid;
      for (int lane = 0; lane < kLanes; lane++) descriptors_ += (valid >> lane) & 1;
    }
    finish_apb();

    dut_->contextp()->timeInc(1);

    dut_->clk = 1;
    dut_->eval();
    now_++;
  }

  uint8_t drive_descriptors() {
    uint8_t valid = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      bool on = false;
      if (traffic_ == Traffic::kFull) on = true;
      if (traffic_ == Traffic::kRandom) on = rng_() % 100 < 90;
      // the cycle-0 descriptor goes on every lane
      if (id_pending_ && rst_n_ && now_ == cycle0_) on = true;
      const Flow& flow = flows_[lane][rng_() % kFlowsPerLane];
      for (int w = 0; w < 4; w++) dut_->desc_key[lane * 4 + w] = flow.key[w];
      set_field(dut_->desc_group, lane, 8, flow.group);
      set_field64(dut_->desc_leaf, lane, 10, flow.leaf);
      set_field64(dut_->desc_len, lane, 14, 64 + rng_() % 9000);
      if (on) valid |= 1 << lane;
    }
    dut_->desc_valid = valid;
    return valid;
  }

  void drive_side_ports() {
    // uplinks flap now and then, other traffic is random
    if (rng_() % 64 == 0) uplink_up_ ^= 1ull << (rng_() % 64);
    if (rng_() % 512 == 0) uplink_up_ = ~0ull;
    dut_->uplink_up = uplink_up_;
    dut_->tx_valid = rng_() % 16;
    dut_->tx_uplink = static_cast<uint32_t>(rng_()) & 0xFFFFFF;
    dut_->tx_bytes = rng_() & ((1ull << 56) - 1);
    dut_->arr_valid = rng_() % 16;
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t shim = static_cast<uint32_t>(rng_()) & ((1u << asl::kShimVersionLsb) - 1);
      uint32_t version = rng_() % 32 == 0 ? rng_() % 4 : asl::kShimVersion;
      dut_->arr_shim[lane] = shim | (version << asl::kShimVersionLsb);
    }
    dut_->pick_valid = rng_() % 16;
    dut_->pick_leaf = rng_() & ((1ull << 40) - 1);
    dut_->pick_uplink = static_cast<uint32_t>(rng_()) & 0xFFFFFF;
    dut_->pick_stamp = rng_() & ((1ull << 36) - 1);
  }

  // ---------------------------------------------------------------- APB master
  void drive_apb() {
    if (!rst_n_) apb_state_ = 0;
    if (id_pending_ && rst_n_ && now_ == cycle0_) {
      apb_ops_.push_front({false, kRegId, 0, true});
      id_pending_ = false;
      apb_state_ = 0;
    }
    if (apb_state_ == 0 && rst_n_ && now_ >= cycle0_ && !apb_ops_.empty()) {
      apb_state_ = 1;
      apb_wait_ = 0;
    } else if (apb_state_ == 1) {
      apb_state_ = 2;
    }
    const ApbOp* op = apb_ops_.empty() ? nullptr : &apb_ops_.front();
    dut_->psel = apb_state_ != 0;
    dut_->penable = apb_state_ == 2;
    dut_->pwrite = op && op->write;
    dut_->paddr = op ? op->addr : 0;
    dut_->pwdata = op ? op->data : 0;
    dut_->pstrb = 0xF;
    dut_->pprot = 0;
  }

  void finish_apb() {
    if (apb_state_ != 2) return;
    if (!dut_->pready) {
      if (++apb_wait_ > kApbTimeout) {
        report("APB transfer to %03x not completed in %d cycles", apb_ops_.front().addr,
               kApbTimeout);
        apb_ops_.pop_front();
        apb_state_ = 0;
      }
      return;
    }
    const ApbOp& op = apb_ops_.front();
    if (op.check_id) {
      id_reads_++;
      if (dut_->prdata != kIdValue) {
        report("ID read %08x, expected %08x", dut_->prdata, kIdValue);
      }
    }
    apb_ops_.pop_front();
    apb_state_ = 0;
  }

  // ---------------------------------------------------------------- checks
  void check_outputs() {
    if (!out_of_reset()) {
      if (dut_->dec_valid || dut_->rsp_valid || dut_->pready || dut_->pick_ready || dut_->irq) {
        report("output high in reset: dec_valid %x rsp_valid %x pready %d pick_ready %x irq %d",
               dut_->dec_valid, dut_->rsp_valid, dut_->pready, dut_->pick_ready, dut_->irq);
      }
    }
    uint8_t expect = 0;
    auto it = due_.find(now_);
    if (it != due_.end()) {
      expect = it->second;
      due_.erase(it);
    }
    uint8_t seen = dut_->dec_valid;
    if (seen != expect) {
      report("dec_valid %x, expected %x", seen, expect);
    }
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((seen >> lane) & 1)) continue;
      decisions_++;
      kinds_[(dut_->dec_kind >> (3 * lane)) & 7]++;
    }
  }

  template <typename... Args>
  void report(const char* format, Args... args) {
    if (errors_ < kMaxErrors) {
      std::printf("ERROR cycle %ld: ", now_);
      std::printf(format, args...);
      std::printf("\n");
    }
    errors_++;
  }

  static void set_field(uint32_t& vector, int lane, int width, uint32_t value) {
    uint32_t mask = ((1u << width) - 1) << (lane * width);
    vector = (vector & ~mask) | ((value << (lane * width)) & mask);
  }
  static void set_field64(uint64_t& vector, int lane, int width, uint64_t value) {
    uint64_t mask = ((1ull << width) - 1) << (lane * width);
    vector = (vector & ~mask) | ((value << (lane * width)) & mask);
  }

  std::unique_ptr<Vasl_top> dut_;
  std::mt19937_64 rng_;
  Flow flows_[kLanes][kFlowsPerLane];
  std::map<long, uint8_t> due_;
  std::deque<ApbOp> apb_ops_;
  Traffic traffic_ = Traffic::kNone;
  uint64_t uplink_up_ = ~0ull;
  bool rst_n_ = false;
  bool id_pending_ = false;
  int apb_state_ = 0;
  int apb_wait_ = 0;
  long cycle0_ = 0;
  long now_ = 0;
  int errors_ = 0;
  long descriptors_ = 0;
  long decisions_ = 0;
  long kinds_[8] = {};
  long id_reads_ = 0;
};

// ---------------------------------------------------------------- group setup
// Groups 0 and 1 get every slot filled, groups 2 and 3 stay uncommitted.
static void program_groups(Bench& bench) {
  bench.apb(true, kRegCtrl, 1);
  for (uint32_t group = 0; group < 2; group++) {
    bench.apb(true, kRegWinAddr, group << 8);
    for (uint32_t quad = 0; quad < 64; quad++) {
      uint32_t word = 0;
      for (uint32_t i = 0; i < 4; i++) word |= ((4 * quad + i + 7 * group) % 64) << (8 * i);
      bench.apb(true, kRegWinData, word);
    }
    bench.apb(true, kRegCommit, group | (1u << 8));
  }
}

// Reset released and then a descriptor on every lane and an ID read in
// cycle 0, followed by quiet cycles.
static void release_with_access(Bench& bench, Traffic after) {
  bench.set_traffic(Traffic::kRandom);  // ignored while in reset
  bench.run(3);
  bench.read_id_at_cycle0();
  bench.set_reset(false);
  bench.run(3);  // the three release cycles, descriptors still ignored
  bench.set_traffic(Traffic::kNone);
  bench.run(1);  // cycle 0
  bench.run(kLatency + 4);
  bench.set_traffic(after);
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* build_arg = context->commandArgsPlusMatch("build=");
  std::string build = build_arg[0] ? std::string(build_arg).substr(7) : std::string("unnamed");
  Bench bench(context.get(), 0x1a7e0001u);

  // power-up reset, then cycle 0 access
  bench.set_reset(true);
  release_with_access(bench, Traffic::kRandom);

  // configuration and random traffic
  program_groups(bench);
  bench.run(3000);
  bench.set_traffic(Traffic::kFull);
  bench.run(2000);

  // reset in mid-traffic
  bench.set_traffic(Traffic::kFull);
  bench.set_reset(true);
  bench.run(4);
  release_with_access(bench, Traffic::kRandom);
  program_groups(bench);

  // flush under traffic, once the init after reset is over
  bench.run(2500);
  bench.apb(true, kRegCmd, 1);
  bench.run(3000);

  // reset alone, with no traffic before or after it
  bench.set_traffic(Traffic::kNone);
  bench.run(kLatency + 4);
  bench.set_reset(true);
  bench.run(5);
  release_with_access(bench, Traffic::kNone);
  bench.run(200);

  // random traffic to the end, then drain
  bench.set_traffic(Traffic::kRandom);
  bench.run(3000);
  bench.set_traffic(Traffic::kNone);
  bench.run(kLatency + 4);

  bench.print_kinds();
  if (bench.pending() != 0) {
    std::printf("ERROR %ld decision cycles still pending at the end\n", bench.pending());
  }
  if (bench.id_reads() != 3) {
    std::printf("ERROR %ld cycle-0 ID reads completed, expected 3\n", bench.id_reads());
  }
  if (bench.errors() != 0 || bench.pending() != 0 || bench.id_reads() != 3) {
    std::printf("TEST FAIL latency_%s: %d errors, %ld descriptors, %ld decisions\n", build.c_str(),
                bench.errors(), bench.descriptors(), bench.decisions());
    return 1;
  }
  std::printf("TEST PASS latency_%s: %ld descriptors, %ld decisions, %ld cycle-0 ID reads\n",
              build.c_str(), bench.descriptors(), bench.decisions(), bench.id_reads());
  return 0;
}
