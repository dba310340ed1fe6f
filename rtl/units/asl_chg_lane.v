// ============================================================================
// asl_chg_lane.v : member replica and live select of one lane
// ============================================================================

module asl_chg_lane (
    clk,
    rst_n,
    chg_snap,
    chg_weight_s10,
    chg_weight_s14,
    lane_mem_valid_s8,
    lane_group_s8,
    lane_slot_s8,
    lane_div_s8,
    chg_grp_valid,
    chg_serve_q,
    chg_buf_group_q,
    chg_buf_slots_q,
    chg_buf_mask_q,
    chg_wr_pend,
    chg_wr_done,
    chg_live_s10,
    chg_mask_s15,
    chg_hash_path_s15,
    chg_hash_kind_s15,
    chg_grp_ok_s15,
    chg_walk_s15,
    flt_settled
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  localparam MACRO_W = ASL_MEM_MACRO_W;
  localparam SLOT_IN_W = ASL_SLOT_W - MACRO_W;
  localparam SLOTS_W = ASL_MEM_SLOTS * ASL_UPLINK_W;
  localparam TABLE_W = ASL_SLOTS * ASL_UPLINK_W;
  localparam BLOCK = ASL_UPLINKS >= 8 ? 8 : ASL_UPLINKS;
  localparam BLOCKS = ASL_UPLINKS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * ASL_WEIGHT_MAX + 1);
  localparam [ASL_WEIGHT_VEC_W-1:0] WEIGHT_RESET = {ASL_WEIGHT_REGS{ASL_WEIGHT_RESET}};

  input wire clk;
  input wire rst_n;

  input wire [ASL_UPLINKS-1:0] chg_snap;
  input wire [ASL_WEIGHT_VEC_W-1:0] chg_weight_s10;
  input wire [ASL_WEIGHT_VEC_W-1:0] chg_weight_s14;
  input wire lane_mem_valid_s8;
  input wire [ASL_GROUP_W-1:0] lane_group_s8;
  input wire [ASL_SLOT_W-1:0] lane_slot_s8;
  input wire [ASL_DIV_W-1:0] lane_div_s8;
  input wire [ASL_GROUPS-1:0] chg_grp_valid;

  // commit buffer and replica writes
  input wire chg_serve_q;
  input wire [ASL_GROUP_W-1:0] chg_buf_group_q;
  input wire [TABLE_W-1:0] chg_buf_slots_q;
  input wire [ASL_UPLINKS-1:0] chg_buf_mask_q;
  input wire [ASL_MEM_MACROS-1:0] chg_wr_pend;
  output wire [ASL_MEM_MACROS-1:0] chg_wr_done;

  output reg [ASL_UPLINKS-1:0] chg_live_s10;
  output reg [ASL_UPLINKS-1:0] chg_mask_s15;
  output reg [ASL_UPLINK_W-1:0] chg_hash_path_s15;
  output reg [ASL_KIND_W-1:0] chg_hash_kind_s15;
  output reg chg_grp_ok_s15;
  output reg [ASL_UPLINKS-1:0] chg_walk_s15;
  input wire flt_settled;

  // ---------------------------------------------------------------- replica access
  // A read of the group held in the commit buffer is served from the buffer,
  // so it leaves its macro free for the replica write.
  wire chg_hit_s8 = chg_serve_q & (lane_group_s8 == chg_buf_group_q);
  wire chg_read_s8 = lane_mem_valid_s8 & ~chg_hit_s8;
  wire [MACRO_W-1:0] chg_macro_s8 = lane_slot_s8[ASL_SLOT_W-1:SLOT_IN_W];

  // A read of the word that the lane took from its replicas in the previous
  // cycle reuses the held copy and leaves the macro free. A buffer hit breaks
  // the run, so a held word never spans a replica write of its own group.
  reg chg_read_s9;
  reg [ASL_GROUP_W-1:0] chg_group_s9;
  reg [ASL_SLOT_W-1:0] chg_slot_s9;
  wire [MACRO_W-1:0] chg_macro_s9 = chg_slot_s9[ASL_SLOT_W-1:SLOT_IN_W];

  wire chg_reuse_s8 = chg_read_s8 & chg_read_s9 & (lane_group_s8 == chg_group_s9)
      & (chg_macro_s8 == chg_macro_s9);
  wire chg_fetch_s8 = chg_read_s8 & ~chg_reuse_s8;

  wire [ASL_MEM_MACROS-1:0] chg_rd_en_s8;
  wire [ASL_MEM_WORD_W*ASL_MEM_BANKS-1:0] chg_bank_word_s9;

  genvar m;
  generate
    for (m = 0; m < ASL_MEM_MACROS; m = m + 1) begin : g_read
      assign chg_rd_en_s8[m] = chg_fetch_s8 & (chg_macro_s8 == m);
    end
  endgenerate

  // The replicas sit in two banks of four, each laid out on its own, and a
  // bank returns the word of the macro that the low slot bits name.
  localparam BANK_MACRO_W = ASL_MEM_BANK_MACRO_W;
  localparam BANK_SLOTS_W = ASL_MEM_BANK_MACROS * SLOTS_W;

  genvar k;
  generate
    for (k = 0; k < ASL_MEM_BANKS; k = k + 1) begin : g_bank
      asl_chg_bank u_bank (
          .clk              (clk),
          .chg_rd_en_s8     (chg_rd_en_s8[k*ASL_MEM_BANK_MACROS+:ASL_MEM_BANK_MACROS]),
          .lane_group_s8    (lane_group_s8),
          .chg_buf_group_q  (chg_buf_group_q),
          .chg_buf_slots_q  (chg_buf_slots_q[k*BANK_SLOTS_W+:BANK_SLOTS_W]),
          .chg_buf_mask_q   (chg_buf_mask_q),
          .chg_wr_pend      (chg_wr_pend[k*ASL_MEM_BANK_MACROS+:ASL_MEM_BANK_MACROS]),
          .chg_wr_done      (chg_wr_done[k*ASL_MEM_BANK_MACROS+:ASL_MEM_BANK_MACROS]),
          .chg_bank_macro_s9(chg_macro_s9[BANK_MACRO_W-1:0]),
          .chg_bank_word_s9 (chg_bank_word_s9[k*ASL_MEM_WORD_W+:ASL_MEM_WORD_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- base and standing vectors
  // While the lane is not settled the remap divides over the base taken at
  // the last settled cycle, and an uplink stands only while it has stayed up
  // since then, so a flow whose install was dropped finds its path again.
  reg  [ASL_UPLINKS-1:0] chg_base_q;
  reg  [ASL_UPLINKS-1:0] chg_stand_q;
  wire [ASL_UPLINKS-1:0] chg_base = flt_settled ? chg_snap : chg_base_q;
  wire [ASL_UPLINKS-1:0] chg_stand = flt_settled ? chg_snap : chg_stand_q & chg_snap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_base_q  <= {ASL_UPLINKS{1'b0}};
      chg_stand_q <= {ASL_UPLINKS{1'b0}};
    end else begin
      chg_base_q  <= chg_base;
      chg_stand_q <= chg_stand;
    end
  end

  // ---------------------------------------------------------------- s9 member word
  reg                   chg_ok_s9;
  reg                   chg_settled_s9;
  reg                   chg_hit_s9;
  reg                   chg_reuse_s9;
  reg [  ASL_DIV_W-1:0] chg_div_s9;
  reg [ASL_UPLINKS-1:0] chg_snap_s9;
  reg [ASL_UPLINKS-1:0] chg_base_s9;
  reg [ASL_UPLINKS-1:0] chg_stand_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_ok_s9      <= 1'b0;
      chg_settled_s9 <= 1'b0;
      chg_hit_s9     <= 1'b0;
      chg_read_s9    <= 1'b0;
      chg_reuse_s9   <= 1'b0;
    end else begin
      chg_ok_s9      <= lane_mem_valid_s8 & chg_grp_valid[lane_group_s8];
      chg_settled_s9 <= flt_settled;
      chg_hit_s9     <= chg_hit_s8;
      chg_read_s9    <= chg_read_s8;
      chg_reuse_s9   <= chg_reuse_s8;
    end
  end

  always @(posedge clk) begin
    chg_slot_s9  <= lane_slot_s8;
    chg_group_s9 <= lane_group_s8;
    chg_div_s9   <= lane_div_s8;
    chg_snap_s9  <= chg_snap;
    chg_base_s9  <= chg_base;
    chg_stand_s9 <= chg_stand;
  end

  // held word
  wire chg_fetch_s9 = chg_read_s9 & ~chg_reuse_s9;
  wire [ASL_MEM_WORD_W-1:0] chg_fetch_word_s9 =
      chg_bank_word_s9[chg_macro_s9[MACRO_W-1]*ASL_MEM_WORD_W+:ASL_MEM_WORD_W];
  reg [ASL_MEM_WORD_W-1:0] chg_held_word_q;

  always @(posedge clk) begin
    if (chg_fetch_s9) chg_held_word_q <= chg_fetch_word_s9;
  end

  wire [ASL_MEM_WORD_W-1:0] chg_word_s9 = chg_reuse_s9 ? chg_held_word_q : chg_fetch_word_s9;
  wire [ASL_UPLINK_W-1:0] chg_rep_member_s9 =
      chg_word_s9[chg_slot_s9[SLOT_IN_W-1:0]*ASL_UPLINK_W+:ASL_UPLINK_W];
  wire [ASL_UPLINK_W-1:0] chg_buf_member_s9 =
      chg_buf_slots_q[chg_slot_s9*ASL_UPLINK_W+:ASL_UPLINK_W];

  // Reads of uncommitted groups and idle cycles give an empty word, so the
  // never-written replica rows do not reach the outputs.
  wire [ASL_UPLINKS-1:0] chg_mask_s9 =
      !chg_ok_s9 ? {ASL_UPLINKS{1'b0}} :
      chg_hit_s9 ? chg_buf_mask_q : chg_word_s9[ASL_MEM_WORD_W-1:ASL_MEM_MASK_LSB];
  wire [ASL_UPLINK_W-1:0] chg_member_s9 =
      !chg_ok_s9 ? {ASL_UPLINK_W{1'b0}} : chg_hit_s9 ? chg_buf_member_s9 : chg_rep_member_s9;

  // ---------------------------------------------------------------- reserve levels
  // When no member of the group stands, the standing set comes from the
  // closed levels in the order they were closed, else from the open level.
  // A descriptor that takes the open level closes it in its own cycle. A
  // level is held exactly when it is not empty and the held levels sit at
  // the bottom, so no count or valid flag is stored.
  localparam LEVELS_W = ASL_CHG_LEVELS * ASL_UPLINKS;
  localparam LEVEL_CNT_W = $clog2(ASL_CHG_LEVELS + 1);

  reg [LEVELS_W-1:0] chg_level_q;
  reg [ASL_UPLINKS-1:0] chg_level_union;

  integer i;

  always @(*) begin
    chg_level_union = {ASL_UPLINKS{1'b0}};
    for (i = 0; i < ASL_CHG_LEVELS; i = i + 1) begin
      chg_level_union = chg_level_union | chg_level_q[i*ASL_UPLINKS+:ASL_UPLINKS];
    end
  end

  // descriptor view at s9
  wire [ASL_UPLINKS-1:0] chg_open_s9 = chg_snap_s9 & ~chg_stand_s9 & ~chg_level_union;
  wire [LEVELS_W-1:0] chg_level_snap_s9 = chg_level_q & {ASL_CHG_LEVELS{chg_snap_s9}};

  // Each tier is tested against the mask on its own and the tiers are
  // picked last, because the mask is the late arrival from the replicas.
  wire [ASL_UPLINKS-1:0] chg_stand_mask_s9 = chg_stand_s9 & chg_mask_s9;
  wire chg_stand_any_s9 = |chg_stand_mask_s9;
  wire chg_open_any_s9 = |(chg_open_s9 & chg_mask_s9);
  wire [ASL_CHG_LEVELS-1:0] chg_level_any_s9;

  genvar n;
  generate
    for (n = 0; n < ASL_CHG_LEVELS; n = n + 1) begin : g_level_any
      assign chg_level_any_s9[n] = |(chg_level_snap_s9[n*ASL_UPLINKS+:ASL_UPLINKS] & chg_mask_s9);
    end
  endgenerate

  // one-hot tier pick
  wire [ASL_CHG_LEVELS-1:0] chg_level_below_s9;
  wire [ASL_CHG_LEVELS-1:0] chg_level_pick_s9;

  assign chg_level_below_s9[0] = chg_stand_any_s9;

  generate
    for (n = 1; n < ASL_CHG_LEVELS; n = n + 1) begin : g_level_below
      assign chg_level_below_s9[n] = chg_level_below_s9[n-1] | chg_level_any_s9[n-1];
    end
  endgenerate

  assign chg_level_pick_s9 = chg_level_any_s9 & ~chg_level_below_s9;

  wire chg_open_use_s9 = chg_open_any_s9 & ~chg_stand_any_s9 & ~|chg_level_any_s9;

  // narrow and compact
  wire [LEVELS_W-1:0] chg_level_keep = chg_level_q & {ASL_CHG_LEVELS{chg_snap}};
  wire [ASL_UPLINKS-1:0] chg_open_keep = chg_open_s9 & chg_snap;
  wire [ASL_CHG_LEVELS-1:0] chg_level_left;
  wire [(ASL_CHG_LEVELS+1)*LEVEL_CNT_W-1:0] chg_level_rank;

  assign chg_level_rank[LEVEL_CNT_W-1:0] = {LEVEL_CNT_W{1'b0}};

  generate
    for (n = 0; n < ASL_CHG_LEVELS; n = n + 1) begin : g_level_left
      assign chg_level_left[n] = |chg_level_keep[n*ASL_UPLINKS+:ASL_UPLINKS];
      assign chg_level_rank[(n+1)*LEVEL_CNT_W+:LEVEL_CNT_W] =
          chg_level_rank[n*LEVEL_CNT_W+:LEVEL_CNT_W] + {{LEVEL_CNT_W - 1{1'b0}}, chg_level_left[n]};
    end
  endgenerate

  wire [LEVEL_CNT_W-1:0] chg_level_count = chg_level_rank[ASL_CHG_LEVELS*LEVEL_CNT_W+:LEVEL_CNT_W];

  // A removed level is empty, so the compaction needs only an OR of the
  // levels that move to each place.
  reg [LEVELS_W-1:0] chg_level_pack;

  integer place;
  integer level;

  always @(*) begin
    chg_level_pack = {LEVELS_W{1'b0}};
    for (place = 0; place < ASL_CHG_LEVELS; place = place + 1) begin
      for (level = place; level < ASL_CHG_LEVELS; level = level + 1) begin
        if (chg_level_rank[level*LEVEL_CNT_W+:LEVEL_CNT_W] == place[LEVEL_CNT_W-1:0])
          chg_level_pack[place*ASL_UPLINKS+:ASL_UPLINKS] =
              chg_level_pack[place*ASL_UPLINKS+:ASL_UPLINKS]
              | chg_level_keep[level*ASL_UPLINKS+:ASL_UPLINKS];
      end
    end
  end

  // A used open level goes in the first free place, and adds nothing when it
  // is empty or no place is free. The use arrives last.
  wire [LEVELS_W-1:0] chg_level_add;

  generate
    for (n = 0; n < ASL_CHG_LEVELS; n = n + 1) begin : g_level_add
      assign chg_level_add[n*ASL_UPLINKS+:ASL_UPLINKS] =
          {ASL_UPLINKS{chg_open_use_s9 & (chg_level_count == n)}} & chg_open_keep;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chg_level_q <= {LEVELS_W{1'b0}};
    else if (flt_settled) chg_level_q <= {LEVELS_W{1'b0}};
    else chg_level_q <= chg_level_pack | chg_level_add;
  end

  // ---------------------------------------------------------------- s10 standing set
  // chg_live_s10 carries the standing set, and the tiles choose from it, so
  // no new path goes to a member that a later hit would not keep. The picks
  // are one-hot, so the choice is an AND-OR.
  reg [ASL_UPLINKS-1:0] chg_source_s9;

  integer tier;

  always @(*) begin
    chg_source_s9 = {ASL_UPLINKS{chg_stand_any_s9}} & chg_stand_s9
        | {ASL_UPLINKS{chg_open_use_s9}} & chg_open_s9;
    for (tier = 0; tier < ASL_CHG_LEVELS; tier = tier + 1) begin
      chg_source_s9 = chg_source_s9 | {ASL_UPLINKS{chg_level_pick_s9[tier]}}
          & chg_level_snap_s9[tier*ASL_UPLINKS+:ASL_UPLINKS];
    end
  end

  reg [ASL_UPLINKS-1:0] chg_base_s10;
  reg [ASL_UPLINKS-1:0] chg_stand_s10;
  reg [ASL_UPLINKS-1:0] chg_mask_s10;
  reg [ASL_UPLINK_W-1:0] chg_member_s10;
  reg [ASL_DIV_W-1:0] chg_div_s10;
  reg chg_ok_s10;
  reg chg_settled_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_ok_s10      <= 1'b0;
      chg_settled_s10 <= 1'b0;
    end else begin
      chg_ok_s10      <= chg_ok_s9;
      chg_settled_s10 <= chg_settled_s9;
    end
  end

  always @(posedge clk) begin
    chg_live_s10   <= chg_source_s9 & chg_mask_s9;
    chg_base_s10   <= chg_base_s9 & chg_mask_s9;
    chg_stand_s10  <= chg_stand_mask_s9;
    chg_mask_s10   <= chg_mask_s9;
    chg_member_s10 <= chg_member_s9;
    chg_div_s10    <= chg_div_s9;
  end

  // ---------------------------------------------------------------- s10 base weights
  // The remap divides by the weights of the lane's last settled cycle. A
  // settled descriptor takes the tap itself, so the copy needs to load only
  // at the end of a settled run. Its one enable is the settled flag of this
  // tap with the flag one stage behind clear, which a clock gate can take.
  wire chg_base_weight_load_s10 = chg_settled_s10 & ~chg_settled_s9;
  reg [ASL_WEIGHT_VEC_W-1:0] chg_base_weight_hold_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chg_base_weight_hold_s10 <= WEIGHT_RESET;
    else if (chg_base_weight_load_s10) chg_base_weight_hold_s10 <= chg_weight_s10;
  end

  wire [ASL_WEIGHT_VEC_W-1:0] chg_base_weight_s10 =
      chg_settled_s10 ? chg_weight_s10 : chg_base_weight_hold_s10;

  // ---------------------------------------------------------------- s10 weight sums
  wire [ASL_WSUM_W-1:0] chg_wsum_s11;
  wire [BLOCKS*BSUM_W-1:0] chg_bsum_s11;

  asl_chg_wsum #(
      .PATHS(ASL_UPLINKS)
  ) u_wsum (
      .clk           (clk),
      .chg_live_s10  (chg_base_s10),
      .chg_weight_s10(chg_base_weight_s10),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_bsum_s11  (chg_bsum_s11)
  );

  // ---------------------------------------------------------------- s11 to s14 carry
  reg [ASL_UPLINKS-1:0] chg_live_s11;
  reg [ASL_UPLINKS-1:0] chg_live_s12;
  reg [ASL_UPLINKS-1:0] chg_live_s13;
  reg [ASL_UPLINKS-1:0] chg_live_s14;
  reg [ASL_UPLINKS-1:0] chg_base_s11;
  reg [ASL_UPLINKS-1:0] chg_base_s12;
  reg [ASL_UPLINKS-1:0] chg_base_s13;
  reg [ASL_UPLINKS-1:0] chg_base_s14;
  reg [ASL_UPLINKS-1:0] chg_mask_s11;
  reg [ASL_UPLINKS-1:0] chg_mask_s12;
  reg [ASL_UPLINKS-1:0] chg_mask_s13;
  reg [ASL_UPLINKS-1:0] chg_mask_s14;
  reg [ASL_UPLINK_W-1:0] chg_member_s11;
  reg [ASL_UPLINK_W-1:0] chg_member_s12;
  reg [ASL_UPLINK_W-1:0] chg_member_s13;
  reg [ASL_UPLINK_W-1:0] chg_member_s14;
  reg [ASL_DIV_W-1:0] chg_div_s11;
  reg [3:0] chg_ok_pipe;
  reg [3:0] chg_slive_pipe;
  reg [3:0] chg_any_live_pipe;
  reg [3:0] chg_settled_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_ok_pipe       <= 4'd0;
      chg_slive_pipe    <= 4'd0;
      chg_any_live_pipe <= 4'd0;
      chg_settled_pipe  <= 4'd0;
    end else begin
      chg_ok_pipe       <= {chg_ok_pipe[2:0], chg_ok_s10};
      chg_slive_pipe    <= {chg_slive_pipe[2:0], chg_stand_s10[chg_member_s10]};
      chg_any_live_pipe <= {chg_any_live_pipe[2:0], |chg_live_s10};
      chg_settled_pipe  <= {chg_settled_pipe[2:0], chg_settled_s10};
    end
  end

  always @(posedge clk) begin
    chg_live_s11   <= chg_live_s10;
    chg_live_s12   <= chg_live_s11;
    chg_live_s13   <= chg_live_s12;
    chg_live_s14   <= chg_live_s13;
    chg_base_s11   <= chg_base_s10;
    chg_base_s12   <= chg_base_s11;
    chg_base_s13   <= chg_base_s12;
    chg_base_s14   <= chg_base_s13;
    chg_mask_s11   <= chg_mask_s10;
    chg_mask_s12   <= chg_mask_s11;
    chg_mask_s13   <= chg_mask_s12;
    chg_mask_s14   <= chg_mask_s13;
    chg_member_s11 <= chg_member_s10;
    chg_member_s12 <= chg_member_s11;
    chg_member_s13 <= chg_member_s12;
    chg_member_s14 <= chg_member_s13;
    chg_div_s11    <= chg_div_s10;
  end

  // ---------------------------------------------------------------- s11 to s14 modulo
  wire [ASL_WSUM_W:0] chg_part_s14;

  asl_chg_mod #(
      .PATHS(ASL_UPLINKS)
  ) u_mod (
      .clk         (clk),
      .chg_div_s11 (chg_div_s11),
      .chg_wsum_s11(chg_wsum_s11),
      .chg_part_s14(chg_part_s14)
  );

  // ---------------------------------------------------------------- s14 base weights
  wire chg_settled_s13 = chg_settled_pipe[2];
  wire chg_settled_s14 = chg_settled_pipe[3];

  // second copy, loaded as the one at s10
  wire chg_base_weight_load_s14 = chg_settled_s14 & ~chg_settled_s13;
  reg [ASL_WEIGHT_VEC_W-1:0] chg_base_weight_hold_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chg_base_weight_hold_s14 <= WEIGHT_RESET;
    else if (chg_base_weight_load_s14) chg_base_weight_hold_s14 <= chg_weight_s14;
  end

  wire [ASL_WEIGHT_VEC_W-1:0] chg_base_weight_s14 =
      chg_settled_s14 ? chg_weight_s14 : chg_base_weight_hold_s14;

  // ---------------------------------------------------------------- s14 weighted select
  wire [ASL_UPLINK_W-1:0] chg_path_s14;
  wire chg_found_s14;

  asl_chg_wsel #(
      .PATHS(ASL_UPLINKS)
  ) u_wsel (
      .clk           (clk),
      .chg_bsum_s11  (chg_bsum_s11),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_live_s14  (chg_base_s14),
      .chg_weight_s14(chg_base_weight_s14),
      .chg_part_s14  (chg_part_s14),
      .chg_path_s14  (chg_path_s14),
      .chg_found_s14 (chg_found_s14)
  );

  // ---------------------------------------------------------------- s15 hash path
  // bit 0 of each pipe is s11, bit 3 is s14
  wire chg_ok_s14 = chg_ok_pipe[3];
  wire chg_slive_s14 = chg_slive_pipe[3];
  wire chg_any_live_s14 = chg_any_live_pipe[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_grp_ok_s15    <= 1'b0;
      chg_hash_kind_s15 <= ASL_KIND_NOPATH;
      chg_hash_path_s15 <= {ASL_UPLINK_W{1'b0}};
    end else begin
      chg_grp_ok_s15 <= chg_ok_s14;
      if (chg_slive_s14) begin
        chg_hash_kind_s15 <= ASL_KIND_HASH;
        chg_hash_path_s15 <= chg_member_s14;
      end else if (chg_any_live_s14) begin
        chg_hash_kind_s15 <= ASL_KIND_REMAP;
        chg_hash_path_s15 <= chg_found_s14 ? chg_path_s14 : chg_member_s14;
      end else begin
        chg_hash_kind_s15 <= ASL_KIND_NOPATH;
        chg_hash_path_s15 <= {ASL_UPLINK_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    chg_mask_s15 <= chg_mask_s14;
    chg_walk_s15 <= chg_live_s14;
  end

endmodule
