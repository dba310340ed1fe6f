// ============================================================================
// tb_fbrx.cpp : shim ingress testbench against a field model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vasl_fbrx.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes
static const int kLanes = 4;
static const int kLeafW = 10;
static const int kUplinkW = 6;
static const int kMetricW = 3;
static const int kPayW = 9;
static const uint32_t kVersion = 2;

// payload kinds of the version 2 shim
static const uint32_t kKindPair = 1;
static const uint32_t kKindStamp = 2;
static const uint32_t kKindReport = 3;

// ---------------------------------------------------------------- expected outputs
struct Expect {
  uint32_t fl_valid = 0, tl_valid = 0, st_valid = 0, rp_valid = 0, bad = 0, arrival = 0;
  uint32_t fl_leaf[kLanes] = {}, fl_tag[kLanes] = {}, fl_metric[kLanes] = {};
  uint32_t tl_leaf[kLanes] = {}, tl_tag[kLanes] = {}, tl_metric[kLanes] = {};
  uint32_t payload[kLanes] = {};
};

// Shim fields as section 8.5 of the specification lays them out: path tag
// 5:0, path congestion 8:6, payload kind 10:9, payload 19:11 (for a pair the
// feedback tag in 16:11 and metric in 19:17), source leaf 29:20, version
// 31:30.
static Expect model(uint32_t valid, const uint32_t shim[kLanes]) {
  Expect e;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (!((valid >> lane) & 1)) continue;
    uint32_t s = shim[lane];
    uint32_t version = (s >> 30) & 3;
    if (version != kVersion) {
      e.bad |= 1u << lane;
      continue;
    }
    uint32_t kind = (s >> 9) & 3;
    uint32_t payload = (s >> 11) & 0x1ff;
    e.arrival |= 1u << lane;
    e.tl_valid |= 1u << lane;
    e.tl_leaf[lane] = (s >> 20) & 0x3ff;
    e.tl_tag[lane] = s & 0x3f;
    e.tl_metric[lane] = (s >> 6) & 7;
    e.payload[lane] = payload;
    if (kind == kKindPair) {
      e.fl_valid |= 1u << lane;
      e.fl_leaf[lane] = (s >> 20) & 0x3ff;
      e.fl_tag[lane] = payload & 0x3f;
      e.fl_metric[lane] = (payload >> 6) & 7;
    }
    if (kind == kKindStamp) e.st_valid |= 1u << lane;
    if (kind == kKindReport) e.rp_valid |= 1u << lane;
  }
  return e;
}

static uint32_t lane_field(uint64_t bus, int lane, int width) {
  return static_cast<uint32_t>((bus >> (lane * width)) & ((1ull << width) - 1));
}

// ---------------------------------------------------------------- test
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vasl_fbrx>(context.get());

  int seed = 1;
  long cycles = 200000;
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg[0]) seed = atoi(arg + 6);
  arg = context->commandArgsPlusMatch("cycles=");
  if (arg[0]) cycles = atol(arg + 8);
  std::mt19937_64 rng(seed);

  long errors = 0, checked = 0, bad_seen = 0, fl_seen = 0, st_seen = 0, rp_seen = 0, none_seen = 0;
  Expect expect;
  bool expect_live = false;

  // An edge on rst_n starts the asynchronous reset.
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();

  for (long cycle = -4; cycle < cycles; ++cycle) {
    // Reset at the start and twice in mid-traffic.
    bool reset = cycle < 0 || (cycle >= 50000 && cycle < 50003) ||
                 (cycle >= 120000 && cycle < 120001);

    uint32_t valid = 0;
    uint32_t shim[kLanes];
    for (int lane = 0; lane < kLanes; ++lane) {
      shim[lane] = static_cast<uint32_t>(rng());
      uint32_t pick = rng() % 10;
      if (pick < 8) shim[lane] = (shim[lane] & 0x3fffffffu) | (kVersion << 30);
      if (rng() % 10 < 7) valid |= 1u << lane;
    }

    top->rst_n = reset ? 0 : 1;
    top->arr_valid = valid;
    uint32_t* words = top->arr_shim.data();
    for (int lane = 0; lane < kLanes; ++lane) words[lane] = shim[lane];
    top->clk = 0;
    top->eval();

    // outputs of the arrivals of the previous cycle
    Expect got;
    got.fl_valid = top->fbrx_fl_valid;
    got.tl_valid = top->fbrx_tl_valid;
    got.st_valid = top->fbrx_st_valid;
    got.rp_valid = top->fbrx_rp_valid;
    got.bad = top->fbrx_ev_bad;
    got.arrival = top->fbrx_ev_arrival;
    if (reset || !expect_live) {
      if (got.fl_valid || got.tl_valid || got.st_valid || got.rp_valid || got.bad || got.arrival) {
        if (errors < 20) printf("cycle %ld: valid output while idle after reset\n", cycle);
        ++errors;
      }
    } else {
      ++checked;
      bool ok = got.fl_valid == expect.fl_valid && got.tl_valid == expect.tl_valid &&
                got.bad == expect.bad && got.arrival == expect.arrival;
      for (int lane = 0; lane < kLanes; ++lane) {
        if ((expect.fl_valid >> lane) & 1) {
          ok &= lane_field(top->fbrx_fl_leaf, lane, kLeafW) == expect.fl_leaf[lane];
          ok &= lane_field(top->fbrx_fl_tag, lane, kUplinkW) == expect.fl_tag[lane];
          ok &= lane_field(top->fbrx_fl_metric, lane, kMetricW) == expect.fl_metric[lane];
        }
        if ((expect.tl_valid >> lane) & 1) {
          ok &= lane_field(top->fbrx_tl_leaf, lane, kLeafW) == expect.tl_leaf[lane];
          ok &= lane_field(top->fbrx_tl_tag, lane, kUplinkW) == expect.tl_tag[lane];
          ok &= lane_field(top->fbrx_tl_metric, lane, kMetricW) == expect.tl_metric[lane];
        }
        if (((expect.st_valid | expect.rp_valid) >> lane) & 1) {
          ok &= lane_field(top->fbrx_payload, lane, kPayW) == expect.payload[lane];
        }
      }
      bad_seen += __builtin_popcount(expect.bad);
      fl_seen += __builtin_popcount(expect.fl_valid);
      st_seen += __builtin_popcount(expect.st_valid);
      rp_seen += __builtin_popcount(expect.rp_valid);
      none_seen += __builtin_popcount(expect.arrival & ~expect.fl_valid & ~expect.st_valid &
                                      ~expect.rp_valid);
      if (!ok) {
        if (errors < 20) {
          printf("cycle %ld: mismatch fl %x/%x tl %x/%x st %x/%x rp %x/%x bad %x/%x arr %x/%x\n",
                 cycle, got.fl_valid, expect.fl_valid, got.tl_valid, expect.tl_valid, got.st_valid,
                 expect.st_valid, got.rp_valid, expect.rp_valid, got.bad, expect.bad, got.arrival,
                 expect.arrival);
        }
        ++errors;
      }
    }

    expect = model(valid, shim);
    expect_live = !reset;

    top->clk = 1;
    top->eval();
  }
  top->final();

  printf("cycles %ld checked %ld bad %ld pairs %ld stamps %ld reports %ld none %ld errors %ld\n",
         cycles, checked, bad_seen, fl_seen, st_seen, rp_seen, none_seen, errors);
  if (errors == 0 && bad_seen > 0 && fl_seen > 0 && st_seen > 0 && rp_seen > 0 && none_seen > 0) {
    printf("TEST PASS\n");
    return 0;
  }
  printf("TEST FAIL\n");
  return 1;
}
