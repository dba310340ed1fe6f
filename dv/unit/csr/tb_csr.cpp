// ============================================================================
// tb_csr.cpp : asl_csr against a register model, with APB driver
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <vector>

#include "Vasl_csr.h"
#include "asl_regs.h"
#include "verilated.h"

#ifndef TB_CONG
#define TB_CONG 1
#endif
#ifndef TB_FLOWLET
#define TB_FLOWLET 1
#endif
#ifndef TB_CNT_W
#define TB_CNT_W 32
#endif

static const uint64_t CNT_MAX = (TB_CNT_W >= 32) ? 0xFFFFFFFFull : ((1ull << TB_CNT_W) - 1);
static const int N_CNT = 44;

// interrupt bits whose events reach the unit a cycle after their event cycle,
// so their set reaches IRQ_STATUS a cycle later than the others
static const uint32_t IRQ_LATE = ASL_IRQ_GAP_DROP | ASL_IRQ_SKEW_PERR | ASL_IRQ_SKEW_LOST;

// ---------------------------------------------------------------- register table
enum Kind { RO, RW, WO, W1C, WIN, INFO };

struct Reg {
  uint32_t addr;
  Kind kind;
  uint32_t mask;   // implemented bits
  uint32_t reset;
  bool cong;       // register of the congestion units
};

static std::vector<Reg> reg_table() {
  std::vector<Reg> t = {
      {ASL_REG_ID, RO, 0xFFFFFFFFu, ASL_ID_VALUE, false},
      {ASL_REG_BUILD, RO, 0x3u, (TB_CONG ? 1u : 0u) | (TB_FLOWLET ? 2u : 0u), false},
      {ASL_REG_CTRL, RW, 0x7u, 0, true},
      {ASL_REG_CMD, WO, 0, 0, false},
      {ASL_REG_STATUS, RO, 0x7u, 0, false},
      {ASL_REG_LEAF_ID, RW, 0x3FFu, 0, false},
      {ASL_REG_SEED0, RW, 0xFFFFFFFFu, 0, false},
      {ASL_REG_SEED1, RW, 0xFFFFFFFFu, 0, false},
      {ASL_REG_CLK_PERIOD, RW, 0xFFFFFFu, 0x032000u, false},
      {ASL_REG_QUANTUM, RW, 0xFu, 6, false},
      {ASL_REG_GAP, RW, 0xFFFu, 16, false},
      {ASL_REG_ADMIN_LO, RW, 0xFFFFFFFFu, 0, false},
      {ASL_REG_ADMIN_HI, RW, 0xFFFFFFFFu, 0, false},
      {ASL_REG_DRE_CFG, RW, 0xFu, 4, true},
      {ASL_REG_AGE_PERIOD, RW, 0xFFFFu, 100, true},
      {ASL_REG_WIN_ADDR, RW, 0xFF3Fu, 0, false},
      {ASL_REG_WIN_DATA, WIN, 0, 0, false},
      {ASL_REG_COMMIT, WO, 0, 0, false},
      {ASL_REG_COMMIT_STAT, RO, 0xFF01u, 0, false},
      {ASL_REG_VERSION, RO, 0xFFFFFFFFu, ASL_VERSION_VALUE, false},
      {ASL_REG_IRQ_STATUS, W1C, ASL_IRQ_ALL, 0, false},
      {ASL_REG_IRQ_ENABLE, RW, ASL_IRQ_ALL, 0, false},
      // adaptive gap, reset values of the register table
      {ASL_REG_STAMP_SHIFT, RW, 0x7u, 0, true},
      {ASL_REG_STAMP_EVERY, RW, 0x1Fu, 8, true},
      {ASL_REG_SKEW_WINDOW, RW, 0xFFFFu, 64, true},
      {ASL_REG_SKEW_CLASSES, RW, 0xFu, 2, true},
      {ASL_REG_SKEW_AGE, RW, 0x7u, 3, true},
      {ASL_REG_GAP_MIN, RW, 0xFFFu, 16, true},
      {ASL_REG_GAP_MARGIN, RW, 0xFFFu, 8, true},
      {ASL_REG_SKEW_LEAF, RW, 0x3FFu, 0, true},
      {ASL_REG_SKEW_INFO, INFO, 0, 0, true},
  };
  for (unsigned i = 0; i < 8; i++) t.push_back({ASL_REG_PATH_CLASS0 + 4 * i, RW, 0x77777777u, 0x76543210u, true});
  for (unsigned i = 0; i < 7; i++) t.push_back({ASL_REG_DRE_THR(i), RW, 0x0FFFFFFFu, (i + 1) * 0x9C40u, true});
  for (unsigned i = 0; i < 4; i++) t.push_back({ASL_REG_SPEED(i), RW, 0xFFFFFFFFu, 0, true});
  for (unsigned i = 0; i < 8; i++) t.push_back({ASL_REG_GROUP_VALID(i), RO, 0xFFFFFFFFu, 0, false});
  for (unsigned i = 0; i < ASL_WEIGHT_COUNT; i++) t.push_back({ASL_REG_WEIGHT(i), RW, 0xFFFFFFFFu, ASL_WEIGHT_RESET, false});
  for (unsigned i = 0; i < (unsigned)N_CNT; i++) t.push_back({ASL_REG_CNT_DECISIONS0 + 4 * i, RO, 0xFFFFFFFFu, 0, false});
  return t;
}

// ---------------------------------------------------------------- model
struct Model {
  std::map<uint32_t, uint32_t> rw;  // read-write registers that exist in this build
  uint32_t irq_status = 0;
  bool irq = false;
  uint64_t cnt[N_CNT] = {};
  uint32_t last_group = 0;
  uint32_t commit_op = 0;

  void reset(const std::vector<Reg>& table) {
    rw.clear();
    for (const Reg& r : table) {
      if (r.kind == RW && (!r.cong || TB_CONG)) rw[r.addr] = r.reset;
    }
    irq_status = 0;
    irq = false;
    for (auto& c : cnt) c = 0;
    last_group = 0;
    commit_op = 0;
  }
  uint32_t get(uint32_t a) const {
    auto it = rw.find(a);
    return it == rw.end() ? 0 : it->second;
  }
};

static uint32_t strb_mask(unsigned strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; b++) {
    if (strb & (1u << b)) m |= 0xFFu << (8 * b);
  }
  return m;
}

static bool is_weight(uint32_t addr) {
  return addr >= ASL_REG_WEIGHT(0) && addr <= ASL_REG_WEIGHT(ASL_WEIGHT_COUNT - 1) && (addr & 3) == 0;
}

// every weight field left at 0 is stored as 1
static uint32_t weight_fix(uint32_t v) {
  for (unsigned f = 0; f < ASL_WEIGHT_PER_REG; f++) {
    unsigned shift = ASL_WEIGHT_BITS * f;
    if (((v >> shift) & ASL_WEIGHT_FIELD_MASK) == 0) v |= ASL_WEIGHT_MIN << shift;
  }
  return v;
}

static bool is_path_class(uint32_t addr) {
  return addr >= ASL_REG_PATH_CLASS(0) && addr <= ASL_REG_PATH_CLASS(7) && (addr & 3) == 0;
}

// range of a merged adaptive gap field (register table); true when refused
static bool skew_range_bad(uint32_t addr, uint32_t merged) {
  if (addr == ASL_REG_STAMP_EVERY) {
    uint32_t v = merged & 0x1F;
    return v != 2 && v != 4 && v != 8 && v != 16;
  }
  if (addr == ASL_REG_SKEW_WINDOW) return (merged & 0xFFFF) == 0;
  if (addr == ASL_REG_SKEW_CLASSES) return (merged & 0xF) < 1 || (merged & 0xF) > 8;
  if (addr == ASL_REG_SKEW_AGE) return (merged & 0x7) == 0;
  if (addr == ASL_REG_GAP_MIN) return (merged & 0xFFF) < 1 || (merged & 0xFFF) > 3072;
  if (addr == ASL_REG_GAP_MARGIN) return (merged & 0xFFF) > 3072;
  return false;
}

static bool range_checked(uint32_t addr) {
  return addr == ASL_REG_QUANTUM || addr == ASL_REG_GAP || addr == ASL_REG_CLK_PERIOD ||
         addr == ASL_REG_STAMP_EVERY || addr == ASL_REG_SKEW_WINDOW || addr == ASL_REG_SKEW_CLASSES ||
         addr == ASL_REG_SKEW_AGE || addr == ASL_REG_GAP_MIN || addr == ASL_REG_GAP_MARGIN;
}

static uint32_t wide_bits(const uint32_t* w, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned b = lsb + i;
    v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1u) << i;
  }
  return (uint32_t)v;
}

// ---------------------------------------------------------------- testbench
struct Xfer {
  bool write;
  uint32_t addr, data;
  unsigned strb;
  uint32_t rdata;
  bool err;
  int64_t first, done;
};

struct Events {
  uint64_t lane_events = 0, lane_bytes = 0;
  uint32_t flt_events = 0, flt_wr = 0;
  uint32_t tile_use = 0, rd_en = 0, perr = 0, drop = 0, scrub = 0, bad = 0, arrival = 0;
  uint32_t commit = 0, init_done = 0;
  uint32_t pick = 0, changed = 0, refresh = 0, tl_perr = 0, tl_drop = 0, commit_wait = 0;
  uint32_t tile_rsv = 0;
  // adaptive gap: per lane, with the event cycle
  uint32_t stamp = 0, report = 0, rperr = 0, rp_valid = 0;
  // adaptive gap: driven one cycle after the event cycle
  uint32_t sample = 0, skip = 0, result = 0, skew_perr = 0, lost = 0, gap_drop = 0;
};

struct Tb {
  VerilatedContext ctx;
  Vasl_csr* dut;
  std::vector<Reg> table;
  Model m;
  std::mt19937_64 rng;
  int64_t cycle = 0;
  int errors = 0;

  // transfer in progress, as the model sees it
  bool open = false;
  Xfer cur{};
  uint32_t exp_rdata = 0;
  bool exp_err = false;
  int64_t exp_ready = -1;
  bool read_pending = false;

  // environment
  bool init_busy = false, commit_busy = false, window = false;
  uint32_t grp_valid[8] = {};
  Events ev{};
  Events ev_late{};  // events of the previous cycle, for the late inputs
  bool traffic = false;
  unsigned ack_wait = 0;
  bool ack_pending = false;
  unsigned ack_max = 6;
  uint8_t shadow[256][256] = {};
  int64_t flush_due = -1, commit_due = -1;
  unsigned commit_due_op = 0, commit_due_group = 0;
  unsigned win_xfers = 0, err_xfers = 0, irq_cycles = 0, set_wins = 0;
  unsigned weight_writes = 0, weight_strobes = 0;

  // SKEW_INFO and STAMP_SHIFT
  uint32_t gap_info = 0;
  int64_t info_setup = -1;
  unsigned info_reads = 0, shift_changes = 0;
  bool shift_change_due = false;

  Tb(int argc, char** argv) : rng(0xC5A17ull) {
    ctx.commandArgs(argc, argv);
    dut = new Vasl_csr(&ctx);
    table = reg_table();
  }

  unsigned rand(unsigned n) { return (unsigned)(rng() % n); }

  void error(const char* what, uint64_t got, uint64_t exp) {
    if (errors < 30)
      printf("ERROR cycle %lld: %s = 0x%llx, expected 0x%llx\n", (long long)cycle, what,
             (unsigned long long)got, (unsigned long long)exp);
    errors++;
  }

