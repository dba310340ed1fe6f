// ============================================================================
// asl_csr.v : APB4 slave and configuration registers
// ============================================================================

module asl_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq,
    csr_cong_en_lane,
    csr_leaf_id,
    csr_seed0,
    csr_seed1,
    csr_clk_period,
    csr_quantum,
    csr_gap,
    csr_gap_lane,
    csr_admin_down,
    csr_dre_shift,
    csr_dre_thr,
    csr_speed,
    csr_age_period,
    csr_weight,
    csr_weight_wr,
    csr_skew_en,
    csr_adapt_en,
    csr_stamp_shift,
    csr_shift_change,
    csr_stamp_every,
    csr_skew_window,
    csr_skew_classes,
    csr_skew_age,
    csr_gap_min,
    csr_gap_margin,
    csr_path_class,
    csr_skew_leaf,
    csr_info_rd,
    gap_info,
    csr_flush,
    csr_win_req,
    csr_win_write,
    csr_win_group,
    csr_win_quad,
    csr_win_wdata,
    csr_win_strb,
    chg_win_ack,
    chg_win_rdata,
    csr_commit_req,
    csr_commit_op,
    csr_commit_group,
    chg_commit_busy,
    chg_grp_valid,
    chg_ev_commit,
    age_init_busy,
    age_window,
    age_ev_init_done,
    lane_events,
    lane_bytes,
    flt_events,
    flt_wr_count,
    sel_tile_use,
    sel_tile_rsv,
    sel_rd_en_s9,
    ctb_perr_count,
    ctb_drop_count,
    ctb_ev_scrub_ovr,
    fbrx_ev_bad,
    fbrx_ev_arrival,
    fbtx_ev_pick,
    fbtx_ev_changed,
    fbtx_ev_refresh,
    fbtx_ev_perr,
    ctb_tl_drop_count,
    skew_ev_sample,
    skew_ev_skip,
    skew_ev_result,
    skew_ev_perr,
    ctb_ev_lost,
    fbtx_ev_stamp,
    fbtx_ev_report,
    fbtx_ev_rperr,
    fbrx_rp_valid,
    gap_ev_drop,
    chg_ev_commit_wait
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  parameter ASL_CONG = 1;
  parameter ASL_FLOWLET = 1;
  parameter ASL_CNT_W = 32;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [ASL_APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [31:0] prdata;
  output wire pslverr;
  output wire irq;

  // configuration
  output wire [ASL_LANES-1:0] csr_cong_en_lane;
  output wire [ASL_LEAF_W-1:0] csr_leaf_id;
  output wire [ASL_HASH_W-1:0] csr_seed0;
  output wire [ASL_HASH_W-1:0] csr_seed1;
  output wire [ASL_PERIOD_W-1:0] csr_clk_period;
  output wire [ASL_QUANT_W-1:0] csr_quantum;
  output wire [ASL_TS_W-1:0] csr_gap;
  output wire [ASL_LANES*ASL_TS_W-1:0] csr_gap_lane;
  output wire [ASL_UPLINKS-1:0] csr_admin_down;
  output wire [ASL_DRE_SHIFT_W-1:0] csr_dre_shift;
  output wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] csr_dre_thr;
  output wire [ASL_UPLINKS*ASL_SPEED_W-1:0] csr_speed;
  output wire [ASL_AGE_PERIOD_W-1:0] csr_age_period;
  output wire [ASL_WEIGHT_VEC_W-1:0] csr_weight;
  output wire csr_weight_wr;

  // adaptive gap
  output wire csr_skew_en;
  output wire csr_adapt_en;
  output wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  output wire csr_shift_change;
  output wire [ASL_STAMP_EVERY_W-1:0] csr_stamp_every;
  output wire [ASL_SKEW_WINDOW_W-1:0] csr_skew_window;
  output wire [ASL_SKEW_CLASSES_W-1:0] csr_skew_classes;
  output wire [ASL_SKEW_AGE_W-1:0] csr_skew_age;
  output wire [ASL_TS_W-1:0] csr_gap_min;
  output wire [ASL_TS_W-1:0] csr_gap_margin;
  output wire [ASL_PATH_CLASS_W-1:0] csr_path_class;
  output wire [ASL_LEAF_W-1:0] csr_skew_leaf;
  output wire csr_info_rd;
  input wire [31:0] gap_info;
  output wire csr_flush;

  // shadow window and commit
  output wire csr_win_req;
  output wire csr_win_write;
  output wire [ASL_GROUP_W-1:0] csr_win_group;
  output wire [5:0] csr_win_quad;
  output wire [31:0] csr_win_wdata;
  output wire [3:0] csr_win_strb;
  input wire chg_win_ack;
  input wire [31:0] chg_win_rdata;
  output wire csr_commit_req;
  output wire [1:0] csr_commit_op;
  output wire [ASL_GROUP_W-1:0] csr_commit_group;
  input wire chg_commit_busy;
  input wire [ASL_GROUPS-1:0] chg_grp_valid;
  input wire chg_ev_commit;
  input wire chg_ev_commit_wait;

  // status and events
  input wire age_init_busy;
  input wire age_window;
  input wire age_ev_init_done;
  input wire [ASL_LANES*ASL_LEV_W-1:0] lane_events;
  input wire [ASL_LANES*ASL_LEN_W-1:0] lane_bytes;
  input wire [ASL_LANES*ASL_FEV_W-1:0] flt_events;
  input wire [ASL_LANES*ASL_FLT_WCNT_W-1:0] flt_wr_count;
  input wire [ASL_TILES-1:0] sel_tile_use;
  input wire sel_tile_rsv;
  input wire [ASL_TILES-1:0] sel_rd_en_s9;
  input wire [1:0] ctb_perr_count;
  input wire [2:0] ctb_drop_count;
  input wire ctb_ev_scrub_ovr;
  input wire [ASL_LANES-1:0] fbrx_ev_bad;
  input wire [ASL_LANES-1:0] fbrx_ev_arrival;
  input wire [ASL_LANES-1:0] fbtx_ev_pick;
  input wire [ASL_LANES-1:0] fbtx_ev_changed;
  input wire [ASL_LANES-1:0] fbtx_ev_refresh;
  input wire [ASL_LANES-1:0] fbtx_ev_perr;
  input wire [2:0] ctb_tl_drop_count;
  input wire skew_ev_sample;
  input wire [2:0] skew_ev_skip;
  input wire skew_ev_result;
  input wire skew_ev_perr;
  input wire ctb_ev_lost;
  input wire [ASL_LANES-1:0] fbtx_ev_stamp;
  input wire [ASL_LANES-1:0] fbtx_ev_report;
  input wire [ASL_LANES-1:0] fbtx_ev_rperr;
  input wire [ASL_LANES-1:0] fbrx_rp_valid;
  input wire [2:0] gap_ev_drop;

  // ---------------------------------------------------------------- constants
  localparam CSR_THR_NUM = ASL_DRE_THRESHOLDS;
  localparam CSR_SPEED_NUM = ASL_UPLINKS * ASL_SPEED_W / 32;
  localparam CSR_GV_NUM = ASL_GROUPS / 32;
  localparam CSR_WEIGHT_NUM = ASL_WEIGHT_REGS;
  localparam CSR_WEIGHT_FIELDS = 32 / ASL_WEIGHT_W;

  localparam [ASL_PERIOD_W-1:0] CSR_CLK_PERIOD_RESET = 24'h032000;
  localparam [ASL_QUANT_W-1:0] CSR_QUANTUM_RESET = 4'd6;
  localparam [ASL_TS_W-1:0] CSR_GAP_RESET = 12'd16;
  localparam [ASL_DRE_SHIFT_W-1:0] CSR_DRE_SHIFT_RESET = 4'd4;
  localparam [ASL_DRE_THR_W-1:0] CSR_DRE_THR_STEP = 28'h0009C40;
  localparam [ASL_AGE_PERIOD_W-1:0] CSR_AGE_PERIOD_RESET = 16'd100;
  localparam [ASL_AGE_PERIOD_W-1:0] CSR_AGE_PERIOD_ONE = 16'd1;
  localparam [ASL_AGE_PERIOD_W-1:0] CSR_AGE_PERIOD_MIN = 16'd2;
  localparam [ASL_TS_W-1:0] CSR_GAP_MAX = ASL_GAP_MAX;
  localparam [ASL_QUANT_W-1:0] CSR_QUANT_MIN = ASL_QUANT_MIN;
  localparam [ASL_QUANT_W-1:0] CSR_QUANT_MAX = ASL_QUANT_MAX;
  localparam [ASL_WEIGHT_W-1:0] CSR_WEIGHT_ZERO = {ASL_WEIGHT_W{1'b0}};
  localparam [ASL_WEIGHT_W-1:0] CSR_WEIGHT_MIN = 1;

  localparam CSR_SKEW_SINGLE = 8;
  localparam CSR_PATH_FIELDS = 8;
  localparam CSR_PATH_NUM = ASL_UPLINKS / CSR_PATH_FIELDS;
  localparam CSR_SKEW_NUM = CSR_SKEW_SINGLE + CSR_PATH_NUM;

  localparam [ASL_APB_ADDR_W-1:0] CSR_REG_GV_LAST = ASL_REG_GROUP_VALID0 + 4 * (CSR_GV_NUM - 1);
  localparam CSR_CNT_IDX_W = 6;
  localparam CSR_CLEAR_GROUPS = 10;

  genvar idx;
  genvar field;
  integer entry;

  // ---------------------------------------------------------------- address decode
  wire csr_aligned = (paddr[1:0] == 2'b00);
  wire csr_hit_id = (paddr == ASL_REG_ID);
  wire csr_hit_build = (paddr == ASL_REG_BUILD);
  wire csr_hit_ctrl = (paddr == ASL_REG_CTRL);
  wire csr_hit_cmd = (paddr == ASL_REG_CMD);
  wire csr_hit_status = (paddr == ASL_REG_STATUS);
  wire csr_hit_leaf = (paddr == ASL_REG_LEAF_ID);
  wire csr_hit_seed0 = (paddr == ASL_REG_SEED0);
  wire csr_hit_seed1 = (paddr == ASL_REG_SEED1);
  wire csr_hit_clk = (paddr == ASL_REG_CLK_PERIOD);
  wire csr_hit_quant = (paddr == ASL_REG_QUANTUM);
  wire csr_hit_gap = (paddr == ASL_REG_GAP);
  wire csr_hit_admin_lo = (paddr == ASL_REG_ADMIN_LO);
  wire csr_hit_admin_hi = (paddr == ASL_REG_ADMIN_HI);
  wire csr_hit_dre_cfg = (paddr == ASL_REG_DRE_CFG);
  wire csr_hit_age = (paddr == ASL_REG_AGE_PERIOD);
  wire csr_hit_win_addr = (paddr == ASL_REG_WIN_ADDR);
  wire csr_hit_win_data = (paddr == ASL_REG_WIN_DATA);
  wire csr_hit_commit = (paddr == ASL_REG_COMMIT);
  wire csr_hit_commit_stat = (paddr == ASL_REG_COMMIT_STAT);
  wire csr_hit_version = (paddr == ASL_REG_VERSION);
  wire csr_hit_irq_status = (paddr == ASL_REG_IRQ_STATUS);
  wire csr_hit_irq_enable = (paddr == ASL_REG_IRQ_ENABLE);
  wire csr_hit_gv = csr_aligned & (paddr >= ASL_REG_GROUP_VALID0) & (paddr <= CSR_REG_GV_LAST);
  wire csr_hit_cnt = csr_aligned & (paddr >= ASL_REG_CNT_DECISIONS0) & (paddr <= ASL_REG_CNT_LAST);
  wire [CSR_THR_NUM-1:0] csr_hit_thr;
  wire [CSR_SPEED_NUM-1:0] csr_hit_speed;
  wire [CSR_WEIGHT_NUM-1:0] csr_hit_weight;
  wire csr_hit_skew_info = (paddr == ASL_REG_SKEW_INFO);
  wire [CSR_SKEW_NUM-1:0] csr_hit_skew;

  // adaptive gap registers, STAMP_SHIFT to SKEW_LEAF and then PATH_CLASS0..7
  assign csr_hit_skew[0] = (paddr == ASL_REG_STAMP_SHIFT);
  assign csr_hit_skew[1] = (paddr == ASL_REG_STAMP_EVERY);
  assign csr_hit_skew[2] = (paddr == ASL_REG_SKEW_WINDOW);
  assign csr_hit_skew[3] = (paddr == ASL_REG_SKEW_CLASSES);
  assign csr_hit_skew[4] = (paddr == ASL_REG_SKEW_AGE);
  assign csr_hit_skew[5] = (paddr == ASL_REG_GAP_MIN);
  assign csr_hit_skew[6] = (paddr == ASL_REG_GAP_MARGIN);
  assign csr_hit_skew[7] = (paddr == ASL_REG_SKEW_LEAF);

  generate
    for (idx = 0; idx < CSR_THR_NUM; idx = idx + 1) begin : g_hit_thr
      assign csr_hit_thr[idx] = (paddr == ASL_REG_DRE_THR0 + 4 * idx);
    end
    for (idx = 0; idx < CSR_SPEED_NUM; idx = idx + 1) begin : g_hit_speed
      assign csr_hit_speed[idx] = (paddr == ASL_REG_SPEED0 + 4 * idx);
    end
    for (idx = 0; idx < CSR_WEIGHT_NUM; idx = idx + 1) begin : g_hit_weight
      assign csr_hit_weight[idx] = (paddr == ASL_REG_WEIGHT0 + 4 * idx);
    end
    for (idx = 0; idx < CSR_PATH_NUM; idx = idx + 1) begin : g_hit_path
      assign csr_hit_skew[CSR_SKEW_SINGLE+idx] = (paddr == ASL_REG_PATH_CLASS0 + 4 * idx);
    end
  endgenerate

  wire csr_hit_read_only = csr_hit_id | csr_hit_build | csr_hit_status | csr_hit_commit_stat
      | csr_hit_version | csr_hit_gv | csr_hit_cnt | csr_hit_skew_info;
  wire csr_mapped = csr_hit_read_only | csr_hit_ctrl | csr_hit_cmd | csr_hit_leaf | csr_hit_seed0
      | csr_hit_seed1 | csr_hit_clk | csr_hit_quant | csr_hit_gap | csr_hit_admin_lo
      | csr_hit_admin_hi | csr_hit_dre_cfg | (|csr_hit_thr) | (|csr_hit_speed) | csr_hit_age
      | csr_hit_win_addr | csr_hit_win_data | csr_hit_commit | csr_hit_irq_status
      | csr_hit_irq_enable | (|csr_hit_weight) | (|csr_hit_skew);

  // ---------------------------------------------------------------- transfer capture
  // The address, write select and write data are held from the setup cycle.
  // The APB inputs then reach only these flops and the error check, because
  // paddr arrives late and the read select alone fans out to about 2,000
  // gates. Writes and the read in the first access cycle work from the
  // held copies.
  localparam CSR_WS_CTRL = 0;
  localparam CSR_WS_CMD = 1;
  localparam CSR_WS_LEAF = 2;
  localparam CSR_WS_SEED0 = 3;
  localparam CSR_WS_SEED1 = 4;
  localparam CSR_WS_CLK = 5;
  localparam CSR_WS_QUANT = 6;
  localparam CSR_WS_GAP = 7;
  localparam CSR_WS_ADMIN_LO = 8;
  localparam CSR_WS_ADMIN_HI = 9;
  localparam CSR_WS_DRE_CFG = 10;
  localparam CSR_WS_AGE = 11;
  localparam CSR_WS_WIN_ADDR = 12;
  localparam CSR_WS_WIN_DATA = 13;
  localparam CSR_WS_COMMIT = 14;
  localparam CSR_WS_IRQ_STATUS = 15;
  localparam CSR_WS_IRQ_ENABLE = 16;
  localparam CSR_WS_THR0 = 17;
  localparam CSR_WS_SPEED0 = CSR_WS_THR0 + CSR_THR_NUM;
  localparam CSR_WS_WEIGHT0 = CSR_WS_SPEED0 + CSR_SPEED_NUM;
  localparam CSR_WS_SKEW0 = CSR_WS_WEIGHT0 + CSR_WEIGHT_NUM;
  localparam CSR_WS_W = CSR_WS_SKEW0 + CSR_SKEW_NUM;

  wire [CSR_WS_W-1:0] csr_wsel;

  assign csr_wsel[CSR_WS_CTRL]                    = csr_hit_ctrl;
  assign csr_wsel[CSR_WS_CMD]                     = csr_hit_cmd;
  assign csr_wsel[CSR_WS_LEAF]                    = csr_hit_leaf;
  assign csr_wsel[CSR_WS_SEED0]                   = csr_hit_seed0;
  assign csr_wsel[CSR_WS_SEED1]                   = csr_hit_seed1;
  assign csr_wsel[CSR_WS_CLK]                     = csr_hit_clk;
  assign csr_wsel[CSR_WS_QUANT]                   = csr_hit_quant;
  assign csr_wsel[CSR_WS_GAP]                     = csr_hit_gap;
  assign csr_wsel[CSR_WS_ADMIN_LO]                = csr_hit_admin_lo;
  assign csr_wsel[CSR_WS_ADMIN_HI]                = csr_hit_admin_hi;
  assign csr_wsel[CSR_WS_DRE_CFG]                 = csr_hit_dre_cfg;
  assign csr_wsel[CSR_WS_AGE]                     = csr_hit_age;
  assign csr_wsel[CSR_WS_WIN_ADDR]                = csr_hit_win_addr;
  assign csr_wsel[CSR_WS_WIN_DATA]                = csr_hit_win_data;
  assign csr_wsel[CSR_WS_COMMIT]                  = csr_hit_commit;
  assign csr_wsel[CSR_WS_IRQ_STATUS]              = csr_hit_irq_status;
  assign csr_wsel[CSR_WS_IRQ_ENABLE]              = csr_hit_irq_enable;
  assign csr_wsel[CSR_WS_THR0+:CSR_THR_NUM]       = csr_hit_thr;
  assign csr_wsel[CSR_WS_SPEED0+:CSR_SPEED_NUM]   = csr_hit_speed;
  assign csr_wsel[CSR_WS_WEIGHT0+:CSR_WEIGHT_NUM] = csr_hit_weight;
  assign csr_wsel[CSR_WS_SKEW0+:CSR_SKEW_NUM]     = csr_hit_skew;

  reg [ASL_APB_ADDR_W-1:0] csr_addr_q;
  reg [CSR_WS_W-1:0] csr_wsel_q;
  reg [31:0] csr_wdata_q;
  reg [3:0] csr_strb_q;
  reg csr_open_q;

  wire csr_take = psel & ~csr_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_addr_q  <= {ASL_APB_ADDR_W{1'b0}};
      csr_wsel_q  <= {CSR_WS_W{1'b0}};
      csr_wdata_q <= 32'd0;
      csr_strb_q  <= 4'd0;
    end else if (csr_take) begin
      csr_addr_q  <= paddr;
      csr_wsel_q  <= csr_wsel;
      csr_wdata_q <= pwdata;
      csr_strb_q  <= pstrb;
    end
  end

  // ---------------------------------------------------------------- write data
  wire [ASL_PERIOD_W-1:0] csr_strb_mask = {{8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] csr_wmask = {
    {8{csr_strb_q[3]}}, {8{csr_strb_q[2]}}, {8{csr_strb_q[1]}}, {8{csr_strb_q[0]}}
  };

  reg [ASL_PERIOD_W-1:0] csr_clk_period_q;
  reg [ASL_QUANT_W-1:0] csr_quant_q;
  reg [ASL_TS_W-1:0] csr_gap_q;

  wire [ASL_PERIOD_W-1:0] csr_clk_merged = (csr_clk_period_q & ~csr_wmask[ASL_PERIOD_W-1:0])
      | (csr_wdata_q[ASL_PERIOD_W-1:0] & csr_wmask[ASL_PERIOD_W-1:0]);
  wire [ASL_QUANT_W-1:0] csr_quant_merged = (csr_quant_q & ~csr_wmask[ASL_QUANT_W-1:0])
      | (csr_wdata_q[ASL_QUANT_W-1:0] & csr_wmask[ASL_QUANT_W-1:0]);
  wire [ASL_TS_W-1:0] csr_gap_merged = (csr_gap_q & ~csr_wmask[ASL_TS_W-1:0])
      | (csr_wdata_q[ASL_TS_W-1:0] & csr_wmask[ASL_TS_W-1:0]);

  // ---------------------------------------------------------------- error check
  // Range checks and busy flags are taken in the setup cycle, on the field
  // as the write would merge it.
  wire [ASL_PERIOD_W-1:0] csr_clk_setup = (csr_clk_period_q & ~csr_strb_mask[ASL_PERIOD_W-1:0])
      | (pwdata[ASL_PERIOD_W-1:0] & csr_strb_mask[ASL_PERIOD_W-1:0]);
  wire [ASL_QUANT_W-1:0] csr_quant_setup = (csr_quant_q & ~csr_strb_mask[ASL_QUANT_W-1:0])
      | (pwdata[ASL_QUANT_W-1:0] & csr_strb_mask[ASL_QUANT_W-1:0]);
  wire [ASL_TS_W-1:0] csr_gap_setup = (csr_gap_q & ~csr_strb_mask[ASL_TS_W-1:0])
      | (pwdata[ASL_TS_W-1:0] & csr_strb_mask[ASL_TS_W-1:0]);

  wire [1:0] csr_op_setup = pwdata[9:8];
  wire csr_op_ok = (csr_op_setup == ASL_COMMIT_OP_COMMIT) | (csr_op_setup == ASL_COMMIT_OP_DISABLE);
  wire csr_flush_refused = pwdata[ASL_CMD_FLUSH] & age_init_busy;
  wire csr_commit_refused = chg_commit_busy | ~csr_op_ok;
  wire csr_clk_bad = (csr_clk_setup == {ASL_PERIOD_W{1'b0}});
  wire csr_quant_bad = (csr_quant_setup < CSR_QUANT_MIN) | (csr_quant_setup > CSR_QUANT_MAX);
  wire csr_gap_bad = (csr_gap_setup == {ASL_TS_W{1'b0}}) | (csr_gap_setup > CSR_GAP_MAX);
  wire csr_skew_bad;

  wire csr_err = ~csr_mapped | (pwrite & (csr_hit_read_only
      | (csr_hit_cmd & csr_flush_refused)
      | (csr_hit_commit & csr_commit_refused)
      | (csr_hit_clk & csr_clk_bad)
      | (csr_hit_quant & csr_quant_bad)
      | (csr_hit_gap & csr_gap_bad)
      | csr_skew_bad));

  // ---------------------------------------------------------------- transfer control
  // A write completes in the cycle after its setup cycle. A read waits one
  // cycle, in which its data is taken through the held address. WIN_DATA
  // completes after the shadow acknowledge. SKEW_INFO waits one more cycle
  // for the gap unit, which starts its look-up on csr_info_q.
  reg csr_pready_q;
  reg csr_read_q;
  reg csr_info_q;
  reg csr_read_err_q;
  reg csr_pslverr_q;
  reg [31:0] csr_prdata_q;
  reg csr_wr_ok_q;
  reg csr_win_req_q;
  reg csr_win_write_q;
  reg [31:0] csr_rdata;

  wire csr_done = psel & penable & csr_pready_q;
  wire csr_win_take = csr_take & csr_hit_win_data;
  wire csr_win_ack = csr_win_req_q & chg_win_ack;
  wire csr_write = csr_done & csr_wr_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_open_q     <= 1'b0;
      csr_pready_q   <= 1'b0;
      csr_read_q     <= 1'b0;
      csr_info_q     <= 1'b0;
      csr_read_err_q <= 1'b0;
      csr_pslverr_q  <= 1'b0;
      csr_prdata_q   <= 32'd0;
      csr_wr_ok_q    <= 1'b0;
    end else if (csr_take) begin
      csr_open_q     <= 1'b1;
      csr_pready_q   <= pwrite & ~csr_hit_win_data;
      csr_read_q     <= ~pwrite & ~csr_hit_win_data & ~csr_hit_skew_info;
      csr_info_q     <= ~pwrite & csr_hit_skew_info;
      csr_read_err_q <= ~pwrite & csr_err;
      csr_pslverr_q  <= pwrite & csr_err;
      csr_wr_ok_q    <= pwrite & ~csr_err & ~csr_hit_win_data;
    end else if (csr_read_q) begin
      csr_pready_q   <= 1'b1;
      csr_read_q     <= 1'b0;
      csr_read_err_q <= 1'b0;
      csr_pslverr_q  <= csr_read_err_q;
      csr_prdata_q   <= csr_read_err_q ? 32'd0 : csr_rdata;
    end else if (csr_info_q) begin
      csr_info_q <= 1'b0;
      csr_read_q <= 1'b1;
    end else if (csr_win_ack) begin
      csr_pready_q <= 1'b1;
      csr_prdata_q <= csr_win_write_q ? 32'd0 : chg_win_rdata;
    end else if (csr_done) begin
      csr_open_q    <= 1'b0;
      csr_pready_q  <= 1'b0;
      csr_pslverr_q <= 1'b0;
      csr_prdata_q  <= 32'd0;
      csr_wr_ok_q   <= 1'b0;
    end
  end

  // shadow window request, held until the acknowledge
  // The request carries csr_wdata_q and csr_strb_q. They cannot reload before
  // the acknowledge, as no setup cycle is taken while a transfer is open.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_win_req_q   <= 1'b0;
      csr_win_write_q <= 1'b0;
    end else if (csr_win_take) begin
      csr_win_req_q   <= 1'b1;
      csr_win_write_q <= pwrite;
    end else if (csr_win_ack) begin
      csr_win_req_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- counter clear
  // CLEAR_CNT is decoded in the setup cycle and held in one flop per clear
  // group, because the clear reaches about 1,200 flops and the APB inputs
  // arrive late. Only PSEL, PENABLE and PWRITE of the access cycle are left
  // on the path. PREADY is not needed there, as a CMD write never waits.
  reg  [CSR_CLEAR_GROUPS-1:0] csr_cnt_clear_q;
  wire                        csr_cnt_clear_take;
  wire                        csr_write_access;
  wire [CSR_CLEAR_GROUPS-1:0] csr_cnt_clear;

  assign csr_cnt_clear_take = pwrite & ~csr_err & csr_hit_cmd & pwdata[ASL_CMD_CLEAR_CNT];
  assign csr_write_access   = psel & penable & pwrite;

  generate
    for (idx = 0; idx < CSR_CLEAR_GROUPS; idx = idx + 1) begin : g_cnt_clear
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) csr_cnt_clear_q[idx] <= 1'b0;
        else if (csr_take) csr_cnt_clear_q[idx] <= csr_cnt_clear_take;
        else if (csr_done) csr_cnt_clear_q[idx] <= 1'b0;
      end

      assign csr_cnt_clear[idx] = csr_cnt_clear_q[idx] & csr_write_access;
    end
  endgenerate

  // ---------------------------------------------------------------- configuration
  // Every configuration register changes only on a write, so the group runs
  // on one gated clock. The enable is a register to keep the gate off the
  // APB input paths. The clock also runs during reset so that the group is
  // reset even when the reset net never sees an edge.
  wire csr_cfg_clk;

  asl_cg u_cfg_cg (
      .clk    (clk),
      .en     (csr_wr_ok_q | ~rst_n),
      .test_en(1'b0),
      .gclk   (csr_cfg_clk)
  );

  reg [ASL_LEAF_W-1:0] csr_leaf_q;
  reg [ASL_HASH_W-1:0] csr_seed0_q;
  reg [ASL_HASH_W-1:0] csr_seed1_q;
  reg [ASL_UPLINKS/2-1:0] csr_admin_lo_q;
  reg [ASL_UPLINKS/2-1:0] csr_admin_hi_q;
  reg [ASL_IRQ_W-1:0] csr_irq_enable_q;
  reg [1:0] csr_commit_op_q;
  reg [ASL_GROUP_W-1:0] csr_commit_group_q;

  always @(posedge csr_cfg_clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_leaf_q         <= {ASL_LEAF_W{1'b0}};
      csr_seed0_q        <= {ASL_HASH_W{1'b0}};
      csr_seed1_q        <= {ASL_HASH_W{1'b0}};
      csr_clk_period_q   <= CSR_CLK_PERIOD_RESET;
      csr_quant_q        <= CSR_QUANTUM_RESET;
      csr_gap_q          <= CSR_GAP_RESET;
      csr_admin_lo_q     <= {ASL_UPLINKS / 2{1'b0}};
      csr_admin_hi_q     <= {ASL_UPLINKS / 2{1'b0}};
      csr_irq_enable_q   <= {ASL_IRQ_W{1'b0}};
      csr_commit_op_q    <= 2'd0;
      csr_commit_group_q <= {ASL_GROUP_W{1'b0}};
    end else if (csr_write) begin
      if (csr_wsel_q[CSR_WS_LEAF])
        csr_leaf_q <= (csr_leaf_q & ~csr_wmask[ASL_LEAF_W-1:0])
            | (csr_wdata_q[ASL_LEAF_W-1:0] & csr_wmask[ASL_LEAF_W-1:0]);
      if (csr_wsel_q[CSR_WS_SEED0])
        csr_seed0_q <= (csr_seed0_q & ~csr_wmask) | (csr_wdata_q & csr_wmask);
      if (csr_wsel_q[CSR_WS_SEED1])
        csr_seed1_q <= (csr_seed1_q & ~csr_wmask) | (csr_wdata_q & csr_wmask);
      if (csr_wsel_q[CSR_WS_CLK]) csr_clk_period_q <= csr_clk_merged;
      if (csr_wsel_q[CSR_WS_QUANT]) csr_quant_q <= csr_quant_merged;
      if (csr_wsel_q[CSR_WS_GAP]) csr_gap_q <= csr_gap_merged;
      if (csr_wsel_q[CSR_WS_ADMIN_LO])
        csr_admin_lo_q <= (csr_admin_lo_q & ~csr_wmask) | (csr_wdata_q & csr_wmask);
      if (csr_wsel_q[CSR_WS_ADMIN_HI])
        csr_admin_hi_q <= (csr_admin_hi_q & ~csr_wmask) | (csr_wdata_q & csr_wmask);
      if (csr_wsel_q[CSR_WS_IRQ_ENABLE])
        csr_irq_enable_q <= (csr_irq_enable_q & ~csr_wmask[ASL_IRQ_W-1:0])
            | (csr_wdata_q[ASL_IRQ_W-1:0] & csr_wmask[ASL_IRQ_W-1:0]);
      if (csr_wsel_q[CSR_WS_COMMIT]) begin
        csr_commit_op_q    <= csr_wdata_q[9:8];
        csr_commit_group_q <= csr_wdata_q[ASL_GROUP_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- lane copies
  // GAP and CTRL.CONG_EN feed every lane. Each lane takes its own copy,
  // written by the same transfer as the register, so no single flop drives
  // all of them. The keep attribute stops synthesis from merging the copies.
  reg [ASL_LANES*ASL_TS_W-1:0] csr_gap_lane_q;

  generate
    for (idx = 0; idx < ASL_LANES; idx = idx + 1) begin : g_gap_lane
      (* keep *)
      always @(posedge csr_cfg_clk or negedge rst_n) begin
        if (!rst_n) csr_gap_lane_q[idx*ASL_TS_W+:ASL_TS_W] <= CSR_GAP_RESET;
        else if (csr_write & csr_wsel_q[CSR_WS_GAP])
          csr_gap_lane_q[idx*ASL_TS_W+:ASL_TS_W] <= csr_gap_merged;
      end
    end
  endgenerate

  // ---------------------------------------------------------------- uplink weights
  // A weight field that the merge leaves at 0 is stored as 1, so a zero
  // weight never reaches the remap sum.
  reg [ASL_WEIGHT_VEC_W-1:0] csr_weight_q;

  generate
    for (idx = 0; idx < CSR_WEIGHT_NUM; idx = idx + 1) begin : g_weight
      wire [31:0] csr_weight_merged = (csr_weight_q[idx*32+:32] & ~csr_wmask)
          | (csr_wdata_q & csr_wmask);
      wire [31:0] csr_weight_stored;

      for (field = 0; field < CSR_WEIGHT_FIELDS; field = field + 1) begin : g_field
        assign csr_weight_stored[field*ASL_WEIGHT_W+:ASL_WEIGHT_W] =
            (csr_weight_merged[field*ASL_WEIGHT_W+:ASL_WEIGHT_W] == CSR_WEIGHT_ZERO) ?
            CSR_WEIGHT_MIN : csr_weight_merged[field*ASL_WEIGHT_W+:ASL_WEIGHT_W];
      end

      always @(posedge csr_cfg_clk or negedge rst_n) begin
        if (!rst_n) csr_weight_q[idx*32+:32] <= ASL_WEIGHT_RESET;
        else if (csr_write & csr_wsel_q[CSR_WS_WEIGHT0+idx])
          csr_weight_q[idx*32+:32] <= csr_weight_stored;
      end
    end
  endgenerate

  // The strobe is the term that loads the register, so it follows PSEL and
  // PENABLE of the access cycle and marks every load, changed or not.
  wire csr_weight_write = csr_write & (|csr_wsel_q[CSR_WS_WEIGHT0+:CSR_WEIGHT_NUM]);

  // ---------------------------------------------------------------- congestion registers
  // Registers of the congestion units read as zero and ignore writes in
  // builds without them.
  wire csr_ctrl_rd;
  wire [ASL_LANES-1:0] csr_ctrl_lane;
  wire [ASL_DRE_SHIFT_W-1:0] csr_dre_shift_rd;
  wire [CSR_THR_NUM*ASL_DRE_THR_W-1:0] csr_dre_thr_rd;
  wire [ASL_UPLINKS*ASL_SPEED_W-1:0] csr_speed_rd;
  wire [ASL_AGE_PERIOD_W-1:0] csr_age_period_rd;
  wire csr_skew_en_rd;
  wire csr_adapt_en_rd;
  wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift_rd;
  wire csr_shift_change_rd;
  wire [ASL_STAMP_EVERY_W-1:0] csr_stamp_every_rd;
  wire [ASL_SKEW_WINDOW_W-1:0] csr_skew_window_rd;
  wire [ASL_SKEW_CLASSES_W-1:0] csr_skew_classes_rd;
  wire [ASL_SKEW_AGE_W-1:0] csr_skew_age_rd;
  wire [ASL_TS_W-1:0] csr_gap_min_rd;
  wire [ASL_TS_W-1:0] csr_gap_margin_rd;
  wire [ASL_PATH_CLASS_W-1:0] csr_path_class_rd;
  wire [ASL_LEAF_W-1:0] csr_skew_leaf_rd;
  wire [31:0] csr_skew_rdata;
  wire [31:0] csr_gap_info_rd;
  wire csr_info_pulse;

  generate
    if (ASL_CONG != 0) begin : g_cong
      reg csr_ctrl_q;
      reg [ASL_DRE_SHIFT_W-1:0] csr_dre_shift_q;
      reg [CSR_THR_NUM*ASL_DRE_THR_W-1:0] csr_dre_thr_q;
      reg [ASL_UPLINKS*ASL_SPEED_W-1:0] csr_speed_q;
      reg [ASL_AGE_PERIOD_W-1:0] csr_age_period_q;

      // A merged field of 1 is stored as 2, the smallest period in force,
      // because a one-tick period lets a scrub pass overrun at 320 MHz.
      wire [ASL_AGE_PERIOD_W-1:0] csr_age_merged =
          (csr_age_period_q & ~csr_wmask[ASL_AGE_PERIOD_W-1:0])
          | (csr_wdata_q[ASL_AGE_PERIOD_W-1:0] & csr_wmask[ASL_AGE_PERIOD_W-1:0]);
      wire [ASL_AGE_PERIOD_W-1:0] csr_age_stored = (csr_age_merged == CSR_AGE_PERIOD_ONE) ?
          CSR_AGE_PERIOD_MIN : csr_age_merged;

      always @(posedge csr_cfg_clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_ctrl_q       <= 1'b0;
          csr_dre_shift_q  <= CSR_DRE_SHIFT_RESET;
          csr_age_period_q <= CSR_AGE_PERIOD_RESET;
        end else if (csr_write) begin
          if (csr_wsel_q[CSR_WS_CTRL] & csr_strb_q[0]) csr_ctrl_q <= csr_wdata_q[ASL_CTRL_CONG_EN];
          if (csr_wsel_q[CSR_WS_DRE_CFG])
            csr_dre_shift_q <= (csr_dre_shift_q & ~csr_wmask[ASL_DRE_SHIFT_W-1:0])
                | (csr_wdata_q[ASL_DRE_SHIFT_W-1:0] & csr_wmask[ASL_DRE_SHIFT_W-1:0]);
          if (csr_wsel_q[CSR_WS_AGE]) csr_age_period_q <= csr_age_stored;
        end
      end

      reg [ASL_LANES-1:0] csr_ctrl_lane_q;

      for (idx = 0; idx < ASL_LANES; idx = idx + 1) begin : g_ctrl_lane
        (* keep *)
        always @(posedge csr_cfg_clk or negedge rst_n) begin
          if (!rst_n) csr_ctrl_lane_q[idx] <= 1'b0;
          else if (csr_write & csr_wsel_q[CSR_WS_CTRL] & csr_strb_q[0])
            csr_ctrl_lane_q[idx] <= csr_wdata_q[ASL_CTRL_CONG_EN];
        end
      end

      for (idx = 0; idx < CSR_THR_NUM; idx = idx + 1) begin : g_thr
        always @(posedge csr_cfg_clk or negedge rst_n) begin
          if (!rst_n)
            csr_dre_thr_q[idx*ASL_DRE_THR_W+:ASL_DRE_THR_W] <= CSR_DRE_THR_STEP * (idx + 1);
          else if (csr_write & csr_wsel_q[CSR_WS_THR0+idx])
            csr_dre_thr_q[idx*ASL_DRE_THR_W+:ASL_DRE_THR_W] <=
                (csr_dre_thr_q[idx*ASL_DRE_THR_W+:ASL_DRE_THR_W]
                & ~csr_wmask[ASL_DRE_THR_W-1:0])
                | (csr_wdata_q[ASL_DRE_THR_W-1:0] & csr_wmask[ASL_DRE_THR_W-1:0]);
        end
      end

      for (idx = 0; idx < CSR_SPEED_NUM; idx = idx + 1) begin : g_speed
        always @(posedge csr_cfg_clk or negedge rst_n) begin
          if (!rst_n) csr_speed_q[idx*32+:32] <= 32'd0;
          else if (csr_write & csr_wsel_q[CSR_WS_SPEED0+idx])
            csr_speed_q[idx*32+:32] <= (csr_speed_q[idx*32+:32] & ~csr_wmask)
                | (csr_wdata_q & csr_wmask);
        end
      end

      asl_csr_skew u_skew (
          .cfg_clk         (csr_cfg_clk),
          .rst_n           (rst_n),
          .csr_write       (csr_write),
          .csr_ctrl_write  (csr_wsel_q[CSR_WS_CTRL] & csr_strb_q[0]),
          .csr_wsel_q      (csr_wsel_q[CSR_WS_SKEW0+:CSR_SKEW_NUM]),
          .csr_wdata_q     (csr_wdata_q),
          .csr_wmask       (csr_wmask),
          .csr_hit         (csr_hit_skew),
          .csr_setup_wdata (pwdata[15:0]),
          .csr_setup_strb  (pstrb[1:0]),
          .csr_range_bad   (csr_skew_bad),
          .csr_skew_rdata  (csr_skew_rdata),
          .csr_skew_en     (csr_skew_en_rd),
          .csr_adapt_en    (csr_adapt_en_rd),
          .csr_stamp_shift (csr_stamp_shift_rd),
          .csr_shift_change(csr_shift_change_rd),
          .csr_stamp_every (csr_stamp_every_rd),
          .csr_skew_window (csr_skew_window_rd),
          .csr_skew_classes(csr_skew_classes_rd),
          .csr_skew_age    (csr_skew_age_rd),
          .csr_gap_min     (csr_gap_min_rd),
          .csr_gap_margin  (csr_gap_margin_rd),
          .csr_path_class  (csr_path_class_rd),
          .csr_skew_leaf   (csr_skew_leaf_rd)
      );

      assign csr_ctrl_rd       = csr_ctrl_q;
      assign csr_ctrl_lane     = csr_ctrl_lane_q;
      assign csr_dre_shift_rd  = csr_dre_shift_q;
      assign csr_dre_thr_rd    = csr_dre_thr_q;
      assign csr_speed_rd      = csr_speed_q;
      assign csr_age_period_rd = csr_age_period_q;
      assign csr_gap_info_rd   = gap_info;
      assign csr_info_pulse    = csr_info_q;
    end else begin : g_no_cong
      assign csr_ctrl_rd         = 1'b0;
      assign csr_ctrl_lane       = {ASL_LANES{1'b0}};
      assign csr_dre_shift_rd    = {ASL_DRE_SHIFT_W{1'b0}};
      assign csr_dre_thr_rd      = {CSR_THR_NUM * ASL_DRE_THR_W{1'b0}};
      assign csr_speed_rd        = {ASL_UPLINKS * ASL_SPEED_W{1'b0}};
      assign csr_age_period_rd   = {ASL_AGE_PERIOD_W{1'b0}};
      assign csr_skew_bad        = 1'b0;
      assign csr_skew_rdata      = 32'd0;
      assign csr_skew_en_rd      = 1'b0;
      assign csr_adapt_en_rd     = 1'b0;
      assign csr_stamp_shift_rd  = {ASL_STAMP_SHIFT_W{1'b0}};
      assign csr_shift_change_rd = 1'b0;
      assign csr_stamp_every_rd  = {ASL_STAMP_EVERY_W{1'b0}};
      assign csr_skew_window_rd  = {ASL_SKEW_WINDOW_W{1'b0}};
      assign csr_skew_classes_rd = {ASL_SKEW_CLASSES_W{1'b0}};
      assign csr_skew_age_rd     = {ASL_SKEW_AGE_W{1'b0}};
      assign csr_gap_min_rd      = {ASL_TS_W{1'b0}};
      assign csr_gap_margin_rd   = {ASL_TS_W{1'b0}};
      assign csr_path_class_rd   = {ASL_PATH_CLASS_W{1'b0}};
      assign csr_skew_leaf_rd    = {ASL_LEAF_W{1'b0}};
      assign csr_gap_info_rd     = 32'd0;
      assign csr_info_pulse      = 1'b0;

      wire unused_gap_info = ^gap_info;
    end
  endgenerate

  // ---------------------------------------------------------------- shadow window address
  // The quad advances after every completed WIN_DATA access.
  reg [ASL_GROUP_W-1:0] csr_win_group_q;
  reg [5:0] csr_win_quad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_win_group_q <= {ASL_GROUP_W{1'b0}};
      csr_win_quad_q  <= 6'd0;
    end else if (csr_write & csr_wsel_q[CSR_WS_WIN_ADDR]) begin
      if (csr_strb_q[1]) csr_win_group_q <= csr_wdata_q[8+:ASL_GROUP_W];
      if (csr_strb_q[0]) csr_win_quad_q <= csr_wdata_q[5:0];
    end else if (csr_done & csr_wsel_q[CSR_WS_WIN_DATA]) begin
      csr_win_quad_q <= csr_win_quad_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- commands
  reg csr_flush_q;
  reg csr_commit_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_flush_q      <= 1'b0;
      csr_commit_req_q <= 1'b0;
    end else begin
      csr_flush_q      <= csr_write & csr_wsel_q[CSR_WS_CMD] & csr_wdata_q[ASL_CMD_FLUSH];
      csr_commit_req_q <= csr_write & csr_wsel_q[CSR_WS_COMMIT];
    end
  end

  // ---------------------------------------------------------------- counters and interrupts
  wire [CSR_CNT_IDX_W-1:0] csr_cnt_idx = csr_addr_q[2+:CSR_CNT_IDX_W];
  wire [31:0] csr_cnt_rdata;
  wire [ASL_IRQ_W-1:0] csr_irq_status;
  wire [ASL_IRQ_W-1:0] csr_irq_clear = {ASL_IRQ_W{csr_write & csr_wsel_q[CSR_WS_IRQ_STATUS]}}
      & csr_wdata_q[ASL_IRQ_W-1:0] & csr_wmask[ASL_IRQ_W-1:0];

  asl_csr_stat #(
      .ASL_CNT_W(ASL_CNT_W),
      .CNT_IDX_W(CSR_CNT_IDX_W),
      .CLEAR_GROUPS(CSR_CLEAR_GROUPS)
  ) u_stat (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_cnt_clear     (csr_cnt_clear),
      .csr_cnt_idx       (csr_cnt_idx),
      .csr_cnt_rdata     (csr_cnt_rdata),
      .csr_irq_clear     (csr_irq_clear),
      .csr_irq_enable    (csr_irq_enable_q),
      .csr_irq_status    (csr_irq_status),
      .irq               (irq),
      .age_ev_init_done  (age_ev_init_done),
      .lane_events       (lane_events),
      .lane_bytes        (lane_bytes),
      .flt_events        (flt_events),
      .flt_wr_count      (flt_wr_count),
      .sel_tile_use      (sel_tile_use),
      .sel_tile_rsv      (sel_tile_rsv),
      .sel_rd_en_s9      (sel_rd_en_s9),
      .ctb_perr_count    (ctb_perr_count),
      .ctb_drop_count    (ctb_drop_count),
      .ctb_ev_scrub_ovr  (ctb_ev_scrub_ovr),
      .fbrx_ev_bad       (fbrx_ev_bad),
      .fbrx_ev_arrival   (fbrx_ev_arrival),
      .chg_ev_commit     (chg_ev_commit),
      .chg_ev_commit_wait(chg_ev_commit_wait),
      .fbtx_ev_pick      (fbtx_ev_pick),
      .fbtx_ev_changed   (fbtx_ev_changed),
      .fbtx_ev_refresh   (fbtx_ev_refresh),
      .fbtx_ev_perr      (fbtx_ev_perr),
      .ctb_tl_drop_count (ctb_tl_drop_count),
      .fbtx_ev_stamp     (fbtx_ev_stamp),
      .fbtx_ev_report    (fbtx_ev_report),
      .fbtx_ev_rperr     (fbtx_ev_rperr),
      .fbrx_rp_valid     (fbrx_rp_valid),
      .skew_ev_sample    (skew_ev_sample),
      .skew_ev_skip      (skew_ev_skip),
      .skew_ev_result    (skew_ev_result),
      .skew_ev_perr      (skew_ev_perr),
      .ctb_ev_lost       (ctb_ev_lost),
      .gap_ev_drop       (gap_ev_drop)
  );

  // ---------------------------------------------------------------- read data
  // An unaligned or unmapped read is refused in the setup cycle and returns
  // 0, so the held address is decoded here without the alignment check.
  wire csr_rd_gv = (csr_addr_q >= ASL_REG_GROUP_VALID0) & (csr_addr_q <= CSR_REG_GV_LAST);
  wire csr_rd_cnt = (csr_addr_q >= ASL_REG_CNT_DECISIONS0) & (csr_addr_q <= ASL_REG_CNT_LAST);
  wire [2:0] csr_gv_idx = csr_addr_q[4:2];

  wire [31:0] csr_build_value = {30'd0, ASL_FLOWLET != 0, ASL_CONG != 0};

  always @(*) begin
    case (csr_addr_q)
      ASL_REG_ID:          csr_rdata = ASL_ID_VALUE;
      ASL_REG_BUILD:       csr_rdata = csr_build_value;
      ASL_REG_CTRL:        csr_rdata = {29'd0, csr_adapt_en_rd, csr_skew_en_rd, csr_ctrl_rd};
      ASL_REG_STATUS:      csr_rdata = {29'd0, age_window, chg_commit_busy, age_init_busy};
      ASL_REG_LEAF_ID:     csr_rdata = {{(32 - ASL_LEAF_W) {1'b0}}, csr_leaf_q};
      ASL_REG_SEED0:       csr_rdata = csr_seed0_q;
      ASL_REG_SEED1:       csr_rdata = csr_seed1_q;
      ASL_REG_CLK_PERIOD:  csr_rdata = {{(32 - ASL_PERIOD_W) {1'b0}}, csr_clk_period_q};
      ASL_REG_QUANTUM:     csr_rdata = {{(32 - ASL_QUANT_W) {1'b0}}, csr_quant_q};
      ASL_REG_GAP:         csr_rdata = {{(32 - ASL_TS_W) {1'b0}}, csr_gap_q};
      ASL_REG_ADMIN_LO:    csr_rdata = csr_admin_lo_q;
      ASL_REG_ADMIN_HI:    csr_rdata = csr_admin_hi_q;
      ASL_REG_DRE_CFG:     csr_rdata = {{(32 - ASL_DRE_SHIFT_W) {1'b0}}, csr_dre_shift_rd};
      ASL_REG_AGE_PERIOD:  csr_rdata = {{(32 - ASL_AGE_PERIOD_W) {1'b0}}, csr_age_period_rd};
      ASL_REG_WIN_ADDR:    csr_rdata = {16'd0, csr_win_group_q, 2'd0, csr_win_quad_q};
      ASL_REG_COMMIT_STAT: csr_rdata = {16'd0, csr_commit_group_q, 7'd0, chg_commit_busy};
      ASL_REG_VERSION:     csr_rdata = ASL_VERSION_VALUE;
      ASL_REG_IRQ_STATUS:  csr_rdata = {{(32 - ASL_IRQ_W) {1'b0}}, csr_irq_status};
      ASL_REG_IRQ_ENABLE:  csr_rdata = {{(32 - ASL_IRQ_W) {1'b0}}, csr_irq_enable_q};
      ASL_REG_SKEW_INFO:   csr_rdata = csr_gap_info_rd;
      default:             csr_rdata = 32'd0;
    endcase
    // DRE_THR, SPEED and WEIGHT share the held write select
    for (entry = 0; entry < CSR_THR_NUM; entry = entry + 1) begin
      if (csr_wsel_q[CSR_WS_THR0+entry])
        csr_rdata = {
          {(32 - ASL_DRE_THR_W) {1'b0}}, csr_dre_thr_rd[entry*ASL_DRE_THR_W+:ASL_DRE_THR_W]
        };
    end
    for (entry = 0; entry < CSR_SPEED_NUM; entry = entry + 1) begin
      if (csr_wsel_q[CSR_WS_SPEED0+entry]) csr_rdata = csr_speed_rd[entry*32+:32];
    end
    for (entry = 0; entry < CSR_WEIGHT_NUM; entry = entry + 1) begin
      if (csr_wsel_q[CSR_WS_WEIGHT0+entry]) csr_rdata = csr_weight_q[entry*32+:32];
    end
    if (|csr_wsel_q[CSR_WS_SKEW0+:CSR_SKEW_NUM]) csr_rdata = csr_skew_rdata;
    if (csr_rd_gv) csr_rdata = chg_grp_valid[csr_gv_idx*32+:32];
    if (csr_rd_cnt) csr_rdata = csr_cnt_rdata;
  end

  // ---------------------------------------------------------------- outputs
  assign pready           = csr_pready_q;
  assign prdata           = csr_prdata_q;
  assign pslverr          = csr_pslverr_q;
  assign csr_cong_en_lane = csr_ctrl_lane;
  assign csr_leaf_id      = csr_leaf_q;
  assign csr_seed0        = csr_seed0_q;
  assign csr_seed1        = csr_seed1_q;
  assign csr_clk_period   = csr_clk_period_q;
  assign csr_quantum      = csr_quant_q;
  assign csr_gap          = csr_gap_q;
  assign csr_gap_lane     = csr_gap_lane_q;
  assign csr_admin_down   = {csr_admin_hi_q, csr_admin_lo_q};
  assign csr_dre_shift    = csr_dre_shift_rd;
  assign csr_dre_thr      = csr_dre_thr_rd;
  assign csr_speed        = csr_speed_rd;
  assign csr_age_period   = csr_age_period_rd;
  assign csr_weight       = csr_weight_q;
  assign csr_weight_wr    = csr_weight_write;
  assign csr_flush        = csr_flush_q;
  assign csr_win_req      = csr_win_req_q;
  assign csr_win_write    = csr_win_write_q;
  assign csr_win_group    = csr_win_group_q;
  assign csr_win_quad     = csr_win_quad_q;
  assign csr_win_wdata    = csr_wdata_q;
  assign csr_win_strb     = csr_strb_q;
  assign csr_commit_req   = csr_commit_req_q;
  assign csr_commit_op    = csr_commit_op_q;
  assign csr_commit_group = csr_commit_group_q;
  assign csr_skew_en      = csr_skew_en_rd;
  assign csr_adapt_en     = csr_adapt_en_rd;
  assign csr_stamp_shift  = csr_stamp_shift_rd;
  assign csr_shift_change = csr_shift_change_rd;
  assign csr_stamp_every  = csr_stamp_every_rd;
  assign csr_skew_window  = csr_skew_window_rd;
  assign csr_skew_classes = csr_skew_classes_rd;
  assign csr_skew_age     = csr_skew_age_rd;
  assign csr_gap_min      = csr_gap_min_rd;
  assign csr_gap_margin   = csr_gap_margin_rd;
  assign csr_path_class   = csr_path_class_rd;
  assign csr_skew_leaf    = csr_skew_leaf_rd;
  assign csr_info_rd      = csr_info_pulse;

endmodule
