// ============================================================================
// asl_mutant_csr.sv : register unit against its M59 copy
// ============================================================================

module asl_mutant_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    chg_win_ack,
    chg_win_rdata,
    chg_commit_busy,
    chg_grp_valid,
    chg_ev_commit,
    chg_ev_commit_wait,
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
    gap_info,
    skew_ev_sample,
    skew_ev_skip,
    skew_ev_result,
    skew_ev_perr,
    ctb_ev_lost,
    fbtx_ev_stamp,
    fbtx_ev_report,
    fbtx_ev_rperr,
    fbrx_rp_valid,
    gap_ev_drop
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  localparam CNT_NUM = 44;

  genvar idx;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [ASL_APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  input wire chg_win_ack;
  input wire [31:0] chg_win_rdata;
  input wire chg_commit_busy;
  input wire [ASL_GROUPS-1:0] chg_grp_valid;
  input wire chg_ev_commit;
  input wire chg_ev_commit_wait;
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
  input wire [31:0] gap_info;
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

  // ---------------------------------------------------------------- reset
  // Reset is held over the first two clock edges and is free after them.
  // The clock-gate latch has no reset, so the two copies can start with
  // different values and agree only once the clock has been low.
  reg [1:0] start_q = 2'b11;

  always @(posedge clk) start_q <= {start_q[0], 1'b0};

  always @(*) begin
    if (start_q != 2'b00) assume (!rst_n);
  end

  // ---------------------------------------------------------------- outputs
  wire gold_pready;
  wire [31:0] gold_prdata;
  wire gold_pslverr;
  wire gold_irq;
  wire [ASL_LANES-1:0] gold_cong_en_lane;
  wire [ASL_LEAF_W-1:0] gold_leaf_id;
  wire [ASL_HASH_W-1:0] gold_seed0;
  wire [ASL_HASH_W-1:0] gold_seed1;
  wire [ASL_PERIOD_W-1:0] gold_clk_period;
  wire [ASL_QUANT_W-1:0] gold_quantum;
  wire [ASL_TS_W-1:0] gold_gap;
  wire [ASL_LANES*ASL_TS_W-1:0] gold_gap_lane;
  wire [ASL_UPLINKS-1:0] gold_admin_down;
  wire [ASL_DRE_SHIFT_W-1:0] gold_dre_shift;
  wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] gold_dre_thr;
  wire [ASL_UPLINKS*ASL_SPEED_W-1:0] gold_speed;
  wire [ASL_AGE_PERIOD_W-1:0] gold_age_period;
  wire gold_flush;
  wire gold_win_req;
  wire gold_win_write;
  wire [ASL_GROUP_W-1:0] gold_win_group;
  wire [5:0] gold_win_quad;
  wire [31:0] gold_win_wdata;
  wire [3:0] gold_win_strb;
  wire gold_commit_req;
  wire [1:0] gold_commit_op;
  wire [ASL_GROUP_W-1:0] gold_commit_group;
  wire [ASL_WEIGHT_VEC_W-1:0] gold_weight;
  wire gold_weight_wr;
  wire mut_pready;
  wire [31:0] mut_prdata;
  wire mut_pslverr;
  wire mut_irq;
  wire [ASL_LANES-1:0] mut_cong_en_lane;
  wire [ASL_LEAF_W-1:0] mut_leaf_id;
  wire [ASL_HASH_W-1:0] mut_seed0;
  wire [ASL_HASH_W-1:0] mut_seed1;
  wire [ASL_PERIOD_W-1:0] mut_clk_period;
  wire [ASL_QUANT_W-1:0] mut_quantum;
  wire [ASL_TS_W-1:0] mut_gap;
  wire [ASL_LANES*ASL_TS_W-1:0] mut_gap_lane;
  wire [ASL_UPLINKS-1:0] mut_admin_down;
  wire [ASL_DRE_SHIFT_W-1:0] mut_dre_shift;
  wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] mut_dre_thr;
  wire [ASL_UPLINKS*ASL_SPEED_W-1:0] mut_speed;
  wire [ASL_AGE_PERIOD_W-1:0] mut_age_period;
  wire mut_flush;
  wire mut_win_req;
  wire mut_win_write;
  wire [ASL_GROUP_W-1:0] mut_win_group;
  wire [5:0] mut_win_quad;
  wire [31:0] mut_win_wdata;
  wire [3:0] mut_win_strb;
  wire mut_commit_req;
  wire [1:0] mut_commit_op;
  wire [ASL_GROUP_W-1:0] mut_commit_group;
  wire [ASL_WEIGHT_VEC_W-1:0] mut_weight;
  wire mut_weight_wr;
  wire gold_skew_en;
  wire gold_adapt_en;
  wire [ASL_STAMP_SHIFT_W-1:0] gold_stamp_shift;
  wire gold_shift_change;
  wire [ASL_STAMP_EVERY_W-1:0] gold_stamp_every;
  wire [ASL_SKEW_WINDOW_W-1:0] gold_skew_window;
  wire [ASL_SKEW_CLASSES_W-1:0] gold_skew_classes;
  wire [ASL_SKEW_AGE_W-1:0] gold_skew_age;
  wire [ASL_TS_W-1:0] gold_gap_min;
  wire [ASL_TS_W-1:0] gold_gap_margin;
  wire [ASL_PATH_CLASS_W-1:0] gold_path_class;
  wire [ASL_LEAF_W-1:0] gold_skew_leaf;
  wire gold_info_rd;
  wire mut_skew_en;
  wire mut_adapt_en;
  wire [ASL_STAMP_SHIFT_W-1:0] mut_stamp_shift;
  wire mut_shift_change;
  wire [ASL_STAMP_EVERY_W-1:0] mut_stamp_every;
  wire [ASL_SKEW_WINDOW_W-1:0] mut_skew_window;
  wire [ASL_SKEW_CLASSES_W-1:0] mut_skew_classes;
  wire [ASL_SKEW_AGE_W-1:0] mut_skew_age;
  wire [ASL_TS_W-1:0] mut_gap_min;
  wire [ASL_TS_W-1:0] mut_gap_margin;
  wire [ASL_PATH_CLASS_W-1:0] mut_path_class;
  wire [ASL_LEAF_W-1:0] mut_skew_leaf;
  wire mut_info_rd;

  // ---------------------------------------------------------------- both copies
  asl_csr u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (gold_pready),
      .prdata            (gold_prdata),
      .pslverr           (gold_pslverr),
      .irq               (gold_irq),
      .csr_cong_en_lane  (gold_cong_en_lane),
      .csr_leaf_id       (gold_leaf_id),
      .csr_seed0         (gold_seed0),
      .csr_seed1         (gold_seed1),
      .csr_clk_period    (gold_clk_period),
      .csr_quantum       (gold_quantum),
      .csr_gap           (gold_gap),
      .csr_gap_lane      (gold_gap_lane),
      .csr_admin_down    (gold_admin_down),
      .csr_dre_shift     (gold_dre_shift),
      .csr_dre_thr       (gold_dre_thr),
      .csr_speed         (gold_speed),
      .csr_age_period    (gold_age_period),
      .csr_weight        (gold_weight),
      .csr_weight_wr     (gold_weight_wr),
      .csr_skew_en       (gold_skew_en),
      .csr_adapt_en      (gold_adapt_en),
      .csr_stamp_shift   (gold_stamp_shift),
      .csr_shift_change  (gold_shift_change),
      .csr_stamp_every   (gold_stamp_every),
      .csr_skew_window   (gold_skew_window),
      .csr_skew_classes  (gold_skew_classes),
      .csr_skew_age      (gold_skew_age),
      .csr_gap_min       (gold_gap_min),
      .csr_gap_margin    (gold_gap_margin),
      .csr_path_class    (gold_path_class),
      .csr_skew_leaf     (gold_skew_leaf),
      .csr_info_rd       (gold_info_rd),
      .gap_info          (gap_info),
      .csr_flush         (gold_flush),
      .csr_win_req       (gold_win_req),
      .csr_win_write     (gold_win_write),
      .csr_win_group     (gold_win_group),
      .csr_win_quad      (gold_win_quad),
      .csr_win_wdata     (gold_win_wdata),
      .csr_win_strb      (gold_win_strb),
      .chg_win_ack       (chg_win_ack),
      .chg_win_rdata     (chg_win_rdata),
      .csr_commit_req    (gold_commit_req),
      .csr_commit_op     (gold_commit_op),
      .csr_commit_group  (gold_commit_group),
      .chg_commit_busy   (chg_commit_busy),
      .chg_grp_valid     (chg_grp_valid),
      .chg_ev_commit     (chg_ev_commit),
      .age_init_busy     (age_init_busy),
      .age_window        (age_window),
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
      .fbtx_ev_pick      (fbtx_ev_pick),
      .fbtx_ev_changed   (fbtx_ev_changed),
      .fbtx_ev_refresh   (fbtx_ev_refresh),
      .fbtx_ev_perr      (fbtx_ev_perr),
      .ctb_tl_drop_count (ctb_tl_drop_count),
      .skew_ev_sample    (skew_ev_sample),
      .skew_ev_skip      (skew_ev_skip),
      .skew_ev_result    (skew_ev_result),
      .skew_ev_perr      (skew_ev_perr),
      .ctb_ev_lost       (ctb_ev_lost),
      .fbtx_ev_stamp     (fbtx_ev_stamp),
      .fbtx_ev_report    (fbtx_ev_report),
      .fbtx_ev_rperr     (fbtx_ev_rperr),
      .fbrx_rp_valid     (fbrx_rp_valid),
      .gap_ev_drop       (gap_ev_drop),
      .chg_ev_commit_wait(chg_ev_commit_wait)
  );

  asl_csr_mut u_mut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (mut_pready),
      .prdata            (mut_prdata),
      .pslverr           (mut_pslverr),
      .irq               (mut_irq),
      .csr_cong_en_lane  (mut_cong_en_lane),
      .csr_leaf_id       (mut_leaf_id),
      .csr_seed0         (mut_seed0),
      .csr_seed1         (mut_seed1),
      .csr_clk_period    (mut_clk_period),
      .csr_quantum       (mut_quantum),
      .csr_gap           (mut_gap),
      .csr_gap_lane      (mut_gap_lane),
      .csr_admin_down    (mut_admin_down),
      .csr_dre_shift     (mut_dre_shift),
      .csr_dre_thr       (mut_dre_thr),
      .csr_speed         (mut_speed),
      .csr_age_period    (mut_age_period),
      .csr_weight        (mut_weight),
      .csr_weight_wr     (mut_weight_wr),
      .csr_skew_en       (mut_skew_en),
      .csr_adapt_en      (mut_adapt_en),
      .csr_stamp_shift   (mut_stamp_shift),
      .csr_shift_change  (mut_shift_change),
      .csr_stamp_every   (mut_stamp_every),
      .csr_skew_window   (mut_skew_window),
      .csr_skew_classes  (mut_skew_classes),
      .csr_skew_age      (mut_skew_age),
      .csr_gap_min       (mut_gap_min),
      .csr_gap_margin    (mut_gap_margin),
      .csr_path_class    (mut_path_class),
      .csr_skew_leaf     (mut_skew_leaf),
      .csr_info_rd       (mut_info_rd),
      .gap_info          (gap_info),
      .csr_flush         (mut_flush),
      .csr_win_req       (mut_win_req),
      .csr_win_write     (mut_win_write),
      .csr_win_group     (mut_win_group),
      .csr_win_quad      (mut_win_quad),
      .csr_win_wdata     (mut_win_wdata),
      .csr_win_strb      (mut_win_strb),
      .chg_win_ack       (chg_win_ack),
      .chg_win_rdata     (chg_win_rdata),
      .csr_commit_req    (mut_commit_req),
      .csr_commit_op     (mut_commit_op),
      .csr_commit_group  (mut_commit_group),
      .chg_commit_busy   (chg_commit_busy),
      .chg_grp_valid     (chg_grp_valid),
      .chg_ev_commit     (chg_ev_commit),
      .age_init_busy     (age_init_busy),
      .age_window        (age_window),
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
      .fbtx_ev_pick      (fbtx_ev_pick),
      .fbtx_ev_changed   (fbtx_ev_changed),
      .fbtx_ev_refresh   (fbtx_ev_refresh),
      .fbtx_ev_perr      (fbtx_ev_perr),
      .ctb_tl_drop_count (ctb_tl_drop_count),
      .skew_ev_sample    (skew_ev_sample),
      .skew_ev_skip      (skew_ev_skip),
      .skew_ev_result    (skew_ev_result),
      .skew_ev_perr      (skew_ev_perr),
      .ctb_ev_lost       (ctb_ev_lost),
      .fbtx_ev_stamp     (fbtx_ev_stamp),
      .fbtx_ev_report    (fbtx_ev_report),
      .fbtx_ev_rperr     (fbtx_ev_rperr),
      .fbrx_rp_valid     (fbrx_rp_valid),
      .gap_ev_drop       (gap_ev_drop),
      .chg_ev_commit_wait(chg_ev_commit_wait)
  );

  // ---------------------------------------------------------------- output compare
  always @(*) begin
    assert (mut_pready == gold_pready);
    assert (mut_prdata == gold_prdata);
    assert (mut_pslverr == gold_pslverr);
    assert (mut_irq == gold_irq);
    assert (mut_cong_en_lane == gold_cong_en_lane);
    assert (mut_leaf_id == gold_leaf_id);
    assert (mut_seed0 == gold_seed0);
    assert (mut_seed1 == gold_seed1);
    assert (mut_clk_period == gold_clk_period);
    assert (mut_quantum == gold_quantum);
    assert (mut_gap == gold_gap);
    assert (mut_gap_lane == gold_gap_lane);
    assert (mut_admin_down == gold_admin_down);
    assert (mut_dre_shift == gold_dre_shift);
    assert (mut_dre_thr == gold_dre_thr);
    assert (mut_speed == gold_speed);
    assert (mut_age_period == gold_age_period);
    assert (mut_flush == gold_flush);
    assert (mut_win_req == gold_win_req);
    assert (mut_win_write == gold_win_write);
    assert (mut_win_group == gold_win_group);
    assert (mut_win_quad == gold_win_quad);
    assert (mut_win_wdata == gold_win_wdata);
    assert (mut_win_strb == gold_win_strb);
    assert (mut_commit_req == gold_commit_req);
    assert (mut_commit_op == gold_commit_op);
    assert (mut_commit_group == gold_commit_group);
    assert (mut_weight == gold_weight);
    assert (mut_weight_wr == gold_weight_wr);
    assert (mut_skew_en == gold_skew_en);
    assert (mut_adapt_en == gold_adapt_en);
    assert (mut_stamp_shift == gold_stamp_shift);
    assert (mut_shift_change == gold_shift_change);
    assert (mut_stamp_every == gold_stamp_every);
    assert (mut_skew_window == gold_skew_window);
    assert (mut_skew_classes == gold_skew_classes);
    assert (mut_skew_age == gold_skew_age);
    assert (mut_gap_min == gold_gap_min);
    assert (mut_gap_margin == gold_gap_margin);
    assert (mut_path_class == gold_path_class);
    assert (mut_skew_leaf == gold_skew_leaf);
    assert (mut_info_rd == gold_info_rd);
  end

  // ---------------------------------------------------------------- read error
  // The flag is read only while a read is pending. A SKEW_INFO read holds it
  // from the setup cycle through its extra wait, so it is compared there too.
  always @(*) begin