  const Reg* find(uint32_t addr) const {
    for (const Reg& r : table) {
      if (r.addr == addr) return &r;
    }
    return nullptr;
  }

  // ---------------------------------------------------------------- expected read and error
  uint32_t model_read(uint32_t addr) const {
    const Reg* r = find(addr);
    if (!r) return 0;
    if (r->cong && !TB_CONG) return 0;
    if (addr == ASL_REG_ID) return ASL_ID_VALUE;
    if (addr == ASL_REG_BUILD) return r->reset;
    if (addr == ASL_REG_VERSION) return ASL_VERSION_VALUE;
    if (addr == ASL_REG_STATUS) return (init_busy ? 1u : 0) | (commit_busy ? 2u : 0) | (window ? 4u : 0);
    if (addr == ASL_REG_COMMIT_STAT) return (m.last_group << 8) | (commit_busy ? 1u : 0);
    if (addr >= ASL_REG_GROUP_VALID0 && addr <= ASL_REG_GROUP_VALID(7)) return grp_valid[(addr - ASL_REG_GROUP_VALID0) / 4];
    if (addr >= ASL_REG_CNT_DECISIONS0 && addr <= ASL_REG_CNT_LAST) return (uint32_t)m.cnt[(addr - ASL_REG_CNT_DECISIONS0) / 4];
    if (addr == ASL_REG_IRQ_STATUS) return m.irq_status;
    if (r->kind == RW) return m.get(addr);
    return 0;
  }

  bool model_error(bool write, uint32_t addr, uint32_t data, unsigned strb) const {
    const Reg* r = find(addr);
    if (!r) return true;
    if (!write) return false;
    if (r->kind == RO || r->kind == INFO) return true;
    uint32_t merged = (m.get(addr) & ~strb_mask(strb)) | (data & strb_mask(strb));
    if (addr == ASL_REG_CMD) return (data & ASL_CMD_FLUSH_MASK) && init_busy;
    if (addr == ASL_REG_COMMIT) {
      unsigned op = (data >> 8) & 3;
      return commit_busy || (op != ASL_COMMIT_OP_COMMIT && op != ASL_COMMIT_OP_DISABLE);
    }
    if (addr == ASL_REG_QUANTUM) return (merged & 0xF) < 6 || (merged & 0xF) > 12;
    if (addr == ASL_REG_GAP) return (merged & 0xFFF) == 0 || (merged & 0xFFF) > 3072;
    if (addr == ASL_REG_CLK_PERIOD) return (merged & 0xFFFFFF) == 0;
    // the build without congestion ignores these writes without error
    if (TB_CONG && skew_range_bad(addr, merged)) return true;
    return false;
  }

  // ---------------------------------------------------------------- per-cycle outputs
  void check_config() {
    Vasl_csr* d = dut;
    uint32_t ctrl = TB_CONG ? m.get(ASL_REG_CTRL) : 0;
    uint32_t cong_lanes = (ctrl & 1) ? 0xF : 0;
    if (d->csr_cong_en_lane != cong_lanes) error("csr_cong_en_lane", d->csr_cong_en_lane, cong_lanes);
    if (d->csr_leaf_id != (m.get(ASL_REG_LEAF_ID) & 0x3FF)) error("csr_leaf_id", d->csr_leaf_id, m.get(ASL_REG_LEAF_ID));
    if (d->csr_seed0 != m.get(ASL_REG_SEED0)) error("csr_seed0", d->csr_seed0, m.get(ASL_REG_SEED0));
    if (d->csr_seed1 != m.get(ASL_REG_SEED1)) error("csr_seed1", d->csr_seed1, m.get(ASL_REG_SEED1));
    if (d->csr_clk_period != (m.get(ASL_REG_CLK_PERIOD) & 0xFFFFFF)) error("csr_clk_period", d->csr_clk_period, m.get(ASL_REG_CLK_PERIOD));
    if (d->csr_quantum != (m.get(ASL_REG_QUANTUM) & 0xF)) error("csr_quantum", d->csr_quantum, m.get(ASL_REG_QUANTUM));
    if (d->csr_gap != (m.get(ASL_REG_GAP) & 0xFFF)) error("csr_gap", d->csr_gap, m.get(ASL_REG_GAP));
    for (unsigned i = 0; i < 4; i++) {
      uint32_t copy = (d->csr_gap_lane >> (12 * i)) & 0xFFF;
      if (copy != (m.get(ASL_REG_GAP) & 0xFFF)) error("csr_gap_lane", copy, m.get(ASL_REG_GAP));
    }
    uint64_t admin = ((uint64_t)m.get(ASL_REG_ADMIN_HI) << 32) | m.get(ASL_REG_ADMIN_LO);
    if (d->csr_admin_down != admin) error("csr_admin_down", d->csr_admin_down, admin);
    if (d->csr_dre_shift != (m.get(ASL_REG_DRE_CFG) & 0xF)) error("csr_dre_shift", d->csr_dre_shift, m.get(ASL_REG_DRE_CFG));
    if (d->csr_age_period != (m.get(ASL_REG_AGE_PERIOD) & 0xFFFF)) error("csr_age_period", d->csr_age_period, m.get(ASL_REG_AGE_PERIOD));
    for (unsigned i = 0; i < 7; i++) {
      uint32_t got = wide_bits(d->csr_dre_thr.data(), 28 * i, 28);
      if (got != (m.get(ASL_REG_DRE_THR(i)) & 0x0FFFFFFF)) error("csr_dre_thr", got, m.get(ASL_REG_DRE_THR(i)));
    }
    for (unsigned i = 0; i < 4; i++) {
      uint32_t got = d->csr_speed[i];
      if (got != m.get(ASL_REG_SPEED(i))) error("csr_speed", got, m.get(ASL_REG_SPEED(i)));
    }
    for (unsigned i = 0; i < ASL_WEIGHT_COUNT; i++) {
      uint32_t got = d->csr_weight[i];
      if (got != m.get(ASL_REG_WEIGHT(i))) error("csr_weight", got, m.get(ASL_REG_WEIGHT(i)));
    }

    // adaptive gap; m.get returns 0 for every one of them without congestion
    struct Out {
      const char* name;
      uint32_t got, exp;
    };
    const Out outs[] = {
        {"csr_skew_en", d->csr_skew_en, (ctrl >> 1) & 1},
        {"csr_adapt_en", d->csr_adapt_en, (ctrl >> 2) & 1},
        {"csr_stamp_shift", d->csr_stamp_shift, m.get(ASL_REG_STAMP_SHIFT)},
        {"csr_stamp_every", d->csr_stamp_every, m.get(ASL_REG_STAMP_EVERY)},
        {"csr_skew_window", d->csr_skew_window, m.get(ASL_REG_SKEW_WINDOW)},
        {"csr_skew_classes", d->csr_skew_classes, m.get(ASL_REG_SKEW_CLASSES)},
        {"csr_skew_age", d->csr_skew_age, m.get(ASL_REG_SKEW_AGE)},
        {"csr_gap_min", d->csr_gap_min, m.get(ASL_REG_GAP_MIN)},
        {"csr_gap_margin", d->csr_gap_margin, m.get(ASL_REG_GAP_MARGIN)},
        {"csr_skew_leaf", d->csr_skew_leaf, m.get(ASL_REG_SKEW_LEAF)},
    };
    for (const Out& o : outs) {
      if (o.got != o.exp) error(o.name, o.got, o.exp);
    }
    // tag p: 3 bits at 3p, from field p % 8 of PATH_CLASS(p / 8)
    for (unsigned p = 0; p < 64; p++) {
      uint32_t exp = (m.get(ASL_REG_PATH_CLASS(p / 8)) >> (4 * (p % 8))) & 7;
      uint32_t got = wide_bits(d->csr_path_class.data(), 3 * p, 3);
      if (got != exp) error("csr_path_class tag", (p << 8) | got, (p << 8) | exp);
    }
  }

  // ---------------------------------------------------------------- one clock cycle
  void step() {
    Vasl_csr* d = dut;

    // stand-in shadow window: acknowledge after a random delay
    d->chg_win_ack = 0;
    d->chg_win_rdata = rng();
    if (d->csr_win_req && !ack_pending) {
      ack_pending = true;
      ack_wait = rand(ack_max + 1);
    }
    bool ack_now = false;
    if (ack_pending) {
      if (ack_wait == 0) {
        ack_now = true;
        ack_pending = false;
        unsigned g = d->csr_win_group, q = d->csr_win_quad;
        uint32_t rd = 0;
        for (int b = 0; b < 4; b++) rd |= (uint32_t)shadow[g][4 * q + b] << (8 * b);
        d->chg_win_ack = 1;
        d->chg_win_rdata = rd;
        if (g != (m.get(ASL_REG_WIN_ADDR) >> 8)) error("csr_win_group", g, m.get(ASL_REG_WIN_ADDR) >> 8);
        if (q != (m.get(ASL_REG_WIN_ADDR) & 0x3F)) error("csr_win_quad", q, m.get(ASL_REG_WIN_ADDR) & 0x3F);
        if (d->csr_win_write != cur.write) error("csr_win_write", d->csr_win_write, cur.write);
        if (cur.write) {
          if (d->csr_win_wdata != cur.data) error("csr_win_wdata", d->csr_win_wdata, cur.data);
          if (d->csr_win_strb != cur.strb) error("csr_win_strb", d->csr_win_strb, cur.strb);
          for (int b = 0; b < 4; b++) {
            if (cur.strb & (1u << b)) shadow[g][4 * q + b] = (cur.data >> (8 * b)) & 0x3F;
          }
        }
      } else {
        ack_wait--;
      }
    }

    // status inputs and events
    d->age_init_busy = init_busy;
    d->chg_commit_busy = commit_busy;
    d->age_window = window;
    for (int i = 0; i < 8; i++) d->chg_grp_valid[i] = grp_valid[i];
    gap_info = (uint32_t)rng();
    d->gap_info = gap_info;
    if (traffic) random_events();
    apply_events();

    d->clk = 0;
    d->eval();

    // ---------------------------------------------------------------- checks of cycle n
    check_config();
    if (d->irq != m.irq) error("irq", d->irq, m.irq);
    if (m.irq) irq_cycles++;
    bool flush_exp = cycle == flush_due;
    if (d->csr_flush != flush_exp) error("csr_flush", d->csr_flush, flush_exp);
    bool commit_exp = cycle == commit_due;
    if (d->csr_commit_req != commit_exp) error("csr_commit_req", d->csr_commit_req, commit_exp);
    if (commit_exp && (d->csr_commit_op != commit_due_op || d->csr_commit_group != commit_due_group))
      error("csr_commit op and group", (d->csr_commit_op << 8) | d->csr_commit_group, (commit_due_op << 8) | commit_due_group);

    // irq of n+1 follows status and enable of n, before any write of n lands
    bool irq_next = (m.irq_status & m.get(ASL_REG_IRQ_ENABLE)) != 0;

    // the gap unit is asked in the cycle after a SKEW_INFO setup cycle
    bool info_rd_exp = TB_CONG && open && info_setup >= 0 && cycle == info_setup + 1;
    if (d->csr_info_rd != info_rd_exp) error("csr_info_rd", d->csr_info_rd, info_rd_exp);

    // APB: take, then completion
    bool take = d->psel && !open;
    if (take) {
      open = true;
      cur.first = cycle;
      exp_err = model_error(d->pwrite, d->paddr, d->pwdata, d->pstrb);
      exp_rdata = 0;
      bool info = !d->pwrite && d->paddr == ASL_REG_SKEW_INFO;
      info_setup = info ? cycle : -1;
      if (d->paddr == ASL_REG_WIN_DATA) exp_ready = -1;
      else if (info) exp_ready = cycle + 3;  // SKEW_INFO waits two cycles (section 9.1)
      else exp_ready = d->pwrite ? cycle + 1 : cycle + 2;
      read_pending = !d->pwrite && d->paddr != ASL_REG_WIN_DATA && !info;
    } else if (info_setup >= 0 && cycle == info_setup + 2) {
      // gap_info is valid two cycles after the setup cycle
      exp_rdata = TB_CONG ? gap_info : 0;
      info_reads++;
    } else if (read_pending) {
      // a read takes its data in the cycle after its setup cycle (section 9.1)
      exp_rdata = exp_err ? 0 : model_read(d->paddr);
      read_pending = false;
    }
    if (open && d->paddr == ASL_REG_WIN_DATA && ack_now) {
      exp_ready = cycle + 1;
      exp_rdata = cur.write ? 0 : (uint32_t)d->chg_win_rdata;
      win_xfers++;
    }
    bool ready_exp = open && cycle == exp_ready;
    if (d->pready != ready_exp) error("pready", d->pready, ready_exp);
    bool done = d->psel && d->penable && d->pready;
    uint32_t clear_bits = 0;
    bool clear_cnt = false;
    if (done) {
      if (d->pslverr != exp_err) error("pslverr", d->pslverr, exp_err);
      if (d->prdata != exp_rdata) error("prdata", d->prdata, exp_rdata);
      cur.rdata = d->prdata;
      cur.err = d->pslverr;
      cur.done = cycle;
      open = false;
      if (exp_err) err_xfers++;
      if (!exp_err && cur.write) apply_write(cur.addr, cur.data, cur.strb, clear_bits, clear_cnt);
      if (!exp_err && cur.addr == ASL_REG_WIN_DATA) {
        uint32_t wa = m.get(ASL_REG_WIN_ADDR);
        m.rw[ASL_REG_WIN_ADDR] = (wa & 0xFF00u) | ((wa + 1) & 0x3Fu);
      }
    } else if (d->pslverr) {
      error("pslverr outside completion", 1, 0);
    }

    // the strobe marks the cycle that ends an accepted WEIGHT write
    bool weight_wr_exp = done && !exp_err && cur.write && is_weight(cur.addr);
    if (d->csr_weight_wr != weight_wr_exp) error("csr_weight_wr", d->csr_weight_wr, weight_wr_exp);
    weight_writes += weight_wr_exp;
    weight_strobes += d->csr_weight_wr;

    // high in the cycle of a STAMP_SHIFT write that changes the value
    bool shift_exp = done && shift_change_due;
    if (d->csr_shift_change != shift_exp) error("csr_shift_change", d->csr_shift_change, shift_exp);
    shift_changes += shift_exp;
    shift_change_due = false;

    // ---------------------------------------------------------------- model state for n+1
    m.irq = irq_next;
    // every W1C takes effect in n+1, and a set that reaches the register in
    // n+1 wins; the late bits take their set from the events of n-1
    uint32_t set = (irq_sets(ev) & ~IRQ_LATE) | (irq_sets(ev_late) & IRQ_LATE);
    if (set & clear_bits) set_wins++;
    m.irq_status = (m.irq_status & ~clear_bits) | set;
    count_events(clear_cnt);
    ev_late = ev;

    d->clk = 1;
    d->eval();
    cycle++;
  }

