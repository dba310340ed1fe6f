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
    lane_leaf_s1,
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
    lane_flt_valid_s3,
    lane_index_s3,
    flt_entry_s7,
    flt_match_s7,
    flt_entry_s8,
    flt_dep_s8,
    flt_cover_s8,
    flt_mark_s8,
    flt_run_age_s8,
    flt_run_s8,
    flt_entry_s14,
    flt_match_s14,
    flt_entry_s15,
    flt_match_s15,
    lane_wr_v_s16,
    lane_wr_hit_s16,
    lane_wr_entry_s16,
    lane_wr_ts_s16,
    lane_mem_valid_s8,
    lane_group_s8,
    lane_slot_s8,
    lane_div_s8,
    chg_walk_s15,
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
  output wire [ASL_LEAF_W-1:0] lane_leaf_s1;
  input wire [ASL_HASH_W-1:0] hash_h0_s3;
  input wire [ASL_HASH_W-1:0] hash_h1_s3;

  // time, mode and status
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire age_init_busy;
  input wire age_window;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire gap_use_s3;
  input wire [ASL_TS_W-1:0] gap_value_s3;
  input wire csr_cong_en;
  input wire [ASL_UPLINKS-1:0] uplink_up;
  input wire [ASL_UPLINKS-1:0] csr_admin_down;

  // flowlet store
  output wire lane_flt_valid_s3;
  output wire [ASL_FLT_INDEX_W-1:0] lane_index_s3;
  input wire [ASL_ENT_DATA_W-1:0] flt_entry_s7;
  input wire flt_match_s7;
  input wire [ASL_ENT_DATA_W-1:0] flt_entry_s8;
  input wire flt_dep_s8;
  input wire flt_cover_s8;
  input wire flt_mark_s8;
  input wire [ASL_TS_W-1:0] flt_run_age_s8;
  input wire flt_run_s8;
  input wire [ASL_ENT_DATA_W-1:0] flt_entry_s14;
  input wire flt_match_s14;
  input wire [ASL_ENT_DATA_W-1:0] flt_entry_s15;
  input wire flt_match_s15;
  output wire lane_wr_v_s16;
  output wire lane_wr_hit_s16;
  output wire [ASL_ENT_DATA_W-1:0] lane_wr_entry_s16;
  output wire [ASL_TS_W-1:0] lane_wr_ts_s16;

  // member tables
  output wire lane_mem_valid_s8;
  output wire [ASL_GROUP_W-1:0] lane_group_s8;
  output wire [ASL_SLOT_W-1:0] lane_slot_s8;
  output wire [ASL_DIV_W-1:0] lane_div_s8;
  input wire [ASL_UPLINKS-1:0] chg_walk_s15;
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

  wire lane_valid_s7 = lane_stage_valid[7];
  wire lane_valid_s8 = lane_stage_valid[8];
  wire lane_valid_s14 = lane_stage_valid[14];
  wire lane_valid_s15 = lane_stage_valid[15];

  // ---------------------------------------------------------------- freshness
  // An entry is fresh when its timestamp lies in the window now - gap to
  // now, taken mod 4096. The window's low end and whether it wraps past 0
  // are worked out in earlier stages, so each test is two compares of the
  // entry's timestamp and no subtract.
  function lane_fresh;
    input valid;
    input [ASL_TS_W-1:0] now;
    input [ASL_TS_W-1:0] low;
    input wrap;
    input [ASL_TS_W-1:0] ts;
    reg above;
    reg below;
    begin
      above = ts >= low;
      below = ts <= now;
      lane_fresh = valid & (wrap ? above | below : above & below);
    end
  endfunction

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
  reg [ASL_LEAF_W-1:0] lane_dest_q;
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
      lane_dest_q     <= desc_leaf;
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
  assign lane_leaf_s1  = lane_dest_q;

  // ---------------------------------------------------------------- stages s1 to s3
  // The window's low end is now - GAP, split over two stages at bit 6 to
  // keep each borrow chain short. The borrow out of the top half is the
  // wrap flag. GAP itself goes on to s4 for the descriptor's own gap G.
  localparam LANE_HALF_W = ASL_TS_W / 2;
  localparam LANE_TOP_W = ASL_TS_W - LANE_HALF_W;
  localparam LANE_FIELDS_W = ASL_GROUP_W + ASL_LEAF_W + ASL_LEN_W;
  localparam LANE_FIRST_W = LANE_FIELDS_W + 2 * ASL_TS_W + LANE_HALF_W + 1 + 3;
  localparam LANE_EARLY_W = LANE_FIELDS_W + 3 * ASL_TS_W + 1 + 3;

  wire [LANE_HALF_W:0] lane_low_lo_s1 = {1'b0, lane_ts_s1[LANE_HALF_W-1:0]}
      - {1'b0, lane_gap_s1[LANE_HALF_W-1:0]};

  wire [LANE_FIRST_W-1:0] lane_first_s1 = {
    lane_group_s1,
    lane_dest_q,
    lane_len_s1,
    lane_ts_s1,
    lane_gap_s1,
    lane_low_lo_s1,
    lane_tracked_s1,
    lane_window_s1,
    lane_cong_s1
  };
  wire [LANE_FIRST_W-1:0] lane_first_s2;

  asl_lane_delay #(
      .WIDTH (LANE_FIRST_W),
      .STAGES(1)
  ) u_delay_s2 (
      .clk     (clk),
      .stage_en(lane_stage_valid[1]),
      .data_in (lane_first_s1),
      .data_out(lane_first_s2)
  );

  wire [LANE_FIELDS_W-1:0] lane_fields_s2;
  wire [ASL_TS_W-1:0] lane_ts_s2;
  wire [ASL_TS_W-1:0] lane_gap_s2;
  wire [LANE_HALF_W:0] lane_low_lo_s2;
  wire [2:0] lane_flags_s2;

  assign {lane_fields_s2, lane_ts_s2, lane_gap_s2, lane_low_lo_s2, lane_flags_s2} = lane_first_s2;

  wire [LANE_TOP_W:0] lane_low_hi_s2 = {1'b0, lane_ts_s2[ASL_TS_W-1:LANE_HALF_W]}
      - {1'b0, lane_gap_s2[ASL_TS_W-1:LANE_HALF_W]}
      - {{LANE_TOP_W{1'b0}}, lane_low_lo_s2[LANE_HALF_W]};

  wire [LANE_EARLY_W-1:0] lane_early_s2 = {
    lane_fields_s2,
    lane_ts_s2,
    lane_gap_s2,
    lane_low_hi_s2[LANE_TOP_W-1:0],
    lane_low_lo_s2[LANE_HALF_W-1:0],
    lane_low_hi_s2[LANE_TOP_W],
    lane_flags_s2
  };
  wire [LANE_EARLY_W-1:0] lane_early_s3;

  asl_lane_delay #(
      .WIDTH (LANE_EARLY_W),
      .STAGES(1)
  ) u_delay_s3 (
      .clk     (clk),
      .stage_en(lane_stage_valid[2]),
      .data_in (lane_early_s2),
      .data_out(lane_early_s3)
  );

  wire [LANE_FIELDS_W-1:0] lane_fields_s3;
  wire [ASL_TS_W-1:0] lane_ts_s3;
  wire [ASL_TS_W-1:0] lane_gap_s3;
  wire [ASL_TS_W-1:0] lane_low_s3;
  wire lane_wrap_s3;
  wire [2:0] lane_flags_s3;

  assign {lane_fields_s3, lane_ts_s3, lane_gap_s3, lane_low_s3, lane_wrap_s3, lane_flags_s3} =
      lane_early_s3;

  // ---------------------------------------------------------------- stage s3
  // The flowlet unit's lookup valid has flops of its own, so the stage valid
  // that loads the lane's delay line does not also drive the flowlet unit.
  reg lane_flt_valid_s2;
  reg lane_flt_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_flt_valid_s2 <= 1'b0;
      lane_flt_valid_q  <= 1'b0;
    end else begin
      lane_flt_valid_s2 <= lane_stage_valid[1] & lane_tracked_s1;
      lane_flt_valid_q  <= lane_flt_valid_s2;
    end
  end

  assign lane_flt_valid_s3 = lane_flt_valid_q;
  assign lane_index_s3     = hash_h0_s3[ASL_FLT_INDEX_W-1:0];

  wire [ASL_FLT_TAG_W-1:0] lane_tag_s3 = hash_h0_s3[ASL_H0_TAG_LSB+:ASL_FLT_TAG_W];
  wire [ASL_SLOT_W-1:0] lane_slot_s3 = hash_h1_s3[ASL_H1_SLOT_LSB+:ASL_SLOT_W];
  wire [ASL_DIV_W-1:0] lane_div_s3 = hash_h1_s3[ASL_H1_DIV_LSB+:ASL_DIV_W];

  // ---------------------------------------------------------------- stages s3 and s4 own gap
  // G is the adaptive value when it is in use and below GAP, and GAP
  // otherwise. Its window's low end is split at bit 6 like the one above,
  // with the compare against GAP split at the same bit, and s4 picks the
  // window. Without congestion G is GAP, so the compares take the GAP
  // window in place of the G window, and synthesis removes the G pipeline.
  localparam LANE_ADAPT = (ASL_CONG != 0);
  localparam LANE_OWN_W = 1 + 1 + LANE_TOP_W + LANE_TOP_W + LANE_HALF_W + 1;

  wire [LANE_HALF_W:0] lane_own_lo_s3 = {1'b0, lane_ts_s3[LANE_HALF_W-1:0]}
      - {1'b0, gap_value_s3[LANE_HALF_W-1:0]};
  wire lane_below_lo_s3 = gap_value_s3[LANE_HALF_W-1:0] < lane_gap_s3[LANE_HALF_W-1:0];

  wire [LANE_OWN_W-1:0] lane_own_s3 = {
    LANE_ADAPT & gap_use_s3,
    lane_below_lo_s3,
    gap_value_s3[ASL_TS_W-1:LANE_HALF_W],
    lane_gap_s3[ASL_TS_W-1:LANE_HALF_W],
    lane_own_lo_s3
  };
  wire [LANE_OWN_W-1:0] lane_own_s4;

  asl_lane_delay #(
      .WIDTH (LANE_OWN_W),
      .STAGES(1)
  ) u_delay_own_s4 (
      .clk     (clk),
      .stage_en(lane_stage_valid[3]),
      .data_in (lane_own_s3),
      .data_out(lane_own_s4)
  );

  // ---------------------------------------------------------------- stages s3 to s8
  localparam LANE_MID_W = LANE_FIELDS_W + 2 * ASL_TS_W + 1 + 3 + ASL_FLT_TAG_W + ASL_SLOT_W
      + ASL_DIV_W;
  localparam LANE_WIN_W = LANE_MID_W + ASL_TS_W + 1;

  wire [LANE_MID_W-1:0] lane_mid_s3 = {
    lane_fields_s3,
    lane_ts_s3,
    lane_low_s3,
    lane_wrap_s3,
    lane_flags_s3,
    lane_tag_s3,
    lane_slot_s3,
    lane_div_s3
  };
  wire [LANE_MID_W-1:0] lane_mid_s4;

  asl_lane_delay #(
      .WIDTH (LANE_MID_W),
      .STAGES(1)
  ) u_delay_s4 (
      .clk     (clk),
      .stage_en(lane_stage_valid[3]),
      .data_in (lane_mid_s3),
      .data_out(lane_mid_s4)
  );

  wire lane_use_s4;
  wire lane_below_lo_s4;
  wire [LANE_TOP_W-1:0] lane_value_hi_s4;
  wire [LANE_TOP_W-1:0] lane_gap_hi_s4;
  wire [LANE_HALF_W:0] lane_own_lo_s4;

  assign {lane_use_s4, lane_below_lo_s4, lane_value_hi_s4, lane_gap_hi_s4, lane_own_lo_s4} =
      lane_own_s4;

  localparam LANE_MID_TS_LSB = LANE_MID_W - LANE_FIELDS_W - ASL_TS_W;
  localparam LANE_MID_LOW_LSB = LANE_MID_TS_LSB - ASL_TS_W;
  localparam LANE_MID_WRAP_BIT = LANE_MID_LOW_LSB - 1;

  wire [LANE_TOP_W-1:0] lane_ts_hi_s4 = lane_mid_s4[LANE_MID_TS_LSB+LANE_HALF_W+:LANE_TOP_W];
  wire [ASL_TS_W-1:0] lane_low_s4 = lane_mid_s4[LANE_MID_LOW_LSB+:ASL_TS_W];
  wire lane_wrap_s4 = lane_mid_s4[LANE_MID_WRAP_BIT];

  wire [LANE_TOP_W:0] lane_own_hi_s4 = {1'b0, lane_ts_hi_s4} - {1'b0, lane_value_hi_s4}
      - {{LANE_TOP_W{1'b0}}, lane_own_lo_s4[LANE_HALF_W]};
  wire lane_below_s4 = (lane_value_hi_s4 < lane_gap_hi_s4)
      | ((lane_value_hi_s4 == lane_gap_hi_s4) & lane_below_lo_s4);
  wire lane_narrow_s4 = lane_use_s4 & lane_below_s4;

  wire [ASL_TS_W-1:0] lane_low_g_s4 = lane_narrow_s4
      ? {lane_own_hi_s4[LANE_TOP_W-1:0], lane_own_lo_s4[LANE_HALF_W-1:0]} : lane_low_s4;
  wire lane_wrap_g_s4 = lane_narrow_s4 ? lane_own_hi_s4[LANE_TOP_W] : lane_wrap_s4;

  wire [LANE_WIN_W-1:0] lane_win_s4 = {lane_mid_s4, lane_low_g_s4, lane_wrap_g_s4};
  wire [LANE_WIN_W-1:0] lane_win_s7;
  wire [LANE_WIN_W-1:0] lane_win_s8;

  asl_lane_delay #(
      .WIDTH (LANE_WIN_W),
      .STAGES(3)
  ) u_delay_s7 (
      .clk     (clk),
      .stage_en(lane_stage_valid[6:4]),
      .data_in (lane_win_s4),
      .data_out(lane_win_s7)
  );

  asl_lane_delay #(
      .WIDTH (LANE_WIN_W),
      .STAGES(1)
  ) u_delay_s8 (
      .clk     (clk),
      .stage_en(lane_stage_valid[7]),
      .data_in (lane_win_s7),
      .data_out(lane_win_s8)
  );

  // ---------------------------------------------------------------- write s16
  // The lane keeps its last write. The flowlet unit takes it from these
  // flops, and the lane itself forwards it to the entries that it reads a
  // cycle early, under the flowlet unit's registered index matches, so the
  // write loop of one descriptor to the next stays inside the lane.
  wire lane_wr_en_s15;
  wire [ASL_ENT_DATA_W-1:0] lane_wr_entry_s15;

  wire lane_wr_hit_en_s15;

  reg lane_wr_v_q;
  reg lane_wr_hit_q;
  reg [ASL_ENT_DATA_W-1:0] lane_wr_entry_q;
  reg [ASL_TS_W-1:0] lane_wr_ts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_wr_v_q   <= 1'b0;
      lane_wr_hit_q <= 1'b0;
    end else begin
      lane_wr_v_q   <= lane_wr_en_s15;
      lane_wr_hit_q <= lane_wr_hit_en_s15;
    end
  end

  always @(posedge clk) begin
    if (lane_valid_s15) lane_wr_entry_q <= lane_wr_entry_s15;
  end

  assign lane_wr_v_s16     = lane_wr_v_q;
  assign lane_wr_hit_s16   = lane_wr_hit_q;
  assign lane_wr_entry_s16 = lane_wr_entry_q;
  assign lane_wr_ts_s16    = lane_wr_ts_q;

  wire lane_fwd_s7 = flt_match_s7 & lane_wr_v_q;
  wire lane_fwd_s14 = flt_match_s14 & lane_wr_v_q;
  wire lane_fwd_s15 = flt_match_s15 & lane_wr_v_q;

  wire [ASL_ENT_DATA_W-1:0] lane_ent_s7 = lane_fwd_s7 ? lane_wr_entry_q : flt_entry_s7;
  wire [ASL_ENT_DATA_W-1:0] lane_ent_s14 = lane_fwd_s14 ? lane_wr_entry_q : flt_entry_s14;
  wire [ASL_ENT_DATA_W-1:0] lane_ent_s15 = lane_fwd_s15 ? lane_wr_entry_q : flt_entry_s15;

  // ---------------------------------------------------------------- stage s7 early compares
  // Freshness against G and GAP and the tag are compared against the entry
  // that s8 loads at the next edge, so the t+8 class starts from flops.
  localparam LANE_TAG_LSB = ASL_TS_W + 1 + ASL_SLOT_W + ASL_DIV_W;

  wire [ASL_TS_W-1:0] lane_ts_s7 = lane_win_s7[LANE_MID_TS_LSB+ASL_TS_W+1+:ASL_TS_W];
  wire [ASL_TS_W-1:0] lane_low_s7 = lane_win_s7[LANE_MID_LOW_LSB+ASL_TS_W+1+:ASL_TS_W];
  wire lane_wrap_s7 = lane_win_s7[LANE_MID_WRAP_BIT+ASL_TS_W+1];
  wire [ASL_TS_W-1:0] lane_low_g_s7 = LANE_ADAPT ? lane_win_s7[1+:ASL_TS_W] : lane_low_s7;
  wire lane_wrap_g_s7 = LANE_ADAPT ? lane_win_s7[0] : lane_wrap_s7;
  wire [ASL_FLT_TAG_W-1:0] lane_tag_s7 = lane_win_s7[LANE_TAG_LSB+:ASL_FLT_TAG_W];
  wire [ASL_TS_W-1:0] lane_e7_ts = lane_ent_s7[ASL_ENT_TS_LSB+:ASL_TS_W];
  wire lane_e7_valid = lane_ent_s7[ASL_ENT_VALID_BIT];

  reg lane_fresh_s8;
  reg lane_held_s8;
  reg lane_tag_hit_s8;

  always @(posedge clk) begin
    if (lane_valid_s7) begin
      lane_fresh_s8 <= lane_fresh(
          lane_e7_valid, lane_ts_s7, lane_low_g_s7, lane_wrap_g_s7, lane_e7_ts
      );
      lane_held_s8 <= lane_fresh(lane_e7_valid, lane_ts_s7, lane_low_s7, lane_wrap_s7, lane_e7_ts);
      lane_tag_hit_s8 <= lane_ent_s7[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] == lane_tag_s7;
    end
  end

  wire [ASL_GROUP_W-1:0] lane_grp_s8;
  wire [ASL_LEAF_W-1:0] lane_dest_s8;
  wire [ASL_LEN_W-1:0] lane_len_s8;
  wire [ASL_TS_W-1:0] lane_ts_s8;
  wire [ASL_TS_W-1:0] lane_low_s8;
  wire lane_wrap_s8;
  wire lane_tracked_s8;
  wire lane_window_s8;
  wire lane_cong_s8;
  wire [ASL_FLT_TAG_W-1:0] lane_tag_s8;
  wire [ASL_TS_W-1:0] lane_low_g_s8;
  wire lane_wrap_g_s8;

  assign {
    lane_grp_s8,
    lane_dest_s8,
    lane_len_s8,
    lane_ts_s8,
    lane_low_s8,
    lane_wrap_s8,
    lane_tracked_s8,
    lane_window_s8,
    lane_cong_s8,
    lane_tag_s8,
    lane_slot_s8,
    lane_div_s8,
    lane_low_g_s8,
    lane_wrap_g_s8
  } = lane_win_s8;

  // ---------------------------------------------------------------- stage s8 requests
  assign lane_mem_valid_s8 = lane_valid_s8;
  assign lane_group_s8 = lane_grp_s8;

  // Early class against the entry of s8, without the member check. A
  // matching tag is judged against G and another tag against GAP.
  wire lane_judged_s8 = lane_tag_hit_s8 ? lane_fresh_s8 : lane_held_s8;
  wire lane_e8_contended = flt_entry_s8[ASL_ENT_CON_BIT];
  wire [ASL_UPLINK_W-1:0] lane_e8_path = flt_entry_s8[ASL_ENT_PATH_LSB+:ASL_UPLINK_W];

  wire lane_path_up_s8 = lane_snap_q[lane_e8_path];
  wire lane_early_start_s8 = ~lane_judged_s8 | (lane_tag_hit_s8 & ~lane_path_up_s8);

  // A start that the write buffer may drop, or whose index lost a write,
  // takes the fallback class of s15 and no tile.
  wire lane_fallback_s8 = ~flt_cover_s8 | flt_mark_s8;

  wire lane_tile_req_s8 = lane_valid_s8 & lane_tracked_s8 & lane_cong_s8 & ~lane_window_s8
      & ~flt_dep_s8 & lane_early_start_s8 & ~lane_e8_contended & ~lane_fallback_s8;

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
  // The G and GAP windows ride on to s14, and T and both low ends are
  // tapped in s9 for the run tests below.
  localparam LANE_LATE_W = ASL_LEN_W + ASL_TS_W + 2 * (ASL_TS_W + 1) + ASL_FLT_TAG_W + 1;
  localparam LANE_LATE_TS_LSB = LANE_LATE_W - ASL_LEN_W - ASL_TS_W;
  localparam LANE_LATE_LOW_G_LSB = LANE_LATE_TS_LSB - ASL_TS_W;
  localparam LANE_LATE_LOW_LSB = LANE_LATE_LOW_G_LSB - 1 - ASL_TS_W;

  wire [ASL_TS_W-1:0] lane_low_late_s8 = LANE_ADAPT ? lane_low_g_s8 : lane_low_s8;
  wire lane_wrap_late_s8 = LANE_ADAPT ? lane_wrap_g_s8 : lane_wrap_s8;

  wire [LANE_LATE_W-1:0] lane_late_s8 = {
    lane_len_s8,
    lane_ts_s8,
    lane_low_late_s8,
    lane_wrap_late_s8,
    lane_low_s8,
    lane_wrap_s8,
    lane_tag_s8,
    lane_tracked_s8
  };
  wire [LANE_LATE_W-1:0] lane_late_s9;
  wire [LANE_LATE_W-1:0] lane_late_s14;

  asl_lane_delay #(
      .WIDTH (LANE_LATE_W),
      .STAGES(1)
  ) u_delay_s9 (
      .clk     (clk),
      .stage_en(lane_stage_valid[8]),
      .data_in (lane_late_s8),
      .data_out(lane_late_s9)
  );

  asl_lane_delay #(
      .WIDTH (LANE_LATE_W),
      .STAGES(5)
  ) u_delay_s14 (
      .clk     (clk),
      .stage_en(lane_stage_valid[13:9]),
      .data_in (lane_late_s9),
      .data_out(lane_late_s14)
  );

  wire [ASL_TS_W-1:0] lane_ts_s9 = lane_late_s9[LANE_LATE_TS_LSB+:ASL_TS_W];
  wire [ASL_TS_W-1:0] lane_low_g_s9 = lane_late_s9[LANE_LATE_LOW_G_LSB+:ASL_TS_W];
  wire [ASL_TS_W-1:0] lane_low_s9 = lane_late_s9[LANE_LATE_LOW_LSB+:ASL_TS_W];

  wire [ASL_LEN_W-1:0] lane_len_s14;
  wire [ASL_TS_W-1:0] lane_ts_s14;
  wire [ASL_TS_W-1:0] lane_low_g_s14;
  wire lane_wrap_g_s14;
  wire [ASL_TS_W-1:0] lane_low_s14;
  wire lane_wrap_s14;
  wire [ASL_FLT_TAG_W-1:0] lane_tag_s14;
  wire lane_tracked_s14;

  assign {
    lane_len_s14,
    lane_ts_s14,
    lane_low_g_s14,
    lane_wrap_g_s14,
    lane_low_s14,
    lane_wrap_s14,
    lane_tag_s14,
    lane_tracked_s14
  } = lane_late_s14;

  // the windows are last used in s14
  localparam LANE_LAST_W = ASL_LEN_W + ASL_TS_W + ASL_FLT_TAG_W + 1;

  wire [LANE_LAST_W-1:0] lane_last_s14 = {
    lane_len_s14, lane_ts_s14, lane_tag_s14, lane_tracked_s14
  };
  wire [LANE_LAST_W-1:0] lane_last_s15;

  asl_lane_delay #(
      .WIDTH (LANE_LAST_W),
      .STAGES(1)
  ) u_delay_s15 (
      .clk     (clk),
      .stage_en(lane_stage_valid[14]),
      .data_in (lane_last_s14),
      .data_out(lane_last_s15)
  );

  wire [ASL_LEN_W-1:0] lane_len_s15;
  wire [ASL_TS_W-1:0] lane_ts_s15;
  wire [ASL_FLT_TAG_W-1:0] lane_tag_s15;
  wire lane_tracked_s15;

  assign {lane_len_s15, lane_ts_s15, lane_tag_s15, lane_tracked_s15} = lane_last_s15;

  wire lane_granted_s15 = lane_tile_s15[1];
  wire lane_tile_ovf_s15 = lane_tile_s15[0];

  // ---------------------------------------------------------------- stages s8 to s14 runs
  // A fallback start whose entry's key is in a run is kept when the run age
  // is within G and held when it is within GAP, whatever E.ts and E.valid.
  wire lane_run_keep_s14;
  wire lane_run_hold_s14;

  asl_lane_run #(
      .ADAPT(LANE_ADAPT)
  ) u_run (
      .clk        (clk),
      .stage_en   (lane_stage_valid[13:8]),
      .fallback_s8(lane_fallback_s8),
      .run_s8     (flt_run_s8),
      .run_age_s8 (flt_run_age_s8),
      .ts_s9      (lane_ts_s9),
      .low_s9     (lane_low_s9),
      .low_g_s9   (lane_low_g_s9),
      .keep_s14   (lane_run_keep_s14),
      .hold_s14   (lane_run_hold_s14)
  );

  // ---------------------------------------------------------------- stage s15 entry
  wire lane_e15_valid = lane_ent_s15[ASL_ENT_VALID_BIT];
  wire lane_e15_contended = lane_ent_s15[ASL_ENT_CON_BIT];
  wire [ASL_TS_W-1:0] lane_e15_ts = lane_ent_s15[ASL_ENT_TS_LSB+:ASL_TS_W];
  wire [ASL_UPLINK_W-1:0] lane_e15_path = lane_ent_s15[ASL_ENT_PATH_LSB+:ASL_UPLINK_W];
  wire [ASL_FLT_TAG_W-1:0] lane_e15_tag = lane_ent_s15[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W];

  // ---------------------------------------------------------------- stage s14 compares
  // The s15 entry is either the one s15 loads from the flowlet unit or the
  // lane's own write of the descriptor ahead. The tests against G and GAP,
  // the tag and the timestamp are made against both a cycle early and
  // chosen in s15 by the forward select, so the one-cycle write loop holds
  // no subtract. The run bits are ORed in before the late select.
  //
  // The forwarded write holds T, the tag of the descriptor ahead and a set
  // valid bit after a start or a hit. After a collision it holds its entry's
  // own fields, and that entry can be invalid when the collision came from
  // a run. A hit whose entry already holds T and is valid makes no write
  // and is not forwarded.
  wire lane_hit_s15;
  wire lane_start_s15;
  wire lane_own_s15 = lane_start_s15 | lane_hit_s15;

  wire [ASL_TS_W-1:0] lane_e14_ts = lane_ent_s14[ASL_ENT_TS_LSB+:ASL_TS_W];
  wire lane_e14_valid = lane_ent_s14[ASL_ENT_VALID_BIT];

  wire lane_fresh_st_s14 = lane_fresh(
      lane_e14_valid, lane_ts_s14, lane_low_g_s14, lane_wrap_g_s14, lane_e14_ts
  );
  wire lane_held_st_s14 = lane_fresh(
      lane_e14_valid, lane_ts_s14, lane_low_s14, lane_wrap_s14, lane_e14_ts
  );
  wire lane_tag_st_s14 = lane_ent_s14[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] == lane_tag_s14;
  wire lane_new_st_s14 = (lane_e14_ts != lane_ts_s14) | ~lane_e14_valid;

  wire lane_fresh_own_s14 = lane_fresh(
      1'b1, lane_ts_s14, lane_low_g_s14, lane_wrap_g_s14, lane_ts_s15
  );
  wire lane_held_own_s14 = lane_fresh(1'b1, lane_ts_s14, lane_low_s14, lane_wrap_s14, lane_ts_s15);
  wire lane_fresh_old_s14 = lane_fresh(
      lane_e15_valid, lane_ts_s14, lane_low_g_s14, lane_wrap_g_s14, lane_e15_ts
  );
  wire lane_held_old_s14 = lane_fresh(
      lane_e15_valid, lane_ts_s14, lane_low_s14, lane_wrap_s14, lane_e15_ts
  );
  wire lane_tag_own_s14 = lane_tag_s15 == lane_tag_s14;
  wire lane_tag_old_s14 = lane_e15_tag == lane_tag_s14;
  wire lane_new_own_s14 = lane_ts_s15 != lane_ts_s14;
  wire lane_new_old_s14 = (lane_e15_ts != lane_ts_s14) | ~lane_e15_valid;

  wire lane_keep_st_s14 = lane_fresh_st_s14 | lane_run_keep_s14;
  wire lane_keep_own_s14 = lane_fresh_own_s14 | lane_run_keep_s14;
  wire lane_keep_old_s14 = lane_fresh_old_s14 | lane_run_keep_s14;
  wire lane_hold_st_s14 = lane_held_st_s14 | lane_run_hold_s14;
  wire lane_hold_own_s14 = lane_held_own_s14 | lane_run_hold_s14;
  wire lane_hold_old_s14 = lane_held_old_s14 | lane_run_hold_s14;

  reg lane_fresh_st_s15;
  reg lane_keep_st_s15;
  reg lane_held_st_s15;
  reg lane_tag_st_s15;
  reg lane_new_st_s15;
  reg lane_fresh_fw_s15;
  reg lane_keep_fw_s15;
  reg lane_held_fw_s15;
  reg lane_tag_fw_s15;
  reg lane_new_fw_s15;

  always @(posedge clk) begin
    if (lane_valid_s14) begin
      lane_fresh_st_s15 <= lane_fresh_st_s14;
      lane_keep_st_s15  <= lane_keep_st_s14;
      lane_held_st_s15  <= lane_hold_st_s14;
      lane_tag_st_s15   <= lane_tag_st_s14;
      lane_new_st_s15   <= lane_new_st_s14;
      lane_fresh_fw_s15 <= lane_own_s15 ? lane_fresh_own_s14 : lane_fresh_old_s14;
      lane_keep_fw_s15  <= lane_own_s15 ? lane_keep_own_s14 : lane_keep_old_s14;
      lane_held_fw_s15  <= lane_own_s15 ? lane_hold_own_s14 : lane_hold_old_s14;
      lane_tag_fw_s15   <= lane_own_s15 ? lane_tag_own_s14 : lane_tag_old_s14;
      lane_new_fw_s15   <= lane_own_s15 ? lane_new_own_s14 : lane_new_old_s14;
    end
  end

  // ---------------------------------------------------------------- stage s15 class
  // Fresh is the test against G. Keep adds a fallback start whose run age
  // is within G, and held, the test against GAP, adds one whose run age is
  // within GAP. Both run bits are clear for a covered and unmarked
  // descriptor, and an entry that is fresh with a matching tag or held with
  // another is never a fallback start, so one rule gives the class of
  // section 5.3 and the fallback of section 5.11. A matching tag whose path
  // is no member is a collision only when fresh.
  wire lane_fresh_s15 = lane_fwd_s15 ? lane_fresh_fw_s15 : lane_fresh_st_s15;
  wire lane_keep_s15 = lane_fwd_s15 ? lane_keep_fw_s15 : lane_keep_st_s15;
  wire lane_held_s15 = lane_fwd_s15 ? lane_held_fw_s15 : lane_held_st_s15;
  wire lane_tag_hit_s15 = lane_fwd_s15 ? lane_tag_fw_s15 : lane_tag_st_s15;
  wire lane_ts_new_s15 = lane_fwd_s15 ? lane_new_fw_s15 : lane_new_st_s15;
  wire lane_member_s15 = chg_mask_s15[lane_e15_path];
  wire lane_path_stand_s15 = chg_walk_s15[lane_e15_path];

  assign lane_hit_s15 = lane_keep_s15 & lane_tag_hit_s15 & lane_member_s15 & lane_path_stand_s15;
  wire lane_collision_s15 = (lane_held_s15 & ~lane_tag_hit_s15)
      | (lane_fresh_s15 & lane_tag_hit_s15 & ~lane_member_s15);
  assign lane_start_s15 = ~lane_hit_s15 & ~lane_collision_s15;

  // ---------------------------------------------------------------- stage s15 decision
  // A remap path starts at the member that the base gives and takes the
  // first standing member from there, wrapping at uplink 63.
  wire [ASL_UPLINK_W-1:0] lane_walk_path_s15;

  asl_lane_walk u_walk (
      .walk_from(chg_hash_path_s15),
      .walk_vec (chg_walk_s15),
      .walk_path(lane_walk_path_s15)
  );

  wire lane_hash_none_s15 = chg_hash_kind_s15 == ASL_KIND_NOPATH;
  wire lane_hash_remap_s15 = chg_hash_kind_s15 == ASL_KIND_REMAP;
  wire [ASL_UPLINK_W-1:0] lane_hash_path_s15 =
      lane_hash_none_s15 ? {ASL_UPLINK_W{1'b0}} :
      lane_hash_remap_s15 ? lane_walk_path_s15 : chg_hash_path_s15;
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
  // The no-path rule is applied per class rather than through the kind, so
  // the decision mux stays out of the write enable.
  wire lane_classed_s15 = lane_valid_s15 & lane_tracked_s15 & chg_grp_ok_s15;
  wire lane_hash_ok_s15 = ~lane_hash_none_s15;

  wire lane_wr_hit_s15 = lane_hit_s15 & lane_ts_new_s15;
  wire lane_wr_collision_s15 = lane_collision_s15 & ~lane_e15_contended & lane_hash_ok_s15;
  wire lane_wr_start_s15 = lane_start_s15 & ((lane_granted_s15 & sel_found_s15) | lane_hash_ok_s15);

  assign lane_wr_en_s15 = lane_classed_s15
      & (lane_wr_hit_s15 | lane_wr_collision_s15 | lane_wr_start_s15);
  assign lane_wr_hit_en_s15 = lane_classed_s15 & lane_wr_hit_s15;

  reg [ASL_ENT_DATA_W-1:0] lane_entry_s15;

  always @(*) begin
    lane_entry_s15 = lane_ent_s15;
    if (lane_start_s15) begin
      lane_entry_s15[ASL_ENT_VALID_BIT] = 1'b1;
      lane_entry_s15[ASL_ENT_CON_BIT] = 1'b0;
      lane_entry_s15[ASL_ENT_INH_BIT] = ~lane_cong_used_s15;
      lane_entry_s15[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] = lane_tag_s15;
      lane_entry_s15[ASL_ENT_PATH_LSB+:ASL_UPLINK_W] = lane_uplink_s15;
      lane_entry_s15[ASL_ENT_TS_LSB+:ASL_TS_W] = lane_ts_s15;
    end else if (lane_hit_s15) begin
      lane_entry_s15[ASL_ENT_VALID_BIT] = 1'b1;
      lane_entry_s15[ASL_ENT_TS_LSB+:ASL_TS_W] = lane_ts_s15;
    end else begin
      lane_entry_s15[ASL_ENT_CON_BIT] = 1'b1;
    end
  end

  assign lane_wr_entry_s15 = lane_entry_s15;

  // T rides beside the entry for the run time of a dropped hit write
  always @(posedge clk) begin
    if (lane_valid_s15) lane_wr_ts_q <= lane_ts_s15;
  end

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
