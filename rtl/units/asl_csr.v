// ============================================================================
// asl_csr.v : APB4 registers, counters and interrupt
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
    csr_cong_en,
    csr_leaf_id,
    csr_seed0,
    csr_seed1,
    csr_clk_period,
    csr_quantum,
    csr_gap,
    csr_admin_down,
    csr_dre_shift,
    csr_dre_thr,
    csr_speed,
    csr_age_period,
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
    sel_rd_en_s8,
    ctb_perr_count,
    ctb_drop_count,
    ctb_ev_scrub_ovr,
    fbrx_ev_bad,
    fbrx_ev_arrival
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  parameter ASL_CONG    = 1;
  parameter ASL_FLOWLET = 1;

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
  output wire csr_cong_en;
  output wire [ASL_LEAF_W-1:0] csr_leaf_id;
  output wire [ASL_HASH_W-1:0] csr_seed0;
  output wire [ASL_HASH_W-1:0] csr_seed1;
  output wire [ASL_PERIOD_W-1:0] csr_clk_period;
  output wire [ASL_QUANT_W-1:0] csr_quantum;
  output wire [ASL_TS_W-1:0] csr_gap;
  output wire [ASL_UPLINKS-1:0] csr_admin_down;
  output wire [ASL_DRE_SHIFT_W-1:0] csr_dre_shift;
  output wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] csr_dre_thr;
  output wire [ASL_UPLINKS*ASL_SPEED_W-1:0] csr_speed;
  output wire [ASL_AGE_PERIOD_W-1:0] csr_age_period;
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

  // status and events
  input wire age_init_busy;
  input wire age_window;
  input wire age_ev_init_done;
  input wire [ASL_LANES*ASL_LEV_W-1:0] lane_events;
  input wire [ASL_LANES*ASL_LEN_W-1:0] lane_bytes;
  input wire [ASL_LANES*ASL_FEV_W-1:0] flt_events;
  input wire [ASL_LANES*ASL_FLT_WCNT_W-1:0] flt_wr_count;
  input wire [ASL_TILES-1:0] sel_tile_use;
  input wire [ASL_TILES-1:0] sel_rd_en_s8;
  input wire [1:0] ctb_perr_count;
  input wire [2:0] ctb_drop_count;
  input wire ctb_ev_scrub_ovr;
  input wire [ASL_LANES-1:0] fbrx_ev_bad;
  input wire [ASL_LANES-1:0] fbrx_ev_arrival;

  // STUB
  assign pready           = rst_n;
  assign prdata           = 32'd0;
  assign pslverr          = 1'b0;
  assign irq              = 1'b0;
  assign csr_cong_en      = 1'b0;
  assign csr_leaf_id      = {ASL_LEAF_W{1'b0}};
  assign csr_seed0        = {ASL_HASH_W{1'b0}};
  assign csr_seed1        = {ASL_HASH_W{1'b0}};
  assign csr_clk_period   = 24'h032000;
  assign csr_quantum      = 4'd6;
  assign csr_gap          = 12'd16;
  assign csr_admin_down   = {ASL_UPLINKS{1'b0}};
  assign csr_dre_shift    = 4'd4;
  assign csr_dre_thr      = {ASL_DRE_THRESHOLDS * ASL_DRE_THR_W{1'b0}};
  assign csr_speed        = {ASL_UPLINKS * ASL_SPEED_W{1'b0}};
  assign csr_age_period   = {ASL_AGE_PERIOD_W{1'b0}};
  assign csr_flush        = 1'b0;
  assign csr_win_req      = 1'b0;
  assign csr_win_write    = 1'b0;
  assign csr_win_group    = {ASL_GROUP_W{1'b0}};
  assign csr_win_quad     = 6'd0;
  assign csr_win_wdata    = 32'd0;
  assign csr_win_strb     = 4'd0;
  assign csr_commit_req   = 1'b0;
  assign csr_commit_op    = 2'd0;
  assign csr_commit_group = {ASL_GROUP_W{1'b0}};

endmodule