  void apply_write(uint32_t addr, uint32_t data, unsigned strb, uint32_t& clear_bits, bool& clear_cnt) {
    const Reg* r = find(addr);
    uint32_t sm = strb_mask(strb);
    if (addr == ASL_REG_CMD) {
      if (data & ASL_CMD_FLUSH_MASK) flush_due = cycle + 1;
      if (data & ASL_CMD_CLEAR_CNT_MASK) clear_cnt = true;
    } else if (addr == ASL_REG_COMMIT) {
      commit_due = cycle + 1;
      commit_due_op = (data >> 8) & 3;
      commit_due_group = data & 0xFF;
      m.last_group = data & 0xFF;
    } else if (addr == ASL_REG_IRQ_STATUS) {
      clear_bits = data & sm & ASL_IRQ_ALL;
    } else if (r && r->kind == RW && m.rw.count(addr)) {
      uint32_t before = m.rw[addr];
      m.rw[addr] = ((m.rw[addr] & ~sm) | (data & sm)) & r->mask;
      if (addr == ASL_REG_STAMP_SHIFT && m.rw[addr] != before) shift_change_due = true;
      if (addr == ASL_REG_AGE_PERIOD && m.rw[addr] == 1) m.rw[addr] = ASL_AGE_PERIOD_MIN;
      if (is_weight(addr)) m.rw[addr] = weight_fix(m.rw[addr]);
    }
  }

  // ---------------------------------------------------------------- events
  void random_events() {
    Events e{};
    for (int l = 0; l < 4; l++) {
      uint64_t le = 0;
      for (int b = 0; b < 9; b++) {
        if (rand(3) == 0) le |= 1ull << b;
      }
      e.lane_events |= le << (9 * l);
      e.lane_bytes |= (uint64_t)rand(1 << 14) << (14 * l);
      for (int b = 0; b < 3; b++) {
        if (rand(8) == 0) e.flt_events |= 1u << (3 * l + b);
      }
      e.flt_wr |= rand(16) << (4 * l);
    }
    e.tile_use = rand(4);
    e.rd_en = rand(4);
    e.perr = rand(3);
    e.drop = rand(5);
    e.scrub = rand(16) == 0;
    e.bad = rand(16);
    e.arrival = rand(16);
    e.commit = rand(16) == 0;
    e.init_done = rand(32) == 0;

    // pick responses: a changed or refresh kind only with a pick
    e.pick = rand(16);
    for (int l = 0; l < 4; l++) {
      if (!((e.pick >> l) & 1)) continue;
      unsigned kind = rand(4);
      if (kind == 1) e.changed |= 1u << l;
      if (kind == 2) e.refresh |= 1u << l;
      if (kind == 3) e.tl_perr |= 1u << l;
    }
    e.tl_drop = rand(4) == 0 ? rand(8) : 0;
    e.commit_wait = rand(2);
    e.tile_rsv = rand(4) == 0;

    // adaptive gap
    e.stamp = rand(16);
    e.report = rand(16) & ~e.stamp;
    e.rperr = rand(8) == 0 ? rand(16) : 0;
    e.rp_valid = rand(16);
    e.sample = rand(2);
    e.skip = rand(3) == 0 ? rand(5) : 0;
    e.result = rand(3) == 0;
    e.skew_perr = rand(8) == 0;
    e.lost = rand(8) == 0;
    e.gap_drop = rand(4) == 0 ? rand(5) : 0;
    ev = e;
  }

  void apply_events() {
    Vasl_csr* d = dut;
    d->lane_events = ev.lane_events;
    d->lane_bytes = ev.lane_bytes;
    d->flt_events = ev.flt_events;
    d->flt_wr_count = ev.flt_wr;
    d->sel_tile_use = ev.tile_use;
    d->sel_rd_en_s9 = ev.rd_en;
    d->ctb_perr_count = ev.perr;
    d->ctb_drop_count = ev.drop;
    d->ctb_ev_scrub_ovr = ev.scrub;
    d->fbrx_ev_bad = ev.bad;
    d->fbrx_ev_arrival = ev.arrival;
    d->chg_ev_commit = ev.commit;
    d->age_ev_init_done = ev.init_done;
    d->fbtx_ev_pick = ev.pick;
    d->fbtx_ev_changed = ev.changed;
    d->fbtx_ev_refresh = ev.refresh;
    d->fbtx_ev_perr = ev.tl_perr;
    d->ctb_tl_drop_count = ev.tl_drop;
    d->chg_ev_commit_wait = ev.commit_wait;
    d->sel_tile_rsv = ev.tile_rsv;
    d->fbtx_ev_stamp = ev.stamp;
    d->fbtx_ev_report = ev.report;
    d->fbtx_ev_rperr = ev.rperr;
    d->fbrx_rp_valid = ev.rp_valid;
    d->skew_ev_sample = ev_late.sample;
    d->skew_ev_skip = ev_late.skip;
    d->skew_ev_result = ev_late.result;
    d->skew_ev_perr = ev_late.skew_perr;
    d->ctb_ev_lost = ev_late.lost;
    d->gap_ev_drop = ev_late.gap_drop;
  }

  static unsigned pop(uint32_t v) { return __builtin_popcount(v); }

  static uint32_t irq_sets(const Events& e) {
    uint32_t s = 0;
    for (int l = 0; l < 4; l++) {
      uint32_t f = (e.flt_events >> (3 * l)) & 7;
      if (f & 2) s |= ASL_IRQ_WB_DROP;
      if (f & 4) s |= ASL_IRQ_SWEEP_OVR;
      if (f & 1) s |= ASL_IRQ_FLT_PERR;
    }
    if (e.perr) s |= ASL_IRQ_CTB_PERR;
    if (e.drop) s |= ASL_IRQ_CTB_DROP;
    if (e.bad) s |= ASL_IRQ_SHIM_BAD;
    if (e.init_done) s |= ASL_IRQ_INIT_DONE;
    if (e.commit) s |= ASL_IRQ_COMMIT_DONE;
    if (e.scrub) s |= ASL_IRQ_SCRUB_OVR;
    if (e.tl_perr) s |= ASL_IRQ_TL_PERR;
    if (e.tl_drop) s |= ASL_IRQ_TL_DROP;
    if (e.gap_drop) s |= ASL_IRQ_GAP_DROP;
    if (e.rperr || e.skew_perr) s |= ASL_IRQ_SKEW_PERR;
    if (e.lost) s |= ASL_IRQ_SKEW_LOST;
    return s;
  }

  void count_events(bool clear) {
    uint64_t inc[N_CNT] = {};
    for (int l = 0; l < 4; l++) {
      uint32_t le = (ev.lane_events >> (9 * l)) & 0x1FF;
      bool dec = le & 1;
      inc[l] += dec;
      inc[4 + l] += dec ? (ev.lane_bytes >> (14 * l)) & 0x3FFF : 0;
      inc[8] += (le >> 1) & 1;   // starts
      inc[9] += (le >> 2) & 1;   // hits
      inc[10] += (le >> 3) & 1;  // collisions
      inc[11] += (le >> 4) & 1;  // inherited
      inc[12] += (le >> 5) & 1;  // tile overflow
      inc[13] += (le >> 6) & 1;  // no path
      inc[18] += (le >> 7) & 1;  // congestion
      inc[19] += (le >> 8) & 1;  // remaps
      uint32_t f = (ev.flt_events >> (3 * l)) & 7;
      inc[14] += f & 1;
      inc[15] += (f >> 1) & 1;
      inc[16] += (f >> 2) & 1;
      inc[25] += (ev.flt_wr >> (4 * l)) & 15;
    }
    inc[17] = ev.commit;
    inc[20] = ev.perr;
    inc[21] = ev.drop;
    inc[22] = pop(ev.bad);
    inc[23] = ev.scrub;
    inc[24] = pop(ev.rd_en);
    inc[26] = pop(ev.tile_use);
    inc[27] = pop(ev.arrival);
    inc[28] = pop(ev.pick);
    inc[29] = pop(ev.changed);
    inc[30] = pop(ev.refresh);
    inc[31] = pop(ev.tl_perr);
    inc[32] = ev.tl_drop;
    inc[33] = ev.commit_wait;
    inc[34] = ev.tile_rsv;
    inc[35] = ev.sample;
    inc[36] = ev.skip;
    inc[37] = ev.result;
    inc[38] = ev.lost;
    inc[39] = pop(ev.stamp);
    inc[40] = pop(ev.report);
    inc[41] = pop(ev.rp_valid);
    inc[42] = ev.gap_drop;
    inc[43] = pop(ev.rperr) + ev.skew_perr;
    for (int i = 0; i < N_CNT; i++) {
      if (clear) m.cnt[i] = 0;
      else m.cnt[i] = m.cnt[i] + inc[i] > CNT_MAX ? CNT_MAX : m.cnt[i] + inc[i];
    }
  }