`ifdef MUTANT_EQUIV_NO_GUARD
    a_read_err : assert (u_mut.csr_read_err_q == u_gold.csr_read_err_q);
`else
    if (u_gold.csr_read_q || u_gold.csr_info_q) begin
      a_read_err : assert (u_mut.csr_read_err_q == u_gold.csr_read_err_q);
    end
`endif
  end

  // ---------------------------------------------------------------- state
  always @(*) begin
    assert (u_mut.csr_addr_q == u_gold.csr_addr_q);
    assert (u_mut.csr_wsel_q == u_gold.csr_wsel_q);
    assert (u_mut.csr_weight_q == u_gold.csr_weight_q);
    assert (u_mut.csr_wdata_q == u_gold.csr_wdata_q);
    assert (u_mut.csr_strb_q == u_gold.csr_strb_q);
    assert (u_mut.csr_open_q == u_gold.csr_open_q);
    assert (u_mut.csr_pready_q == u_gold.csr_pready_q);
    assert (u_mut.csr_read_q == u_gold.csr_read_q);
    assert (u_mut.csr_info_q == u_gold.csr_info_q);
    if (u_gold.csr_info_q) assert (u_gold.csr_open_q && !u_gold.csr_pready_q && !u_gold.csr_read_q);
    assert (u_mut.csr_pslverr_q == u_gold.csr_pslverr_q);
    assert (u_mut.csr_prdata_q == u_gold.csr_prdata_q);
    assert (u_mut.csr_wr_ok_q == u_gold.csr_wr_ok_q);
    assert (u_mut.csr_win_req_q == u_gold.csr_win_req_q);
    assert (u_mut.csr_win_write_q == u_gold.csr_win_write_q);
    assert (u_mut.csr_cnt_clear_q == u_gold.csr_cnt_clear_q);
    assert (u_mut.csr_leaf_q == u_gold.csr_leaf_q);
    assert (u_mut.csr_seed0_q == u_gold.csr_seed0_q);
    assert (u_mut.csr_seed1_q == u_gold.csr_seed1_q);
    assert (u_mut.csr_clk_period_q == u_gold.csr_clk_period_q);
    assert (u_mut.csr_quant_q == u_gold.csr_quant_q);
    assert (u_mut.csr_gap_q == u_gold.csr_gap_q);
    assert (u_mut.csr_gap_lane_q == u_gold.csr_gap_lane_q);
    assert (u_mut.csr_admin_lo_q == u_gold.csr_admin_lo_q);
    assert (u_mut.csr_admin_hi_q == u_gold.csr_admin_hi_q);
    assert (u_mut.csr_irq_enable_q == u_gold.csr_irq_enable_q);
    assert (u_mut.csr_commit_op_q == u_gold.csr_commit_op_q);
    assert (u_mut.csr_commit_group_q == u_gold.csr_commit_group_q);
    assert (u_mut.csr_win_group_q == u_gold.csr_win_group_q);
    assert (u_mut.csr_win_quad_q == u_gold.csr_win_quad_q);
    assert (u_mut.csr_flush_q == u_gold.csr_flush_q);
    assert (u_mut.csr_commit_req_q == u_gold.csr_commit_req_q);
    if (start_q == 2'b00) assert (u_mut.u_cfg_cg.en_latch == u_gold.u_cfg_cg.en_latch);
  end

  // congestion registers
  always @(*) begin
    assert (u_mut.g_cong.csr_ctrl_q == u_gold.g_cong.csr_ctrl_q);
    assert (u_mut.g_cong.csr_ctrl_lane_q == u_gold.g_cong.csr_ctrl_lane_q);
    assert (u_mut.g_cong.csr_dre_shift_q == u_gold.g_cong.csr_dre_shift_q);
    assert (u_mut.g_cong.csr_dre_thr_q == u_gold.g_cong.csr_dre_thr_q);
    assert (u_mut.g_cong.csr_speed_q == u_gold.g_cong.csr_speed_q);
    assert (u_mut.g_cong.csr_age_period_q == u_gold.g_cong.csr_age_period_q);
  end

  // adaptive gap registers
  always @(*) begin
    assert (u_mut.g_cong.u_skew.csr_skew_en_q == u_gold.g_cong.u_skew.csr_skew_en_q);
    assert (u_mut.g_cong.u_skew.csr_adapt_en_q == u_gold.g_cong.u_skew.csr_adapt_en_q);
    assert (u_mut.g_cong.u_skew.csr_shift_q == u_gold.g_cong.u_skew.csr_shift_q);
    assert (u_mut.g_cong.u_skew.csr_every_q == u_gold.g_cong.u_skew.csr_every_q);
    assert (u_mut.g_cong.u_skew.csr_window_q == u_gold.g_cong.u_skew.csr_window_q);
    assert (u_mut.g_cong.u_skew.csr_classes_q == u_gold.g_cong.u_skew.csr_classes_q);
    assert (u_mut.g_cong.u_skew.csr_age_q == u_gold.g_cong.u_skew.csr_age_q);
    assert (u_mut.g_cong.u_skew.csr_gap_min_q == u_gold.g_cong.u_skew.csr_gap_min_q);
    assert (u_mut.g_cong.u_skew.csr_margin_q == u_gold.g_cong.u_skew.csr_margin_q);
    assert (u_mut.g_cong.u_skew.csr_leaf_q == u_gold.g_cong.u_skew.csr_leaf_q);
    assert (u_mut.g_cong.u_skew.csr_path_class_q == u_gold.g_cong.u_skew.csr_path_class_q);
  end

  // event staging and interrupts
  always @(*) begin
    assert (u_mut.u_stat.csr_lane_ev_q == u_gold.u_stat.csr_lane_ev_q);
    assert (u_mut.u_stat.csr_lane_bytes_q == u_gold.u_stat.csr_lane_bytes_q);
    assert (u_mut.u_stat.csr_flt_ev_q == u_gold.u_stat.csr_flt_ev_q);
    assert (u_mut.u_stat.csr_flt_wr_q == u_gold.u_stat.csr_flt_wr_q);
    assert (u_mut.u_stat.csr_tile_use_q == u_gold.u_stat.csr_tile_use_q);
    assert (u_mut.u_stat.csr_tile_rsv_q == u_gold.u_stat.csr_tile_rsv_q);
    assert (u_mut.u_stat.csr_row_read_q == u_gold.u_stat.csr_row_read_q);
    assert (u_mut.u_stat.csr_ctb_perr_q == u_gold.u_stat.csr_ctb_perr_q);
    assert (u_mut.u_stat.csr_ctb_drop_q == u_gold.u_stat.csr_ctb_drop_q);
    assert (u_mut.u_stat.csr_scrub_ovr_q == u_gold.u_stat.csr_scrub_ovr_q);
    assert (u_mut.u_stat.csr_shim_bad_q == u_gold.u_stat.csr_shim_bad_q);
    assert (u_mut.u_stat.csr_arrival_q == u_gold.u_stat.csr_arrival_q);
    assert (u_mut.u_stat.csr_commit_ev_q == u_gold.u_stat.csr_commit_ev_q);
    assert (u_mut.u_stat.csr_commit_wait_q == u_gold.u_stat.csr_commit_wait_q);
    assert (u_mut.u_stat.csr_pick_q == u_gold.u_stat.csr_pick_q);
    assert (u_mut.u_stat.csr_pick_changed_q == u_gold.u_stat.csr_pick_changed_q);
    assert (u_mut.u_stat.csr_pick_refresh_q == u_gold.u_stat.csr_pick_refresh_q);
    assert (u_mut.u_stat.csr_tl_perr_q == u_gold.u_stat.csr_tl_perr_q);
    assert (u_mut.u_stat.csr_tl_drop_q == u_gold.u_stat.csr_tl_drop_q);
    assert (u_mut.u_stat.csr_irq_status_q == u_gold.u_stat.csr_irq_status_q);
    assert (u_mut.u_stat.csr_irq_q == u_gold.u_stat.csr_irq_q);
    assert (u_mut.u_stat.csr_rperr_late_q == u_gold.u_stat.csr_rperr_late_q);
    assert (u_mut.u_stat.csr_clear_late_q == u_gold.u_stat.csr_clear_late_q);
    assert (u_mut.u_stat.csr_stamp_sent_q == u_gold.u_stat.csr_stamp_sent_q);
    assert (u_mut.u_stat.csr_report_sent_q == u_gold.u_stat.csr_report_sent_q);
    assert (u_mut.u_stat.csr_report_recv_q == u_gold.u_stat.csr_report_recv_q);
    assert (u_mut.u_stat.csr_rperr_q == u_gold.u_stat.csr_rperr_q);
    assert (u_mut.u_stat.csr_sample_q == u_gold.u_stat.csr_sample_q);
    assert (u_mut.u_stat.csr_skip_q == u_gold.u_stat.csr_skip_q);
    assert (u_mut.u_stat.csr_result_q == u_gold.u_stat.csr_result_q);
    assert (u_mut.u_stat.csr_skew_perr_q == u_gold.u_stat.csr_skew_perr_q);
    assert (u_mut.u_stat.csr_lost_q == u_gold.u_stat.csr_lost_q);
    assert (u_mut.u_stat.csr_gap_drop_q == u_gold.u_stat.csr_gap_drop_q);
  end

  // counters
  generate
    for (idx = 0; idx < CNT_NUM; idx = idx + 1) begin : g_cnt_state
      always @(*) begin
        assert (u_mut.u_stat.g_cnt[idx].u_cnt.csr_cnt_q == u_gold.u_stat.g_cnt[idx].u_cnt.csr_cnt_q);
      end
    end
  endgenerate

endmodule
