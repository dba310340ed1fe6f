// ============================================================================
// asl_lane_gap_formal.sv : lane classes with two gaps against a model
// ============================================================================

module asl_lane_gap_formal (
    clk,
    desc_valid,
    desc_group,
    desc_leaf,
    desc_len,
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
    any_entry_s7,
    any_match_s7,
    any_entry_s8,
    any_dep_s8,
    any_cover_s8,
    any_mark_s8,
    any_run_age_s8,
    any_run_s8,
    any_entry_s14,
    any_match_s14,
    any_entry_s15,
    any_match_s15,
    chg_mask_s15,
    chg_hash_path_s15,
    chg_hash_kind_s15,
    chg_grp_ok_s15,
    sel_grant_s9,
    sel_found_s15,
    sel_path_s15
);

  `include "asl_defs.vh"

`ifndef LANE_GAP_CONG
`define LANE_GAP_CONG 1
`endif
  localparam ASL_CONG = `LANE_GAP_CONG;

  // Four store slots, taken from the low index bits. Long-lived aliasing of
  // two indices on one slot is invisible to the lane, so only descriptors
  // in flight together are kept apart (see the index assumption).
  localparam SLOT_W = 2;
  localparam SLOTS = 1 << SLOT_W;
  localparam LAST = ASL_LATENCY;

  input wire clk;
  input wire desc_valid;
  input wire [ASL_GROUP_W-1:0] desc_group;
  input wire [ASL_LEAF_W-1:0] desc_leaf;
  input wire [ASL_LEN_W-1:0] desc_len;
  input wire [ASL_HASH_W-1:0] hash_h0_s3;
  input wire [ASL_HASH_W-1:0] hash_h1_s3;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire age_init_busy;
  input wire age_window;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire gap_use_s3;
  input wire [ASL_TS_W-1:0] gap_value_s3;
  input wire csr_cong_en;
  input wire [ASL_UPLINKS-1:0] uplink_up;
  input wire [ASL_UPLINKS-1:0] csr_admin_down;

  // Store outputs where the store contract leaves them free.
  input wire [ASL_ENT_DATA_W-1:0] any_entry_s7;
  input wire any_match_s7;
  input wire [ASL_ENT_DATA_W-1:0] any_entry_s8;
  input wire any_dep_s8;
  input wire any_cover_s8;
  input wire any_mark_s8;
  input wire [ASL_TS_W-1:0] any_run_age_s8;
  input wire any_run_s8;
  input wire [ASL_ENT_DATA_W-1:0] any_entry_s14;
  input wire any_match_s14;
  input wire [ASL_ENT_DATA_W-1:0] any_entry_s15;
  input wire any_match_s15;

  input wire [ASL_UPLINKS-1:0] chg_mask_s15;
  input wire [ASL_UPLINK_W-1:0] chg_hash_path_s15;
  input wire [ASL_KIND_W-1:0] chg_hash_kind_s15;
  input wire chg_grp_ok_s15;
  input wire sel_grant_s9;
  input wire sel_found_s15;
  input wire [ASL_UPLINK_W-1:0] sel_path_s15;

  // ---------------------------------------------------------------- reset
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------- design
  wire                       lane_valid_s1;
  wire [      ASL_KEY_W-1:0] lane_key_s1;
  wire [     ASL_LEAF_W-1:0] lane_leaf_s1;
  wire                       lane_flt_valid_s3;
  wire [ASL_FLT_INDEX_W-1:0] lane_index_s3;
  wire                       lane_wr_v_s16;
  wire                       lane_wr_hit_s16;
  wire [ ASL_ENT_DATA_W-1:0] lane_wr_entry_s16;
  wire                       lane_mem_valid_s8;
  wire [    ASL_GROUP_W-1:0] lane_group_s8;
  wire [     ASL_SLOT_W-1:0] lane_slot_s8;
  wire [      ASL_DIV_W-1:0] lane_div_s8;
  wire                       lane_tile_req_s9;
  wire [     ASL_LEAF_W-1:0] lane_leaf_s9;
  wire                       dec_valid;
  wire [   ASL_UPLINK_W-1:0] dec_uplink;
  wire [     ASL_KIND_W-1:0] dec_kind;
  wire [      ASL_LEV_W-1:0] lane_events;
  wire [      ASL_LEN_W-1:0] lane_bytes;

  reg  [ ASL_ENT_DATA_W-1:0] flt_entry_s7;
  reg                        flt_match_s7;
  reg  [ ASL_ENT_DATA_W-1:0] flt_entry_s8;
  reg                        flt_dep_s8;
  reg  [ ASL_ENT_DATA_W-1:0] flt_entry_s14;
  reg                        flt_match_s14;
  reg  [ ASL_ENT_DATA_W-1:0] flt_entry_s15;
  reg                        flt_match_s15;
  wire [    ASL_UPLINKS-1:0] chg_live_s15;

  asl_lane #(
      .ASL_CONG   (ASL_CONG),
      .ASL_FLOWLET(1)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_valid       (desc_valid),
      .desc_key         ({ASL_KEY_W{1'b0}}),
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
      .flt_cover_s8     (any_cover_s8),
      .flt_mark_s8      (any_mark_s8),
      .flt_run_age_s8   (any_run_age_s8),
      .flt_run_s8       (any_run_s8),
      .flt_entry_s14    (flt_entry_s14),
      .flt_match_s14    (flt_match_s14),
      .flt_entry_s15    (flt_entry_s15),
      .flt_match_s15    (flt_match_s15),
      .lane_wr_v_s16    (lane_wr_v_s16),
      .lane_wr_hit_s16  (lane_wr_hit_s16),
      .lane_wr_entry_s16(lane_wr_entry_s16),
      .lane_mem_valid_s8(lane_mem_valid_s8),
      .lane_group_s8    (lane_group_s8),
      .lane_slot_s8     (lane_slot_s8),
      .lane_div_s8      (lane_div_s8),
      .chg_mask_s15     (chg_mask_s15),
      .chg_hash_path_s15(chg_hash_path_s15),
      .chg_hash_kind_s15(chg_hash_kind_s15),
      .chg_walk_s15     (chg_live_s15),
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

  // ---------------------------------------------------------------- descriptor record
  // Stage k holds the descriptor of cycle t in cycle t+k. The values of
  // cycle t (T, GAP, tracked, congestion enable, window) enter stage 1, the
  // index, tag and gap G of t+3 enter stage 4, the snapshot of t+7 stage 8,
  // the request, fallback, mark, run flag and run age of t+8 stage 9 and
  // the grant of t+9 stage 10.
  reg [LAST:1] h_v = {LAST{1'b0}};
  reg [LAST:1] h_tr;
  reg [LAST:1] h_cong;
  reg [LAST:1] h_win;
  reg [LAST:1] h_req;
  reg [LAST:1] h_grant;
  reg [LAST:1] h_fb;
  reg [LAST:1] h_mark;
  reg [LAST:1] h_inrun;
  reg [ASL_TS_W-1:0] h_run[1:LAST];
  reg [ASL_TS_W-1:0] h_ts[1:LAST];
  reg [ASL_TS_W-1:0] h_gap[1:LAST];
  reg [ASL_TS_W-1:0] h_own[1:LAST];
  reg [ASL_FLT_INDEX_W-1:0] h_idx[1:LAST];
  reg [ASL_FLT_TAG_W-1:0] h_tag[1:LAST];
  reg [ASL_UPLINKS-1:0] h_snap[1:LAST];
  integer k;

  // tracked lookup of a stage
  wire [LAST:1] h_look = h_v & h_tr;

  // G of section 12.6 from the adaptive inputs of s3 and GAP of cycle t
  wire s3_narrow = (ASL_CONG != 0) && gap_use_s3 && gap_value_s3 < h_gap[3];
  wire [ASL_TS_W-1:0] s3_own = s3_narrow ? gap_value_s3 : h_gap[3];

  wire [ASL_UPLINKS-1:0] s7_snap = uplink_up & ~csr_admin_down;
  wire s8_req;

  // Section 5.11: the cover, the mark, the run flag and the run age of
  // each descriptor are free.
  wire s8_fallback = !any_cover_s8 || any_mark_s8;

  always @(posedge clk) begin
    h_v[1]    <= rst_n & desc_valid;
    h_tr[1]   <= !age_init_busy;
    h_cong[1] <= (ASL_CONG != 0) && csr_cong_en;
    h_win[1]  <= age_window;
    h_ts[1]   <= age_now_q;
    h_gap[1]  <= csr_gap;
    for (k = 1; k < LAST; k = k + 1) begin
      h_v[k+1]    <= rst_n & h_v[k];
      h_tr[k+1]   <= h_tr[k];
      h_cong[k+1] <= h_cong[k];
      h_win[k+1]  <= h_win[k];
      h_ts[k+1]   <= h_ts[k];
      h_gap[k+1]  <= h_gap[k];
      h_own[k+1]  <= h_own[k];
      h_idx[k+1]  <= h_idx[k];
      h_tag[k+1]  <= h_tag[k];
      h_snap[k+1] <= h_snap[k];
      h_req[k+1]  <= h_req[k];
      h_grant[k+1] <= h_grant[k];
      h_fb[k+1]   <= h_fb[k];
      h_mark[k+1] <= h_mark[k];
      h_inrun[k+1] <= h_inrun[k];
      h_run[k+1]  <= h_run[k];
    end
    h_own[4]    <= s3_own;
    h_idx[4]    <= hash_h0_s3[ASL_FLT_INDEX_W-1:0];
    h_tag[4]    <= hash_h0_s3[ASL_H0_TAG_LSB+:ASL_FLT_TAG_W];
    h_snap[8]   <= s7_snap;
    h_req[9]    <= s8_req;
    h_fb[9]     <= s8_fallback;
    h_mark[9]   <= any_mark_s8;
    h_inrun[9]  <= any_run_s8;
    h_run[9]    <= any_run_age_s8;
    h_grant[10] <= sel_grant_s9;
  end

  // ---------------------------------------------------------------- class model
  // Section 5.3: a = (T - E.ts) mod 4096, fresh when E.valid and a <= G,
  // held when E.valid and a <= GAP.
  function automatic [ASL_TS_W-1:0] entry_age;
    input [ASL_ENT_DATA_W-1:0] entry;
    input [ASL_TS_W-1:0] ts;
    entry_age = ts - entry[ASL_ENT_TS_LSB+:ASL_TS_W];
  endfunction

  function automatic young;
    input [ASL_ENT_DATA_W-1:0] entry;
    input [ASL_TS_W-1:0] ts;
    input [ASL_TS_W-1:0] gap;
    young = entry[ASL_ENT_VALID_BIT] && entry_age(entry, ts) <= gap;
  endfunction

  function automatic same_tag;
    input [ASL_ENT_DATA_W-1:0] entry;
    input [ASL_FLT_TAG_W-1:0] tag;
    same_tag = entry[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] == tag;
  endfunction

  function automatic [ASL_UPLINK_W-1:0] entry_path;
    input [ASL_ENT_DATA_W-1:0] entry;
    entry_path = entry[ASL_ENT_PATH_LSB+:ASL_UPLINK_W];
  endfunction

  // ---------------------------------------------------------------- store
  // Entries in descriptor order, written at s16 with the model's own write.
  // The initial contents are free, so every stored tag and age is reached.
  reg [ASL_ENT_DATA_W-1:0] ref_mem[0:SLOTS-1];
  reg exp_wr_s16;
  reg [ASL_ENT_DATA_W-1:0] exp_entry_s16;

  function automatic [SLOT_W-1:0] slot;
    input [ASL_FLT_INDEX_W-1:0] index;
    slot = index[SLOT_W-1:0];
  endfunction

  always @(posedge clk) begin
    if (rst_n && h_look[LAST] && exp_wr_s16) ref_mem[slot(h_idx[LAST])] <= exp_entry_s16;
  end

  // The s16 write reaches the views of s7, s14 and s15 in its own cycle.
  wire bc7 = h_look[LAST] && h_idx[LAST] == h_idx[7];
  wire bc14 = h_look[LAST] && h_idx[LAST] == h_idx[14];
  wire bc15 = h_look[LAST] && h_idx[LAST] == h_idx[15];
  wire wr16 = rst_n && h_look[LAST] && exp_wr_s16;
  wire [ASL_ENT_DATA_W-1:0] want15 = (bc15 && wr16) ? exp_entry_s16 : ref_mem[slot(h_idx[15])];
  wire [ASL_ENT_DATA_W-1:0] want8 = ref_mem[slot(h_idx[8])];

  reg dep8;
  always @(*) begin
    dep8 = 1'b0;
    for (k = 9; k <= LAST; k = k + 1) begin
      if (h_look[k] && h_idx[k] == h_idx[8]) dep8 = 1'b1;
    end
  end

  // The store contract proved by formal-flt: the entry of s8 and the views
  // of s7, s14 and s15 are the in-order entry, where a view is the lane's
  // own s16 write under the match flag and the store entry otherwise. The
  // store entry under a taken match is left free.
  always @(*) begin
    flt_match_s7  = h_look[7] ? bc7 : any_match_s7;
    flt_match_s14 = h_look[14] ? bc14 : any_match_s14;
    flt_match_s15 = h_look[15] ? bc15 : any_match_s15;
    flt_entry_s7  = ref_mem[slot(h_idx[7])];
    flt_entry_s14 = ref_mem[slot(h_idx[14])];
    flt_entry_s15 = ref_mem[slot(h_idx[15])];
    if (!h_look[7] || (bc7 && lane_wr_v_s16)) flt_entry_s7 = any_entry_s7;
    if (!h_look[14] || (bc14 && lane_wr_v_s16)) flt_entry_s14 = any_entry_s14;
    if (!h_look[15] || (bc15 && lane_wr_v_s16)) flt_entry_s15 = any_entry_s15;
    flt_entry_s8 = h_look[8] ? want8 : any_entry_s8;
    flt_dep_s8   = h_look[8] ? dep8 : any_dep_s8;
  end

  // ---------------------------------------------------------------- group state
  // L = S & members (section 6.3), with S the snapshot of t+7.
  assign chg_live_s15 = chg_mask_s15 & h_snap[15];

  // ---------------------------------------------------------------- tile request
  // Section 8.1: the class without the member check, in t+8.
  wire [ASL_UPLINK_W-1:0] path8 = entry_path(want8);
  wire same8 = same_tag(want8, h_tag[8]);
  wire early_hit8 = same8 && young(want8, h_ts[8], h_own[8]) && h_snap[8][path8];
  wire early_coll8 = !same8 && young(want8, h_ts[8], h_gap[8]);
  assign s8_req = h_look[8] && h_cong[8] && !h_win[8] && !dep8
      && !early_hit8 && !early_coll8 && !want8[ASL_ENT_CON_BIT] && !s8_fallback;

  // ---------------------------------------------------------------- class and decision
  wire [ASL_UPLINK_W-1:0] path15 = entry_path(want15);
  wire same15 = same_tag(want15, h_tag[15]);
  wire fresh15 = young(want15, h_ts[15], h_own[15]);
  wire held15 = young(want15, h_ts[15], h_gap[15]);
  wire member15 = chg_mask_s15[path15];
  wire class_hit15 = same15 && fresh15 && member15 && h_snap[15][path15];
  wire class_coll15 = (!same15 && held15) || (same15 && fresh15 && !member15);
  wire class_start15 = !class_hit15 && !class_coll15;

  // Section 5.11 fallback of a start that is not covered or is marked.
  // The run tests take the run age r of E's key and look at neither E.ts
  // nor E.valid.
  wire [ASL_TS_W-1:0] age15 = entry_age(want15, h_ts[15]);
  wire valid15 = want15[ASL_ENT_VALID_BIT];
  wire run_own15 = h_inrun[15] && h_run[15] <= h_own[15];
  wire run_other15 = h_inrun[15] && h_run[15] <= h_gap[15];
  wire fb15 = class_start15 && h_fb[15];
  wire hit15 = fb15 ? same15 && member15 && h_snap[15][path15] && run_own15 : class_hit15;
  wire coll15 = fb15 ? !same15 && (held15 || run_other15) : class_coll15;
  wire start15 = !hit15 && !coll15;
  wire classed15 = h_tr[15] && chg_grp_ok_s15;
  wire cong_used15 = h_tr[15] && start15 && h_grant[15] && sel_found_s15;

  reg [ASL_KIND_W-1:0] kind15;
  reg [ASL_UPLINK_W-1:0] uplink15;

  always @(*) begin
    if (!chg_grp_ok_s15) begin
      kind15   = ASL_KIND_NOPATH;
      uplink15 = {ASL_UPLINK_W{1'b0}};
    end else if (h_tr[15] && hit15) begin
      kind15   = ASL_KIND_KEEP;
      uplink15 = path15;
    end else if (cong_used15) begin
      kind15   = ASL_KIND_CONG;
      uplink15 = sel_path_s15;
    end else begin
      kind15   = chg_hash_kind_s15;
      uplink15 = chg_hash_path_s15;
    end
  end

  // Section 5.4 writes. A hit, fallback hits included, writes ts = T and
  // valid = 1 whenever E.ts differs from T or E.valid is clear.
  wire wr15 = classed15 && kind15 != ASL_KIND_NOPATH
      && ((hit15 && (age15 != 0 || !valid15)) || (coll15 && !want15[ASL_ENT_CON_BIT]) || start15);

  reg [ASL_ENT_DATA_W-1:0] entry15;

  always @(*) begin
    entry15 = want15;
    if (start15) begin
      entry15[ASL_ENT_VALID_BIT] = 1'b1;
      entry15[ASL_ENT_CON_BIT] = 1'b0;
      entry15[ASL_ENT_INH_BIT] = !cong_used15;
      entry15[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] = h_tag[15];
      entry15[ASL_ENT_PATH_LSB+:ASL_UPLINK_W] = uplink15;
      entry15[ASL_ENT_TS_LSB+:ASL_TS_W] = h_ts[15];
    end else if (hit15) begin
      entry15[ASL_ENT_VALID_BIT] = 1'b1;
      entry15[ASL_ENT_TS_LSB+:ASL_TS_W] = h_ts[15];
    end else begin
      entry15[ASL_ENT_CON_BIT] = 1'b1;
    end
  end

  reg [ASL_LEV_W-1:0] events15;

  always @(*) begin
    events15 = {ASL_LEV_W{1'b0}};
    events15[ASL_LEV_DECISION] = 1'b1;
    events15[ASL_LEV_START] = classed15 && start15;
    events15[ASL_LEV_HIT] = classed15 && hit15;
    events15[ASL_LEV_COLLISION] = classed15 && coll15;
    events15[ASL_LEV_INHERITED] = wr15 && start15 && !cong_used15;
    events15[ASL_LEV_TILE_OVF] = h_req[15] && !h_grant[15];
    events15[ASL_LEV_NOPATH] = kind15 == ASL_KIND_NOPATH;
    events15[ASL_LEV_CONG] = kind15 == ASL_KIND_CONG;
    events15[ASL_LEV_REMAP] = kind15 == ASL_KIND_REMAP;
  end

  reg [ASL_KIND_W-1:0] exp_kind_s16;
  reg [ASL_UPLINK_W-1:0] exp_uplink_s16;
  reg [ASL_LEV_W-1:0] exp_events_s16;
  reg exp_wr_hit_s16;

  always @(posedge clk) begin
    exp_wr_hit_s16 <= h_look[15] && wr15 && hit15;
    exp_kind_s16   <= kind15;
    exp_uplink_s16 <= uplink15;
    exp_events_s16 <= events15;
    exp_wr_s16     <= h_look[15] && wr15;
    exp_entry_s16  <= entry15;
  end

  // ---------------------------------------------------------------- environment
  reg [ASL_FLT_INDEX_W-1:0] idx3;

  always @(*) begin
    idx3 = hash_h0_s3[ASL_FLT_INDEX_W-1:0];
    assume (csr_gap >= 1 && csr_gap <= ASL_GAP_MAX);
    assume (chg_hash_kind_s15 == ASL_KIND_HASH || chg_hash_kind_s15 == ASL_KIND_REMAP
        || chg_hash_kind_s15 == ASL_KIND_NOPATH);
    if (chg_hash_kind_s15 == ASL_KIND_NOPATH) assume (chg_hash_path_s15 == {ASL_UPLINK_W{1'b0}});
    // The walk is proved on its own, so a remap start here is live itself.
    if (chg_hash_kind_s15 == ASL_KIND_REMAP) assume (chg_live_s15[chg_hash_path_s15]);
    if (sel_grant_s9) assume (lane_tile_req_s9);
    if (sel_found_s15) assume (h_v[15] && h_grant[15]);
    // Two indices share a slot only when they are never in flight together.
    if (h_look[3]) begin
      for (k = 4; k <= LAST; k = k + 1) begin
        if (h_look[k] && slot(h_idx[k]) == slot(idx3)) assume (h_idx[k] == idx3);
      end
    end
  end

  // ---------------------------------------------------------------- properties
  always @(*) begin
    if (rst_n) begin
      assert (lane_flt_valid_s3 == h_look[3]);
      if (h_look[3]) assert (lane_index_s3 == idx3);
`ifndef LANE_GAP_NO_REQ
      assert (lane_tile_req_s9 == (h_v[9] && h_req[9]));