  // ---------------------------------------------------------------- APB driver
  Xfer apb(bool write, uint32_t addr, uint32_t data = 0, unsigned strb = 0xF, unsigned idle = 0) {
    Vasl_csr* d = dut;
    cur = Xfer{write, addr, data, write ? strb : 0, 0, false, -1, -1};
    d->psel = 1;
    d->penable = 0;
    d->pwrite = write;
    d->paddr = addr;
    d->pwdata = write ? data : 0;
    d->pstrb = write ? strb : 0;
    d->pprot = rand(8);
    step();
    d->penable = 1;
    int guard = 0;
    while (cur.done < 0 && guard++ < 400) step();
    if (cur.done < 0) error("APB transfer never completed", addr, 0);
    d->psel = 0;
    d->penable = 0;
    d->pwrite = rand(2);
    d->paddr = rand(4096);
    d->pwdata = rng();
    d->pstrb = 0;
    for (unsigned i = 0; i < idle; i++) step();
    return cur;
  }

  uint32_t rd(uint32_t addr) { return apb(false, addr).rdata; }
  void wr(uint32_t addr, uint32_t data, unsigned strb = 0xF) { apb(true, addr, data, strb); }

  void idle(unsigned n) {
    for (unsigned i = 0; i < n; i++) step();
  }

  void quiet() {
    traffic = false;
    ev = Events{};
  }

  // Reset with PSEL held, so PREADY must stay low while reset is asserted.
  void reset(unsigned cycles) {
    Vasl_csr* d = dut;
    d->rst_n = 1;
    d->eval();
    d->rst_n = 0;
    d->psel = 1;
    d->penable = 1;
    d->paddr = ASL_REG_ID;
    d->pwrite = 0;
    for (unsigned i = 0; i < cycles; i++) {
      d->clk = 0;
      d->eval();
      if (d->pready) error("pready in reset", 1, 0);
      if (d->irq) error("irq in reset", 1, 0);
      if (d->csr_flush || d->csr_commit_req || d->csr_win_req || d->csr_weight_wr) error("command in reset", 1, 0);
      d->clk = 1;
      d->eval();
    }
    d->clk = 0;
    d->psel = 0;
    d->penable = 0;
    d->eval();
    d->rst_n = 1;
    d->eval();
    m.reset(table);
    cycle = 0;
    open = false;
    read_pending = false;
    ack_pending = false;
    flush_due = commit_due = -1;
    info_setup = -1;
    shift_change_due = false;
    ev_late = Events{};
  }
};

// ---------------------------------------------------------------- phases
static void phase_first_access(Tb& tb) {
  tb.reset(4);
  Xfer x = tb.apb(false, ASL_REG_ID);
  // a read waits one cycle (section 9.1)
  if (x.first != 0 || x.done != 2) tb.error("first access cycles", (x.first << 8) | x.done, 2);
  if (x.rdata != ASL_ID_VALUE) tb.error("ID in the first access", x.rdata, ASL_ID_VALUE);
  // a write in the first cycle after reset
  tb.reset(2);
  x = tb.apb(true, ASL_REG_GAP, 100);
  if (x.first != 0 || x.done != 1) tb.error("first write cycles", (x.first << 8) | x.done, 1);
  tb.idle(1);
  if (tb.dut->csr_gap != 100) tb.error("GAP after the first write", tb.dut->csr_gap, 100);
}

static void phase_reset_values(Tb& tb) {
  tb.reset(3);
  for (int i = 0; i < 8; i++) tb.grp_valid[i] = (uint32_t)tb.rng();
  tb.idle(2);
  // rdata is compared with the model on completion; WIN_DATA would move WIN_ADDR
  for (const Reg& r : tb.table) {
    if (r.kind != WIN) tb.rd(r.addr);
  }
  for (const Reg& r : tb.table) {
    if (r.kind == RO || r.kind == WIN || r.kind == INFO) continue;
    uint32_t exp = (r.kind == RW && (!r.cong || TB_CONG)) ? r.reset : 0;
    uint32_t got = tb.rd(r.addr);
    if (got != exp) tb.error("reset value", got, exp);
  }
  // STATUS bits one at a time
  for (int b = 0; b < 3; b++) {
    tb.init_busy = b == 0;
    tb.commit_busy = b == 1;
    tb.window = b == 2;
    uint32_t got = tb.rd(ASL_REG_STATUS);
    if (got != (1u << b)) tb.error("STATUS bit", got, 1u << b);
  }
  tb.init_busy = tb.commit_busy = tb.window = false;
  if (tb.rd(ASL_REG_WIN_DATA) != 0) tb.error("shadow after reset", 1, 0);
}

static uint32_t legal_value(Tb& tb, uint32_t addr, uint32_t v) {
  if (addr == ASL_REG_QUANTUM) return (v & ~0xFu) | (6 + tb.rand(7));
  if (addr == ASL_REG_GAP) return (v & ~0xFFFu) | (1 + tb.rand(3072));
  if (addr == ASL_REG_CLK_PERIOD) return (v & ~0xFFFFFFu) | (1 + tb.rand(0xFFFFFF));
  if (addr == ASL_REG_STAMP_EVERY) return (v & ~0x1Fu) | (2u << tb.rand(4));
  if (addr == ASL_REG_SKEW_WINDOW) return (v & ~0xFFFFu) | (1 + tb.rand(0xFFFF));
  if (addr == ASL_REG_SKEW_CLASSES) return (v & ~0xFu) | (1 + tb.rand(8));
  if (addr == ASL_REG_SKEW_AGE) return (v & ~0x7u) | (1 + tb.rand(7));
  if (addr == ASL_REG_GAP_MIN) return (v & ~0xFFFu) | (1 + tb.rand(3072));
  if (addr == ASL_REG_GAP_MARGIN) return (v & ~0xFFFu) | tb.rand(3073);
  return v;
}

static void phase_read_write(Tb& tb) {
  std::vector<uint32_t> rw;
  for (const Reg& r : tb.table) {
    if (r.kind == RW) rw.push_back(r.addr);
  }
  for (int i = 0; i < 3000; i++) {
    uint32_t a = rw[tb.rand(rw.size())];
    if (tb.rand(3)) {
      unsigned strb = tb.rand(16);
      uint32_t v = (uint32_t)tb.rng();
      // a full-strobe legal value, or any value with partial strobes that
      // keeps the merged field legal
      if (range_checked(a)) {
        v = legal_value(tb, a, v);
        strb = 0xF;
      }
      tb.apb(true, a, v, strb, tb.rand(3));
    } else {
      tb.apb(false, a, 0, 0, tb.rand(3));
    }
  }
}

static void phase_errors(Tb& tb) {
  tb.reset(2);
  // unmapped, unaligned and reserved addresses
  const uint32_t unmapped[] = {0x07A, 0x07C, 0x0A8, 0x0AC, 0x0FC, 0x1B0, 0x1FC, 0x224, 0x23C, 0x260,
                               0x400, 0x800, 0xFFC, 0x001, 0x002, 0x003, 0x105, 0x16E, 0x0A1, 0x06D,
                               0x186, 0x1AE, 0x201, 0x222, 0x243};
  for (uint32_t a : unmapped) {
    Xfer r = tb.apb(false, a);
    Xfer w = tb.apb(true, a, 0xFFFFFFFF);
    if (!r.err || !w.err || r.rdata != 0) tb.error("unmapped access", a, 1);
  }
  for (int i = 0; i < 300; i++) {
    uint32_t a = tb.rand(4096);
    tb.apb(tb.rand(2), a, (uint32_t)tb.rng(), tb.rand(16));
  }
  // writes to read-only registers
  for (const Reg& r : tb.table) {
    if (r.kind != RO) continue;
    Xfer x = tb.apb(true, r.addr, (uint32_t)tb.rng());
    if (!x.err) tb.error("read-only write accepted", r.addr, 1);
  }
  // out-of-range values, full and partial strobes
  const uint32_t bad_quant[] = {0, 5, 13, 15};
  for (uint32_t v : bad_quant) tb.apb(true, ASL_REG_QUANTUM, v);
  tb.apb(true, ASL_REG_QUANTUM, 0x105, 0x2);  // byte 0 untouched, merged value stays 6
  tb.apb(true, ASL_REG_QUANTUM, 0x0D, 0x1);
  const uint32_t bad_gap[] = {0, 3073, 4095, 0x1000};
  for (uint32_t v : bad_gap) tb.apb(true, ASL_REG_GAP, v);
  tb.apb(true, ASL_REG_GAP, 0x0C01, 0x2);  // merged 0xC10, above 3072
  tb.apb(true, ASL_REG_GAP, 3072);
  tb.apb(true, ASL_REG_GAP, 1);
  tb.apb(true, ASL_REG_CLK_PERIOD, 0);
  tb.apb(true, ASL_REG_CLK_PERIOD, 0xFF000000);
  tb.apb(true, ASL_REG_CLK_PERIOD, 0x00000100, 0x3);  // merged 0x030100, legal
  tb.apb(true, ASL_REG_CLK_PERIOD, 0x00000000, 0x6);  // merged 0x000000, refused
  tb.apb(true, ASL_REG_CLK_PERIOD, 0x00000000, 0x7);
  // refused commands
  tb.init_busy = true;
  tb.apb(true, ASL_REG_CMD, ASL_CMD_FLUSH_MASK);
  tb.apb(true, ASL_REG_CMD, ASL_CMD_FLUSH_MASK | ASL_CMD_CLEAR_CNT_MASK);
  tb.apb(true, ASL_REG_CMD, ASL_CMD_CLEAR_CNT_MASK);  // accepted, no flush asked
  tb.init_busy = false;
  tb.commit_busy = true;
  tb.apb(true, ASL_REG_COMMIT, 0x100 | 7);
  tb.apb(true, ASL_REG_COMMIT, 0x200 | 8);
  tb.commit_busy = false;
  for (unsigned op = 0; op < 4; op++) tb.apb(true, ASL_REG_COMMIT, (op << 8) | (10 + op));
  tb.apb(true, ASL_REG_COMMIT, 0xFFFFFC00u | 0x100 | 0x55);  // upper bits ignored
  // write-only registers read as zero without error
  Xfer c = tb.apb(false, ASL_REG_CMD);
  Xfer k = tb.apb(false, ASL_REG_COMMIT);
  if (c.err || k.err || c.rdata || k.rdata) tb.error("write-only read", c.rdata | k.rdata, 0);
  tb.idle(3);
}

