// ============================================================================
// asl_top.v : Asansol-LB flowlet load-balancing engine
// ============================================================================

module asl_top (
    clk,
    rst_n,
    desc_valid,
    desc_key,
    desc_group,
    desc_leaf,
    desc_len,
    dec_valid,
    dec_uplink,
    dec_kind,
    dec_stamp,
    uplink_up,
    tx_valid,
    tx_uplink,
    tx_bytes,
    arr_valid,
    arr_shim,
    pick_valid,
    pick_ready,
    pick_leaf,
    pick_uplink,
    pick_stamp,
    rsp_valid,
    rsp_shim,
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
    irq
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  parameter ASL_CONG = 1;
  parameter ASL_FLOWLET = 1;

  input wire clk;
  input wire rst_n;

  // descriptors and decisions
  input wire [ASL_LANES-1:0] desc_valid;
  input wire [ASL_LANES*ASL_KEY_W-1:0] desc_key;
  input wire [ASL_LANES*ASL_GROUP_W-1:0] desc_group;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] desc_leaf;
  input wire [ASL_LANES*ASL_LEN_W-1:0] desc_len;
  output wire [ASL_LANES-1:0] dec_valid;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] dec_uplink;
  output wire [ASL_LANES*ASL_KIND_W-1:0] dec_kind;
  output wire [ASL_LANES*ASL_STAMP_W-1:0] dec_stamp;

  // uplink status and transmit events
  input wire [ASL_UPLINKS-1:0] uplink_up;
  input wire [ASL_LANES-1:0] tx_valid;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] tx_uplink;
  input wire [ASL_LANES*ASL_LEN_W-1:0] tx_bytes;

  // fabric arrivals, pick requests and responses
  input wire [ASL_LANES-1:0] arr_valid;
  input wire [ASL_LANES*ASL_SHIM_W-1:0] arr_shim;
  input wire [ASL_LANES-1:0] pick_valid;
  output wire [ASL_LANES-1:0] pick_ready;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] pick_uplink;
  input wire [ASL_LANES*ASL_STAMP_W-1:0] pick_stamp;
  output wire [ASL_LANES-1:0] rsp_valid;
  output wire [ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;

  // APB4 and interrupt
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

  // ---------------------------------------------------------------- build check
  generate
    if (ASL_CONG != 0 && ASL_FLOWLET == 0) begin : g_bad_build
      // Congestion choice needs the flowlet tables, so this build does not exist.
      asl_build_error_cong_requires_flowlet u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- reset
  // Every unit takes its reset from a stage flop of its own, placed beside
  // it, so the synchronizer drives one flop a unit rather than the whole tree.
  wire rst_sync_n;

  asl_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // ---------------------------------------------------------------- nets
  wire [ASL_LANES-1:0] csr_cong_en_lane;
  wire [ASL_LEAF_W-1:0] csr_leaf_id;
  wire [ASL_HASH_W-1:0] csr_seed0;
  wire [ASL_HASH_W-1:0] csr_seed1;
  wire [ASL_PERIOD_W-1:0] csr_clk_period;
  wire [ASL_QUANT_W-1:0] csr_quantum;
  wire [ASL_TS_W-1:0] csr_gap;
  wire [ASL_LANES*ASL_TS_W-1:0] csr_gap_lane;
  wire [ASL_UPLINKS-1:0] csr_admin_down;
  wire [ASL_DRE_SHIFT_W-1:0] csr_dre_shift;
  wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] csr_dre_thr;
  wire [ASL_UPLINKS*ASL_SPEED_W-1:0] csr_speed;
  wire [ASL_AGE_PERIOD_W-1:0] csr_age_period;
  wire [ASL_WEIGHT_VEC_W-1:0] csr_weight;
  wire csr_weight_wr;
  wire [ASL_WEIGHT_VEC_W-1:0] chg_weight_s12;
  wire csr_flush;
  wire csr_win_req;
  wire csr_win_write;
  wire [ASL_GROUP_W-1:0] csr_win_group;
  wire [5:0] csr_win_quad;
  wire [31:0] csr_win_wdata;
  wire [3:0] csr_win_strb;
  wire chg_win_ack;
  wire [31:0] chg_win_rdata;
  wire csr_commit_req;
  wire [1:0] csr_commit_op;
  wire [ASL_GROUP_W-1:0] csr_commit_group;
  wire chg_commit_busy;
  wire [ASL_GROUPS-1:0] chg_grp_valid;
  wire chg_ev_commit;

  wire [ASL_TS_W-1:0] age_now_q;
  wire age_init_busy;
  wire age_window;
  wire age_seed_load;
  wire age_clr_en;
  wire [ASL_FLT_ROW_W-1:0] age_clr_row;
  wire [ASL_LANES-1:0] age_clr_lane;
  wire [ASL_LANES*ASL_FLT_BANKS-1:0] age_clr_bank;
  wire [ASL_LANES*ASL_FLT_ROW_W-1:0] age_clr_lane_row;
  wire [ASL_RMT_STAMP_W-1:0] age_rmt_epoch;
  wire age_ev_init_done;

  wire [ASL_LANES-1:0] lane_valid_s1;
  wire [ASL_LANES*ASL_KEY_W-1:0] lane_key_s1;
  wire [ASL_LANES*ASL_HASH_W-1:0] hash_h0_s3;
  wire [ASL_LANES*ASL_HASH_W-1:0] hash_h1_s3;

  wire [ASL_LANES-1:0] lane_flt_valid_s3;
  wire [ASL_LANES*ASL_FLT_INDEX_W-1:0] lane_index_s3;
  wire [ASL_LANES*ASL_ENT_DATA_W-1:0] flt_entry_s7;
  wire [ASL_LANES-1:0] flt_match_s7;
  wire [ASL_LANES*ASL_ENT_DATA_W-1:0] flt_entry_s8;
  wire [ASL_LANES-1:0] flt_dep_s8;
  wire [ASL_LANES-1:0] flt_cover_s8;
  wire [ASL_LANES-1:0] flt_mark_s8;
  wire [ASL_LANES*ASL_TS_W-1:0] flt_run_age_s8;
  wire [ASL_LANES-1:0] flt_run_s8;
  wire [ASL_LANES-1:0] flt_settled;
  wire [ASL_LANES*ASL_ENT_DATA_W-1:0] flt_entry_s14;
  wire [ASL_LANES-1:0] flt_match_s14;
  wire [ASL_LANES*ASL_ENT_DATA_W-1:0] flt_entry_s15;
  wire [ASL_LANES-1:0] flt_match_s15;
  wire [ASL_LANES-1:0] lane_wr_v_s16;
  wire [ASL_LANES-1:0] lane_wr_hit_s16;
  wire [ASL_LANES*ASL_ENT_DATA_W-1:0] lane_wr_entry_s16;
  wire [ASL_LANES*ASL_TS_W-1:0] lane_wr_ts_s16;
  wire [ASL_LANES*ASL_FEV_W-1:0] flt_events;
  wire [ASL_LANES*ASL_FLT_WCNT_W-1:0] flt_wr_count;

  wire [ASL_LANES-1:0] lane_mem_valid_s8;
  wire [ASL_LANES*ASL_GROUP_W-1:0] lane_group_s8;
  wire [ASL_LANES*ASL_SLOT_W-1:0] lane_slot_s8;
  wire [ASL_LANES*ASL_DIV_W-1:0] lane_div_s8;
  wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  wire [ASL_LANES*ASL_UPLINKS-1:0] chg_walk_s15;
  wire [ASL_LANES*ASL_UPLINKS-1:0] chg_mask_s15;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] chg_hash_path_s15;
  wire [ASL_LANES*ASL_KIND_W-1:0] chg_hash_kind_s15;
  wire [ASL_LANES-1:0] chg_grp_ok_s15;

  wire [ASL_LANES-1:0] lane_tile_req_s9;
  wire [ASL_LANES*ASL_LEAF_W-1:0] lane_leaf_s9;
  wire [ASL_LANES-1:0] sel_grant_s9;
  wire [ASL_LANES-1:0] sel_found_s15;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] sel_path_s15;
  wire [ASL_TILES-1:0] sel_tile_use;
  wire sel_tile_rsv;
  wire [ASL_TILES-1:0] sel_rd_en_s9;
  wire [ASL_TILES*ASL_LEAF_W-1:0] sel_rd_leaf_s9;
  wire [ASL_TILES*ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s10;
  wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;
  wire [1:0] ctb_perr_count;
  wire [2:0] ctb_drop_count;
  wire ctb_ev_scrub_ovr;

  wire [ASL_LANES-1:0] fbrx_fl_valid;
  wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_fl_leaf;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_fl_tag;
  wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_fl_metric;
  wire [ASL_LANES-1:0] fbrx_tl_valid;
  wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;
  wire [ASL_LANES-1:0] fbrx_ev_bad;
  wire [ASL_LANES-1:0] fbrx_ev_arrival;

  // to-leaf table and picks
  wire ctb_tl_clr_q;
  wire [ASL_CTB_BANKS-1:0] fbtx_tl_rd_en;
  wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_rd_row;
  wire [ASL_CTB_BANKS*ASL_TL_LEAF_W-1:0] ctb_tl_rd_data;
  wire [ASL_CTB_BANKS*ASL_PW_W-1:0] ctb_tl_rd_ptr;
  wire [ASL_LANES-1:0] fbtx_tl_clr_valid;
  wire [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_tl_clr_metric;
  wire [ASL_LANES-1:0] fbtx_tl_clr_par;
  wire [ASL_CTB_BANKS-1:0] fbtx_tl_ptr_wen;
  wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  wire [ASL_CTB_BANKS*ASL_PW_PICK_W-1:0] fbtx_tl_ptr_value;
  wire [2:0] ctb_tl_drop_count;
  wire [ASL_LANES-1:0] fbtx_ev_pick;
  wire [ASL_LANES-1:0] fbtx_ev_changed;
  wire [ASL_LANES-1:0] fbtx_ev_refresh;
  wire [ASL_LANES-1:0] fbtx_ev_perr;
  wire chg_ev_commit_wait;

  wire [ASL_LANES*ASL_LEV_W-1:0] lane_events;
  wire [ASL_LANES*ASL_LEN_W-1:0] lane_bytes;

  // adaptive gap
  wire csr_skew_en;
  wire csr_adapt_en;
  wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  wire csr_shift_change;
  wire [ASL_STAMP_EVERY_W-1:0] csr_stamp_every;
  wire [ASL_SKEW_WINDOW_W-1:0] csr_skew_window;
  wire [ASL_SKEW_CLASSES_W-1:0] csr_skew_classes;
  wire [ASL_SKEW_AGE_W-1:0] csr_skew_age;
  wire [ASL_TS_W-1:0] csr_gap_min;
  wire [ASL_TS_W-1:0] csr_gap_margin;
  wire [ASL_PATH_CLASS_W-1:0] csr_path_class;
  wire [ASL_LEAF_W-1:0] csr_skew_leaf;
  wire csr_info_rd;
  wire [ASL_STAMP_W-1:0] age_stamp;
  wire [ASL_STAMP_W-1:0] age_dec_stamp;
  wire age_win_step;
  wire [ASL_SKEW_WNUM_W-1:0] age_win_num;
  wire age_tbl_clear;
  wire [ASL_LANES-1:0] fbrx_st_valid;
  wire [ASL_LANES-1:0] fbrx_rp_valid;
  wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;
  wire skew_res_valid;
  wire [ASL_LEAF_W-1:0] skew_res_leaf;
  wire [ASL_SKEW_W-1:0] skew_res_value;
  wire [ASL_STAMP_SHIFT_W-1:0] skew_res_shift;
  wire skew_ev_sample;
  wire [2:0] skew_ev_skip;
  wire skew_ev_result;
  wire skew_ev_perr;
  wire ctb_ev_lost;
  wire [ASL_CTB_BANKS-1:0] fbtx_tl_pend_clr;
  wire [ASL_LANES-1:0] fbtx_ev_stamp;
  wire [ASL_LANES-1:0] fbtx_ev_report;
  wire [ASL_LANES-1:0] fbtx_ev_rperr;
  wire [ASL_LANES*ASL_LEAF_W-1:0] lane_leaf_s1;
  wire [ASL_LANES-1:0] gap_use_s3;
  wire [ASL_LANES*ASL_TS_W-1:0] gap_value_s3;
  wire [31:0] gap_info;
  wire [2:0] gap_ev_drop;

  // ---------------------------------------------------------------- registers
  wire rst_csr_n;

  asl_rst_pipe u_rst_pipe_csr (
      .clk      (clk),
      .rst_in_n (rst_sync_n),
      .rst_out_n(rst_csr_n)
  );

  asl_csr #(
      .ASL_CONG   (ASL_CONG),
      .ASL_FLOWLET(ASL_FLOWLET)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_csr_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .irq             (irq),
      .csr_cong_en_lane(csr_cong_en_lane),
      .csr_leaf_id     (csr_leaf_id),
      .csr_seed0       (csr_seed0),
      .csr_seed1       (csr_seed1),
      .csr_clk_period  (csr_clk_period),
      .csr_quantum     (csr_quantum),
      .csr_gap         (csr_gap),
      .csr_gap_lane    (csr_gap_lane),
      .csr_admin_down  (csr_admin_down),
      .csr_dre_shift   (csr_dre_shift),
      .csr_dre_thr     (csr_dre_thr),
      .csr_speed       (csr_speed),
      .csr_age_period  (csr_age_period),
      .csr_weight      (csr_weight),
      .csr_weight_wr   (csr_weight_wr),
      .csr_skew_en     (csr_skew_en),
      .csr_adapt_en    (csr_adapt_en),
      .csr_stamp_shift (csr_stamp_shift),
      .csr_shift_change(csr_shift_change),
      .csr_stamp_every (csr_stamp_every),
      .csr_skew_window (csr_skew_window),
      .csr_skew_classes(csr_skew_classes),
      .csr_skew_age    (csr_skew_age),
      .csr_gap_min     (csr_gap_min),
      .csr_gap_margin  (csr_gap_margin),
      .csr_path_class  (csr_path_class),
      .csr_skew_leaf   (csr_skew_leaf),
      .csr_info_rd     (csr_info_rd),
      .gap_info        (gap_info),
      .csr_flush       (csr_flush),
      .csr_win_req     (csr_win_req),
      .csr_win_write   (csr_win_write),
      .csr_win_group   (csr_win_group),
      .csr_win_quad    (csr_win_quad),
      .csr_win_wdata   (csr_win_wdata),
      .csr_win_strb    (csr_win_strb),
      .chg_win_ack     (chg_win_ack),
      .chg_win_rdata   (chg_win_rdata),
      .csr_commit_req  (csr_commit_req),
      .csr_commit_op   (csr_commit_op),
      .csr_commit_group(csr_commit_group),
      .chg_commit_busy (chg_commit_busy),
      .chg_grp_valid   (chg_grp_valid),
      .chg_ev_commit   (chg_ev_commit),
      .age_init_busy   (age_init_busy),
      .age_window      (age_window),
      .age_ev_init_done(age_ev_init_done),
      .lane_events     (lane_events),
      .lane_bytes      (lane_bytes),
      .flt_events      (flt_events),
      .flt_wr_count    (flt_wr_count),
      .sel_tile_use    (sel_tile_use),
      .sel_tile_rsv    (sel_tile_rsv),
      .sel_rd_en_s9    (sel_rd_en_s9),
      .ctb_perr_count  (ctb_perr_count),
      .ctb_drop_count  (ctb_drop_count),
      .ctb_ev_scrub_ovr(ctb_ev_scrub_ovr),
      .fbrx_ev_bad     (fbrx_ev_bad),
      .fbrx_ev_arrival (fbrx_ev_arrival),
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

  // ---------------------------------------------------------------- timebase and init
  wire rst_age_n;

  asl_rst_pipe u_rst_pipe_age (
      .clk      (clk),
      .rst_in_n (rst_sync_n),
      .rst_out_n(rst_age_n)
  );

  asl_age u_age (
      .clk             (clk),
      .rst_n           (rst_age_n),
      .csr_clk_period  (csr_clk_period),
      .csr_quantum     (csr_quantum),
      .csr_gap         (csr_gap),
      .csr_age_period  (csr_age_period),
      .csr_flush       (csr_flush),
      .csr_stamp_shift (csr_stamp_shift),
      .csr_skew_window (csr_skew_window),
      .age_now_q       (age_now_q),
      .age_init_busy   (age_init_busy),
      .age_window      (age_window),
      .age_seed_load   (age_seed_load),
      .age_clr_en      (age_clr_en),
      .age_clr_row     (age_clr_row),
      .age_clr_lane    (age_clr_lane),
      .age_clr_bank    (age_clr_bank),
      .age_clr_lane_row(age_clr_lane_row),
      .age_rmt_epoch   (age_rmt_epoch),
      .age_ev_init_done(age_ev_init_done),
      .age_stamp       (age_stamp),
      .age_dec_stamp   (age_dec_stamp),
      .age_win_step    (age_win_step),
      .age_win_num     (age_win_num),
      .age_tbl_clear   (age_tbl_clear)
  );

  // Every lane shows the stamp of its descriptor's cycle, the same for all.
  assign dec_stamp = {ASL_LANES{age_dec_stamp}};

  // ---------------------------------------------------------------- hashes
  wire rst_hash_n;

  asl_rst_pipe u_rst_pipe_hash (
      .clk      (clk),
      .rst_in_n (rst_sync_n),
      .rst_out_n(rst_hash_n)
  );

  asl_hash u_hash (
      .clk          (clk),
      .rst_n        (rst_hash_n),
      .csr_seed0    (csr_seed0),
      .csr_seed1    (csr_seed1),
      .age_seed_load(age_seed_load),
      .lane_valid_s1(lane_valid_s1),
      .lane_key_s1  (lane_key_s1),
      .hash_h0_s3   (hash_h0_s3),
      .hash_h1_s3   (hash_h1_s3)
  );

  // ---------------------------------------------------------------- group tables
  wire rst_chg_n;

  asl_rst_pipe u_rst_pipe_chg (
      .clk      (clk),
      .rst_in_n (rst_sync_n),
      .rst_out_n(rst_chg_n)
  );

  asl_chg u_chg (
      .clk              (clk),
      .rst_n            (rst_chg_n),
      .uplink_up        (uplink_up),
      .csr_admin_down   (csr_admin_down),
      .csr_weight       (csr_weight),
      .csr_weight_wr    (csr_weight_wr),
      .chg_weight_s12   (chg_weight_s12),
      .lane_mem_valid_s8(lane_mem_valid_s8),
      .lane_group_s8    (lane_group_s8),
      .lane_slot_s8     (lane_slot_s8),
      .lane_div_s8      (lane_div_s8),
      .chg_live_s10     (chg_live_s10),
      .chg_mask_s15     (chg_mask_s15),
      .chg_hash_path_s15(chg_hash_path_s15),
      .chg_hash_kind_s15(chg_hash_kind_s15),
      .chg_grp_ok_s15   (chg_grp_ok_s15),
      .chg_walk_s15     (chg_walk_s15),
      .flt_settled      (flt_settled),
      .csr_win_req      (csr_win_req),
      .csr_win_write    (csr_win_write),
      .csr_win_group    (csr_win_group),
      .csr_win_quad     (csr_win_quad),
      .csr_win_wdata    (csr_win_wdata),
      .csr_win_strb     (csr_win_strb),
      .chg_win_ack      (chg_win_ack),
      .chg_win_rdata    (chg_win_rdata),
      .csr_commit_req   (csr_commit_req),
      .csr_commit_op    (csr_commit_op),
      .csr_commit_group (csr_commit_group),
      .chg_commit_busy  (chg_commit_busy),
      .chg_grp_valid    (chg_grp_valid),
      .chg_ev_commit    (chg_ev_commit),
      .chg_ev_commit_wait(chg_ev_commit_wait)
  );

  // ---------------------------------------------------------------- lanes
  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      wire rst_lane_n;

      asl_rst_pipe u_rst_pipe_lane (
          .clk      (clk),
          .rst_in_n (rst_sync_n),
          .rst_out_n(rst_lane_n)
      );

      asl_lane #(
          .ASL_CONG   (ASL_CONG),
          .ASL_FLOWLET(ASL_FLOWLET)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_lane_n),
          .desc_valid       (desc_valid[lane]),
          .desc_key         (desc_key[lane*ASL_KEY_W+:ASL_KEY_W]),
          .desc_group       (desc_group[lane*ASL_GROUP_W+:ASL_GROUP_W]),
          .desc_leaf        (desc_leaf[lane*ASL_LEAF_W+:ASL_LEAF_W]),
          .desc_len         (desc_len[lane*ASL_LEN_W+:ASL_LEN_W]),
          .lane_valid_s1    (lane_valid_s1[lane]),
          .lane_key_s1      (lane_key_s1[lane*ASL_KEY_W+:ASL_KEY_W]),
          .lane_leaf_s1     (lane_leaf_s1[lane*ASL_LEAF_W+:ASL_LEAF_W]),
          .hash_h0_s3       (hash_h0_s3[lane*ASL_HASH_W+:ASL_HASH_W]),
          .hash_h1_s3       (hash_h1_s3[lane*ASL_HASH_W+:ASL_HASH_W]),
          .age_now_q        (age_now_q),
          .age_init_busy    (age_init_busy),
          .age_window       (age_window),
          .csr_gap          (csr_gap_lane[lane*ASL_TS_W+:ASL_TS_W]),
          .gap_use_s3       (gap_use_s3[lane]),
          .gap_value_s3     (gap_value_s3[lane*ASL_TS_W+:ASL_TS_W]),
          .csr_cong_en      (csr_cong_en_lane[lane]),
          .uplink_up        (uplink_up),
          .csr_admin_down   (csr_admin_down),
          .lane_flt_valid_s3(lane_flt_valid_s3[lane]),
          .lane_index_s3    (lane_index_s3[lane*ASL_FLT_INDEX_W+:ASL_FLT_INDEX_W]),
          .flt_entry_s7     (flt_entry_s7[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
          .flt_match_s7     (flt_match_s7[lane]),
          .flt_entry_s8     (flt_entry_s8[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
          .flt_dep_s8       (flt_dep_s8[lane]),
          .flt_cover_s8     (flt_cover_s8[lane]),
          .flt_mark_s8      (flt_mark_s8[lane]),
          .flt_run_age_s8   (flt_run_age_s8[lane*ASL_TS_W+:ASL_TS_W]),
          .flt_run_s8       (flt_run_s8[lane]),
          .flt_entry_s14    (flt_entry_s14[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
          .flt_match_s14    (flt_match_s14[lane]),
          .flt_entry_s15    (flt_entry_s15[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
          .flt_match_s15    (flt_match_s15[lane]),
          .lane_wr_v_s16    (lane_wr_v_s16[lane]),
          .lane_wr_hit_s16  (lane_wr_hit_s16[lane]),
          .lane_wr_entry_s16(lane_wr_entry_s16[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
          .lane_wr_ts_s16   (lane_wr_ts_s16[lane*ASL_TS_W+:ASL_TS_W]),
          .lane_mem_valid_s8(lane_mem_valid_s8[lane]),
          .lane_group_s8    (lane_group_s8[lane*ASL_GROUP_W+:ASL_GROUP_W]),
          .lane_slot_s8     (lane_slot_s8[lane*ASL_SLOT_W+:ASL_SLOT_W]),
          .lane_div_s8      (lane_div_s8[lane*ASL_DIV_W+:ASL_DIV_W]),
          .chg_walk_s15     (chg_walk_s15[lane*ASL_UPLINKS+:ASL_UPLINKS]),
          .chg_mask_s15     (chg_mask_s15[lane*ASL_UPLINKS+:ASL_UPLINKS]),
          .chg_hash_path_s15(chg_hash_path_s15[lane*ASL_UPLINK_W+:ASL_UPLINK_W]),
          .chg_hash_kind_s15(chg_hash_kind_s15[lane*ASL_KIND_W+:ASL_KIND_W]),
          .chg_grp_ok_s15   (chg_grp_ok_s15[lane]),
          .lane_tile_req_s9 (lane_tile_req_s9[lane]),
          .lane_leaf_s9     (lane_leaf_s9[lane*ASL_LEAF_W+:ASL_LEAF_W]),
          .sel_grant_s9     (sel_grant_s9[lane]),
          .sel_found_s15    (sel_found_s15[lane]),
          .sel_path_s15     (sel_path_s15[lane*ASL_UPLINK_W+:ASL_UPLINK_W]),
          .dec_valid        (dec_valid[lane]),
          .dec_uplink       (dec_uplink[lane*ASL_UPLINK_W+:ASL_UPLINK_W]),
          .dec_kind         (dec_kind[lane*ASL_KIND_W+:ASL_KIND_W]),
          .lane_events      (lane_events[lane*ASL_LEV_W+:ASL_LEV_W]),
          .lane_bytes       (lane_bytes[lane*ASL_LEN_W+:ASL_LEN_W])
      );

      if (ASL_FLOWLET != 0) begin : g_flt
        wire rst_flt_n;

        asl_rst_pipe u_rst_pipe_flt (
            .clk      (clk),
            .rst_in_n (rst_sync_n),
            .rst_out_n(rst_flt_n)
        );

        asl_flt u_flt (
            .clk              (clk),
            .rst_n            (rst_flt_n),
            .lane_flt_valid_s3(lane_flt_valid_s3[lane]),
            .lane_index_s3    (lane_index_s3[lane*ASL_FLT_INDEX_W+:ASL_FLT_INDEX_W]),
            .flt_entry_s7     (flt_entry_s7[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
            .flt_match_s7     (flt_match_s7[lane]),
            .flt_entry_s8     (flt_entry_s8[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
            .flt_dep_s8       (flt_dep_s8[lane]),
            .flt_cover_s8     (flt_cover_s8[lane]),
            .flt_mark_s8      (flt_mark_s8[lane]),
            .flt_run_age_s8   (flt_run_age_s8[lane*ASL_TS_W+:ASL_TS_W]),
            .flt_run_s8       (flt_run_s8[lane]),
            .flt_entry_s14    (flt_entry_s14[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
            .flt_match_s14    (flt_match_s14[lane]),
            .flt_entry_s15    (flt_entry_s15[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
            .flt_match_s15    (flt_match_s15[lane]),
            .lane_wr_v_s16    (lane_wr_v_s16[lane]),
            .lane_wr_hit_s16  (lane_wr_hit_s16[lane]),
            .lane_wr_entry_s16(lane_wr_entry_s16[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]),
            .lane_wr_ts_s16   (lane_wr_ts_s16[lane*ASL_TS_W+:ASL_TS_W]),
            .age_now_q        (age_now_q),
            .csr_gap          (csr_gap_lane[lane*ASL_TS_W+:ASL_TS_W]),
            .age_clr_en       (age_clr_lane[lane]),
            .age_clr_bank     (age_clr_bank[lane*ASL_FLT_BANKS+:ASL_FLT_BANKS]),
            .age_clr_row      (age_clr_lane_row[lane*ASL_FLT_ROW_W+:ASL_FLT_ROW_W]),
            .flt_settled      (flt_settled[lane]),
            .flt_events       (flt_events[lane*ASL_FEV_W+:ASL_FEV_W]),
            .flt_wr_count     (flt_wr_count[lane*ASL_FLT_WCNT_W+:ASL_FLT_WCNT_W])
        );
      end else begin : g_no_flt
        wire unused_flt = ^{
          lane_flt_valid_s3[lane],
          lane_index_s3[lane*ASL_FLT_INDEX_W+:ASL_FLT_INDEX_W],
          lane_wr_v_s16[lane],
          lane_wr_hit_s16[lane],
          lane_wr_entry_s16[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W],
          lane_wr_ts_s16[lane*ASL_TS_W+:ASL_TS_W]
        };

        assign flt_entry_s7[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]  = {ASL_ENT_DATA_W{1'b0}};
        assign flt_match_s7[lane]                                 = 1'b0;
        assign flt_entry_s8[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W]  = {ASL_ENT_DATA_W{1'b0}};
        assign flt_dep_s8[lane]                                   = 1'b0;
        assign flt_cover_s8[lane]                                 = 1'b1;
        assign flt_mark_s8[lane]                                  = 1'b0;
        assign flt_run_age_s8[lane*ASL_TS_W+:ASL_TS_W]            = {ASL_TS_W{1'b0}};
        assign flt_run_s8[lane]                                   = 1'b0;
        assign flt_entry_s14[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W] = {ASL_ENT_DATA_W{1'b0}};
        assign flt_match_s14[lane]                                = 1'b0;
        assign flt_entry_s15[lane*ASL_ENT_DATA_W+:ASL_ENT_DATA_W] = {ASL_ENT_DATA_W{1'b0}};
        assign flt_match_s15[lane]                                = 1'b0;
        assign flt_settled[lane]                                  = 1'b1;
        assign flt_events[lane*ASL_FEV_W+:ASL_FEV_W]              = {ASL_FEV_W{1'b0}};
        assign flt_wr_count[lane*ASL_FLT_WCNT_W+:ASL_FLT_WCNT_W]  = {ASL_FLT_WCNT_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------- congestion units
  generate
    if (ASL_CONG != 0) begin : g_cong
      wire rst_dre_n;

      asl_rst_pipe u_rst_pipe_dre (
          .clk      (clk),
          .rst_in_n (rst_sync_n),
          .rst_out_n(rst_dre_n)
      );

      asl_dre u_dre (
          .clk          (clk),
          .rst_n        (rst_dre_n),
          .tx_valid     (tx_valid),
          .tx_uplink    (tx_uplink),
          .tx_bytes     (tx_bytes),
          .csr_dre_shift(csr_dre_shift),
          .csr_dre_thr  (csr_dre_thr),
          .csr_speed    (csr_speed),
          .dre_metric   (dre_metric)
      );

      wire rst_fbrx_n;

      asl_rst_pipe u_rst_pipe_fbrx (
          .clk      (clk),
          .rst_in_n (rst_sync_n),
          .rst_out_n(rst_fbrx_n)
      );

      asl_fbrx u_fbrx (
          .clk            (clk),
          .rst_n          (rst_fbrx_n),
          .arr_valid      (arr_valid),
          .arr_shim       (arr_shim),
          .fbrx_fl_valid  (fbrx_fl_valid),
          .fbrx_fl_leaf   (fbrx_fl_leaf),
          .fbrx_fl_tag    (fbrx_fl_tag),
          .fbrx_fl_metric (fbrx_fl_metric),
          .fbrx_tl_valid  (fbrx_tl_valid),
          .fbrx_tl_leaf   (fbrx_tl_leaf),
          .fbrx_tl_tag    (fbrx_tl_tag),
          .fbrx_tl_metric (fbrx_tl_metric),
          .fbrx_st_valid  (fbrx_st_valid),
          .fbrx_rp_valid  (fbrx_rp_valid),
          .fbrx_payload   (fbrx_payload),
          .fbrx_ev_bad    (fbrx_ev_bad),
          .fbrx_ev_arrival(fbrx_ev_arrival)
      );

      wire rst_ctb_n;

      asl_rst_pipe u_rst_pipe_ctb (
          .clk      (clk),
          .rst_in_n (rst_sync_n),
          .rst_out_n(rst_ctb_n)
      );

      asl_ctb u_ctb (
          .clk             (clk),
          .rst_n           (rst_ctb_n),
          .fbrx_fl_valid   (fbrx_fl_valid),
          .fbrx_fl_leaf    (fbrx_fl_leaf),
          .fbrx_fl_tag     (fbrx_fl_tag),
          .fbrx_fl_metric  (fbrx_fl_metric),
          .fbrx_tl_valid   (fbrx_tl_valid),
          .fbrx_tl_leaf    (fbrx_tl_leaf),
          .fbrx_tl_tag     (fbrx_tl_tag),
          .fbrx_tl_metric  (fbrx_tl_metric),
          .sel_rd_en_s9    (sel_rd_en_s9),
          .sel_rd_leaf_s9  (sel_rd_leaf_s9),
          .ctb_row_s10     (ctb_row_s10),
          .age_rmt_epoch   (age_rmt_epoch),
          .age_clr_en      (age_clr_en),
          .age_clr_row     (age_clr_row),
          .ctb_perr_count  (ctb_perr_count),
          .ctb_drop_count  (ctb_drop_count),
          .ctb_ev_scrub_ovr(ctb_ev_scrub_ovr),
          .ctb_tl_clr_q      (ctb_tl_clr_q),
          .fbtx_tl_rd_en     (fbtx_tl_rd_en),
          .fbtx_tl_rd_row    (fbtx_tl_rd_row),
          .ctb_tl_rd_data    (ctb_tl_rd_data),
          .ctb_tl_rd_ptr     (ctb_tl_rd_ptr),
          .fbtx_tl_clr_valid (fbtx_tl_clr_valid),
          .fbtx_tl_clr_leaf  (fbtx_tl_clr_leaf),
          .fbtx_tl_clr_tag   (fbtx_tl_clr_tag),
          .fbtx_tl_clr_metric(fbtx_tl_clr_metric),
          .fbtx_tl_clr_par   (fbtx_tl_clr_par),
          .fbtx_tl_ptr_wen   (fbtx_tl_ptr_wen),
          .fbtx_tl_ptr_row   (fbtx_tl_ptr_row),
          .fbtx_tl_ptr_value (fbtx_tl_ptr_value),
          .fbtx_tl_pend_clr  (fbtx_tl_pend_clr),
          .skew_res_valid    (skew_res_valid),
          .skew_res_leaf     (skew_res_leaf),
          .skew_res_value    (skew_res_value),
          .skew_res_shift    (skew_res_shift),
          .ctb_ev_lost       (ctb_ev_lost),
          .ctb_tl_drop_count (ctb_tl_drop_count)
      );

      wire rst_skew_n;

      asl_rst_pipe u_rst_pipe_skew (
          .clk      (clk),
          .rst_in_n (rst_sync_n),
          .rst_out_n(rst_skew_n)
      );

      asl_skew u_skew (
          .clk             (clk),
          .rst_n           (rst_skew_n),
          .csr_skew_en     (csr_skew_en),
          .csr_stamp_shift (csr_stamp_shift),
          .csr_skew_classes(csr_skew_classes),
          .csr_path_class  (csr_path_class),
          .age_stamp       (age_stamp),
          .age_win_num     (age_win_num),
          .age_tbl_clear   (age_tbl_clear),
          .fbrx_st_valid   (fbrx_st_valid),
          .fbrx_tl_leaf    (fbrx_tl_leaf),
          .fbrx_tl_tag     (fbrx_tl_tag),
          .fbrx_payload    (fbrx_payload),
          .skew_res_valid  (skew_res_valid),
          .skew_res_leaf   (skew_res_leaf),
          .skew_res_value  (skew_res_value),
          .skew_res_shift  (skew_res_shift),
          .skew_ev_sample  (skew_ev_sample),
          .skew_ev_skip    (skew_ev_skip),
          .skew_ev_result  (skew_ev_result),
          .skew_ev_perr    (skew_ev_perr)
      );

      wire rst_gap_n;

      asl_rst_pipe u_rst_pipe_gap (
          .clk      (clk),
          .rst_in_n (rst_sync_n),
          .rst_out_n(rst_gap_n)
      );

      asl_gap u_gap (
          .clk             (clk),
          .rst_n           (rst_gap_n),
          .fbrx_rp_valid   (fbrx_rp_valid),
          .fbrx_tl_leaf    (fbrx_tl_leaf),
          .fbrx_payload    (fbrx_payload),
          .age_win_step    (age_win_step),
          .age_seed_load   (age_seed_load),
          .csr_adapt_en    (csr_adapt_en),
          .csr_stamp_shift (csr_stamp_shift),
          .csr_shift_change(csr_shift_change),
          .csr_skew_age    (csr_skew_age),
          .csr_gap         (csr_gap),
          .csr_gap_min     (csr_gap_min),
          .csr_gap_margin  (csr_gap_margin),
          .csr_skew_leaf   (csr_skew_leaf),
          .csr_info_rd     (csr_info_rd),
          .lane_valid_s1   (lane_valid_s1),
          .lane_leaf_s1    (lane_leaf_s1),
          .gap_use_s3      (gap_use_s3),
          .gap_value_s3    (gap_value_s3),
          .gap_info        (gap_info),
          .gap_ev_drop     (gap_ev_drop)
      );

      wire rst_sel_n;

      asl_rst_pipe u_rst_pipe_sel (
          .clk      (clk),
          .rst_in_n (rst_sync_n),
          .rst_out_n(rst_sel_n)
      );

      asl_sel u_sel (
          .clk             (clk),
          .rst_n           (rst_sel_n),
          .lane_tile_req_s9(lane_tile_req_s9),
          .lane_leaf_s9    (lane_leaf_s9),
          .lane_group_s8   (lane_group_s8),
          .sel_grant_s9    (sel_grant_s9),
          .chg_live_s10    (chg_live_s10),
          .chg_weight_s12  (chg_weight_s12),
          .dre_metric      (dre_metric),
          .sel_rd_en_s9    (sel_rd_en_s9),
          .sel_rd_leaf_s9  (sel_rd_leaf_s9),
          .ctb_row_s10     (ctb_row_s10),
          .sel_found_s15   (sel_found_s15),
          .sel_path_s15    (sel_path_s15),
          .sel_tile_use    (sel_tile_use),
          .sel_tile_rsv    (sel_tile_rsv)
      );
    end else begin : g_no_cong
      wire unused_cong = ^{
        tx_valid,
        tx_uplink,
        tx_bytes,
        arr_valid,
        arr_shim,
        csr_dre_shift,
        csr_dre_thr,
        csr_speed,
        age_clr_en,
        age_clr_row,
        age_rmt_epoch,
        chg_live_s10,
        chg_weight_s12,
        lane_tile_req_s9,
        lane_leaf_s9,
        sel_rd_leaf_s9,
        ctb_row_s10,
        fbrx_fl_valid,
        fbrx_fl_leaf,
        fbrx_fl_tag,
        fbrx_fl_metric,
        fbrx_tl_valid,
        fbrx_tl_leaf,
        fbrx_tl_tag,
        fbrx_tl_metric,
        fbtx_tl_rd_en,
        fbtx_tl_rd_row,
        fbtx_tl_clr_valid,
        fbtx_tl_clr_leaf,
        fbtx_tl_clr_tag,
        fbtx_tl_clr_metric,
        fbtx_tl_clr_par,
        fbtx_tl_ptr_wen,
        fbtx_tl_ptr_row,
        fbtx_tl_ptr_value,
        fbtx_tl_pend_clr,
        csr_skew_en,
        csr_adapt_en,
        csr_shift_change,
        csr_skew_classes,
        csr_skew_age,
        csr_gap_min,
        csr_gap_margin,
        csr_path_class,
        csr_skew_leaf,
        csr_info_rd,
        age_stamp,
        age_win_step,
        age_win_num,
        age_tbl_clear,
        lane_leaf_s1,
        fbrx_st_valid,
        fbrx_payload,
        skew_res_valid,
        skew_res_leaf,
        skew_res_value,
        skew_res_shift
      };

      assign dre_metric       = {ASL_UPLINKS * ASL_METRIC_W{1'b0}};
      assign sel_grant_s9     = {ASL_LANES{1'b0}};
      assign sel_found_s15    = {ASL_LANES{1'b0}};
      assign sel_path_s15     = {ASL_LANES * ASL_UPLINK_W{1'b0}};
      assign sel_tile_use     = {ASL_TILES{1'b0}};
      assign sel_tile_rsv     = 1'b0;
      assign sel_rd_en_s9     = {ASL_TILES{1'b0}};
      assign sel_rd_leaf_s9   = {ASL_TILES * ASL_LEAF_W{1'b0}};
      assign ctb_row_s10      = {ASL_TILES * ASL_UPLINKS * ASL_METRIC_W{1'b0}};
      assign ctb_perr_count   = 2'd0;
      assign ctb_drop_count   = 3'd0;
      assign ctb_ev_scrub_ovr = 1'b0;
      assign fbrx_fl_valid    = {ASL_LANES{1'b0}};
      assign fbrx_fl_leaf     = {ASL_LANES * ASL_LEAF_W{1'b0}};
      assign fbrx_fl_tag      = {ASL_LANES * ASL_UPLINK_W{1'b0}};
      assign fbrx_fl_metric   = {ASL_LANES * ASL_METRIC_W{1'b0}};
      assign fbrx_tl_valid    = {ASL_LANES{1'b0}};
      assign fbrx_tl_leaf     = {ASL_LANES * ASL_LEAF_W{1'b0}};
      assign fbrx_tl_tag      = {ASL_LANES * ASL_UPLINK_W{1'b0}};
      assign fbrx_tl_metric   = {ASL_LANES * ASL_METRIC_W{1'b0}};
      assign fbrx_ev_bad      = {ASL_LANES{1'b0}};
      assign fbrx_ev_arrival  = {ASL_LANES{1'b0}};
      assign ctb_tl_clr_q      = 1'b0;
      assign ctb_tl_rd_data    = {ASL_CTB_BANKS * ASL_TL_LEAF_W{1'b0}};
      assign ctb_tl_rd_ptr     = {ASL_CTB_BANKS * ASL_PW_W{1'b0}};
      assign ctb_tl_drop_count = 3'd0;
      assign fbrx_st_valid     = {ASL_LANES{1'b0}};
      assign fbrx_rp_valid     = {ASL_LANES{1'b0}};
      assign fbrx_payload      = {ASL_LANES * ASL_SHIM_PAY_W{1'b0}};
      assign skew_res_valid    = 1'b0;
      assign skew_res_leaf     = {ASL_LEAF_W{1'b0}};
      assign skew_res_value    = {ASL_SKEW_W{1'b0}};
      assign skew_res_shift    = {ASL_STAMP_SHIFT_W{1'b0}};
      assign skew_ev_sample    = 1'b0;
      assign skew_ev_skip      = 3'd0;
      assign skew_ev_result    = 1'b0;
      assign skew_ev_perr      = 1'b0;
      assign ctb_ev_lost       = 1'b0;
      assign gap_use_s3        = {ASL_LANES{1'b0}};
      assign gap_value_s3      = {ASL_LANES * ASL_TS_W{1'b0}};
      assign gap_info          = 32'd0;
      assign gap_ev_drop       = 3'd0;
    end
  endgenerate

  // Without flowlets nothing reads the clear copies of the lanes.
  generate
    if (ASL_FLOWLET == 0) begin : g_no_clear
      wire unused_clear = ^{age_clr_lane, age_clr_bank, age_clr_lane_row};
    end
  endgenerate

  // ---------------------------------------------------------------- feedback picks
  wire rst_fbtx_n;

  asl_rst_pipe u_rst_pipe_fbtx (
      .clk      (clk),
      .rst_in_n (rst_sync_n),
      .rst_out_n(rst_fbtx_n)
  );

  asl_fbtx #(
      .PICK_TABLE(ASL_CONG)
  ) u_fbtx (
      .clk               (clk),
      .rst_n             (rst_fbtx_n),
      .pick_valid        (pick_valid),
      .pick_ready        (pick_ready),
      .pick_leaf         (pick_leaf),
      .pick_uplink       (pick_uplink),
      .pick_stamp        (pick_stamp),
      .rsp_valid         (rsp_valid),
      .rsp_shim          (rsp_shim),
      .csr_leaf_id       (csr_leaf_id),
      .dre_metric        (dre_metric),
      .csr_skew_en       (csr_skew_en),
      .csr_stamp_every   (csr_stamp_every),
      .csr_stamp_shift   (csr_stamp_shift),
      .ctb_tl_clr_q      (ctb_tl_clr_q),
      .fbtx_tl_rd_en     (fbtx_tl_rd_en),
      .fbtx_tl_rd_row    (fbtx_tl_rd_row),
      .ctb_tl_rd_data    (ctb_tl_rd_data),
      .ctb_tl_rd_ptr     (ctb_tl_rd_ptr),
      .fbtx_tl_clr_valid (fbtx_tl_clr_valid),
      .fbtx_tl_clr_leaf  (fbtx_tl_clr_leaf),
      .fbtx_tl_clr_tag   (fbtx_tl_clr_tag),
      .fbtx_tl_clr_metric(fbtx_tl_clr_metric),
      .fbtx_tl_clr_par   (fbtx_tl_clr_par),
      .fbtx_tl_ptr_wen   (fbtx_tl_ptr_wen),
      .fbtx_tl_ptr_row   (fbtx_tl_ptr_row),
      .fbtx_tl_ptr_value (fbtx_tl_ptr_value),
      .fbtx_tl_pend_clr  (fbtx_tl_pend_clr),
      .fbtx_ev_pick      (fbtx_ev_pick),
      .fbtx_ev_changed   (fbtx_ev_changed),
      .fbtx_ev_refresh   (fbtx_ev_refresh),
      .fbtx_ev_perr      (fbtx_ev_perr),
      .fbtx_ev_stamp     (fbtx_ev_stamp),
      .fbtx_ev_report    (fbtx_ev_report),
      .fbtx_ev_rperr     (fbtx_ev_rperr)
  );

endmodule
