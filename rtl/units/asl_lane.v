// ============================================================================
// asl_lane.v : per-lane decision pipeline
// ============================================================================

module asl_lane (
    clk,
    rst_n,
    desc_valid,
    desc_key,
    desc_group,
    desc_leaf,
    desc_len,
    lane_valid_s1,
    lane_key_s1,
    hash_h0_s3,
    hash_h1_s3,
    age_now_q,
    age_init_busy,
    age_window,
    csr_gap,
    csr_cong_en,
    chg_snap,
    lane_flt_valid_s3,
    lane_index_s3,
    flt_entry_s8,
    flt_dep_s8,
    flt_entry_s15,
    lane_wr_en_s15,
    lane_wr_entry_s15,
    lane_mem_valid_s8,
    lane_group_s8,
    lane_slot_s8,
    lane_div_s8,
    chg_live_s15,
    chg_mask_s15,
    chg_hash_path_s15,
    chg_hash_kind_s15,
    chg_grp_ok_s15,
    lane_tile_req_s8,
    lane_leaf_s8,
    sel_grant_s8,
    sel_found_s15,
    sel_path_s15,
    dec_valid,
    dec_uplink,
    dec_kind,
    lane_events,
    lane_bytes
);

  `include "asl_defs.vh"

  parameter ASL_CONG    = 1;
  parameter ASL_FLOWLET = 1;

  input wire clk;
  input wire rst_n;

  // descriptor pins
  input wire desc_valid;
  input wire [ASL_KEY_W-1:0] desc_key;
  input wire [ASL_GROUP_W-1:0] desc_group;
  input wire [ASL_LEAF_W-1:0] desc_leaf;
  input wire [ASL_LEN_W-1:0] desc_len;

  // hash
  output wire lane_valid_s1;
  output wire [ASL_KEY_W-1:0] lane_key_s1;
  input wire [ASL_HASH_W-1:0] hash_h0_s3;
  input wire [ASL_HASH_W-1:0] hash_h1_s3;

  // time, mode and status
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire age_init_busy;
  input wire age_window;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire csr_cong_en;
  input wire [ASL_UPLINKS-1:0] chg_snap;

  // flowlet store
  output wire lane_flt_valid_s3;
  output wire [ASL_FLT_INDEX_W-1:0] lane_index_s3;
  input wire [ASL_ENT_W-1:0] flt_entry_s8;
  input wire flt_dep_s8;
  input wire [ASL_ENT_W-1:0] flt_entry_s15;
  output wire lane_wr_en_s15;
  output wire [ASL_ENT_DATA_W-1:0] lane_wr_entry_s15;

  // member tables
  output wire lane_mem_valid_s8;
  output wire [ASL_GROUP_W-1:0] lane_group_s8;
  output wire [ASL_SLOT_W-1:0] lane_slot_s8;
  output wire [ASL_DIV_W-1:0] lane_div_s8;
  input wire [ASL_UPLINKS-1:0] chg_live_s15;
  input wire [ASL_UPLINKS-1:0] chg_mask_s15;
  input wire [ASL_UPLINK_W-1:0] chg_hash_path_s15;
  input wire [ASL_KIND_W-1:0] chg_hash_kind_s15;
  input wire chg_grp_ok_s15;

  // selector tiles
  output wire lane_tile_req_s8;
  output wire [ASL_LEAF_W-1:0] lane_leaf_s8;
  input wire sel_grant_s8;
  input wire sel_found_s15;
  input wire [ASL_UPLINK_W-1:0] sel_path_s15;

  // decision and events
  output wire dec_valid;
  output wire [ASL_UPLINK_W-1:0] dec_uplink;
  output wire [ASL_KIND_W-1:0] dec_kind;
  output wire [ASL_LEV_W-1:0] lane_events;
  output wire [ASL_LEN_W-1:0] lane_bytes;

  // STUB
  assign lane_valid_s1     = 1'b0;
  assign lane_key_s1       = {ASL_KEY_W{1'b0}};
  assign lane_flt_valid_s3 = 1'b0;
  assign lane_index_s3     = {ASL_FLT_INDEX_W{1'b0}};
  assign lane_wr_en_s15    = 1'b0;
  assign lane_wr_entry_s15 = {ASL_ENT_DATA_W{1'b0}};
  assign lane_mem_valid_s8 = 1'b0;
  assign lane_group_s8     = {ASL_GROUP_W{1'b0}};
  assign lane_slot_s8      = {ASL_SLOT_W{1'b0}};
  assign lane_div_s8       = {ASL_DIV_W{1'b0}};
  assign lane_tile_req_s8  = 1'b0;
  assign lane_leaf_s8      = {ASL_LEAF_W{1'b0}};
  assign dec_valid         = 1'b0;
  assign dec_uplink        = {ASL_UPLINK_W{1'b0}};
  assign dec_kind          = {ASL_KIND_W{1'b0}};
  assign lane_events       = {ASL_LEV_W{1'b0}};
  assign lane_bytes        = {ASL_LEN_W{1'b0}};

endmodule