static void phase_version(Tb& tb) {
  tb.reset(2);
  const uint32_t version = 0x00010002u;  // major 1, minor 2
  Xfer r = tb.apb(false, ASL_REG_VERSION);
  if (r.err || r.rdata != version) tb.error("VERSION read", r.rdata, version);
  const unsigned strobes[] = {0xF, 0x1, 0xC, 0x0};
  for (unsigned strb : strobes) {
    Xfer w = tb.apb(true, ASL_REG_VERSION, 0x12345678u, strb);
    if (!w.err) tb.error("VERSION write accepted", strb, 1);
    r = tb.apb(false, ASL_REG_VERSION);
    if (r.err || r.rdata != version) tb.error("VERSION after a refused write", r.rdata, version);
  }
}

// A merged AGE_PERIOD field of 1 is stored as 2. The build without
// congestion reads zero and takes every write without error.
static void phase_age_period(Tb& tb) {
  tb.reset(2);
  struct AgeCase {
    uint32_t old_value, data;
    unsigned strb;
    uint32_t stored;
  };
  const AgeCase cases[] = {
      {100, 0x00000000u, 0xF, 0},
      {100, 0x00000001u, 0xF, 2},
      {100, 0x00000002u, 0xF, 2},
      {100, 0x00000003u, 0xF, 3},
      {100, 0x0000FFFFu, 0xF, 0xFFFF},
      {0, 0x00000001u, 0xF, 2},
      {100, 0xFFFF0001u, 0xF, 2},       // bits above the field ignored
      {0x0101, 0x00000000u, 0x1, 0x0100},
      {0x0100, 0x00000001u, 0x3, 2},
      {0x0100, 0x00000001u, 0x1, 0x0101},
      {0x0100, 0x00000000u, 0x2, 0},
      {0x0201, 0x00000000u, 0x2, 2},
      {0x0003, 0x00000001u, 0x1, 2},
      {0x0002, 0x00000100u, 0x1, 0},
      {0x0002, 0xFFFF0001u, 0xC, 2},
      {0x0005, 0x00000001u, 0x0, 5},
  };
  for (const AgeCase& c : cases) {
    tb.wr(ASL_REG_AGE_PERIOD, c.old_value);
    uint32_t old_exp = TB_CONG ? c.old_value : 0;
    uint32_t got = tb.rd(ASL_REG_AGE_PERIOD);
    if (got != old_exp) tb.error("AGE_PERIOD before the write", got, old_exp);
    Xfer w = tb.apb(true, ASL_REG_AGE_PERIOD, c.data, c.strb);
    if (w.err) tb.error("AGE_PERIOD write refused", c.data, c.strb);
    uint32_t exp = TB_CONG ? c.stored : 0;
    got = tb.rd(ASL_REG_AGE_PERIOD);
    if (got != exp) tb.error("AGE_PERIOD read back", got, exp);
    if (tb.dut->csr_age_period != exp) tb.error("csr_age_period", tb.dut->csr_age_period, exp);
  }
  // random strobes around the one-tick value
  for (int i = 0; i < 400; i++) {
    uint32_t v = tb.rand(2) ? tb.rand(4) : (tb.rand(4) << 8) | tb.rand(4);
    tb.apb(true, ASL_REG_AGE_PERIOD, v | ((uint32_t)tb.rng() << 16), tb.rand(16), tb.rand(2));
  }
  tb.rd(ASL_REG_AGE_PERIOD);
}

// WEIGHT registers exist in every build. A field left at 0 after the strobe
// merge is stored as 1, and csr_weight_wr is checked in every cycle by step().
static void phase_weights(Tb& tb) {
  Vasl_csr* d = tb.dut;

  // a read, then a write, as the first transfer after reset
  tb.reset(2);
  Xfer x = tb.apb(false, ASL_REG_WEIGHT(5));
  if (x.first != 0 || x.done != 2 || x.err) tb.error("first WEIGHT read cycles", (x.first << 8) | x.done, 2);
  if (x.rdata != ASL_WEIGHT_RESET) tb.error("first WEIGHT read", x.rdata, ASL_WEIGHT_RESET);
  tb.reset(2);
  unsigned strobes = tb.weight_strobes;
  x = tb.apb(true, ASL_REG_WEIGHT(2), 0x2468ACE0u);
  if (x.first != 0 || x.done != 1 || x.err) tb.error("first WEIGHT write cycles", (x.first << 8) | x.done, 1);
  if (tb.weight_strobes != strobes + 1) tb.error("csr_weight_wr cycles for the first write", tb.weight_strobes - strobes, 1);
  if (d->csr_weight[2] != 0x2468ACE1u) tb.error("csr_weight after the first write", d->csr_weight[2], 0x2468ACE1u);

  // reset values and each register on its own
  tb.reset(2);
  for (unsigned i = 0; i < ASL_WEIGHT_COUNT; i++) {
    uint32_t got = tb.rd(ASL_REG_WEIGHT(i));
    if (got != ASL_WEIGHT_RESET) tb.error("WEIGHT reset value", got, ASL_WEIGHT_RESET);
  }
  for (unsigned i = 0; i < ASL_WEIGHT_COUNT; i++) {
    uint32_t v = 0x9ABCDEF1u + 0x11111111u * i;
    tb.wr(ASL_REG_WEIGHT(i), v);
    for (unsigned j = 0; j < ASL_WEIGHT_COUNT; j++) {
      uint32_t exp = j <= i ? weight_fix(0x9ABCDEF1u + 0x11111111u * j) : ASL_WEIGHT_RESET;
      uint32_t got = tb.rd(ASL_REG_WEIGHT(j));
      if (got != exp) tb.error("WEIGHT read back", got, exp);
    }
  }

  // uplink p at bits 4p+3:4p of csr_weight, two patterns
  for (unsigned pattern = 0; pattern < 2; pattern++) {
    for (unsigned r = 0; r < ASL_WEIGHT_COUNT; r++) {
      uint32_t v = 0;
      for (unsigned f = 0; f < ASL_WEIGHT_PER_REG; f++) {
        unsigned p = ASL_WEIGHT_PER_REG * r + f;
        unsigned w = pattern ? ASL_WEIGHT_MAX - p % ASL_WEIGHT_MAX : 1 + p % ASL_WEIGHT_MAX;
        v |= w << (ASL_WEIGHT_BITS * f);
      }
      tb.wr(ASL_REG_WEIGHT(r), v);
    }
    tb.idle(1);
    for (unsigned p = 0; p < 64; p++) {
      unsigned exp = pattern ? ASL_WEIGHT_MAX - p % ASL_WEIGHT_MAX : 1 + p % ASL_WEIGHT_MAX;
      uint32_t got = wide_bits(d->csr_weight.data(), ASL_WEIGHT_BITS * p, ASL_WEIGHT_BITS);
      if (got != exp) tb.error("csr_weight uplink field", (p << 8) | got, (p << 8) | exp);
    }
  }

  // partial strobes and zero fields
  struct WeightCase {
    uint32_t old_value, data;
    unsigned strb;
    uint32_t stored;
  };
  const WeightCase cases[] = {
      {0x11111111u, 0x00000000u, 0xF, 0x11111111u},
      {0xFEDCBA98u, 0x00000000u, 0x2, 0xFEDC1198u},  // zeros in byte 1 only
      {0xFEDCBA98u, 0x00000000u, 0x5, 0xFE11BA11u},
      {0x9ABCDEF1u, 0x00F00000u, 0x4, 0x9AF1DEF1u},  // low field of byte 2 is 0
      {0x9ABCDEF1u, 0x0000000Fu, 0x1, 0x9ABCDE1Fu},
      {0x87654321u, 0x0F0F0F0Fu, 0xF, 0x1F1F1F1Fu},
      {0x11111111u, 0xF0F0F0F0u, 0xA, 0xF111F111u},
      {0x23456789u, 0xFFFFFFFFu, 0x0, 0x23456789u},  // no strobe, still a write
      {0x23456789u, 0x23456789u, 0xF, 0x23456789u},  // same value
      {0xFFFFFFFFu, 0x00010000u, 0xC, 0x1111FFFFu},
      {0xFFFFFFFFu, 0x10000000u, 0x8, 0x11FFFFFFu},
  };
  unsigned n = 0;
  for (const WeightCase& c : cases) {
    unsigned r = n++ % ASL_WEIGHT_COUNT;
    tb.wr(ASL_REG_WEIGHT(r), c.old_value);
    strobes = tb.weight_strobes;
    Xfer w = tb.apb(true, ASL_REG_WEIGHT(r), c.data, c.strb);
    if (w.err) tb.error("WEIGHT write refused", c.data, c.strb);
    if (tb.weight_strobes != strobes + 1) tb.error("csr_weight_wr cycles for one write", tb.weight_strobes - strobes, 1);
    if (d->csr_weight[r] != c.stored) tb.error("csr_weight after a strobed write", d->csr_weight[r], c.stored);
    uint32_t got = tb.rd(ASL_REG_WEIGHT(r));
    if (got != c.stored) tb.error("WEIGHT after a strobed write", got, c.stored);
  }

  // consecutive transfers with no idle cycle between them
  for (int i = 0; i < 200; i++) {
    uint32_t a = ASL_REG_WEIGHT(tb.rand(ASL_WEIGHT_COUNT));
    uint32_t v = (uint32_t)tb.rng();
    if (tb.rand(2)) v &= (uint32_t)tb.rng() & (uint32_t)tb.rng();  // more zero fields
    unsigned kind = tb.rand(4);
    if (kind == 0) tb.apb(false, a);
    else if (kind == 1) tb.apb(true, ASL_REG_SPEED(tb.rand(4)), v, tb.rand(16));
    else tb.apb(true, a, v, tb.rand(16));
  }

  // unaligned and neighbouring addresses stay unmapped
  const uint32_t outside[] = {0x0BC, 0x0C1, 0x0C2, 0x0C3, 0x0CD, 0x0DE, 0x0DF, 0x0E0, 0x0FC};
  for (uint32_t a : outside) {
    Xfer r = tb.apb(false, a);
    Xfer w = tb.apb(true, a, 0);
    if (!r.err || !w.err || r.rdata != 0) tb.error("access next to WEIGHT", a, 1);
  }
  tb.idle(2);
}

// setup cycle of a full-word write, driven by hand to place it against events
static void write_setup(Tb& tb, uint32_t addr, uint32_t data) {
  Vasl_csr* d = tb.dut;
  tb.cur = Xfer{true, addr, data, 0xF, 0, false, -1, -1};
  d->psel = 1;
  d->penable = 0;
  d->pwrite = 1;
  d->paddr = addr;
  d->pwdata = data;
  d->pstrb = 0xF;
}

// Commands take effect in C+1; busy flags count in the first cycle of the transfer.
static void phase_commands(Tb& tb) {
  tb.reset(2);
  for (int i = 0; i < 40; i++) {
    tb.init_busy = false;
    Xfer x = tb.apb(true, ASL_REG_CMD, ASL_CMD_FLUSH_MASK, 0x0, tb.rand(3));
    if (x.err) tb.error("flush refused", 1, 0);
    tb.commit_busy = false;
    tb.apb(true, ASL_REG_COMMIT, ((1 + tb.rand(2)) << 8) | tb.rand(256), tb.rand(16), tb.rand(3));
    uint32_t cs = tb.rd(ASL_REG_COMMIT_STAT);
    if ((cs >> 8) != tb.m.last_group) tb.error("COMMIT_STAT group", cs >> 8, tb.m.last_group);
  }
  // busy high only in the first cycle: refused
  Vasl_csr* d = tb.dut;
  write_setup(tb, ASL_REG_CMD, ASL_CMD_FLUSH_MASK);
  tb.init_busy = true;
  tb.step();
  tb.init_busy = false;
  d->penable = 1;
  tb.step();
  d->psel = 0;
  d->penable = 0;
  if (!tb.cur.err) tb.error("flush with busy in the first cycle", 0, 1);
  tb.idle(3);
  // busy low in the first cycle only: accepted
  write_setup(tb, ASL_REG_CMD, ASL_CMD_FLUSH_MASK);
  tb.step();
  tb.init_busy = true;
  d->penable = 1;
  tb.step();
  d->psel = 0;
  d->penable = 0;
  tb.init_busy = false;
  if (tb.cur.err) tb.error("flush with busy clear in the first cycle", 1, 0);
  tb.idle(3);
}

