// ============================================================================
// asl_csr_equiv.sv : register unit against its reference revision
// ============================================================================

module asl_csr_equiv (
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

`ifndef CSR_EQUIV_CONG
`define CSR_EQUIV_CONG 1
`endif
  localparam CONG = `CSR_EQUIV_CONG;

  localparam THR_NUM = ASL_DRE_THRESHOLDS;
  localparam SPEED_NUM = ASL_UPLINKS * ASL_SPEED_W / 32;
  localparam WS_THR0 = 17;
  localparam WS_SPEED0 = WS_THR0 + THR_NUM;
  localparam WS_WEIGHT0 = WS_SPEED0 + SPEED_NUM;
  localparam WEIGHT_NUM = ASL_WEIGHT_REGS;
  localparam [ASL_APB_ADDR_W-1:0] WEIGHT_LAST = ASL_REG_WEIGHT0 + 4 * (WEIGHT_NUM - 1);
  localparam CNT_NUM = 35;
  localparam SKEW_CNT_NUM = 9;
  localparam WS_SKEW0 = WS_WEIGHT0 + WEIGHT_NUM;
  localparam SKEW_NUM = 16;
  localparam [ASL_APB_ADDR_W-1:0] SKEW_LAST = ASL_REG_PATH_CLASS0 + 4 * 7;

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

  // ---------------------------------------------------------------- transfers outside WEIGHT
  // The reference has no WEIGHT registers and refuses their addresses, so
  // the proof covers only transfers that never present one of the eight
  // WEIGHT addresses while PSEL is high. Unaligned addresses in the same
  // range are unmapped in both revisions and stay in the proof.
  wire weight_addr = (paddr >= ASL_REG_WEIGHT0) & (paddr <= WEIGHT_LAST) & (paddr[1:0] == 2'b00);

  always @(*) begin
    if (psel) assume (!weight_addr);
  end

  // ---------------------------------------------------------------- adaptive gap excluded
  // The reference has none of the adaptive gap registers, counters or
  // interrupt bits, so they are left out as WEIGHT is: no transfer presents
  // STAMP_SHIFT to SKEW_INFO or PATH_CLASS0..7 while PSEL is high, no CTRL
  // write with byte 0 enabled sets SKEW_EN or ADAPT_EN, and every event
  // input of the new counters is low. The unmapped addresses between
  // SKEW_INFO and PATH_CLASS0, and unaligned ones, stay in the proof.
  wire skew_addr = (((paddr >= ASL_REG_STAMP_SHIFT) & (paddr <= ASL_REG_SKEW_INFO))
      | ((paddr >= ASL_REG_PATH_CLASS0) & (paddr <= SKEW_LAST))) & (paddr[1:0] == 2'b00);
  wire held_skew_addr = (((u_new.csr_addr_q >= ASL_REG_STAMP_SHIFT)
      & (u_new.csr_addr_q <= ASL_REG_SKEW_INFO)) | ((u_new.csr_addr_q >= ASL_REG_PATH_CLASS0)
      & (u_new.csr_addr_q <= SKEW_LAST))) & (u_new.csr_addr_q[1:0] == 2'b00);
  wire ctrl_skew_bits = pwrite & (paddr == ASL_REG_CTRL) & pstrb[0]
      & (pwdata[ASL_CTRL_SKEW_EN] | pwdata[ASL_CTRL_ADAPT_EN]);
  wire skew_events = skew_ev_sample | (|skew_ev_skip) | skew_ev_result | skew_ev_perr | ctb_ev_lost
      | (|fbtx_ev_stamp) | (|fbtx_ev_report) | (|fbtx_ev_rperr) | (|fbrx_rp_valid) | (|gap_ev_drop);

  always @(*) begin
    if (psel) assume (!skew_addr && !ctrl_skew_bits);
    assume (!skew_events);
  end

  // ---------------------------------------------------------------- reference outputs
  wire ref_pready;
  wire [31:0] ref_prdata;
  wire ref_pslverr;
  wire ref_irq;
  wire [ASL_LANES-1:0] ref_cong_en_lane;
  wire [ASL_LEAF_W-1:0] ref_leaf_id;
  wire [ASL_HASH_W-1:0] ref_seed0;
  wire [ASL_HASH_W-1:0] ref_seed1;
  wire [ASL_PERIOD_W-1:0] ref_clk_period;
  wire [ASL_QUANT_W-1:0] ref_quantum;
  wire [ASL_TS_W-1:0] ref_gap;
  wire [ASL_LANES*ASL_TS_W-1:0] ref_gap_lane;
  wire [ASL_UPLINKS-1:0] ref_admin_down;
  wire [ASL_DRE_SHIFT_W-1:0] ref_dre_shift;
  wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] ref_dre_thr;
  wire [ASL_UPLINKS*ASL_SPEED_W-1:0] ref_speed;
  wire [ASL_AGE_PERIOD_W-1:0] ref_age_period;
  wire ref_flush;
  wire ref_win_req;
  wire ref_win_write;
  wire [ASL_GROUP_W-1:0] ref_win_group;
  wire [5:0] ref_win_quad;
  wire [31:0] ref_win_wdata;
  wire [3:0] ref_win_strb;
  wire ref_commit_req;
  wire [1:0] ref_commit_op;
  wire [ASL_GROUP_W-1:0] ref_commit_group;

  // ---------------------------------------------------------------- revised outputs
  wire new_pready;
  wire [31:0] new_prdata;
  wire new_pslverr;
  wire new_irq;
  wire [ASL_LANES-1:0] new_cong_en_lane;
  wire [ASL_LEAF_W-1:0] new_leaf_id;
  wire [ASL_HASH_W-1:0] new_seed0;
  wire [ASL_HASH_W-1:0] new_seed1;
  wire [ASL_PERIOD_W-1:0] new_clk_period;
  wire [ASL_QUANT_W-1:0] new_quantum;
  wire [ASL_TS_W-1:0] new_gap;
  wire [ASL_LANES*ASL_TS_W-1:0] new_gap_lane;
  wire [ASL_UPLINKS-1:0] new_admin_down;
  wire [ASL_DRE_SHIFT_W-1:0] new_dre_shift;
  wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] new_dre_thr;
  wire [ASL_UPLINKS*ASL_SPEED_W-1:0] new_speed;
  wire [ASL_AGE_PERIOD_W-1:0] new_age_period;
  wire new_flush;
  wire new_win_req;
  wire new_win_write;
  wire [ASL_GROUP_W-1:0] new_win_group;
  wire [5:0] new_win_quad;
  wire [31:0] new_win_wdata;
  wire [3:0] new_win_strb;
  wire new_commit_req;
  wire [1:0] new_commit_op;
  wire [ASL_GROUP_W-1:0] new_commit_group;
  wire [ASL_WEIGHT_VEC_W-1:0] new_weight;
  wire new_weight_wr;
  wire new_skew_en;
  wire new_adapt_en;
  wire [ASL_STAMP_SHIFT_W-1:0] new_stamp_shift;
  wire new_shift_change;
  wire [ASL_STAMP_EVERY_W-1:0] new_stamp_every;
  wire [ASL_SKEW_WINDOW_W-1:0] new_skew_window;
  wire [ASL_SKEW_CLASSES_W-1:0] new_skew_classes;
  wire [ASL_SKEW_AGE_W-1:0] new_skew_age;
  wire [ASL_TS_W-1:0] new_gap_min;
  wire [ASL_TS_W-1:0] new_gap_margin;
  wire [ASL_PATH_CLASS_W-1:0] new_path_class;
  wire [ASL_LEAF_W-1:0] new_skew_leaf;
  wire new_info_rd;

  // ---------------------------------------------------------------- reference revision
  asl_csr_ref #(
      .ASL_CONG   (CONG),
      .ASL_FLOWLET(CONG)
  ) u_ref (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (ref_pready),
      .prdata            (ref_prdata),
      .pslverr           (ref_pslverr),
      .irq               (ref_irq),
      .csr_cong_en_lane  (ref_cong_en_lane),
      .csr_leaf_id       (ref_leaf_id),
      .csr_seed0         (ref_seed0),
      .csr_seed1         (ref_seed1),
      .csr_clk_period    (ref_clk_period),
      .csr_quantum       (ref_quantum),
      .csr_gap           (ref_gap),
      .csr_gap_lane      (ref_gap_lane),
      .csr_admin_down    (ref_admin_down),
      .csr_dre_shift     (ref_dre_shift),
      .csr_dre_thr       (ref_dre_thr),
      .csr_speed         (ref_speed),
      .csr_age_period    (ref_age_period),
      .csr_flush         (ref_flush),
      .csr_win_req       (ref_win_req),
      .csr_win_write     (ref_win_write),
      .csr_win_group     (ref_win_group),
      .csr_win_quad      (ref_win_quad),
      .csr_win_wdata     (ref_win_wdata),
      .csr_win_strb      (ref_win_strb),
      .chg_win_ack       (chg_win_ack),
      .chg_win_rdata     (chg_win_rdata),
      .csr_commit_req    (ref_commit_req),
      .csr_commit_op     (ref_commit_op),
      .csr_commit_group  (ref_commit_group),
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
      .chg_ev_commit_wait(chg_ev_commit_wait)
  );

  // ---------------------------------------------------------------- revised unit
  asl_csr #(
      .ASL_CONG   (CONG),
      .ASL_FLOWLET(CONG)
  ) u_new (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (new_pready),
      .prdata            (new_prdata),
      .pslverr           (new_pslverr),
      .irq               (new_irq),
      .csr_cong_en_lane  (new_cong_en_lane),
      .csr_leaf_id       (new_leaf_id),
      .csr_seed0         (new_seed0),
      .csr_seed1         (new_seed1),
      .csr_clk_period    (new_clk_period),
      .csr_quantum       (new_quantum),
      .csr_gap           (new_gap),
      .csr_gap_lane      (new_gap_lane),
      .csr_admin_down    (new_admin_down),
      .csr_dre_shift     (new_dre_shift),
      .csr_dre_thr       (new_dre_thr),
      .csr_speed         (new_speed),
      .csr_age_period    (new_age_period),
      .csr_weight        (new_weight),
      .csr_weight_wr     (new_weight_wr),
      .csr_skew_en       (new_skew_en),
      .csr_adapt_en      (new_adapt_en),
      .csr_stamp_shift   (new_stamp_shift),
      .csr_shift_change  (new_shift_change),
      .csr_stamp_every   (new_stamp_every),
      .csr_skew_window   (new_skew_window),
      .csr_skew_classes  (new_skew_classes),
      .csr_skew_age      (new_skew_age),
      .csr_gap_min       (new_gap_min),
      .csr_gap_margin    (new_gap_margin),
      .csr_path_class    (new_path_class),
      .csr_skew_leaf     (new_skew_leaf),
      .csr_info_rd       (new_info_rd),
      .gap_info          (gap_info),
      .csr_flush         (new_flush),
      .csr_win_req       (new_win_req),
      .csr_win_write     (new_win_write),
      .csr_win_group     (new_win_group),
      .csr_win_quad      (new_win_quad),
      .csr_win_wdata     (new_win_wdata),
      .csr_win_strb      (new_win_strb),
      .chg_win_ack       (chg_win_ack),
      .chg_win_rdata     (chg_win_rdata),
      .csr_commit_req    (new_commit_req),
      .csr_commit_op     (new_commit_op),
      .csr_commit_group  (new_commit_group),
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

  // ---------------------------------------------------------------- outputs
  // The window data and strobes are consumed only while the request is up,
  // so they are compared in those cycles. Every other output is compared in
  // every cycle.
  always @(*) begin
    assert (new_pready == ref_pready);
    assert (new_prdata == ref_prdata);
    assert (new_pslverr == ref_pslverr);
    assert (new_irq == ref_irq);
    assert (new_cong_en_lane == ref_cong_en_lane);
    assert (new_leaf_id == ref_leaf_id);
    assert (new_seed0 == ref_seed0);
    assert (new_seed1 == ref_seed1);
    assert (new_clk_period == ref_clk_period);
    assert (new_quantum == ref_quantum);
    assert (new_gap == ref_gap);
    assert (new_gap_lane == ref_gap_lane);
    assert (new_admin_down == ref_admin_down);
    assert (new_dre_shift == ref_dre_shift);
    assert (new_dre_thr == ref_dre_thr);
    assert (new_speed == ref_speed);
    assert (new_age_period == ref_age_period);
    assert (new_flush == ref_flush);
    assert (new_win_req == ref_win_req);
    assert (new_win_write == ref_win_write);
    assert (new_win_group == ref_win_group);
    assert (new_win_quad == ref_win_quad);
    assert (new_commit_req == ref_commit_req);
    assert (new_commit_op == ref_commit_op);
    assert (new_commit_group == ref_commit_group);
    if (ref_win_req) begin
      assert (new_win_wdata == ref_win_wdata);
      assert (new_win_strb == ref_win_strb);
    end
  end

  // ---------------------------------------------------------------- weight outputs
  // With no WEIGHT transfer the new outputs keep their reset state, so no
  // other register write reaches them.
  always @(*) begin
    assert (new_weight == {WEIGHT_NUM{ASL_WEIGHT_RESET}});
    assert (!new_weight_wr);
  end

  // ---------------------------------------------------------------- adaptive gap outputs
  // Without those transfers and events the new outputs keep their reset
  // state, or 0 in the build without congestion.
  localparam [ASL_PATH_CLASS_W-1:0] PATH_CLASS_RESET = {(ASL_UPLINKS / 8) {24'o76543210}};

  always @(*) begin
    assert (!new_skew_en);
    assert (!new_adapt_en);
    assert (!new_shift_change);
    assert (!new_info_rd);
    assert (new_stamp_shift == (CONG ? ASL_STAMP_SHIFT_RESET : 3'd0));
    assert (new_stamp_every == (CONG ? ASL_STAMP_EVERY_RESET : 5'd0));
    assert (new_skew_window == (CONG ? ASL_SKEW_WINDOW_RESET : 16'd0));
    assert (new_skew_classes == (CONG ? ASL_SKEW_CLASSES_RESET : 4'd0));
    assert (new_skew_age == (CONG ? ASL_SKEW_AGE_RESET : 3'd0));
    assert (new_gap_min == (CONG ? ASL_GAP_MIN_RESET : 12'd0));
    assert (new_gap_margin == (CONG ? ASL_GAP_MARGIN_RESET : 12'd0));
    assert (new_path_class == (CONG ? PATH_CLASS_RESET : {ASL_PATH_CLASS_W{1'b0}}));
    assert (new_skew_leaf == {ASL_LEAF_W{1'b0}});
  end

  // ---------------------------------------------------------------- removed duplicates
  // The reference read select for DRE_THR and SPEED matches the held write
  // select, and its window data and strobes match the held transfer while a
  // request is pending. No transfer is taken while the request is up.
  always @(*) begin
    assert (u_ref.csr_rd_thr == u_ref.csr_wsel_q[WS_THR0+:THR_NUM]);
    assert (u_ref.csr_rd_speed == u_ref.csr_wsel_q[WS_SPEED0+:SPEED_NUM]);
    if (u_ref.csr_win_req_q) begin
      assert (u_ref.csr_open_q && !u_ref.csr_pready_q && !u_ref.csr_read_q);
      assert (u_ref.csr_win_wdata_q == u_ref.csr_wdata_q);
      assert (u_ref.csr_win_strb_q == u_ref.csr_strb_q);
    end
  end

  // ---------------------------------------------------------------- shared state
  // Every register the two revisions have in common holds the same value.
  always @(*) begin
    assert (u_new.csr_addr_q == u_ref.csr_addr_q);
    assert (u_new.csr_wsel_q[WS_WEIGHT0-1:0] == u_ref.csr_wsel_q);
    assert (u_new.csr_wsel_q[WS_WEIGHT0+:WEIGHT_NUM] == {WEIGHT_NUM{1'b0}});
    assert (u_new.csr_wsel_q[WS_SKEW0+:SKEW_NUM] == {SKEW_NUM{1'b0}});
    if (u_new.csr_wsel_q[0] && u_new.csr_strb_q[0] && u_new.csr_wr_ok_q)
      assert (!u_new.csr_wdata_q[ASL_CTRL_SKEW_EN] && !u_new.csr_wdata_q[ASL_CTRL_ADAPT_EN]);
    assert (!u_new.csr_info_q);
    assert (!held_skew_addr);
    assert (u_new.csr_weight_q == {WEIGHT_NUM{ASL_WEIGHT_RESET}});
    assert (u_new.csr_wdata_q == u_ref.csr_wdata_q);
    assert (u_new.csr_strb_q == u_ref.csr_strb_q);
    assert (u_new.csr_open_q == u_ref.csr_open_q);
    assert (u_new.csr_pready_q == u_ref.csr_pready_q);
    assert (u_new.csr_read_q == u_ref.csr_read_q);
    assert (u_new.csr_read_err_q == u_ref.csr_read_err_q);
    assert (u_new.csr_pslverr_q == u_ref.csr_pslverr_q);
    assert (u_new.csr_prdata_q == u_ref.csr_prdata_q);
    assert (u_new.csr_wr_ok_q == u_ref.csr_wr_ok_q);
    assert (u_new.csr_win_req_q == u_ref.csr_win_req_q);
    assert (u_new.csr_win_write_q == u_ref.csr_win_write_q);
    assert (u_new.csr_cnt_clear_q == u_ref.csr_cnt_clear_q);
    // The clear groups map to different counters in the two revisions, so
    // the proof needs the copies equal to each other.
    assert (u_new.csr_cnt_clear_q == {10{u_new.csr_cnt_clear_q[0]}});
    assert (u_new.csr_leaf_q == u_ref.csr_leaf_q);
    assert (u_new.csr_seed0_q == u_ref.csr_seed0_q);
    assert (u_new.csr_seed1_q == u_ref.csr_seed1_q);
    assert (u_new.csr_clk_period_q == u_ref.csr_clk_period_q);
    assert (u_new.csr_quant_q == u_ref.csr_quant_q);
    assert (u_new.csr_gap_q == u_ref.csr_gap_q);
    assert (u_new.csr_gap_lane_q == u_ref.csr_gap_lane_q);
    assert (u_new.csr_admin_lo_q == u_ref.csr_admin_lo_q);
    assert (u_new.csr_admin_hi_q == u_ref.csr_admin_hi_q);
    assert (u_new.csr_irq_enable_q == u_ref.csr_irq_enable_q);
    assert (u_new.csr_commit_op_q == u_ref.csr_commit_op_q);
    assert (u_new.csr_commit_group_q == u_ref.csr_commit_group_q);
    assert (u_new.csr_win_group_q == u_ref.csr_win_group_q);
    assert (u_new.csr_win_quad_q == u_ref.csr_win_quad_q);
    assert (u_new.csr_flush_q == u_ref.csr_flush_q);
    assert (u_new.csr_commit_req_q == u_ref.csr_commit_req_q);
    if (start_q == 2'b00) assert (u_new.u_cfg_cg.en_latch == u_ref.u_cfg_cg.en_latch);
  end

  generate
    if (CONG != 0) begin : g_cong_state
      always @(*) begin
        assert (u_new.g_cong.csr_ctrl_q == u_ref.g_cong.csr_ctrl_q);
        assert (u_new.g_cong.csr_ctrl_lane_q == u_ref.g_cong.csr_ctrl_lane_q);
        assert (u_new.g_cong.csr_dre_shift_q == u_ref.g_cong.csr_dre_shift_q);
        assert (u_new.g_cong.csr_dre_thr_q == u_ref.g_cong.csr_dre_thr_q);
        assert (u_new.g_cong.csr_speed_q == u_ref.g_cong.csr_speed_q);
        assert (u_new.g_cong.csr_age_period_q == u_ref.g_cong.csr_age_period_q);
      end
    end
  endgenerate

  // event staging and interrupts
  always @(*) begin
    assert (u_new.u_stat.csr_lane_ev_q == u_ref.u_stat.csr_lane_ev_q);
    assert (u_new.u_stat.csr_lane_bytes_q == u_ref.u_stat.csr_lane_bytes_q);
    assert (u_new.u_stat.csr_flt_ev_q == u_ref.u_stat.csr_flt_ev_q);
    assert (u_new.u_stat.csr_flt_wr_q == u_ref.u_stat.csr_flt_wr_q);
    assert (u_new.u_stat.csr_tile_use_q == u_ref.u_stat.csr_tile_use_q);
    assert (u_new.u_stat.csr_tile_rsv_q == u_ref.u_stat.csr_tile_rsv_q);
    assert (u_new.u_stat.csr_row_read_q == u_ref.u_stat.csr_row_read_q);
    assert (u_new.u_stat.csr_ctb_perr_q == u_ref.u_stat.csr_ctb_perr_q);
    assert (u_new.u_stat.csr_ctb_drop_q == u_ref.u_stat.csr_ctb_drop_q);
    assert (u_new.u_stat.csr_scrub_ovr_q == u_ref.u_stat.csr_scrub_ovr_q);
    assert (u_new.u_stat.csr_shim_bad_q == u_ref.u_stat.csr_shim_bad_q);
    assert (u_new.u_stat.csr_arrival_q == u_ref.u_stat.csr_arrival_q);
    assert (u_new.u_stat.csr_commit_ev_q == u_ref.u_stat.csr_commit_ev_q);
    assert (u_new.u_stat.csr_commit_wait_q == u_ref.u_stat.csr_commit_wait_q);
    assert (u_new.u_stat.csr_pick_q == u_ref.u_stat.csr_pick_q);
    assert (u_new.u_stat.csr_pick_changed_q == u_ref.u_stat.csr_pick_changed_q);
    assert (u_new.u_stat.csr_pick_refresh_q == u_ref.u_stat.csr_pick_refresh_q);
    assert (u_new.u_stat.csr_tl_perr_q == u_ref.u_stat.csr_tl_perr_q);
    assert (u_new.u_stat.csr_tl_drop_q == u_ref.u_stat.csr_tl_drop_q);
    assert (u_new.u_stat.csr_irq_status_q == u_ref.u_stat.csr_irq_status_q);
    assert (u_ref.u_stat.csr_irq_status_q[ASL_IRQ_SKEW_LOST:ASL_IRQ_GAP_DROP] == 3'd0);
    assert (u_new.u_stat.csr_stamp_sent_q == {ASL_LANES{1'b0}});
    assert (u_new.u_stat.csr_report_sent_q == {ASL_LANES{1'b0}});
    assert (u_new.u_stat.csr_report_recv_q == {ASL_LANES{1'b0}});
    assert (u_new.u_stat.csr_rperr_q == {ASL_LANES{1'b0}});
    assert (!u_new.u_stat.csr_rperr_late_q);
    assert (!u_new.u_stat.csr_sample_q);
    assert (u_new.u_stat.csr_skip_q == 3'd0);
    assert (!u_new.u_stat.csr_result_q);
    assert (!u_new.u_stat.csr_skew_perr_q);
    assert (!u_new.u_stat.csr_lost_q);
    assert (u_new.u_stat.csr_gap_drop_q == 3'd0);
    assert (u_new.u_stat.csr_irq_q == u_ref.u_stat.csr_irq_q);
  end

  // counters
  generate
    for (idx = 0; idx < CNT_NUM; idx = idx + 1) begin : g_cnt_state
      always @(*) begin
        assert (u_new.u_stat.g_cnt[idx].u_cnt.csr_cnt_q == u_ref.u_stat.g_cnt[idx].u_cnt.csr_cnt_q);
      end
    end
    for (idx = CNT_NUM; idx < CNT_NUM + SKEW_CNT_NUM; idx = idx + 1) begin : g_skew_cnt_state
      always @(*) begin
        assert (u_new.u_stat.g_cnt[idx].u_cnt.csr_cnt_q == 32'd0);
      end
    end
  endgenerate

endmodule
