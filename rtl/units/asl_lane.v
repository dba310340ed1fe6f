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
    uplink_up,
    csr_admin_down,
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
    lane_tile_req_s9,
    lane_leaf_s9,
    sel_grant_s9,
    sel_found_s15,
    sel_path_s15,
    dec_valid,
    dec_uplink,
    dec_kind,
    lane_events,
    lane_bytes
);

  `include "asl_defs.vh"

  parameter ASL_CONG = 1;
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
  input wire [ASL_UPLINKS-1:0] uplink_up;
  input wire [ASL_UPLINKS-1:0] csr_admin_down;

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
  output wire lane_tile_req_s9;
  output wire [ASL_LEAF_W-1:0] lane_leaf_s9;
  input wire sel_grant_s9;
  input wire sel_found_s15;
  input wire [ASL_UPLINK_W-1:0] sel_path_s15;

  // decision and events
  output wire dec_valid;
  output wire [ASL_UPLINK_W-1:0] dec_uplink;
  output wire [ASL_KIND_W-1:0] dec_kind;
  output wire [ASL_LEV_W-1:0] lane_events;
  output wire [ASL_LEN_W-1:0] lane_bytes;

  // ---------------------------------------------------------------- stage valids
  // bit N is the descriptor valid of stage sN, bit 16 drives dec_valid
  reg [ASL_LATENCY:1] lane_stage_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_stage_valid <= {ASL_LATENCY{1'b0}};
    else lane_stage_valid <= {lane_stage_valid[ASL_LATENCY-1:1], desc_valid};
  end

  wire lane_valid_s3 = lane_stage_valid[3];
  wire lane_valid_s8 = lane_stage_valid[8];
  wire lane_valid_s15 = lane_stage_valid[15];

  // ---------------------------------------------------------------- status snapshot
  // The lane keeps its own copy of the snapshot, loaded in the same cycle as
  // the group tables' copy, so the s8 status select does not share a flop
  // with the other lanes. The keep attribute stops synthesis from merging
  // the copies.
  reg [ASL_UPLINKS-1:0] lane_snap_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_snap_q <= {ASL_UPLINKS{1'b0}};
    else lane_snap_q <= uplink_up & ~csr_admin_down;
  end

  // ---------------------------------------------------------------- stage s1
  wire lane_tracked_s0 = (ASL_FLOWLET != 0) & ~age_init_busy;
  wire lane_cong_s0 = (ASL_CONG != 0) & csr_cong_en;

  reg [ASL_KEY_W-1:0] lane_key_q;
  reg [ASL_GROUP_W-1:0] lane_group_s1;
  reg [ASL_LEAF_W-1:0] lane_leaf_s1;
  reg [ASL_LEN_W-1:0] lane_len_s1;
  reg [ASL_TS_W-1:0] lane_ts_s1;
  reg [ASL_TS_W-1:0] lane_gap_s1;
  reg lane_tracked_s1;
  reg lane_window_s1;
  reg lane_cong_s1;

  always @(posedge clk) begin
    if (desc_valid) begin
      lane_key_q      <= desc_key;
      lane_group_s1   <= desc_group;
      lane_leaf_s1    <= desc_leaf;
      lane_len_s1     <= desc_len;
      lane_ts_s1      <= age_now_q;
      lane_gap_s1     <= csr_gap;
      lane_tracked_s1 <= lane_tracked_s0;
      lane_window_s1  <= age_window;
      lane_cong_s1    <= lane_cong_s0;
    end
  end

  assign lane_valid_s1 = lane_stage_valid[1];
  assign lane_key_s1   = lane_key_q;

  // ---------------------------------------------------------------- stages s1 to s3
  localparam LANE_EARLY_W = ASL_GROUP_W + ASL_LEAF_W + ASL_LEN_W + 2 * ASL_TS_W + 3;

  wire [LANE_EARLY_W-1:0] lane_early_s1 = {
    lane_group_s1,
    lane_leaf_s1,
    lane_len_s1,
    lane_ts_s1,
    lane_gap_s1,
    lane_tracked_s1,
    lane_window_s1,
    lane_cong_s1
  };
  wire [LANE_EARLY_W-1:0] lane_early_s3;

  asl_lane_delay #(
      .WIDTH (LANE_EARLY_W),
      .STAGES(2)
  ) u_delay_s3 (
      .clk     (clk),
      .stage_en(lane_stage_valid[2:1]),
      .data_in (lane_early_s1),
      .data_out(lane_early_s3)
  );

  // ---------------------------------------------------------------- stage s3
  wire lane_tracked_s3 = lane_early_s3[2];

  assign lane_flt_valid_s3 = lane_valid_s3 & lane_tracked_s3;
  assign lane_index_s3     = hash_h0_s3[ASL_FLT_INDEX_W-1:0];

  wire [ASL_FLT_TAG_W-1:0] lane_tag_s3 = hash_h0_s3[ASL_H0_TAG_LSB+:ASL_FLT_TAG_W];
  wire [ASL_SLOT_W-1:0] lane_slot_s3 = hash_h1_s3[ASL_H1_SLOT_LSB+:ASL_SLOT_W];
  wire [ASL_DIV_W-1:0] lane_div_s3 = hash_h1_s3[ASL_H1_DIV_LSB+:ASL_DIV_W];

  // ---------------------------------------------------------------- stages s3 to s8
  localparam LANE_MID_W = LANE_EARLY_W + ASL_FLT_TAG_W + ASL_SLOT_W + ASL_DIV_W;

  wire [LANE_MID_W-1:0] lane_mid_s3 = {lane_early_s3, lane_tag_s3, lane_slot_s3, lane_div_s3};
  wire [LANE_MID_W-1:0] lane_mid_s8;

  asl_lane_delay #(
      .WIDTH (LANE_MID_W),
      .STAGES(5)
  ) u_delay_s8 (
      .clk     (clk),
      .stage_en(lane_stage_valid[7:3]),
      .data_in (lane_mid_s3),
      .data_out(lane_mid_s8)
  );

  wire [ASL_GROUP_W-1:0] lane_grp_s8;
  wire [ASL_LEAF_W-1:0] lane_dest_s8;
  wire [ASL_LEN_W-1:0] lane_len_s8;
  wire [ASL_TS_W-1:0] lane_ts_s8;
  wire [ASL_TS_W-1:0] lane_gap_s8;
  wire lane_tracked_s8;
  wire lane_window_s8;
  wire lane_cong_s8;
  wire [ASL_FLT_TAG_W-1:0] lane_tag_s8;

  assign {
    lane_grp_s8,
    lane_dest_s8,
    lane_len_s8,
    lane_ts_s8,
    lane_gap_s8,
    lane_tracked_s8,
    lane_window_s8,
    lane_cong_s8,
    lane_tag_s8,
    lane_slot_s8,
    lane_div_s8
  } = lane_mid_s8;

  // ---------------------------------------------------------------- stage s8 requests
  assign lane_mem_valid_s8 = lane_valid_s8;
  assign lane_group_s8 = lane_grp_s8;

  // early class against the entry of s8, without the member check
  wire lane_e8_valid = flt_entry_s8[ASL_ENT_VALID_BIT];
  wire lane_e8_contended = flt_entry_s8[ASL_ENT_CON_BIT];
  wire [ASL_TS_W-1:0] lane_e8_ts = flt_entry_s8[ASL_ENT_TS_LSB+:ASL_TS_W];
  wire [ASL_UPLINK_W-1:0] lane_e8_path = flt_entry_s8[ASL_ENT_PATH_LSB+:ASL_UPLINK_W];
  wire [ASL_FLT_TAG_W-1:0] lane_e8_tag = flt_entry_s8[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W];

  wire [ASL_TS_W-1:0] lane_age_s8 = lane_ts_s8 - lane_e8_ts;
  wire lane_fresh_s8 = lane_e8_valid & (lane_age_s8 <= lane_gap_s8);
  wire lane_tag_hit_s8 = lane_e8_tag == lane_tag_s8;
  wire lane_path_up_s8 = lane_snap_q[lane_e8_path];
  wire lane_early_start_s8 = ~lane_fresh_s8 | (lane_tag_hit_s8 & ~lane_path_up_s8);

  wire lane_tile_req_s8 = lane_valid_s8 & lane_tracked_s8 & lane_cong_s8 & ~lane_window_s8
      & ~flt_dep_s8 & lane_early_start_s8 & ~lane_e8_contended;

  // ---------------------------------------------------------------- stage s9 grant
  // The request and its leaf leave the lane from registers, so that the early
  // class and the tile arbitration fall in different cycles.
  reg lane_tile_req_q;
  reg [ASL_LEAF_W-1:0] lane_leaf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_tile_req_q <= 1'b0;
    else lane_tile_req_q <= lane_tile_req_s8;
  end

  always @(posedge clk) begin
    if (lane_tile_req_s8) lane_leaf_q <= lane_dest_s8;
  end

  assign lane_tile_req_s9 = lane_tile_req_q;
  assign lane_leaf_s9     = lane_leaf_q;

  wire lane_granted_s9 = lane_tile_req_q & sel_grant_s9;
  wire lane_tile_ovf_s9 = lane_tile_req_q & ~sel_grant_s9;

  wire [1:0] lane_tile_s9 = {lane_granted_s9, lane_tile_ovf_s9};
  wire [1:0] lane_tile_s15;

  asl_lane_delay #(
      .WIDTH (2),
      .STAGES(6)
  ) u_delay_tile_s15 (
      .clk     (clk),
      .stage_en(lane_stage_valid[14:9]),
      .data_in (lane_tile_s9),
      .data_out(lane_tile_s15)
  );

  // ---------------------------------------------------------------- stages s8 to s15
  localparam LANE_LATE_W = ASL_LEN_W + 2 * ASL_TS_W + ASL_FLT_TAG_W + 1;

  wire [LANE_LATE_W-1:0] lane_late_s8 = {
    lane_len_s8, lane_ts_s8, lane_gap_s8, lane_tag_s8, lane_tracked_s8
  };
  wire [LANE_LATE_W-1:0] lane_late_s15;

  asl_lane_delay #(
      .WIDTH (LANE_LATE_W),
      .STAGES(7)
  ) u_delay_s15 (
      .clk     (clk),
      .stage_en(lane_stage_valid[14:8]),
      .data_in (lane_late_s8),
      .data_out(lane_late_s15)
  );

  wire [ASL_LEN_W-1:0] lane_len_s15;
  wire [ASL_TS_W-1:0] lane_ts_s15;
  wire [ASL_TS_W-1:0] lane_gap_s15;
  wire [ASL_FLT_TAG_W-1:0] lane_tag_s15;
  wire lane_tracked_s15;

  assign {lane_len_s15, lane_ts_s15, lane_gap_s15, lane_tag_s15, lane_tracked_s15} = lane_late_s15;

  wire lane_granted_s15 = lane_tile_s15[1];
  wire lane_tile_ovf_s15 = lane_tile_s15[0];

  // ---------------------------------------------------------------- stage s15 class
  wire lane_e15_valid = flt_entry_s15[ASL_ENT_VALID_BIT];
  wire lane_e15_contended = flt_entry_s15[ASL_ENT_CON_BIT];
  wire [ASL_TS_W-1:0] lane_e15_ts = flt_entry_s15[ASL_ENT_TS_LSB+:ASL_TS_W];
  wire [ASL_UPLINK_W-1:0] lane_e15_path = flt_entry_s15[ASL_ENT_PATH_LSB+:ASL_UPLINK_W];
  wire [ASL_FLT_TAG_W-1:0] lane_e15_tag = flt_entry_s15[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W];

  wire [ASL_TS_W-1:0] lane_age_s15 = lane_ts_s15 - lane_e15_ts;
  wire lane_fresh_s15 = lane_e15_valid & (lane_age_s15 <= lane_gap_s15);
  wire lane_tag_hit_s15 = lane_e15_tag == lane_tag_s15;
  wire lane_member_s15 = chg_mask_s15[lane_e15_path];
  wire lane_path_live_s15 = chg_live_s15[lane_e15_path];

  wire lane_hit_s15 = lane_fresh_s15 & lane_tag_hit_s15 & lane_member_s15 & lane_path_live_s15;
  wire lane_collision_s15 = lane_fresh_s15 & (~lane_tag_hit_s15 | ~lane_member_s15);
  wire lane_start_s15 = ~lane_hit_s15 & ~lane_collision_s15;

  // ---------------------------------------------------------------- stage s15 decision
  wire lane_hash_none_s15 = chg_hash_kind_s15 == ASL_KIND_NOPATH;
  wire [ASL_UPLINK_W-1:0] lane_hash_path_s15 =
      lane_hash_none_s15 ? {ASL_UPLINK_W{1'b0}} : chg_hash_path_s15;
  wire lane_cong_used_s15 = lane_start_s15 & lane_granted_s15 & sel_found_s15;

  reg [ASL_UPLINK_W-1:0] lane_uplink_s15;
  reg [ASL_KIND_W-1:0] lane_kind_s15;

  always @(*) begin
    if (!chg_grp_ok_s15) begin
      lane_uplink_s15 = {ASL_UPLINK_W{1'b0}};
      lane_kind_s15   = ASL_KIND_NOPATH;
    end else if (lane_tracked_s15 && lane_hit_s15) begin
      lane_uplink_s15 = lane_e15_path;
      lane_kind_s15   = ASL_KIND_KEEP;
    end else if (lane_tracked_s15 && lane_cong_used_s15) begin
      lane_uplink_s15 = sel_path_s15;
      lane_kind_s15   = ASL_KIND_CONG;
    end else begin
      lane_uplink_s15 = lane_hash_path_s15;
      lane_kind_s15   = chg_hash_kind_s15;
    end
  end

  // ---------------------------------------------------------------- stage s15 write
  wire lane_classed_s15 = lane_valid_s15 & lane_tracked_s15 & chg_grp_ok_s15;
  wire lane_wr_allowed_s15 = lane_classed_s15 & (lane_kind_s15 != ASL_KIND_NOPATH);

  wire lane_wr_hit_s15 = lane_hit_s15 & (lane_e15_ts != lane_ts_s15);
  wire lane_wr_collision_s15 = lane_collision_s15 & ~lane_e15_contended;

  assign lane_wr_en_s15 = lane_wr_allowed_s15
      & (lane_wr_hit_s15 | lane_wr_collision_s15 | lane_start_s15);

  reg [ASL_ENT_DATA_W-1:0] lane_entry_s15;

  always @(*) begin
    lane_entry_s15 = flt_entry_s15[ASL_ENT_DATA_W-1:0];
    if (lane_start_s15) begin
      lane_entry_s15[ASL_ENT_VALID_BIT] = 1'b1;
      lane_entry_s15[ASL_ENT_CON_BIT] = 1'b0;
      lane_entry_s15[ASL_ENT_INH_BIT] = ~lane_cong_used_s15;
      lane_entry_s15[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] = lane_tag_s15;
      lane_entry_s15[ASL_ENT_PATH_LSB+:ASL_UPLINK_W] = lane_uplink_s15;
      lane_entry_s15[ASL_ENT_TS_LSB+:ASL_TS_W] = lane_ts_s15;
    end else if (lane_hit_s15) begin
      lane_entry_s15[ASL_ENT_TS_LSB+:ASL_TS_W] = lane_ts_s15;
    end else begin
      lane_entry_s15[ASL_ENT_CON_BIT] = 1'b1;
    end
  end

  assign lane_wr_entry_s15 = lane_entry_s15;

  // ---------------------------------------------------------------- stage s15 events
  reg [ASL_LEV_W-1:0] lane_events_s15;

  always @(*) begin
    lane_events_s15                    = {ASL_LEV_W{1'b0}};
    lane_events_s15[ASL_LEV_DECISION]  = lane_valid_s15;
    lane_events_s15[ASL_LEV_START]     = lane_classed_s15 & lane_start_s15;
    lane_events_s15[ASL_LEV_HIT]       = lane_classed_s15 & lane_hit_s15;
    lane_events_s15[ASL_LEV_COLLISION] = lane_classed_s15 & lane_collision_s15;
    lane_events_s15[ASL_LEV_INHERITED] = lane_wr_en_s15 & lane_start_s15 & ~lane_cong_used_s15;
    lane_events_s15[ASL_LEV_TILE_OVF]  = lane_valid_s15 & lane_tile_ovf_s15;
    lane_events_s15[ASL_LEV_NOPATH]    = lane_valid_s15 & (lane_kind_s15 == ASL_KIND_NOPATH);
    lane_events_s15[ASL_LEV_CONG]      = lane_valid_s15 & (lane_kind_s15 == ASL_KIND_CONG);
    lane_events_s15[ASL_LEV_REMAP]     = lane_valid_s15 & (lane_kind_s15 == ASL_KIND_REMAP);
  end

  // ---------------------------------------------------------------- decision register
  reg [ASL_UPLINK_W-1:0] lane_uplink_s16;
  reg [ASL_KIND_W-1:0] lane_kind_s16;
  reg [ASL_LEV_W-1:0] lane_events_s16;
  reg [ASL_LEN_W-1:0] lane_bytes_s16;

  always @(posedge clk) begin
    if (lane_valid_s15) begin
      lane_uplink_s16 <= lane_uplink_s15;
      lane_kind_s16   <= lane_kind_s15;
    end
  end

  // bytes read as zero without a decision, so the counters can add them freely
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_events_s16 <= {ASL_LEV_W{1'b0}};
      lane_bytes_s16  <= {ASL_LEN_W{1'b0}};
    end else begin
      lane_events_s16 <= lane_events_s15;
      lane_bytes_s16  <= lane_valid_s15 ? lane_len_s15 : {ASL_LEN_W{1'b0}};
    end
  end

  assign dec_valid   = lane_stage_valid[ASL_LATENCY];
  assign dec_uplink  = lane_uplink_s16;
  assign dec_kind    = lane_kind_s16;
  assign lane_events = lane_events_s16;
  assign lane_bytes  = lane_bytes_s16;

endmodule