static void phase_counters(Tb& tb) {
  tb.reset(2);
  tb.traffic = true;
  tb.idle(5000);
  tb.quiet();
  tb.idle(3);
  for (int i = 0; i < N_CNT; i++) tb.rd(ASL_REG_CNT_DECISIONS0 + 4 * i);
  // clear against increments in the cycles around the CMD access cycle
  for (int off = -2; off <= 2; off++) {
    tb.traffic = true;
    tb.idle(50 + tb.rand(50));
    Vasl_csr* d = tb.dut;
    write_setup(tb, ASL_REG_CMD, ASL_CMD_CLEAR_CNT_MASK);
    // events stop at C+off; C is the cycle after the setup cycle
    for (int c = -1; c <= 3; c++) {
      if (c > off) tb.quiet();
      if (c == 0) d->penable = 1;
      if (c == 1) {
        d->psel = 0;
        d->penable = 0;
      }
      tb.step();
    }
    tb.quiet();
    tb.idle(3);
    for (int i = 0; i < N_CNT; i++) tb.rd(ASL_REG_CNT_DECISIONS0 + 4 * i);
  }
}

static void phase_saturation(Tb& tb) {
  tb.reset(2);
  tb.traffic = true;
  unsigned cycles = TB_CNT_W < 32 ? 2000 : 200;
  tb.idle(cycles);
  tb.quiet();
  tb.idle(3);
  unsigned saturated = 0;
  for (int i = 0; i < N_CNT; i++) {
    if (tb.rd(ASL_REG_CNT_DECISIONS0 + 4 * i) == CNT_MAX) saturated++;
  }
  printf("counters at their maximum: %u of %d\n", saturated, N_CNT);
  if (TB_CNT_W < 32 && saturated != (unsigned)N_CNT) tb.error("counters not saturated", saturated, N_CNT);
  tb.wr(ASL_REG_CMD, ASL_CMD_CLEAR_CNT_MASK);
  tb.traffic = true;
  tb.idle(5);
  tb.quiet();
  tb.idle(3);
  for (int i = 0; i < N_CNT; i++) tb.rd(ASL_REG_CNT_DECISIONS0 + 4 * i);
}

// one event that sets interrupt bit b, in its event cycle
static Events irq_event(int bit) {
  Events e{};
  switch (bit) {
    case 0: e.flt_events = 2u << 9; break;
    case 1: e.flt_events = 4u << 3; break;
    case 2: e.flt_events = 1u; break;
    case 3: e.perr = 2; break;
    case 4: e.drop = 3; break;
    case 5: e.bad = 8; break;
    case 6: e.init_done = 1; break;
    case 7: e.commit = 1; break;
    case 8: e.scrub = 1; break;
    case 9: e.pick = 4u; e.tl_perr = 4u; break;
    case 10: e.tl_drop = 5; break;
    case 11: e.gap_drop = 2; break;
    case 12: e.rperr = 2u; break;
    default: e.lost = 1; break;
  }
  return e;
}

// setup cycle of an IRQ_STATUS write, driven by hand to place events
static void w1c_setup(Tb& tb, uint32_t bits) { write_setup(tb, ASL_REG_IRQ_STATUS, bits); }

static void phase_interrupts(Tb& tb) {
  tb.reset(2);
  for (int i = 0; i < 400; i++) {
    tb.traffic = tb.rand(4) == 0;
    if (!tb.traffic) tb.quiet();
    unsigned r = tb.rand(4);
    if (r == 0) tb.wr(ASL_REG_IRQ_ENABLE, (uint32_t)tb.rng(), tb.rand(16));
    else if (r == 1) tb.wr(ASL_REG_IRQ_STATUS, (uint32_t)tb.rng(), tb.rand(16));
    else if (r == 2) tb.rd(ASL_REG_IRQ_STATUS);
    else tb.idle(tb.rand(4));
  }
  // A set that reaches IRQ_STATUS in the cycle in which a W1C takes effect
  // wins. The late bits take their event in the setup cycle to get there.
  tb.quiet();
  Vasl_csr* d = tb.dut;
  for (int bit = 0; bit < (int)ASL_IRQ_W; bit++) {
    tb.wr(ASL_REG_IRQ_ENABLE, ASL_IRQ_ALL);
    Events e = irq_event(bit);
    bool late = (IRQ_LATE >> bit) & 1;
    w1c_setup(tb, ASL_IRQ_ALL);
    tb.ev = late ? e : Events{};
    tb.step();
    d->penable = 1;
    tb.ev = late ? Events{} : e;
    tb.step();
    tb.quiet();
    d->psel = 0;
    d->penable = 0;
    tb.idle(2);
    uint32_t st = tb.rd(ASL_REG_IRQ_STATUS);
    if (st != (1u << bit)) tb.error("set wins over clear", st, 1u << bit);
    if (!tb.dut->irq) tb.error("irq after set", 0, 1);
  }
  tb.wr(ASL_REG_IRQ_STATUS, ASL_IRQ_ALL);
  tb.idle(2);
  if (tb.dut->irq) tb.error("irq after clear", 1, 0);

  // W1C of a set bit in cycle W with no new set: irq high in W+1, low from W+2
  for (int bit = 0; bit < (int)ASL_IRQ_W; bit++) {
    tb.ev = irq_event(bit);
    tb.step();
    tb.quiet();
    tb.idle(3);
    w1c_setup(tb, 1u << bit);
    tb.step();
    d->penable = 1;
    tb.step();
    d->psel = 0;
    d->penable = 0;
    if (!d->irq) tb.error("irq in the cycle after the W1C", 0, 1);
    tb.step();
    if (d->irq) {
      printf("  interrupt bit %d\n", bit);
      tb.error("irq two cycles after the W1C", 1, 0);
    }
    tb.idle(1);
    uint32_t st = tb.rd(ASL_REG_IRQ_STATUS);
    if (st != 0) tb.error("IRQ_STATUS after the W1C", st, 0);
  }
  tb.idle(2);
}

static void phase_window(Tb& tb) {
  tb.reset(2);
  for (int i = 0; i < 600; i++) {
    unsigned r = tb.rand(8);
    if (r == 0) {
      tb.wr(ASL_REG_WIN_ADDR, (uint32_t)tb.rng(), tb.rand(16));
    } else if (r < 5) {
      tb.ack_max = tb.rand(2) ? 3 : 12;
      tb.apb(true, ASL_REG_WIN_DATA, (uint32_t)tb.rng(), tb.rand(16), tb.rand(2));
    } else if (r < 7) {
      tb.apb(false, ASL_REG_WIN_DATA, 0, 0, tb.rand(2));
    } else {
      tb.rd(ASL_REG_WIN_ADDR);
    }
  }
  // the quad wraps within the group
  tb.wr(ASL_REG_WIN_ADDR, (5u << 8) | 62);
  for (int i = 0; i < 4; i++) tb.rd(ASL_REG_WIN_DATA);
  uint32_t wa = tb.rd(ASL_REG_WIN_ADDR);
  if (wa != ((5u << 8) | 2)) tb.error("WIN_ADDR after wrap", wa, (5u << 8) | 2);
  // reset while a window access waits
  tb.ack_max = 40;
  Vasl_csr* d = tb.dut;
  d->psel = 1;
  d->penable = 0;
  d->pwrite = 0;
  d->paddr = ASL_REG_WIN_DATA;
  tb.cur = Xfer{false, ASL_REG_WIN_DATA, 0, 0, 0, false, -1, -1};
  tb.ack_pending = true;
  tb.ack_wait = 100;
  tb.step();
  d->penable = 1;
  tb.step();
  tb.step();
  tb.reset(3);
  tb.ack_max = 6;
  tb.apb(false, ASL_REG_WIN_ADDR);
  tb.apb(false, ASL_REG_WIN_DATA);
}

// ---------------------------------------------------------------- adaptive gap
// Registers 0x200 to 0x25C and CTRL bits 1 and 2. Without congestion they
// read as zero and take every write without error.
static void phase_skew_registers(Tb& tb) {
  tb.reset(2);
  struct Case {
    uint32_t addr, old_value, data;
    unsigned strb;
    uint32_t stored;
  };
  const Case cases[] = {
      {ASL_REG_CTRL, 0x0u, 0xFFFFFFFEu, 0xF, 0x6u},
      {ASL_REG_CTRL, 0x7u, 0x00000002u, 0x1, 0x2u},
      {ASL_REG_CTRL, 0x5u, 0x00000000u, 0xE, 0x5u},
      {ASL_REG_STAMP_SHIFT, 5, 0xFFFFFF02u, 0x1, 2},
      {ASL_REG_STAMP_SHIFT, 5, 0xFFFFFF02u, 0xE, 5},
      {ASL_REG_STAMP_SHIFT, 0, 0x0000000Fu, 0xF, 7},
      {ASL_REG_STAMP_EVERY, 8, 0xFFFFFFF0u, 0x1, 16},
      {ASL_REG_STAMP_EVERY, 4, 0x00000302u, 0x3, 2},
      {ASL_REG_SKEW_WINDOW, 0x0040, 0x00001234u, 0x2, 0x1240},
      {ASL_REG_SKEW_WINDOW, 0x1240, 0xABCD0000u, 0xD, 0x1200},
      {ASL_REG_SKEW_WINDOW, 0x1240, 0xFFFFFFFFu, 0xF, 0xFFFF},
      {ASL_REG_SKEW_CLASSES, 2, 0xFFFFFF18u, 0x1, 8},
      {ASL_REG_SKEW_AGE, 3, 0xFFFFFFFFu, 0xF, 7},
      {ASL_REG_SKEW_AGE, 7, 0x00000009u, 0x1, 1},
      {ASL_REG_GAP_MIN, 0x010, 0x00000B00u, 0x2, 0xB10},
      {ASL_REG_GAP_MIN, 0xB10, 0xFFFFF001u, 0x1, 0xB01},
      {ASL_REG_GAP_MARGIN, 0x008, 0x00000000u, 0x1, 0},
      {ASL_REG_GAP_MARGIN, 0x000, 0x00000C00u, 0x3, 3072},
      {ASL_REG_SKEW_LEAF, 0, 0xFFFFFFFFu, 0xF, 0x3FF},
      {ASL_REG_SKEW_LEAF, 0x3FF, 0x00000012u, 0x2, 0x0FF},
      {ASL_REG_PATH_CLASS(0), 0x76543210u, 0xFFFFFFFFu, 0x4, 0x76773210u},
      {ASL_REG_PATH_CLASS(3), 0x76543210u, 0x89ABCDEFu, 0xF, 0x01234567u},
      {ASL_REG_PATH_CLASS(7), 0x01234567u, 0x88888888u, 0xF, 0x00000000u},
      {ASL_REG_PATH_CLASS(5), 0x76543210u, 0x12345678u, 0x9, 0x12543270u},
  };
  for (const Case& c : cases) {
    Xfer w = tb.apb(true, c.addr, c.old_value);
    if (w.err) tb.error("adaptive gap register set-up write refused", c.addr, 0);
    w = tb.apb(true, c.addr, c.data, c.strb);
    if (w.err) tb.error("adaptive gap register write refused", c.addr, 0);
    uint32_t exp = TB_CONG ? c.stored : 0;
    uint32_t got = tb.rd(c.addr);
    if (got != exp) tb.error("adaptive gap register after a strobed write", (c.addr << 20) | got, (c.addr << 20) | exp);
  }

  // every tag class on its own output field
  for (unsigned r = 0; r < 8; r++) {
    uint32_t v = 0;
    for (unsigned f = 0; f < 8; f++) v |= ((r + 3 * f) % 8) << (4 * f);
    tb.wr(ASL_REG_PATH_CLASS(r), v | 0x88888888u);
  }
  tb.idle(1);
  for (unsigned p = 0; p < 64; p++) {
    uint32_t exp = TB_CONG ? (p / 8 + 3 * (p % 8)) % 8 : 0;
    uint32_t got = wide_bits(tb.dut->csr_path_class.data(), 3 * p, 3);
    if (got != exp) tb.error("csr_path_class field of a tag", (p << 8) | got, (p << 8) | exp);
  }

  // random legal writes and reads, no idle cycle between transfers
  std::vector<uint32_t> regs = {ASL_REG_CTRL,      ASL_REG_STAMP_SHIFT, ASL_REG_STAMP_EVERY, ASL_REG_SKEW_WINDOW,
                                ASL_REG_SKEW_CLASSES, ASL_REG_SKEW_AGE, ASL_REG_GAP_MIN,     ASL_REG_GAP_MARGIN,
                                ASL_REG_SKEW_LEAF};
  for (unsigned i = 0; i < 8; i++) regs.push_back(ASL_REG_PATH_CLASS(i));
  for (int i = 0; i < 1500; i++) {
    uint32_t a = regs[tb.rand(regs.size())];
    if (tb.rand(3) == 0) {
      tb.apb(false, a);
    } else {
      uint32_t v = (uint32_t)tb.rng();
      unsigned strb = tb.rand(16);
      if (range_checked(a) && tb.rand(4)) {
        v = legal_value(tb, a, v);
        strb = 0xF;
      }
      tb.apb(true, a, v, strb);
    }
  }
  tb.idle(2);
}

