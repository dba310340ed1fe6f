// ============================================================================
// asl_lane_flt_pair.sv : one lane with its flowlet store, for unit tests
// ============================================================================

module asl_lane_flt_pair (
    clk,
    rst_n,
    desc_valid,
    desc_key,
    desc_group,
    desc_leaf,
    desc_len,
    lane_valid_s1,
    hash_h0_s3,
    hash_h1_s3,
    age_now_q,
    age_init_busy,
    age_window,
    csr_gap,
    gap_use_s3,
    gap_value_s3,
    csr_cong_en,
    uplink_up,
    csr_admin_down,
    age_clr_en,
    age_clr_row,
    chg_walk_s15,
    chg_mask_s15,
    chg_hash_path_s15,
    chg_hash_kind_s15,
    chg_grp_ok_s15,
    lane_tile_req_s9,
    sel_grant_s9,
    sel_found_s15,
    sel_path_s15,
    dec_valid,
    dec_uplink,
    dec_kind,
    lane_events,
    lane_wr_v_s16,
    lane_wr_hit_s16,
    lane_wr_entry_s16,
    lane_wr_ts_s16,
    flt_mark_s8,
    flt_run_s8,
    flt_run_age_s8,
    flt_events
);

  `include "asl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic desc_valid;
  input logic [ASL_KEY_W-1:0] desc_key;
  input logic [ASL_GROUP_W-1:0] desc_group;
  input logic [ASL_LEAF_W-1:0] desc_leaf;
  input logic [ASL_LEN_W-1:0] desc_len;
  output logic lane_valid_s1;
  input logic [ASL_HASH_W-1:0] hash_h0_s3;
  input logic [ASL_HASH_W-1:0] hash_h1_s3;
  input logic [ASL_TS_W-1:0] age_now_q;
  input logic age_init_busy;
  input logic age_window;
  input logic [ASL_TS_W-1:0] csr_gap;
  input logic gap_use_s3;
  input logic [ASL_TS_W-1:0] gap_value_s3;
  input logic csr_cong_en;
  input logic [ASL_UPLINKS-1:0] uplink_up;
  input logic [ASL_UPLINKS-1:0] csr_admin_down;
  input logic age_clr_en;
  input logic [ASL_FLT_ROW_W-1:0] age_clr_row;
  input logic [ASL_UPLINKS-1:0] chg_walk_s15;
  input logic [ASL_UPLINKS-1:0] chg_mask_s15;
  input logic [ASL_UPLINK_W-1:0] chg_hash_path_s15;
  input logic [ASL_KIND_W-1:0] chg_hash_kind_s15;
  input logic chg_grp_ok_s15;
  output logic lane_tile_req_s9;
  input logic sel_grant_s9;
  input logic sel_found_s15;
  input logic [ASL_UPLINK_W-1:0] sel_path_s15;
  output logic dec_valid;
  output logic [ASL_UPLINK_W-1:0] dec_uplink;
  output logic [ASL_KIND_W-1:0] dec_kind;
  output logic [ASL_LEV_W-1:0] lane_events;
  output logic lane_wr_v_s16;
  output logic lane_wr_hit_s16;
  output logic [ASL_ENT_DATA_W-1:0] lane_wr_entry_s16;
  output logic [ASL_TS_W-1:0] lane_wr_ts_s16;
  output logic flt_mark_s8;
  output logic flt_run_s8;
  output logic [ASL_TS_W-1:0] flt_run_age_s8;
  output logic [ASL_FEV_W-1:0] flt_events;

  // ---------------------------------------------------------------- lane to store
  logic                       lane_flt_valid_s3;
  logic [ASL_FLT_INDEX_W-1:0] lane_index_s3;
  logic [ ASL_ENT_DATA_W-1:0] flt_entry_s7;
  logic                       flt_match_s7;
  logic [ ASL_ENT_DATA_W-1:0] flt_entry_s8;
  logic                       flt_dep_s8;
  logic                       flt_cover_s8;
  logic [ ASL_ENT_DATA_W-1:0] flt_entry_s14;
  logic                       flt_match_s14;
  logic [ ASL_ENT_DATA_W-1:0] flt_entry_s15;
  logic                       flt_match_s15;

  // ---------------------------------------------------------------- unused outputs
  logic [      ASL_KEY_W-1:0] lane_key_s1;
  logic [     ASL_LEAF_W-1:0] lane_leaf_s1;
  logic                       lane_mem_valid_s8;
  logic [    ASL_GROUP_W-1:0] lane_group_s8;
  logic [     ASL_SLOT_W-1:0] lane_slot_s8;
  logic [      ASL_DIV_W-1:0] lane_div_s8;
  logic [     ASL_LEAF_W-1:0] lane_leaf_s9;
  logic [      ASL_LEN_W-1:0] lane_bytes;
  logic [ ASL_FLT_WCNT_W-1:0] flt_wr_count;

  asl_lane u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_valid       (desc_valid),
      .desc_key         (desc_key),
      .desc_group       (desc_group),
      .desc_leaf        (desc_leaf),
      .desc_len         (desc_len),
      .lane_valid_s1    (lane_valid_s1),
      .lane_key_s1      (lane_key_s1),
      .lane_leaf_s1     (lane_leaf_s1),
      .hash_h0_s3       (hash_h0_s3),
      .hash_h1_s3       (hash_h1_s3),
      .age_now_q        (age_now_q),
      .age_init_busy    (age_init_busy),
      .age_window       (age_window),
      .csr_gap          (csr_gap),
      .gap_use_s3       (gap_use_s3),
      .gap_value_s3     (gap_value_s3),
      .csr_cong_en      (csr_cong_en),
      .uplink_up        (uplink_up),
      .csr_admin_down   (csr_admin_down),
      .lane_flt_valid_s3(lane_flt_valid_s3),
      .lane_index_s3    (lane_index_s3),
      .flt_entry_s7     (flt_entry_s7),
      .flt_match_s7     (flt_match_s7),
      .flt_entry_s8     (flt_entry_s8),
      .flt_dep_s8       (flt_dep_s8),
      .flt_cover_s8     (flt_cover_s8),
      .flt_mark_s8      (flt_mark_s8),
      .flt_run_s8       (flt_run_s8),
      .flt_run_age_s8   (flt_run_age_s8),
      .flt_entry_s14    (flt_entry_s14),
      .flt_match_s14    (flt_match_s14),
      .flt_entry_s15    (flt_entry_s15),
      .flt_match_s15    (flt_match_s15),
      .lane_wr_v_s16    (lane_wr_v_s16),
      .lane_wr_hit_s16  (lane_wr_hit_s16),
      .lane_wr_entry_s16(lane_wr_entry_s16),
      .lane_wr_ts_s16   (lane_wr_ts_s16),
      .lane_mem_valid_s8(lane_mem_valid_s8),
      .lane_group_s8    (lane_group_s8),
      .lane_slot_s8     (lane_slot_s8),
      .lane_div_s8      (lane_div_s8),
      .chg_walk_s15     (chg_walk_s15),
      .chg_mask_s15     (chg_mask_s15),
      .chg_hash_path_s15(chg_hash_path_s15),
      .chg_hash_kind_s15(chg_hash_kind_s15),
      .chg_grp_ok_s15   (chg_grp_ok_s15),
      .lane_tile_req_s9 (lane_tile_req_s9),
      .lane_leaf_s9     (lane_leaf_s9),
      .sel_grant_s9     (sel_grant_s9),
      .sel_found_s15    (sel_found_s15),
      .sel_path_s15     (sel_path_s15),
      .dec_valid        (dec_valid),
      .dec_uplink       (dec_uplink),
      .dec_kind         (dec_kind),
      .lane_events      (lane_events),
      .lane_bytes       (lane_bytes)
  );

  asl_flt u_flt (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_flt_valid_s3(lane_flt_valid_s3),
      .lane_index_s3    (lane_index_s3),
      .flt_entry_s7     (flt_entry_s7),
      .flt_match_s7     (flt_match_s7),
      .flt_entry_s8     (flt_entry_s8),
      .flt_dep_s8       (flt_dep_s8),
      .flt_cover_s8     (flt_cover_s8),
      .flt_mark_s8      (flt_mark_s8),
      .flt_run_s8       (flt_run_s8),
      .flt_run_age_s8   (flt_run_age_s8),
      .flt_entry_s14    (flt_entry_s14),
      .flt_match_s14    (flt_match_s14),
      .flt_entry_s15    (flt_entry_s15),
      .flt_match_s15    (flt_match_s15),
      .lane_wr_v_s16    (lane_wr_v_s16),
      .lane_wr_hit_s16  (lane_wr_hit_s16),
      .lane_wr_entry_s16(lane_wr_entry_s16),
      .lane_wr_ts_s16   (lane_wr_ts_s16),
      .age_now_q        (age_now_q),
      .csr_gap          (csr_gap),
      .age_clr_en       (age_clr_en),
      .age_clr_bank     ({ASL_FLT_BANKS{age_clr_en}}),
      .age_clr_row      (age_clr_row),
      .flt_events       (flt_events),
      .flt_wr_count     (flt_wr_count)
  );

endmodule
