// ============================================================================
// tb_regs.cpp : software header against the RTL register map
// ============================================================================

#include <cstdio>
#include <cstdint>
#include <fstream>
#include <regex>
#include <set>
#include <string>

#include "Vasl_regs_check.h"
#include "verilated.h"
#include "asl_regs.h"

struct Check {
  const char* vh_name;  // localparam, or a derived value for the shared sizes
  const char* h_name;
  uint32_t h_value;
};

#define C(vh, h) {#vh, #h, (uint32_t)(h)}

// ---------------------------------------------------------------- table, in the order of asl_regs_check.sv
static const Check checks[] = {
    C(ASL_APB_ADDR_W, ASL_APB_ADDR_W),
    C(ASL_REG_ID, ASL_REG_ID),
    C(ASL_REG_BUILD, ASL_REG_BUILD),
    C(ASL_REG_CTRL, ASL_REG_CTRL),
    C(ASL_REG_CMD, ASL_REG_CMD),
    C(ASL_REG_STATUS, ASL_REG_STATUS),
    C(ASL_REG_LEAF_ID, ASL_REG_LEAF_ID),
    C(ASL_REG_SEED0, ASL_REG_SEED0),
    C(ASL_REG_SEED1, ASL_REG_SEED1),
    C(ASL_REG_CLK_PERIOD, ASL_REG_CLK_PERIOD),
    C(ASL_REG_QUANTUM, ASL_REG_QUANTUM),
    C(ASL_REG_GAP, ASL_REG_GAP),
    C(ASL_REG_ADMIN_LO, ASL_REG_ADMIN_LO),
    C(ASL_REG_ADMIN_HI, ASL_REG_ADMIN_HI),
    C(ASL_REG_DRE_CFG, ASL_REG_DRE_CFG),
    C(ASL_REG_DRE_THR0, ASL_REG_DRE_THR0),
    C(ASL_REG_SPEED0, ASL_REG_SPEED0),
    C(ASL_REG_AGE_PERIOD, ASL_REG_AGE_PERIOD),
    C(ASL_REG_WIN_ADDR, ASL_REG_WIN_ADDR),
    C(ASL_REG_WIN_DATA, ASL_REG_WIN_DATA),
    C(ASL_REG_COMMIT, ASL_REG_COMMIT),
    C(ASL_REG_COMMIT_STAT, ASL_REG_COMMIT_STAT),
    C(ASL_REG_VERSION, ASL_REG_VERSION),
    C(ASL_REG_GROUP_VALID0, ASL_REG_GROUP_VALID0),
    C(ASL_REG_IRQ_STATUS, ASL_REG_IRQ_STATUS),
    C(ASL_REG_IRQ_ENABLE, ASL_REG_IRQ_ENABLE),
    C(ASL_REG_CNT_DECISIONS0, ASL_REG_CNT_DECISIONS0),
    C(ASL_REG_CNT_BYTES0, ASL_REG_CNT_BYTES0),
    C(ASL_REG_CNT_STARTS, ASL_REG_CNT_STARTS),
    C(ASL_REG_CNT_HITS, ASL_REG_CNT_HITS),
    C(ASL_REG_CNT_COLLISIONS, ASL_REG_CNT_COLLISIONS),
    C(ASL_REG_CNT_INHERITED, ASL_REG_CNT_INHERITED),
    C(ASL_REG_CNT_TILE_OVF, ASL_REG_CNT_TILE_OVF),
    C(ASL_REG_CNT_NOPATH, ASL_REG_CNT_NOPATH),
    C(ASL_REG_CNT_FLT_PERR, ASL_REG_CNT_FLT_PERR),
    C(ASL_REG_CNT_WB_DROP, ASL_REG_CNT_WB_DROP),
    C(ASL_REG_CNT_SWEEP_OVR, ASL_REG_CNT_SWEEP_OVR),
    C(ASL_REG_CNT_COMMITS, ASL_REG_CNT_COMMITS),
    C(ASL_REG_CNT_CONG, ASL_REG_CNT_CONG),
    C(ASL_REG_CNT_REMAPS, ASL_REG_CNT_REMAPS),
    C(ASL_REG_CNT_CTB_PERR, ASL_REG_CNT_CTB_PERR),
    C(ASL_REG_CNT_CTB_DROP, ASL_REG_CNT_CTB_DROP),
    C(ASL_REG_CNT_SHIM_BAD, ASL_REG_CNT_SHIM_BAD),
    C(ASL_REG_CNT_SCRUB_OVR, ASL_REG_CNT_SCRUB_OVR),
    C(ASL_REG_CNT_ROW_READS, ASL_REG_CNT_ROW_READS),
    C(ASL_REG_CNT_FLT_WRITES, ASL_REG_CNT_FLT_WRITES),
    C(ASL_REG_CNT_TILE_USE, ASL_REG_CNT_TILE_USE),
    C(ASL_REG_CNT_ARRIVALS, ASL_REG_CNT_ARRIVALS),
    C(ASL_REG_CNT_PICKS, ASL_REG_CNT_PICKS),
    C(ASL_REG_CNT_PICK_CHANGED, ASL_REG_CNT_PICK_CHANGED),
    C(ASL_REG_CNT_PICK_REFRESH, ASL_REG_CNT_PICK_REFRESH),
    C(ASL_REG_CNT_TL_PERR, ASL_REG_CNT_TL_PERR),
    C(ASL_REG_CNT_TL_DROP, ASL_REG_CNT_TL_DROP),
    C(ASL_REG_CNT_COMMIT_WAIT, ASL_REG_CNT_COMMIT_WAIT),
    C(ASL_REG_CNT_TILE_RSV, ASL_REG_CNT_TILE_RSV),
    C(ASL_REG_CNT_LAST, ASL_REG_CNT_LAST),
    C(ASL_ID_VALUE, ASL_ID_VALUE),
    C(ASL_VERSION_VALUE, ASL_VERSION_VALUE),
    C(ASL_CTRL_CONG_EN, ASL_CTRL_CONG_EN_SHIFT),
    C(ASL_CMD_FLUSH, ASL_CMD_FLUSH_SHIFT),
    C(ASL_CMD_CLEAR_CNT, ASL_CMD_CLEAR_CNT_SHIFT),
    C(ASL_STATUS_INIT_BUSY, ASL_STATUS_INIT_BUSY_SHIFT),
    C(ASL_STATUS_COMMIT_BUSY, ASL_STATUS_COMMIT_BUSY_SHIFT),
    C(ASL_STATUS_WINDOW, ASL_STATUS_WINDOW_SHIFT),
    C(ASL_COMMIT_OP_COMMIT, ASL_COMMIT_OP_COMMIT),
    C(ASL_COMMIT_OP_DISABLE, ASL_COMMIT_OP_DISABLE),
    C(ASL_IRQ_WB_DROP, ASL_IRQ_WB_DROP_SHIFT),
    C(ASL_IRQ_SWEEP_OVR, ASL_IRQ_SWEEP_OVR_SHIFT),
    C(ASL_IRQ_FLT_PERR, ASL_IRQ_FLT_PERR_SHIFT),
    C(ASL_IRQ_CTB_PERR, ASL_IRQ_CTB_PERR_SHIFT),
    C(ASL_IRQ_CTB_DROP, ASL_IRQ_CTB_DROP_SHIFT),
    C(ASL_IRQ_SHIM_BAD, ASL_IRQ_SHIM_BAD_SHIFT),
    C(ASL_IRQ_INIT_DONE, ASL_IRQ_INIT_DONE_SHIFT),
    C(ASL_IRQ_COMMIT_DONE, ASL_IRQ_COMMIT_DONE_SHIFT),
    C(ASL_IRQ_SCRUB_OVR, ASL_IRQ_SCRUB_OVR_SHIFT),
    C(ASL_IRQ_TL_PERR, ASL_IRQ_TL_PERR_SHIFT),
    C(ASL_IRQ_TL_DROP, ASL_IRQ_TL_DROP_SHIFT),
    C(ASL_IRQ_W, ASL_IRQ_W),
    C(ASL_QUANT_MIN, ASL_QUANTUM_MIN),
    C(ASL_QUANT_MAX, ASL_QUANTUM_MAX),
    C(ASL_GAP_MAX, ASL_GAP_MAX),
    C(ASL_PERIOD_FRAC, ASL_CLK_PERIOD_FRAC_BITS),
    C(ASL_DRE_THRESHOLDS, ASL_DRE_THR_COUNT),
    C(ASL_SPEED_W, ASL_SPEED_BITS),
    C(ASL_PERIOD_W mask, ASL_CLK_PERIOD_MASK),
    C(ASL_TS_W mask, ASL_GAP_MASK),
    C(ASL_LEAF_W mask, ASL_LEAF_ID_MASK),
    C(ASL_DRE_THR_W mask, ASL_DRE_THR_MASK),
    C(ASL_AGE_PERIOD_W mask, ASL_AGE_PERIOD_MASK),
    C(ASL_QUANT_W mask, ASL_QUANTUM_MASK),
    C(ASL_DRE_SHIFT_W mask, ASL_DRE_CFG_SHIFT_MASK),
    C(ASL_REG_WEIGHT0, ASL_REG_WEIGHT0),
    C(ASL_WEIGHT_RESET, ASL_WEIGHT_RESET),
    C(ASL_WEIGHT_W, ASL_WEIGHT_BITS),
    C(ASL_WEIGHT_MAX, ASL_WEIGHT_MAX),
    C(ASL_WEIGHT_REGS, ASL_WEIGHT_COUNT),
    C(32 / ASL_WEIGHT_W, ASL_WEIGHT_PER_REG),
    C(ASL_WEIGHT_W mask, ASL_WEIGHT_FIELD_MASK),
    C(ASL_WEIGHT_VEC_W, ASL_WEIGHT_COUNT * 32u),
    C(ASL_REG_STAMP_SHIFT, ASL_REG_STAMP_SHIFT),
    C(ASL_REG_STAMP_EVERY, ASL_REG_STAMP_EVERY),
    C(ASL_REG_SKEW_WINDOW, ASL_REG_SKEW_WINDOW),
    C(ASL_REG_SKEW_CLASSES, ASL_REG_SKEW_CLASSES),
    C(ASL_REG_SKEW_AGE, ASL_REG_SKEW_AGE),
    C(ASL_REG_GAP_MIN, ASL_REG_GAP_MIN),
    C(ASL_REG_GAP_MARGIN, ASL_REG_GAP_MARGIN),
    C(ASL_REG_SKEW_LEAF, ASL_REG_SKEW_LEAF),
    C(ASL_REG_SKEW_INFO, ASL_REG_SKEW_INFO),
    C(ASL_REG_PATH_CLASS0, ASL_REG_PATH_CLASS0),
    C(ASL_REG_CNT_SKEW_SAMPLES, ASL_REG_CNT_SKEW_SAMPLES),
    C(ASL_REG_CNT_SKEW_SKIP, ASL_REG_CNT_SKEW_SKIP),
    C(ASL_REG_CNT_SKEW_RESULTS, ASL_REG_CNT_SKEW_RESULTS),
    C(ASL_REG_CNT_SKEW_LOST, ASL_REG_CNT_SKEW_LOST),
    C(ASL_REG_CNT_STAMPS_SENT, ASL_REG_CNT_STAMPS_SENT),
    C(ASL_REG_CNT_REPORTS_SENT, ASL_REG_CNT_REPORTS_SENT),
    C(ASL_REG_CNT_REPORTS_RECV, ASL_REG_CNT_REPORTS_RECV),
    C(ASL_REG_CNT_GAP_DROP, ASL_REG_CNT_GAP_DROP),
    C(ASL_REG_CNT_SKEW_PERR, ASL_REG_CNT_SKEW_PERR),
    C(ASL_CTRL_SKEW_EN, ASL_CTRL_SKEW_EN_SHIFT),
    C(ASL_CTRL_ADAPT_EN, ASL_CTRL_ADAPT_EN_SHIFT),
    C(ASL_STAMP_SHIFT_RESET, ASL_STAMP_SHIFT_RESET),
    C(ASL_STAMP_EVERY_RESET, ASL_STAMP_EVERY_RESET),
    C(ASL_SKEW_WINDOW_RESET, ASL_SKEW_WINDOW_RESET),
    C(ASL_SKEW_CLASSES_RESET, ASL_SKEW_CLASSES_RESET),
    C(ASL_SKEW_AGE_RESET, ASL_SKEW_AGE_RESET),
    C(ASL_GAP_MIN_RESET, ASL_GAP_MIN_RESET),
    C(ASL_GAP_MARGIN_RESET, ASL_GAP_MARGIN_RESET),
    C(ASL_PATH_CLASS_RESET, ASL_PATH_CLASS_RESET),
    C(ASL_IRQ_GAP_DROP, ASL_IRQ_GAP_DROP_SHIFT),
    C(ASL_IRQ_SKEW_PERR, ASL_IRQ_SKEW_PERR_SHIFT),
    C(ASL_IRQ_SKEW_LOST, ASL_IRQ_SKEW_LOST_SHIFT),
    C(ASL_STAMP_SHIFT_W mask, ASL_STAMP_SHIFT_MASK),
    C(ASL_STAMP_EVERY_W mask, ASL_STAMP_EVERY_MASK),
    C(ASL_SKEW_WINDOW_W mask, ASL_SKEW_WINDOW_MASK),
    C(ASL_SKEW_CLASSES_W mask, ASL_SKEW_CLASSES_MASK),
    C(ASL_SKEW_AGE_W mask, ASL_SKEW_AGE_MASK),
    C(ASL_TS_W mask, ASL_GAP_MIN_MASK),
    C(ASL_TS_W mask, ASL_GAP_MARGIN_MASK),
    C(ASL_LEAF_W mask, ASL_SKEW_LEAF_MASK),
    C(ASL_CLASSES, ASL_SKEW_CLASSES_MAX),
    C(ASL_GAP_MAX, ASL_GAP_MARGIN_MAX),
    C(ASL_CLASS_W mask, ASL_PATH_CLASS_FIELD_MASK),
    C(ASL_SKEW_W mask, ASL_SKEW_INFO_REPORT_MASK >> ASL_SKEW_INFO_REPORT_SHIFT),
    C(ASL_UPLINKS / 8, ASL_PATH_CLASS_COUNT),
    C(ASL_SKEW_AGE_W mask, ASL_SKEW_INFO_AGE_MASK >> ASL_SKEW_INFO_AGE_SHIFT),
    C(ASL_TS_W mask, ASL_SKEW_INFO_GAP_MASK >> ASL_SKEW_INFO_GAP_SHIFT),
};