// Values out of range give PSLVERR and change nothing; the check applies to
// the field after the strobe merge.
static void phase_skew_ranges(Tb& tb) {
  tb.reset(2);
  struct Case {
    uint32_t addr, old_value, data;
    unsigned strb;
    bool refused;
  };
  const Case cases[] = {
      {ASL_REG_STAMP_EVERY, 8, 0, 0xF, true},           {ASL_REG_STAMP_EVERY, 8, 1, 0xF, true},
      {ASL_REG_STAMP_EVERY, 8, 3, 0xF, true},           {ASL_REG_STAMP_EVERY, 8, 6, 0xF, true},
      {ASL_REG_STAMP_EVERY, 8, 12, 0xF, true},          {ASL_REG_STAMP_EVERY, 8, 17, 0xF, true},
      {ASL_REG_STAMP_EVERY, 8, 31, 0xF, true},          {ASL_REG_STAMP_EVERY, 8, 2, 0xF, false},
      {ASL_REG_STAMP_EVERY, 8, 4, 0xF, false},          {ASL_REG_STAMP_EVERY, 8, 16, 0xF, false},
      {ASL_REG_STAMP_EVERY, 8, 0x28, 0xF, false},       {ASL_REG_STAMP_EVERY, 8, 0x20, 0xF, true},
      {ASL_REG_STAMP_EVERY, 8, 3, 0x2, false},          {ASL_REG_STAMP_EVERY, 8, 0xFFFFFF00u, 0xE, false},
      {ASL_REG_SKEW_WINDOW, 64, 0, 0xF, true},          {ASL_REG_SKEW_WINDOW, 64, 0x10000, 0xF, true},
      {ASL_REG_SKEW_WINDOW, 64, 1, 0xF, false},         {ASL_REG_SKEW_WINDOW, 64, 0xFFFF, 0xF, false},
      {ASL_REG_SKEW_WINDOW, 0x0100, 0, 0x2, true},      {ASL_REG_SKEW_WINDOW, 0x0100, 0, 0x1, false},
      {ASL_REG_SKEW_WINDOW, 0x0040, 0, 0x1, true},      {ASL_REG_SKEW_WINDOW, 0x0040, 0, 0xC, false},
      {ASL_REG_SKEW_CLASSES, 2, 0, 0xF, true},          {ASL_REG_SKEW_CLASSES, 2, 9, 0xF, true},
      {ASL_REG_SKEW_CLASSES, 2, 15, 0xF, true},         {ASL_REG_SKEW_CLASSES, 2, 0x10, 0xF, true},
      {ASL_REG_SKEW_CLASSES, 2, 1, 0xF, false},         {ASL_REG_SKEW_CLASSES, 2, 8, 0xF, false},
      {ASL_REG_SKEW_CLASSES, 2, 0x0F00, 0x2, false},    {ASL_REG_SKEW_AGE, 3, 0, 0xF, true},
      {ASL_REG_SKEW_AGE, 3, 8, 0xF, true},              {ASL_REG_SKEW_AGE, 3, 1, 0xF, false},
      {ASL_REG_SKEW_AGE, 3, 7, 0xF, false},             {ASL_REG_SKEW_AGE, 3, 0xF0, 0x1, true},
      {ASL_REG_SKEW_AGE, 3, 0xF0, 0x0, false},          {ASL_REG_GAP_MIN, 16, 0, 0xF, true},
      {ASL_REG_GAP_MIN, 16, 3073, 0xF, true},           {ASL_REG_GAP_MIN, 16, 4095, 0xF, true},
      {ASL_REG_GAP_MIN, 16, 0x1000, 0xF, true},         {ASL_REG_GAP_MIN, 16, 1, 0xF, false},
      {ASL_REG_GAP_MIN, 16, 3072, 0xF, false},          {ASL_REG_GAP_MIN, 16, 0x0C00, 0x2, true},
      {ASL_REG_GAP_MIN, 0x100, 0, 0x1, false},          {ASL_REG_GAP_MIN, 0x100, 0, 0x2, true},
      {ASL_REG_GAP_MARGIN, 8, 3073, 0xF, true},         {ASL_REG_GAP_MARGIN, 8, 4095, 0xF, true},
      {ASL_REG_GAP_MARGIN, 8, 0, 0xF, false},           {ASL_REG_GAP_MARGIN, 8, 3072, 0xF, false},
      {ASL_REG_GAP_MARGIN, 8, 0x0C00, 0x2, true},       {ASL_REG_GAP_MARGIN, 8, 0x0C00, 0x3, false},
      {ASL_REG_GAP_MARGIN, 8, 0xFFFFF000u, 0xF, false},
  };
  for (const Case& c : cases) {
    tb.wr(c.addr, c.old_value);
    uint32_t before = tb.rd(c.addr);
    Xfer w = tb.apb(true, c.addr, c.data, c.strb);
    bool exp_err = TB_CONG && c.refused;
    if (w.err != exp_err) tb.error("adaptive gap range check", (c.addr << 16) | c.data, exp_err);
    if (w.done != w.first + 1) tb.error("adaptive gap write cycles", w.done - w.first, 1);
    uint32_t after = tb.rd(c.addr);
    if (c.refused && after != before) tb.error("refused write changed the register", after, before);
  }
  // STAMP_SHIFT, SKEW_LEAF and PATH_CLASS take any value
  for (int i = 0; i < 50; i++) {
    uint32_t a = tb.rand(3) == 0 ? ASL_REG_STAMP_SHIFT : tb.rand(2) ? ASL_REG_SKEW_LEAF : ASL_REG_PATH_CLASS(tb.rand(8));
    Xfer w = tb.apb(true, a, (uint32_t)tb.rng(), tb.rand(16));
    if (w.err) tb.error("write without a range refused", a, 0);
  }
  // SKEW_INFO is read-only
  for (unsigned strb : {0xFu, 0x1u, 0x0u}) {
    Xfer w = tb.apb(true, ASL_REG_SKEW_INFO, (uint32_t)tb.rng(), strb);
    if (!w.err || w.done != w.first + 1) tb.error("SKEW_INFO write", w.err, 1);
  }
  tb.idle(2);
}