`endif
      assert (dec_valid == h_v[LAST]);
      if (!h_v[LAST]) begin
        assert (lane_events == {ASL_LEV_W{1'b0}} && !lane_wr_v_s16 && !lane_wr_hit_s16);
      end
      if (h_v[LAST]) begin
        assert (lane_events[ASL_LEV_HIT] == exp_events_s16[ASL_LEV_HIT]);
        assert (lane_events[ASL_LEV_COLLISION] == exp_events_s16[ASL_LEV_COLLISION]);
        assert (lane_events[ASL_LEV_START] == exp_events_s16[ASL_LEV_START]);
        assert (lane_events == exp_events_s16);
        assert (dec_kind == exp_kind_s16);
        assert (dec_uplink == exp_uplink_s16);
        assert (lane_wr_v_s16 == (h_look[LAST] && exp_wr_s16));
        assert (lane_wr_hit_s16 == (h_look[LAST] && exp_wr_hit_s16));
        if (lane_wr_v_s16) assert (lane_wr_entry_s16 == exp_entry_s16);
      end
    end
  end

  // ---------------------------------------------------------------- reachability
`ifdef LANE_GAP_COVER
  wire narrow15 = h_own[15] < h_gap[15];
  wire stand15 = same15 && member15 && h_snap[15][path15];
  wire own_flow15 = valid15 && stand15;
  reg cv_hit_edge, cv_own_start, cv_other_coll, cv_coll_edge, cv_forward, cv_cong;
  reg cv_fb_hit, cv_fb_coll, cv_hit_same, cv_hit_step;
  reg cv_fb_edge, cv_fb_over, cv_fb_held, cv_fb_free, cv_fb_plain, cv_fb_mark;
  reg cv_fb_zero, cv_fwd_invalid;

  always @(posedge clk) begin
    cv_hit_edge <= classed15 && !fb15 && hit15 && narrow15 && age15 == h_own[15];
    cv_own_start <= classed15 && !fb15 && own_flow15 && held15 && age15 == h_own[15] + 1'b1;
    cv_other_coll <= classed15 && !same15 && held15 && !young(want15, h_ts[15], h_own[15]);
    cv_coll_edge <= classed15 && !same15 && narrow15 && age15 == h_gap[15] && valid15;
    cv_hit_same <= classed15 && !fb15 && hit15 && age15 == 0;
    cv_hit_step <= classed15 && !fb15 && hit15 && age15 == 1;
    cv_forward <= h_look[15] && bc15 && wr16 && classed15 && hit15;
    cv_cong <= cong_used15 && h_own[15] < h_gap[15];
    cv_fb_hit <= classed15 && fb15 && hit15 && !held15;
    cv_fb_coll <= classed15 && fb15 && coll15 && !held15;
    cv_fb_edge <= classed15 && fb15 && hit15 && narrow15 && h_run[15] == h_own[15];
    cv_fb_over <= classed15 && fb15 && h_inrun[15] && stand15 && narrow15
        && h_run[15] == h_own[15] + 1'b1;
    cv_fb_held <= classed15 && fb15 && coll15 && !valid15 && narrow15 && h_run[15] == h_gap[15];
    cv_fb_free <= classed15 && fb15 && h_inrun[15] && !same15 && h_run[15] == h_gap[15] + 1'b1;
    cv_fb_plain <= classed15 && fb15 && !h_mark[15] && own_flow15 && !fresh15;
    cv_fb_mark <= classed15 && fb15 && h_mark[15] && !h_inrun[15] && own_flow15 && !fresh15;
    cv_fb_zero <= classed15 && fb15 && hit15 && !valid15 && age15 == 0;
    cv_fwd_invalid <= h_look[15] && bc15 && wr16 && !exp_entry_s16[ASL_ENT_VALID_BIT]
        && classed15 && fb15 && !same15;
  end

  always @(*) begin
    if (rst_n && h_v[LAST]) begin
      cover (cv_hit_edge && lane_events[ASL_LEV_HIT]);
      cover (cv_own_start && lane_events[ASL_LEV_START]);
      cover (cv_other_coll && lane_events[ASL_LEV_COLLISION]);
      cover (cv_coll_edge && lane_events[ASL_LEV_COLLISION]);
      cover (cv_hit_same && lane_events[ASL_LEV_HIT] && !lane_wr_v_s16);
      cover (cv_hit_step && lane_events[ASL_LEV_HIT] && lane_wr_v_s16);
      cover (cv_forward && lane_events[ASL_LEV_HIT]);
      cover (cv_cong && dec_kind == ASL_KIND_CONG);
      cover (cv_fb_hit && dec_kind == ASL_KIND_KEEP);
      cover (cv_fb_coll && lane_events[ASL_LEV_COLLISION]);
      cover (cv_fb_edge && dec_kind == ASL_KIND_KEEP);
      cover (cv_fb_over && lane_events[ASL_LEV_START]);
      cover (cv_fb_held && lane_events[ASL_LEV_COLLISION]);
      cover (cv_fb_free && lane_events[ASL_LEV_START]);
      cover (cv_fb_plain && lane_events[ASL_LEV_START]);
      cover (cv_fb_mark && lane_events[ASL_LEV_START]);
      cover (cv_fb_hit && lane_wr_hit_s16);
      cover (cv_fb_zero && lane_wr_hit_s16 && lane_wr_entry_s16[ASL_ENT_VALID_BIT]);
      cover (cv_fwd_invalid && lane_events[ASL_LEV_COLLISION]);
    end
  end
`endif

endmodule