static const unsigned n_checks = sizeof(checks) / sizeof(checks[0]);

int main(int argc, char** argv) {
  VerilatedContext ctx;
  ctx.commandArgs(argc, argv);
  Vasl_regs_check top(&ctx);
  top.eval();
  int errors = 0;

  // ---------------------------------------------------------------- values
  const unsigned n_values = sizeof(top.regs_value) / sizeof(top.regs_value[0]);
  if (n_values != n_checks) {
    printf("ERROR table has %u entries, the SystemVerilog module %u\n", n_checks, n_values);
    errors++;
  }
  for (unsigned i = 0; i < n_checks && i < n_values; i++) {
    uint32_t rtl = top.regs_value[i];
    if (rtl != checks[i].h_value) {
      printf("ERROR %s = 0x%x in the RTL, %s = 0x%x in asl_regs.h\n", checks[i].vh_name, rtl,
             checks[i].h_name, checks[i].h_value);
      errors++;
    }
  }

  // ---------------------------------------------------------------- every localparam of the map
  const char* vh_path = argc > 1 && argv[1][0] != '+' ? argv[1] : "rtl/include/asl_regs.vh";
  std::ifstream vh(vh_path);
  if (!vh) {
    printf("ERROR cannot open %s\n", vh_path);
    errors++;
  }
  std::set<std::string> listed;
  for (unsigned i = 0; i < n_checks; i++) listed.insert(checks[i].vh_name);
  std::regex decl("^\\s*localparam\\b[^=]*?\\b(ASL_\\w+)\\s*=");
  std::string line;
  unsigned found = 0;
  while (std::getline(vh, line)) {
    std::smatch m;
    if (!std::regex_search(line, m, decl)) continue;
    found++;
    if (!listed.count(m[1].str())) {
      printf("ERROR %s of asl_regs.vh is not checked against asl_regs.h\n", m[1].str().c_str());
      errors++;
    }
  }
  if (found == 0) {
    printf("ERROR no localparam parsed from %s\n", vh_path);
    errors++;
  }

  // ---------------------------------------------------------------- header consistency
  struct Pair {
    const char* name;
    uint32_t mask;
    uint32_t shift;
    uint32_t width;
  };
  const Pair pairs[] = {
      {"BUILD_CONG", ASL_BUILD_CONG_MASK, ASL_BUILD_CONG_SHIFT, 1},
      {"BUILD_FLOWLET", ASL_BUILD_FLOWLET_MASK, ASL_BUILD_FLOWLET_SHIFT, 1},
      {"CTRL_CONG_EN", ASL_CTRL_CONG_EN_MASK, ASL_CTRL_CONG_EN_SHIFT, 1},
      {"CTRL_SKEW_EN", ASL_CTRL_SKEW_EN_MASK, ASL_CTRL_SKEW_EN_SHIFT, 1},
      {"CTRL_ADAPT_EN", ASL_CTRL_ADAPT_EN_MASK, ASL_CTRL_ADAPT_EN_SHIFT, 1},
      {"SKEW_INFO_REPORT", ASL_SKEW_INFO_REPORT_MASK, ASL_SKEW_INFO_REPORT_SHIFT, 8},
      {"SKEW_INFO_AGE", ASL_SKEW_INFO_AGE_MASK, ASL_SKEW_INFO_AGE_SHIFT, 3},
      {"SKEW_INFO_GAP", ASL_SKEW_INFO_GAP_MASK, ASL_SKEW_INFO_GAP_SHIFT, 12},
      {"CMD_FLUSH", ASL_CMD_FLUSH_MASK, ASL_CMD_FLUSH_SHIFT, 1},
      {"CMD_CLEAR_CNT", ASL_CMD_CLEAR_CNT_MASK, ASL_CMD_CLEAR_CNT_SHIFT, 1},
      {"STATUS_INIT_BUSY", ASL_STATUS_INIT_BUSY_MASK, ASL_STATUS_INIT_BUSY_SHIFT, 1},
      {"STATUS_COMMIT_BUSY", ASL_STATUS_COMMIT_BUSY_MASK, ASL_STATUS_COMMIT_BUSY_SHIFT, 1},
      {"STATUS_WINDOW", ASL_STATUS_WINDOW_MASK, ASL_STATUS_WINDOW_SHIFT, 1},
      {"WIN_ADDR_QUAD", ASL_WIN_ADDR_QUAD_MASK, ASL_WIN_ADDR_QUAD_SHIFT, 6},
      {"WIN_ADDR_GROUP", ASL_WIN_ADDR_GROUP_MASK, ASL_WIN_ADDR_GROUP_SHIFT, 8},
      {"COMMIT_GROUP", ASL_COMMIT_GROUP_MASK, ASL_COMMIT_GROUP_SHIFT, 8},
      {"COMMIT_OP", ASL_COMMIT_OP_MASK, ASL_COMMIT_OP_SHIFT, 2},
      {"COMMIT_STAT_GROUP", ASL_COMMIT_STAT_GROUP_MASK, ASL_COMMIT_STAT_GROUP_SHIFT, 8},
      {"VERSION_MAJOR", ASL_VERSION_MAJOR_MASK, ASL_VERSION_MAJOR_SHIFT, 16},
      {"VERSION_MINOR", ASL_VERSION_MINOR_MASK, ASL_VERSION_MINOR_SHIFT, 16},
  };
  for (const Pair& p : pairs) {
    if (p.mask != (((1u << p.width) - 1u) << p.shift)) {
      printf("ERROR asl_regs.h %s mask 0x%x does not match shift %u\n", p.name, p.mask, p.shift);
      errors++;
    }
  }
  if (ASL_REG_DRE_THR(ASL_DRE_THR_COUNT - 1) != 0x050u || ASL_REG_SPEED(ASL_SPEED_COUNT - 1) != 0x060u ||
      ASL_REG_GROUP_VALID(ASL_GROUP_VALID_COUNT - 1) != 0x09Cu ||
      ASL_REG_WEIGHT(ASL_WEIGHT_COUNT - 1) != 0x0DCu ||
      ASL_REG_PATH_CLASS(ASL_PATH_CLASS_COUNT - 1) != 0x25Cu) {
    printf("ERROR asl_regs.h register arrays do not end where the map says\n");
    errors++;
  }

  // values the register table and section 8.4 fix
  if (ASL_VERSION_VALUE != 0x00010002u || (ASL_VERSION_VALUE & ASL_VERSION_MAJOR_MASK) >> ASL_VERSION_MAJOR_SHIFT != 1u ||
      (ASL_VERSION_VALUE & ASL_VERSION_MINOR_MASK) >> ASL_VERSION_MINOR_SHIFT != 2u) {
    printf("ERROR asl_regs.h VERSION 0x%x is not release 1.2\n", ASL_VERSION_VALUE);
    errors++;
  }
  if (ASL_AGE_PERIOD_MIN != 2u || ASL_AGE_PERIOD_MIN > ASL_AGE_PERIOD_MASK) {
    printf("ERROR asl_regs.h ASL_AGE_PERIOD_MIN is %u, the smallest period in force is 2\n", ASL_AGE_PERIOD_MIN);
    errors++;
  }

  // weights: one field an uplink, every reset field at the minimum weight 1
  if (ASL_WEIGHT_PER_REG * ASL_WEIGHT_BITS != 32u || ASL_WEIGHT_COUNT * ASL_WEIGHT_PER_REG != 64u ||
      ASL_WEIGHT_MIN != 1u || ASL_WEIGHT_MAX != ASL_WEIGHT_FIELD_MASK) {
    printf("ERROR asl_regs.h weight layout: %u bits, %u a register, %u registers, %u to %u\n", ASL_WEIGHT_BITS,
           ASL_WEIGHT_PER_REG, ASL_WEIGHT_COUNT, ASL_WEIGHT_MIN, ASL_WEIGHT_MAX);
    errors++;
  }
  for (unsigned f = 0; f < ASL_WEIGHT_PER_REG; f++) {
    if (((ASL_WEIGHT_RESET >> (ASL_WEIGHT_BITS * f)) & ASL_WEIGHT_FIELD_MASK) != ASL_WEIGHT_MIN) {
      printf("ERROR asl_regs.h ASL_WEIGHT_RESET 0x%x field %u is not the minimum weight\n", ASL_WEIGHT_RESET, f);
      errors++;
    }
  }

  // adaptive gap values of the register table: reset values, ranges and
  // SKEW_INFO fields [7:0], [10:8] and [23:12]
  struct Fixed {
    const char* name;
    uint32_t value, spec;
  };
  const Fixed fixed[] = {
      {"ASL_REG_STAMP_SHIFT", ASL_REG_STAMP_SHIFT, 0x200u},
      {"ASL_REG_SKEW_INFO", ASL_REG_SKEW_INFO, 0x220u},
      {"ASL_REG_PATH_CLASS0", ASL_REG_PATH_CLASS0, 0x240u},
      {"ASL_STAMP_SHIFT_RESET", ASL_STAMP_SHIFT_RESET, 0u},
      {"ASL_STAMP_EVERY_RESET", ASL_STAMP_EVERY_RESET, 8u},
      {"ASL_SKEW_WINDOW_RESET", ASL_SKEW_WINDOW_RESET, 64u},
      {"ASL_SKEW_CLASSES_RESET", ASL_SKEW_CLASSES_RESET, 2u},
      {"ASL_SKEW_AGE_RESET", ASL_SKEW_AGE_RESET, 3u},
      {"ASL_GAP_MIN_RESET", ASL_GAP_MIN_RESET, 16u},
      {"ASL_GAP_MARGIN_RESET", ASL_GAP_MARGIN_RESET, 8u},
      {"ASL_PATH_CLASS_RESET", ASL_PATH_CLASS_RESET, 0x76543210u},
      {"ASL_SKEW_CLASSES_MIN", ASL_SKEW_CLASSES_MIN, 1u},
      {"ASL_SKEW_CLASSES_MAX", ASL_SKEW_CLASSES_MAX, 8u},
      {"ASL_GAP_MARGIN_MAX", ASL_GAP_MARGIN_MAX, 3072u},
      {"ASL_SKEW_INFO_REPORT_MASK", ASL_SKEW_INFO_REPORT_MASK, 0x000000FFu},
      {"ASL_SKEW_INFO_AGE_MASK", ASL_SKEW_INFO_AGE_MASK, 0x00000700u},
      {"ASL_SKEW_INFO_GAP_MASK", ASL_SKEW_INFO_GAP_MASK, 0x00FFF000u},
      {"ASL_PATH_CLASS_FIELD_MASK", ASL_PATH_CLASS_FIELD_MASK, 0x7u},
      {"ASL_PATH_CLASS_BITS", ASL_PATH_CLASS_BITS, 4u},
      {"ASL_PATH_CLASS_PER_REG", ASL_PATH_CLASS_PER_REG, 8u},
  };
  for (const Fixed& f : fixed) {
    if (f.value != f.spec) {
      printf("ERROR asl_regs.h %s = 0x%x, the register table gives 0x%x\n", f.name, f.value, f.spec);
      errors++;
    }
  }

  // counters one word apart, in the order of the specification
  const uint32_t counters[] = {
      ASL_REG_CNT_DECISIONS(0), ASL_REG_CNT_DECISIONS(1), ASL_REG_CNT_DECISIONS(2), ASL_REG_CNT_DECISIONS(3),
      ASL_REG_CNT_BYTES(0),     ASL_REG_CNT_BYTES(1),     ASL_REG_CNT_BYTES(2),     ASL_REG_CNT_BYTES(3),
      ASL_REG_CNT_STARTS,       ASL_REG_CNT_HITS,         ASL_REG_CNT_COLLISIONS,   ASL_REG_CNT_INHERITED,
      ASL_REG_CNT_TILE_OVF,     ASL_REG_CNT_NOPATH,       ASL_REG_CNT_FLT_PERR,     ASL_REG_CNT_WB_DROP,
      ASL_REG_CNT_SWEEP_OVR,    ASL_REG_CNT_COMMITS,      ASL_REG_CNT_CONG,         ASL_REG_CNT_REMAPS,
      ASL_REG_CNT_CTB_PERR,     ASL_REG_CNT_CTB_DROP,     ASL_REG_CNT_SHIM_BAD,     ASL_REG_CNT_SCRUB_OVR,
      ASL_REG_CNT_ROW_READS,    ASL_REG_CNT_FLT_WRITES,   ASL_REG_CNT_TILE_USE,     ASL_REG_CNT_ARRIVALS,
      ASL_REG_CNT_PICKS,        ASL_REG_CNT_PICK_CHANGED, ASL_REG_CNT_PICK_REFRESH, ASL_REG_CNT_TL_PERR,
      ASL_REG_CNT_TL_DROP,      ASL_REG_CNT_COMMIT_WAIT,  ASL_REG_CNT_TILE_RSV,     ASL_REG_CNT_SKEW_SAMPLES,
      ASL_REG_CNT_SKEW_SKIP,    ASL_REG_CNT_SKEW_RESULTS, ASL_REG_CNT_SKEW_LOST,    ASL_REG_CNT_STAMPS_SENT,
      ASL_REG_CNT_REPORTS_SENT, ASL_REG_CNT_REPORTS_RECV, ASL_REG_CNT_GAP_DROP,     ASL_REG_CNT_SKEW_PERR,
  };
  const unsigned n_counters = sizeof(counters) / sizeof(counters[0]);
  for (unsigned i = 0; i < n_counters; i++) {
    if (counters[i] != ASL_REG_CNT_DECISIONS0 + 4u * i) {
      printf("ERROR asl_regs.h counter %u at 0x%x, expected 0x%x\n", i, counters[i], ASL_REG_CNT_DECISIONS0 + 4u * i);
      errors++;
    }
  }
  if (ASL_REG_CNT_LAST != counters[n_counters - 1]) {
    printf("ERROR asl_regs.h ASL_REG_CNT_LAST 0x%x is not the last counter 0x%x\n", ASL_REG_CNT_LAST,
           counters[n_counters - 1]);
    errors++;
  }

  // interrupt masks against their shifts
  const uint32_t irq_masks[] = {
      ASL_IRQ_WB_DROP,   ASL_IRQ_SWEEP_OVR, ASL_IRQ_FLT_PERR,    ASL_IRQ_CTB_PERR,  ASL_IRQ_CTB_DROP, ASL_IRQ_SHIM_BAD,
      ASL_IRQ_INIT_DONE, ASL_IRQ_COMMIT_DONE, ASL_IRQ_SCRUB_OVR, ASL_IRQ_TL_PERR,   ASL_IRQ_TL_DROP,
      ASL_IRQ_GAP_DROP,  ASL_IRQ_SKEW_PERR,   ASL_IRQ_SKEW_LOST,
  };
  const unsigned n_irq = sizeof(irq_masks) / sizeof(irq_masks[0]);
  uint32_t irq_union = 0;
  for (unsigned i = 0; i < n_irq; i++) {
    if (irq_masks[i] != 1u << i) {
      printf("ERROR asl_regs.h interrupt bit %u has mask 0x%x\n", i, irq_masks[i]);
      errors++;
    }
    irq_union |= irq_masks[i];
  }
  if (n_irq != ASL_IRQ_W || irq_union != ASL_IRQ_ALL) {
    printf("ERROR asl_regs.h lists %u interrupt bits, ASL_IRQ_W is %u, ASL_IRQ_ALL 0x%x\n", n_irq, ASL_IRQ_W,
           ASL_IRQ_ALL);
    errors++;
  }

  printf("%u values compared, %u localparams found in %s\n", n_checks, found, vh_path);
  if (errors) {
    printf("TEST FAIL %d errors\n", errors);
    return 1;
  }
  printf("TEST PASS\n");
  return 0;
}
