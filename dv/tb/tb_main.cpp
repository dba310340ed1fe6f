// ============================================================================
// tb_main.cpp : test selection for the asl_top testbench
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>

#include "Vasl_top.h"
#include "tb_bound.h"
#include "tb_chg.h"
#include "tb_corner.h"
#include "tb_cover.h"
#include "tb_env.h"
#include "tb_errors.h"
#include "tb_fabric.h"
#include "tb_skew.h"
#include "tb_fwd.h"
#include "tb_incast.h"
#include "tb_irqpick.h"
#include "tb_keep.h"
#include "tb_mark.h"
#include "tb_remap.h"
#include "tb_repair.h"
#include "tb_review.h"
#include "tb_pick.h"
#include "tb_tile.h"
#include "tb_sweep.h"
#include "tb_wbuf.h"
#include "tb_wedge.h"
#include "tb_weight.h"
#include "tb_tests.h"
#include "verilated.h"

#ifndef ASL_TB_CONG
#define ASL_TB_CONG 1
#endif
#ifndef ASL_TB_FLOWLET
#define ASL_TB_FLOWLET 1
#endif

// -------------------------------------------------------------- assertion stop
static tb::Env* g_env = nullptr;

// A failed bound assertion ends the test here so that the log names the cycle.
void vl_stop(const char* filename, int linenum, const char* hier) {
  printf("ERROR cycle %lld: assertion stop at %s:%d (%s)\n",
         static_cast<long long>(g_env ? g_env->cycle() : -1), filename, linenum, hier);
  printf("TEST FAIL assertion\n");
  fflush(stdout);
  std::exit(1);
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string test = "smoke";
  if (const char* arg = context->commandArgsPlusMatch("test=")) {
    if (*arg) test = std::string(arg).substr(6);
  }
  uint64_t seed = 1;
  if (const char* arg = context->commandArgsPlusMatch("verilator+seed+")) {
    if (*arg) seed = std::strtoull(arg + 16, nullptr, 10);
  }

  static const std::map<std::string, bool (*)(tb::Env&)> tests = {
      {"smoke", tb::test_smoke},
      {"random", tb::test_random},
      {"burst", tb::test_burst},
      {"commit_traffic", tb::test_commit_traffic},
      {"t1", tb::test_t1},
      {"reset", tb::test_reset},
      {"review_cases", tb::test_review_cases},
      {"idle_wrap", tb::test_idle_wrap},
      {"gap_phase", tb::test_gap_phase},
      {"class_edge", tb::test_class_edge},
      {"seed_flush", tb::test_seed_flush},
      {"shadow_flush", tb::test_shadow_flush},
      {"member_loss", tb::test_member_loss},
      {"collision_inherited", tb::test_collision_inherited},
      {"bank_conflict", tb::test_bank_conflict},
      {"cong_cases", tb::test_cong_cases},
      {"t3", tb::test_t3},
      {"t2", tb::test_t2},
      {"t2_speed400", tb::test_t2_speed400},
      {"t5", tb::test_t5},
      {"t5_gap2", tb::test_t5_gap2},
      {"t5_gap200", tb::test_t5_gap200},
      {"flt_parity", tb::test_flt_parity},
      {"ctb_parity", tb::test_ctb_parity},
      {"irq", tb::test_irq},
      {"cov_regs", tb::test_cov_regs},
      {"cov_points", tb::test_cov_points},
      {"cov_reg_edges", tb::test_cov_reg_edges},
      {"gap_edge", tb::test_gap_edge},
      {"wrap", tb::test_wrap},
      {"commit_elephant", tb::test_commit_elephant},
      {"scrub_saturate", tb::test_scrub_saturate},
      {"pick_dr5", tb::test_pick_dr5},
      {"pick_queued", tb::test_pick_queued},
      {"pick_queue_fill", tb::test_pick_queue_fill},
      {"pick_four", tb::test_pick_four},
      {"pick_init", tb::test_pick_init},
      {"pick_refresh", tb::test_pick_refresh},
      {"tol_parity", tb::test_tol_parity},
      {"remote_read_cycle", tb::test_remote_read_cycle},
      {"bound_drops", tb::test_bound_drops},
      {"bound_flowlet", tb::test_bound_flowlet},
      {"incast", tb::test_incast},
      {"incast_pair", tb::test_incast_pair},
      {"commit_line_rate", tb::test_commit_line_rate},
      {"wbuf_drop", tb::test_wbuf_drop},
      {"wbuf_drop_cong", tb::test_wbuf_drop_cong},
      {"sweep", tb::test_sweep},
      {"sweep_restart", tb::test_sweep_restart},
      {"sweep_parity", tb::test_sweep_parity},
      {"sweep_gap", tb::test_sweep_gap},
      {"keep_drop", tb::test_keep_drop},
      {"keep_drop_line", tb::test_keep_drop_line},
      {"sweep_wrap_pass", tb::test_sweep_wrap_pass},
      {"mark_idle", tb::test_mark_idle},
      {"mark_wrap", tb::test_mark_wrap},
      {"gap_rule", tb::test_gap_rule},
      {"remap_drop", tb::test_remap_drop},
      {"mark_refresh", tb::test_mark_refresh},
      {"mark_stale", tb::test_mark_stale},
      {"remap_return", tb::test_remap_return},
      {"remap_back", tb::test_remap_back},
      {"remap_settle", tb::test_remap_settle},
      {"remap_flap", tb::test_remap_flap},
      {"remap_weight", tb::test_remap_weight},
      {"remap_reserve", tb::test_remap_reserve},
      {"remap_level", tb::test_remap_level},
      {"run_long", tb::test_run_long},
      {"run_alias", tb::test_run_alias},
      {"wbuf_pin", tb::test_wbuf_pin},
      {"fwd_spacing", tb::test_fwd_spacing},
      {"incast_age1", tb::test_incast_age1},
      {"incast_scrub_edge", tb::test_incast_scrub_edge},
      {"chg_words", tb::test_chg_words},
      {"weight_ties", tb::test_weight_ties},
      {"weight_remap", tb::test_weight_remap},
      {"weight_max", tb::test_weight_max},
      {"weight_writes", tb::test_weight_writes},
      {"weight_commit", tb::test_weight_commit},
      {"weight_ones", tb::test_weight_ones},
      {"weight_random", tb::test_weight_random},
      {"skew_random", tb::test_skew_random},
      {"skew_reduced", tb::test_skew_reduced},
      {"skew_collide", tb::test_skew_collide},
      {"skew_windows", tb::test_skew_windows},
      {"skew_every", tb::test_skew_every},
      {"skew_shift", tb::test_skew_shift},
      {"skew_saturate", tb::test_skew_saturate},
      {"skew_age0", tb::test_skew_age0},
      {"skew_result_race", tb::test_skew_result_race},
      {"skew_reports", tb::test_skew_reports},
      {"skew_writes", tb::test_skew_writes},
      {"skew_fresh", tb::test_skew_fresh},
      {"skew_unpicked", tb::test_skew_unpicked},
      {"skew_reset", tb::test_skew_reset},
      {"t2w", tb::test_t2w},
      {"wedge_commit", tb::test_wedge_commit},
      {"wedge_flows", tb::test_wedge_flows},
      {"wedge_tie_writes", tb::test_wedge_tie_writes},
      {"wedge_tie_state", tb::test_wedge_tie_state},
      {"wedge_lanes", tb::test_wedge_lanes},
      {"wedge_cong", tb::test_wedge_cong},
      {"pick_reset", tb::test_pick_reset},
      {"irq_clear_late", tb::test_irq_clear_late},
  };
  auto found = tests.find(test);
  if (found == tests.end()) {
    printf("TEST FAIL unknown test %s\n", test.c_str());
    return 1;
  }

  printf("test %s build cong=%d flowlet=%d seed %llu\n", test.c_str(), ASL_TB_CONG, ASL_TB_FLOWLET,
         static_cast<unsigned long long>(seed));
  tb::Env env(context.get(), ASL_TB_CONG, ASL_TB_FLOWLET, seed);
  g_env = &env;
  if (const char* arg = context->commandArgsPlusMatch("report=")) {
    if (*arg) env.report_limit = std::atoi(arg + 8);
  }
  bool pass = found->second(env);
  fflush(stdout);
  return pass ? 0 : 1;
}