// Every new counter and interrupt bit from one event, read by a transfer
// whose setup cycle is exactly three cycles after the event cycle.
static void phase_skew_counters(Tb& tb) {
  tb.reset(2);
  struct Source {
    const char* name;
    uint32_t addr, irq;
    unsigned inc;
    void (*set)(Events&);
  };
  const Source sources[] = {
      {"sample", ASL_REG_CNT_SKEW_SAMPLES, 0, 1, [](Events& e) { e.sample = 1; }},
      {"skip 1", ASL_REG_CNT_SKEW_SKIP, 0, 1, [](Events& e) { e.skip = 1; }},
      {"skip 4", ASL_REG_CNT_SKEW_SKIP, 0, 4, [](Events& e) { e.skip = 4; }},
      {"result", ASL_REG_CNT_SKEW_RESULTS, 0, 1, [](Events& e) { e.result = 1; }},
      {"lost", ASL_REG_CNT_SKEW_LOST, ASL_IRQ_SKEW_LOST, 1, [](Events& e) { e.lost = 1; }},
      {"stamp lane 2", ASL_REG_CNT_STAMPS_SENT, 0, 1, [](Events& e) { e.stamp = 4; }},
      {"stamp 4 lanes", ASL_REG_CNT_STAMPS_SENT, 0, 4, [](Events& e) { e.stamp = 15; }},
      {"report lanes 0 and 3", ASL_REG_CNT_REPORTS_SENT, 0, 2, [](Events& e) { e.report = 9; }},
      {"report received 3 lanes", ASL_REG_CNT_REPORTS_RECV, 0, 3, [](Events& e) { e.rp_valid = 7; }},
      {"report received lane 3", ASL_REG_CNT_REPORTS_RECV, 0, 1, [](Events& e) { e.rp_valid = 8; }},
      {"gap drop 1", ASL_REG_CNT_GAP_DROP, ASL_IRQ_GAP_DROP, 1, [](Events& e) { e.gap_drop = 1; }},
      {"gap drop 4", ASL_REG_CNT_GAP_DROP, ASL_IRQ_GAP_DROP, 4, [](Events& e) { e.gap_drop = 4; }},
      {"result parity lane 1", ASL_REG_CNT_SKEW_PERR, ASL_IRQ_SKEW_PERR, 1, [](Events& e) { e.rperr = 2; }},
      {"window parity", ASL_REG_CNT_SKEW_PERR, ASL_IRQ_SKEW_PERR, 1, [](Events& e) { e.skew_perr = 1; }},
      {"every parity source", ASL_REG_CNT_SKEW_PERR, ASL_IRQ_SKEW_PERR, 5,
       [](Events& e) {
         e.rperr = 15;
         e.skew_perr = 1;
       }},
  };
  Vasl_csr* d = tb.dut;
  tb.quiet();
  for (const Source& src : sources) {
    uint32_t before = tb.rd(src.addr);
    tb.idle(1);
    int64_t event_cycle = tb.cycle;
    Events e{};
    src.set(e);
    tb.ev = e;
    tb.step();
    tb.quiet();
    tb.idle(2);
    if (tb.cycle != event_cycle + 3) tb.error("event to setup cycles", tb.cycle - event_cycle, 3);
    Xfer x = tb.apb(false, src.addr);
    if (x.rdata != before + src.inc) {
      printf("  counter of event %s\n", src.name);
      tb.error("counter read three cycles after its event", x.rdata, before + src.inc);
    }
    uint32_t st = tb.rd(ASL_REG_IRQ_STATUS);
    if (st != src.irq) {
      printf("  interrupt of event %s\n", src.name);
      tb.error("interrupt status after one event", st, src.irq);
    }
    tb.wr(ASL_REG_IRQ_STATUS, ASL_IRQ_ALL);
  }

  // an event before, in and after the CLEAR_CNT access cycle C; the clear
  // wins over the events of its own cycle
  const uint32_t counters[] = {ASL_REG_CNT_SKEW_SAMPLES, ASL_REG_CNT_SKEW_SKIP,    ASL_REG_CNT_SKEW_RESULTS,
                               ASL_REG_CNT_SKEW_LOST,    ASL_REG_CNT_STAMPS_SENT,  ASL_REG_CNT_REPORTS_SENT,
                               ASL_REG_CNT_REPORTS_RECV, ASL_REG_CNT_GAP_DROP,     ASL_REG_CNT_SKEW_PERR};
  const unsigned all_inc[] = {1, 3, 1, 1, 2, 1, 4, 2, 2};
  for (int off = -2; off <= 2; off++) {
    Events e{};
    e.sample = 1;
    e.skip = 3;
    e.result = 1;
    e.lost = 1;
    e.stamp = 5;
    e.report = 2;
    e.rp_valid = 15;
    e.gap_drop = 2;
    e.rperr = 1;
    e.skew_perr = 1;
    // C is the access cycle, C-1 the setup cycle
    for (int c = -3; c <= 3; c++) {
      tb.ev = c == off ? e : Events{};
      if (c == -1) {
        write_setup(tb, ASL_REG_CMD, ASL_CMD_CLEAR_CNT_MASK);
      }
      if (c == 0) d->penable = 1;
      if (c == 1) {
        d->psel = 0;
        d->penable = 0;
      }
      tb.step();
    }
    tb.quiet();
    tb.idle(3);
    for (unsigned i = 0; i < 9; i++) {
      uint32_t exp = off > 0 ? all_inc[i] : 0;
      uint32_t got = tb.rd(counters[i]);
      if (got != exp) {
        printf("  counter 0x%03x, event at C%+d\n", counters[i], off);
        tb.error("counter after CLEAR_CNT", got, exp);
      }
    }
  }

  // A late interrupt bit against a W1C with access cycle C. Its set reaches
  // IRQ_STATUS two cycles after its event, so an event in C-1 or later
  // survives the clear, which takes effect in C+1.
  Events late_sources[4] = {};
  late_sources[0].gap_drop = 1;
  late_sources[1].rperr = 4;
  late_sources[2].skew_perr = 1;
  late_sources[3].lost = 1;
  const unsigned late_bits[4] = {11, 12, 12, 13};
  for (int off = -2; off <= 1; off++) {
    for (int source = 0; source < 4; source++) {
      Events e = late_sources[source];
      unsigned bit = late_bits[source];
      tb.ev = off == -2 ? e : Events{};
      tb.step();
      w1c_setup(tb, ASL_IRQ_ALL);
      tb.ev = off == -1 ? e : Events{};
      tb.step();
      d->penable = 1;
      tb.ev = off == 0 ? e : Events{};
      tb.step();
      d->psel = 0;
      d->penable = 0;
      tb.ev = off == 1 ? e : Events{};
      tb.step();
      tb.quiet();
      tb.idle(2);
      uint32_t exp = off >= -1 ? 1u << bit : 0;
      uint32_t st = tb.rd(ASL_REG_IRQ_STATUS);
      if (st != exp) {
        printf("  interrupt bit %u, source %d, event at C%+d\n", bit, source, off);
        tb.error("late interrupt bit against W1C", st, exp);
      }
      tb.wr(ASL_REG_IRQ_STATUS, ASL_IRQ_ALL);
    }
  }
  tb.idle(3);
}

// SKEW_INFO returns gap_info of two cycles after the setup cycle and
// completes a cycle later than the other reads; csr_info_rd is checked in
// every cycle by step().
static void phase_skew_info(Tb& tb) {
  tb.reset(2);
  unsigned directed = 0;
  for (int i = 0; i < 300; i++) {
    unsigned r = tb.rand(6);
    uint32_t leaf = (uint32_t)tb.rng();
    if (r == 0) tb.apb(true, ASL_REG_SKEW_LEAF, leaf, tb.rand(16), tb.rand(2));
    int64_t first = tb.cycle;
    if (r < 4) {
      // record the value driven two cycles after the setup cycle
      Vasl_csr* d = tb.dut;
      tb.cur = Xfer{false, ASL_REG_SKEW_INFO, 0, 0, 0, false, -1, -1};
      d->psel = 1;
      d->penable = 0;
      d->pwrite = 0;
      d->paddr = ASL_REG_SKEW_INFO;
      d->pstrb = 0;
      tb.step();
      d->penable = 1;
      uint32_t want = 0;
      for (int c = 1; c <= 3; c++) {
        tb.step();
        if (c == 2) want = TB_CONG ? tb.gap_info : 0;
      }
      d->psel = 0;
      d->penable = 0;
      if (tb.cur.done != first + 3) tb.error("SKEW_INFO completion cycle", tb.cur.done - first, 3);
      if (tb.cur.rdata != want || tb.cur.err) tb.error("SKEW_INFO data", tb.cur.rdata, want);
      directed++;
      tb.idle(tb.rand(2));
    } else if (r == 4) {
      Xfer x = tb.apb(false, ASL_REG_SKEW_LEAF);
      if (x.done != x.first + 2) tb.error("SKEW_LEAF read cycles", x.done - x.first, 2);
    } else {
      Xfer x = tb.apb(false, ASL_REG_ID);
      if (x.done != x.first + 2) tb.error("ID read cycles", x.done - x.first, 2);
    }
  }
  // back to back with the driver, data checked against the model
  for (int i = 0; i < 100; i++) {
    Xfer x = tb.apb(false, tb.rand(3) ? ASL_REG_SKEW_INFO : ASL_REG_STAMP_SHIFT);
    unsigned wait = x.addr == ASL_REG_SKEW_INFO ? 3 : 2;
    if (x.done != x.first + wait) tb.error("read completion cycle", x.done - x.first, wait);
  }
  printf("SKEW_INFO reads %u directed, %u in all\n", directed, tb.info_reads);
  tb.idle(2);
}

// csr_shift_change marks the cycle of a STAMP_SHIFT write that changes the
// stored value, and no other.
static void phase_shift_change(Tb& tb) {
  tb.reset(2);
  struct Case {
    uint32_t data;
    unsigned strb;
    bool change;
  };
  const Case cases[] = {
      {0, 0xF, false},           {3, 0xF, true},    {3, 0xF, false},      {0xFFFFFFFBu, 0x1, false},
      {0xFFFFFFFBu, 0xE, false}, {4, 0x0, false},   {4, 0x1, true},       {0x0000000Cu, 0x1, false},
      {0x00000005u, 0x2, false}, {7, 0x1, true},    {0x0000FF00u, 0xF, true}, {0, 0xF, false},
  };
  for (const Case& c : cases) {
    unsigned before = tb.shift_changes;
    Xfer w = tb.apb(true, ASL_REG_STAMP_SHIFT, c.data, c.strb, tb.rand(3));
    bool exp = TB_CONG && c.change;
    if (w.err) tb.error("STAMP_SHIFT write refused", c.data, 0);
    if (tb.shift_changes - before != (exp ? 1u : 0u))
      tb.error("csr_shift_change cycles for one write", tb.shift_changes - before, exp);
  }
  // writes to other registers with the same data leave it low
  for (int i = 0; i < 200; i++) {
    uint32_t a = tb.rand(2) ? ASL_REG_STAMP_SHIFT : ASL_REG_SKEW_LEAF;
    tb.apb(tb.rand(4) != 0, a, (uint32_t)tb.rng(), tb.rand(16));
  }
  printf("csr_shift_change cycles %u\n", tb.shift_changes);
  tb.idle(2);
}

static void phase_mixed(Tb& tb) {
  tb.reset(2);
  std::vector<uint32_t> addrs;
  for (const Reg& r : tb.table) addrs.push_back(r.addr);
  for (int i = 0; i < 3000; i++) {
    tb.traffic = tb.rand(2);
    if (!tb.traffic) tb.quiet();
    if (tb.rand(50) == 0) tb.init_busy = !tb.init_busy;
    if (tb.rand(50) == 0) tb.commit_busy = !tb.commit_busy;
    if (tb.rand(50) == 0) tb.window = !tb.window;
    uint32_t a = addrs[tb.rand(addrs.size())];
    bool counter = a >= ASL_REG_CNT_DECISIONS0 && a <= ASL_REG_CNT_LAST;
    if (counter) {
      tb.quiet();
      tb.idle(2);
    }
    bool write = !counter && tb.rand(2);
    uint32_t v = (uint32_t)tb.rng();
    if (tb.rand(4)) v = legal_value(tb, a, v);
    tb.apb(write, a, v, tb.rand(16), tb.rand(3));
  }
  tb.init_busy = tb.commit_busy = tb.window = false;
  tb.quiet();
  tb.idle(3);
}

int main(int argc, char** argv) {
  Tb tb(argc, argv);
  tb.dut->clk = 0;
  tb.quiet();
  tb.apply_events();

  struct Phase {
    const char* name;
    void (*run)(Tb&);
  };
  const Phase phases[] = {
      {"first access after reset", phase_first_access},
      {"reset values", phase_reset_values},
      {"read and write with strobes", phase_read_write},
      {"error responses", phase_errors},
      {"version", phase_version},
      {"age period", phase_age_period},
      {"uplink weights", phase_weights},
      {"command pulses", phase_commands},
      {"counters and clear", phase_counters},
      {"saturation", phase_saturation},
      {"interrupts", phase_interrupts},
      {"shadow window", phase_window},
      {"adaptive gap registers", phase_skew_registers},
      {"adaptive gap range checks", phase_skew_ranges},
      {"adaptive gap counters", phase_skew_counters},
      {"SKEW_INFO read", phase_skew_info},
      {"STAMP_SHIFT change", phase_shift_change},
      {"mixed traffic", phase_mixed},
  };
  for (const Phase& p : phases) {
    int before = tb.errors;
    p.run(tb);
    printf("%-30s %s\n", p.name, tb.errors == before ? "ok" : "FAILED");
  }
  printf("window transfers %u, error responses %u, irq cycles %u, same-cycle set and clear %u\n",
         tb.win_xfers, tb.err_xfers, tb.irq_cycles, tb.set_wins);
  printf("WEIGHT writes %u, csr_weight_wr cycles %u\n", tb.weight_writes, tb.weight_strobes);
  printf("SKEW_INFO reads %u, csr_shift_change cycles %u\n", tb.info_reads, tb.shift_changes);
  if (tb.info_reads == 0) tb.error("no SKEW_INFO read completed", 0, 1);
  if (TB_CONG && tb.shift_changes == 0) tb.error("no STAMP_SHIFT change seen", 0, 1);
  if (tb.weight_writes == 0) tb.error("no WEIGHT write completed", 0, 1);
  tb.dut->final();
  if (tb.errors) {
    printf("TEST FAIL %d errors\n", tb.errors);
    return 1;
  }
  printf("TEST PASS\n");
  return 0;
}
