// ============================================================================
// asl_chg_sva.sv : bound checkers for the group tables
// ============================================================================

module asl_chg_sva (
    input wire          clk,
    input wire          rst_n,
    input wire          csr_win_req,
    input wire          csr_win_write,
    input wire [   7:0] csr_win_group,
    input wire [   5:0] csr_win_quad,
    input wire [  31:0] csr_win_wdata,
    input wire [   3:0] csr_win_strb,
    input wire          chg_win_ack,
    input wire          chg_clr_busy_q,
    input wire          chg_cmt_rd_now,
    input wire          chg_win_start,
    input wire          chg_win_wr_now,
    input wire          chg_cmd,
    input wire          chg_cmt_busy_q,
    input wire          chg_cmt_wait_q,
    input wire          chg_cmt_load_q,
    input wire          chg_cmt_build_q,
    input wire          chg_cmt_rd_pend_q,
    input wire          chg_switch,
    input wire          chg_serve_q,
    input wire          chg_ev_q,
    input wire          chg_ev_wait_q,
    input wire [  31:0] chg_done_q,
    input wire [  31:0] chg_wr_done,
    input wire [ 255:0] chg_grp_valid_q,
    input wire          chg_commit_busy,
    input wire [ 255:0] csr_weight,
    input wire          csr_weight_wr,
    input wire [2047:0] chg_weight_line
);

  localparam WEIGHT_VEC_W = 256;
  localparam WEIGHT_STAGES = 7;

  // ---------------------------------------------------------------- window wait
  // Outside the post-reset clear a window access is acknowledged within four
  // cycles, and the clear itself ends within 300 cycles of reset.
  reg [8:0] win_wait_q;
  reg [8:0] clr_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wait_q   <= 9'd0;
      clr_cycles_q <= 9'd0;
    end else begin
      if (csr_win_req && !chg_win_ack && !chg_clr_busy_q) win_wait_q <= win_wait_q + 9'd1;
      else win_wait_q <= 9'd0;
      if (chg_clr_busy_q && clr_cycles_q != 9'h1ff) clr_cycles_q <= clr_cycles_q + 9'd1;
    end
  end

  a_win_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_wait_q <= 9'd4);

  a_clear_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clr_cycles_q <= 9'd300);

  // ---------------------------------------------------------------- window handshake
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) chg_win_ack |=> !chg_win_ack);

  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) chg_win_ack |-> csr_win_req);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_win_req && !chg_win_ack |=> csr_win_req && $stable(
      csr_win_write
  ) && $stable(
      csr_win_group
  ) && $stable(
      csr_win_quad
  ) && $stable(
      csr_win_wdata
  ) && $stable(
      csr_win_strb
  ));

  // ---------------------------------------------------------------- shadow port
  a_shadow_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {chg_clr_busy_q, chg_cmt_rd_now, chg_win_start, chg_win_wr_now}
  ));

  // ---------------------------------------------------------------- commit sequence
  a_busy_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) chg_cmd |-> chg_commit_busy);

  a_busy_through_switch :
  assert property (@(posedge clk) disable iff (!rst_n) chg_cmt_wait_q |-> chg_cmt_busy_q);

  a_buffer_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_switch |-> !chg_cmt_load_q && !chg_cmt_build_q && !chg_cmt_rd_pend_q);

  a_serve_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_serve_q |-> chg_cmt_busy_q && !chg_cmt_wait_q);

  a_replica_write_window :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_wr_done != 32'd0) |-> chg_serve_q);

  a_replica_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_wr_done & chg_done_q) == 32'd0);

  a_wait_while_serving :
  assert property (@(posedge clk) disable iff (!rst_n) chg_ev_wait_q |-> $past(chg_serve_q));

  a_event_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) chg_ev_q |-> $fell(chg_cmt_busy_q));

  a_release_event :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(chg_cmt_busy_q) |-> chg_ev_q);

  a_valid_only_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      chg_switch
  ) |-> $stable(
      chg_grp_valid_q
  ));

  // ---------------------------------------------------------------- weight delay line
  // Stage j must hold the WEIGHT value of j cycles ago once j cycles have
  // passed since reset.
  reg [WEIGHT_VEC_W-1:0] weight_hist_q[1:WEIGHT_STAGES];
  reg [2:0] weight_age_q;

  integer j;

  always @(posedge clk) begin
    weight_hist_q[1] <= csr_weight;
    for (j = 2; j <= WEIGHT_STAGES; j = j + 1) weight_hist_q[j] <= weight_hist_q[j-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) weight_age_q <= 3'd0;
    else if (weight_age_q != 3'd7) weight_age_q <= weight_age_q + 3'd1;
  end

  genvar stage;
  generate
    for (stage = 1; stage <= WEIGHT_STAGES; stage = stage + 1) begin : g_weight
      a_weight_stage :
      assert property (@(posedge clk) disable iff (!rst_n)
          weight_age_q >= stage |->
          chg_weight_line[stage*WEIGHT_VEC_W+:WEIGHT_VEC_W] == weight_hist_q[stage]);
    end
  endgenerate

  // The register changes only in the cycle after a strobe.
  a_weight_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) weight_age_q != 3'd0 && !$past(
      csr_weight_wr
  ) |-> $stable(
      csr_weight
  ));

endmodule

module asl_chg_lane_sva (
    input wire         clk,
    input wire         rst_n,
    input wire [  7:0] lane_group_s8,
    input wire [  2:0] chg_macro_s8,
    input wire         chg_reuse_s8,
    input wire         chg_reuse_s9,
    input wire [  7:0] chg_rd_en_s8,
    input wire [511:0] chg_bank_word_s9,
    input wire [255:0] chg_word_s9,
    input wire [  7:0] chg_wr_pend,
    input wire [  7:0] chg_wr_done,
    input wire [  7:0] chg_buf_group_q,
    input wire         chg_serve_q,
    input wire [ 63:0] chg_snap,
    input wire         flt_settled,
    input wire [ 63:0] chg_base_q,
    input wire [ 63:0] chg_stand_q,
    input wire         chg_ok_s9,
    input wire [ 63:0] chg_snap_s9,
    input wire [ 63:0] chg_stand_s9,
    input wire [ 63:0] chg_mask_s9,
    input wire [255:0] chg_level_q,
    input wire         chg_open_use_s9,
    input wire         chg_ok_s10,
    input wire [ 63:0] chg_live_s10,
    input wire         chg_settled_s10,
    input wire         chg_settled_s14,
    input wire [255:0] chg_weight_s10,
    input wire [255:0] chg_weight_s14,
    input wire [255:0] chg_base_weight_s10,
    input wire [255:0] chg_base_weight_s14,
    input wire [ 63:0] chg_base_s10,
    input wire [ 15:0] chg_div_s10,
    input wire [ 63:0] chg_base_s14,
    input wire [  5:0] chg_path_s14,
    input wire         chg_ok_s14,
    input wire         chg_found_s14,
    input wire [  7:0] chg_msel_s14,
    input wire [ 63:0] chg_live_s14,
    input wire [ 63:0] chg_mask_s15,
    input wire [  5:0] chg_hash_path_s15,
    input wire [  2:0] chg_hash_kind_s15,
    input wire         chg_grp_ok_s15,
    input wire [ 63:0] chg_walk_s15
);

  localparam [2:0] KIND_HASH = 3'd2;
  localparam [2:0] KIND_REMAP = 3'd3;
  localparam [2:0] KIND_NOPATH = 3'd4;
  localparam [255:0] WEIGHT_RESET = {8{32'h11111111}};

  // cycles since reset, up to 7
  reg [2:0] age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= 3'd0;
    else if (age_q != 3'd7) age_q <= age_q + 3'd1;
  end

  // ---------------------------------------------------------------- replica ports
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chg_rd_en_s8));

  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_rd_en_s8 & chg_wr_done) == 8'd0);

  a_write_while_serving :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_wr_done != 8'd0) |-> chg_serve_q);

  // ---------------------------------------------------------------- word reuse
  // The checker records the address of the lane's last replica read, the word
  // its bank returns a cycle later, and any replica write to that address
  // since the read.
  reg          last_valid_q;
  reg          last_written_q;
  reg          last_data_q;
  reg  [  7:0] last_group_q;
  reg  [  2:0] last_macro_q;
  reg  [255:0] last_word_q;

  wire         last_write_now = chg_wr_done[last_macro_q] && chg_buf_group_q == last_group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q   <= 1'b0;
      last_written_q <= 1'b0;
      last_data_q    <= 1'b0;
    end else begin
      last_data_q <= chg_rd_en_s8 != 8'd0;
      if (chg_rd_en_s8 != 8'd0) begin
        last_valid_q   <= 1'b1;
        last_written_q <= 1'b0;
      end else if (last_write_now) begin
        last_written_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (chg_rd_en_s8 != 8'd0) begin
      last_group_q <= lane_group_s8;
      last_macro_q <= chg_macro_s8;
    end
    if (last_data_q) last_word_q <= chg_bank_word_s9[256*last_macro_q[2]+:256];
  end

  a_reuse_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_reuse_s8 |-> last_valid_q && lane_group_s8 == last_group_q
      && chg_macro_s8 == last_macro_q);

  a_reuse_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_reuse_s8 |-> !last_written_q && !last_write_now);

  a_reuse_word :
  assert property (@(posedge clk) disable iff (!rst_n) chg_reuse_s9 |-> chg_word_s9 == last_word_q);

  a_reuse_frees_macros :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_reuse_s8 |-> chg_rd_en_s8 == 8'd0 && chg_wr_done == chg_wr_pend);

  // ---------------------------------------------------------------- hash path
  a_kind_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_hash_kind_s15 == KIND_HASH || chg_hash_kind_s15 == KIND_REMAP
      || chg_hash_kind_s15 == KIND_NOPATH);

  a_nopath_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_hash_kind_s15 == KIND_NOPATH |-> chg_hash_path_s15 == 6'd0);

  // live vector of the s15 descriptor, which the lane no longer takes
  reg [63:0] chg_live_s15;

  always @(posedge clk) chg_live_s15 <= chg_live_s14;

  // The slot member is live when it stands. A remap start is a member of
  // the base and may be down, so only the vector that the lane walks must
  // be live.
  a_path_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 && chg_hash_kind_s15 == KIND_HASH |-> chg_live_s15[chg_hash_path_s15]);

  a_walk_hash :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 && chg_hash_kind_s15 == KIND_HASH |-> chg_walk_s15[chg_hash_path_s15]);

  a_walk_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 |-> (chg_walk_s15 & ~chg_live_s15) == 64'd0);

  a_walk_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 && chg_hash_kind_s15 != KIND_NOPATH |-> chg_walk_s15 != 64'd0);

  a_nopath_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 && chg_hash_kind_s15 == KIND_NOPATH |-> chg_live_s15 == 64'd0);

  // live and mask hold no reset, so only reads of committed groups are checked
  a_live_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 |-> (chg_live_s15 & ~chg_mask_s15) == 64'd0);

  // ---------------------------------------------------------------- base and standing vectors
  // In a settled cycle both vectors take the snapshot. Otherwise the base
  // holds and the standing vector only loses uplinks, so it stays inside the
  // snapshot it was last combined with and inside the base.
  a_stand_in_snap :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_stand_q & ~$past(
      chg_snap
  )) == 64'd0);

  a_stand_in_base :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_stand_q & ~chg_base_q) == 64'd0);

  a_settled_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_settled |=> chg_base_q == $past(chg_snap) && chg_stand_q == $past(chg_snap));

  a_unsettled_base :
  assert property (@(posedge clk) disable iff (!rst_n) !flt_settled |=> $stable(chg_base_q));

  a_unsettled_stand :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flt_settled |=> (chg_stand_q & ~$past(chg_stand_q)) == 64'd0);

  // ---------------------------------------------------------------- reserve levels
  // A level is held when it is not empty. The checker works out the use of
  // the open level and the levels of the next cycle from the s9 vectors.
  localparam LEVELS = 4;

  reg [63:0] level_union;
  reg [255:0] level_keep;
  reg [11:0] level_rank;
  reg [2:0] level_count;
  reg level_found;
  reg [255:0] level_next;

  wire [63:0] open_s9 = chg_snap_s9 & ~chg_stand_s9 & ~level_union;
  wire [63:0] open_keep = open_s9 & chg_snap;
  wire open_use = chg_ok_s9 && (chg_stand_s9 & chg_mask_s9) == 64'd0 && !level_found
      && (open_s9 & chg_mask_s9) != 64'd0;
  wire level_add = open_use && level_count < 3'(LEVELS);

  integer i;

  always @(*) begin
    level_union = 64'd0;
    level_count = 3'd0;
    level_found = 1'b0;
    level_next  = 256'd0;
    for (i = 0; i < LEVELS; i = i + 1) begin
      level_union = level_union | chg_level_q[64*i+:64];
      level_found = level_found || (chg_level_q[64*i+:64] & chg_snap_s9 & chg_mask_s9) != 64'd0;
      level_keep[64*i+:64] = chg_level_q[64*i+:64] & chg_snap;
      level_rank[3*i+:3] = level_count;
      if (level_keep[64*i+:64] != 64'd0) begin
        level_next[64*level_count+:64] = level_keep[64*i+:64];
        level_count = level_count + 3'd1;
      end
    end
    if (open_use && level_count < 3'(LEVELS)) level_next[64*level_count+:64] = open_keep;
  end

  // values of the cycle before, for the checks made a cycle later
  reg [255:0] level_next_q;
  reg [255:0] level_keep_q;
  reg [ 11:0] level_rank_q;
  reg [  2:0] level_count_q;
  reg [ 63:0] level_union_q;
  reg [ 63:0] open_keep_q;

  always @(posedge clk) begin
    level_next_q  <= level_next;
    level_keep_q  <= level_keep;
    level_rank_q  <= level_rank;
    level_count_q <= level_count;
    level_union_q <= level_union;
    open_keep_q   <= open_keep;
  end

  a_level_reset :
  assert property (@(posedge clk) disable iff (!rst_n) age_q == 3'd0 |-> chg_level_q == 256'd0);

  a_level_settled :
  assert property (@(posedge clk) disable iff (!rst_n) flt_settled |=> chg_level_q == 256'd0);

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flt_settled |=> chg_level_q == level_next_q);

  a_open_use :
  assert property (@(posedge clk) disable iff (!rst_n) chg_open_use_s9 == open_use);

  // A use adds the open level, as it stands at the end of the cycle, in the
  // first free place. With every place taken it adds nothing, and without a
  // use no uplink joins the levels.
  a_level_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flt_settled && level_add |=> chg_level_q[64*level_count_q+:64] == open_keep_q);

  a_level_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flt_settled && open_use && !level_add |=> (level_union & ~level_union_q) == 64'd0);

  a_level_no_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flt_settled && !open_use |=> (level_union & ~level_union_q) == 64'd0);

  genvar place;
  genvar other;
  generate
    for (place = 0; place < LEVELS; place = place + 1) begin : g_level
      // a level keeps its order and loses only the uplinks that went down
      a_level_narrow :
      assert property (@(posedge clk) disable iff (!rst_n)
          !flt_settled && level_keep[64*place+:64] != 64'd0 |=>
          chg_level_q[64*level_rank_q[3*place+:3]+:64] == level_keep_q[64*place+:64]);

      a_level_off_stand :
      assert property (@(posedge clk) disable iff (!rst_n)
          (chg_level_q[64*place+:64] & chg_stand_q) == 64'd0);

      if (place > 0) begin : g_packed
        a_level_packed :
        assert property (@(posedge clk) disable iff (!rst_n)
            chg_level_q[64*place+:64] != 64'd0 |-> chg_level_q[64*(place-1)+:64] != 64'd0);
      end

      for (other = place + 1; other < LEVELS; other = other + 1) begin : g_pair
        a_level_disjoint :
        assert property (@(posedge clk) disable iff (!rst_n)
            (chg_level_q[64*place+:64] & chg_level_q[64*other+:64]) == 64'd0);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- standing set
  // V is UM, else the members up in the first level that holds one, else
  // those of the open level, all within the descriptor's snapshot.
  reg [63:0] stand_members_q;
  reg [63:0] level_members_q[0:LEVELS-1];
  reg [63:0] open_members_q;
  reg [63:0] live_members_q;
  reg [63:0] snap_s10_q;

  integer held;

  always @(posedge clk) begin
    stand_members_q <= chg_stand_s9 & chg_mask_s9;
    for (held = 0; held < LEVELS; held = held + 1) begin
      level_members_q[held] <= chg_level_q[64*held+:64] & chg_snap_s9 & chg_mask_s9;
    end
    open_members_q <= open_s9 & chg_mask_s9;
    live_members_q <= chg_snap_s9 & chg_mask_s9;
    snap_s10_q     <= chg_snap_s9;
  end

  reg [63:0] standing_set;

  integer tier;

  always @(*) begin
    standing_set = open_members_q;
    for (tier = LEVELS - 1; tier >= 0; tier = tier - 1) begin
      if (level_members_q[tier] != 64'd0) standing_set = level_members_q[tier];
    end
    if (stand_members_q != 64'd0) standing_set = stand_members_q;
  end

  a_standing_choice :
  assert property (@(posedge clk) disable iff (!rst_n) chg_ok_s10 |-> chg_live_s10 == standing_set);

  a_standing_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_ok_s10 |-> (chg_live_s10 & ~snap_s10_q) == 64'd0);

  a_standing_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_ok_s10 |-> (chg_live_s10 == 64'd0) == (live_members_q == 64'd0));

  // ---------------------------------------------------------------- base weights
  // The settled flag at each weight tap is the one of the tap's cycle. A
  // settled cycle takes the tap and any other cycle keeps the last value.
  a_settled_s10 :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q >= 3'd2 |-> chg_settled_s10 == $past(flt_settled, 2));

  a_settled_s14 :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q >= 3'd6 |-> chg_settled_s14 == $past(flt_settled, 6));

  a_base_weight_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q == 3'd0 |-> chg_base_weight_s10 == WEIGHT_RESET && chg_base_weight_s14 == WEIGHT_RESET);

  a_base_weight_load_s10 :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_settled_s10 |-> chg_base_weight_s10 == chg_weight_s10);

  a_base_weight_hold_s10 :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q != 3'd0 && !chg_settled_s10 |-> $stable(chg_base_weight_s10));

  a_base_weight_load_s14 :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_settled_s14 |-> chg_base_weight_s14 == chg_weight_s14);

  a_base_weight_hold_s14 :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q != 3'd0 && !chg_settled_s14 |-> $stable(chg_base_weight_s14));

  // ---------------------------------------------------------------- weighted remap
  // The checker keeps each descriptor's base members, base weights and
  // dividend from s10 and works out the remap start as the specification
  // states it.
  // Only descriptors of committed groups are checked, because the datapath
  // flops hold no reset and idle cycles carry an empty vector.
  reg [ 63:0] remap_base_q  [0:3];
  reg [255:0] remap_weight_q[0:3];
  reg [ 15:0] remap_div_q   [0:3];

  integer d;

  always @(posedge clk) begin
    remap_base_q[0]   <= chg_base_s10;
    remap_weight_q[0] <= chg_base_weight_s10;
    remap_div_q[0]    <= chg_div_s10;
    for (d = 1; d < 4; d = d + 1) begin
      remap_base_q[d]   <= remap_base_q[d-1];
      remap_weight_q[d] <= remap_weight_q[d-1];
      remap_div_q[d]    <= remap_div_q[d-1];
    end
  end

  function automatic integer remap_total(input [63:0] live, input [255:0] weight);
    integer m;
    begin
      remap_total = 0;
      for (m = 0; m < 64; m = m + 1) if (live[m]) remap_total = remap_total + int'(weight[4*m+:4]);
    end
  endfunction

  function automatic integer remap_member(input [63:0] live, input [255:0] weight,
                                          input [15:0] dividend);
    integer m;
    integer total;
    integer rank;
    integer below;
    begin
      total = remap_total(live, weight);
      remap_member = -1;
      below = 0;
      rank = total == 0 ? 0 : int'(dividend) % total;
      for (m = 0; m < 64; m = m + 1) begin
        if (live[m]) begin
          if (remap_member < 0 && rank >= below && rank < below + int'(weight[4*m+:4]))
            remap_member = m;
          below = below + int'(weight[4*m+:4]);
        end
      end
    end
  endfunction

  wire [ 63:0] remap_base = remap_base_q[3];
  wire [255:0] remap_weight = remap_weight_q[3];

  // A select that sees other vectors than the sums chooses nothing, so the
  // vectors at s14 must be those of s10.
  a_remap_same_vectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_ok_s14 |-> chg_base_s14 == remap_base && chg_base_weight_s14 == remap_weight);

  a_remap_found :
  assert property (@(posedge clk) disable iff (!rst_n) chg_ok_s14 |-> chg_found_s14 == (remap_total(
      remap_base, remap_weight
  ) != 0));

  a_remap_member_found :
  assert property (@(posedge clk) disable iff (!rst_n) chg_ok_s14 && chg_found_s14 |-> $onehot(
      chg_msel_s14
  ));

  a_remap_member_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_ok_s14 && chg_found_s14 |-> chg_base_s14[chg_path_s14]);

  a_remap_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_ok_s14 && chg_found_s14 |->
      int'(chg_path_s14) == remap_member(
      remap_base, remap_weight, remap_div_q[3]
  ));

endmodule

module asl_chg_wsum_sva #(
    parameter PATHS = 64
) (
    input wire                                                                      clk,
    input wire [                                                         PATHS-1:0] chg_live_s10,
    input wire [                                                       PATHS*4-1:0] chg_weight_s10,
    input wire [                                            $clog2(PATHS*15+1)-1:0] chg_wsum_s11,
    input wire [(PATHS/(PATHS>=8?8 : PATHS))*$clog2((PATHS>=8?8 : PATHS)*15+1)-1:0] chg_bsum_s11
);

  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * 15 + 1);

  // ---------------------------------------------------------------- reference sums
  reg primed = 1'b0;
  reg [PATHS-1:0] live_q;
  reg [PATHS*4-1:0] weight_q;

  always @(posedge clk) begin
    primed   <= 1'b1;
    live_q   <= chg_live_s10;
    weight_q <= chg_weight_s10;
  end

  function automatic integer weight_of(input integer first, input integer count);
    integer m;
    begin
      weight_of = 0;
      for (m = first; m < first + count; m = m + 1)
      if (live_q[m]) weight_of = weight_of + int'(weight_q[4*m+:4]);
    end
  endfunction

  a_total :
  assert property (@(posedge clk) primed |-> int'(chg_wsum_s11) == weight_of(0, PATHS));

  genvar b;
  generate
    for (b = 0; b < BLOCKS; b = b + 1) begin : g_block
      a_block :
      assert property (@(posedge clk) primed |-> int'(chg_bsum_s11[b*BSUM_W+:BSUM_W]) == weight_of(
          b * BLOCK, BLOCK
      ));
    end
  endgenerate

endmodule

module asl_chg_mod_sva #(
    parameter PATHS = 64
) (
    input wire                          clk,
    input wire [                  15:0] chg_div_s11,
    input wire [$clog2(PATHS*15+1)-1:0] chg_wsum_s11,
    input wire [  $clog2(PATHS*15+1):0] chg_part_s14
);

  localparam SUM_W = $clog2(PATHS * 15 + 1);

  // ---------------------------------------------------------------- reference remainder
  reg [2:0] primed = 3'b000;
  reg [15:0] div_q[0:2];
  reg [SUM_W-1:0] wsum_q[0:2];

  always @(posedge clk) begin
    primed    <= {primed[1:0], 1'b1};
    div_q[0]  <= chg_div_s11;
    div_q[1]  <= div_q[0];
    div_q[2]  <= div_q[1];
    wsum_q[0] <= chg_wsum_s11;
    wsum_q[1] <= wsum_q[0];
    wsum_q[2] <= wsum_q[1];
  end

  wire [31:0] wsum = 32'(wsum_q[2]);
  wire [31:0] part = 32'(chg_part_s14);

  a_part_zero :
  assert property (@(posedge clk) primed[2] && wsum == 0 |-> part == 0);

  a_part_range :
  assert property (@(posedge clk) primed[2] && wsum != 0 && wsum <= PATHS * 15 |->
      part < 2 * wsum && part % wsum == int'(div_q[2]) % wsum);

endmodule

module asl_chg_wsel_sva #(
    parameter PATHS = 64
) (
    input wire                                                                      clk,
    input wire [(PATHS/(PATHS>=8?8 : PATHS))*$clog2((PATHS>=8?8 : PATHS)*15+1)-1:0] chg_bsum_s11,
    input wire [                                            $clog2(PATHS*15+1)-1:0] chg_wsum_s11,
    input wire [                                                         PATHS-1:0] chg_live_s14,
    input wire [                                                       PATHS*4-1:0] chg_weight_s14,
    input wire [                                              $clog2(PATHS*15+1):0] chg_part_s14,
    input wire [                                                 $clog2(PATHS)-1:0] chg_path_s14,
    input wire                                                                      chg_found_s14,
    input wire [                                          (PATHS>=8?8 : PATHS)-1:0] chg_msel_s14
);

  localparam SUM_W = $clog2(PATHS * 15 + 1);
  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * 15 + 1);

  // ---------------------------------------------------------------- sums of three cycles ago
  reg [2:0] primed = 3'b000;
  reg [BLOCKS*BSUM_W-1:0] bsum_q[0:2];
  reg [SUM_W-1:0] wsum_q[0:2];

  always @(posedge clk) begin
    primed    <= {primed[1:0], 1'b1};
    bsum_q[0] <= chg_bsum_s11;
    bsum_q[1] <= bsum_q[0];
    bsum_q[2] <= bsum_q[1];
    wsum_q[0] <= chg_wsum_s11;
    wsum_q[1] <= wsum_q[0];
    wsum_q[2] <= wsum_q[1];
  end

  function automatic integer weight_of(input integer first, input integer count);
    integer m;
    begin
      weight_of = 0;
      for (m = first; m < first + count; m = m + 1)
      if (chg_live_s14[m]) weight_of = weight_of + int'(chg_weight_s14[4*m+:4]);
    end
  endfunction

  // The sums must be those of the live vector and weights now at s14.
  function automatic bit sums_agree();
    integer b;
    begin
      sums_agree = int'(wsum_q[2]) == weight_of(0, PATHS);
      for (b = 0; b < BLOCKS; b = b + 1)
      if (int'(bsum_q[2][b*BSUM_W+:BSUM_W]) != weight_of(b * BLOCK, BLOCK)) sums_agree = 0;
    end
  endfunction

  function automatic integer member_of(input integer rank);
    integer m;
    integer below;
    begin
      member_of = -1;
      below = 0;
      for (m = 0; m < PATHS; m = m + 1) begin
        if (chg_live_s14[m]) begin
          if (member_of < 0 && rank >= below && rank < below + int'(chg_weight_s14[4*m+:4]))
            member_of = m;
          below = below + int'(chg_weight_s14[4*m+:4]);
        end
      end
    end
  endfunction

  wire [31:0] wsum = 32'(wsum_q[2]);
  wire [31:0] part = 32'(chg_part_s14);

  // ---------------------------------------------------------------- select
  a_found_total :
  assert property (@(posedge clk) primed[2] |-> chg_found_s14 == (wsum != 0));

  a_select :
  assert property (@(posedge clk) primed[2] && wsum != 0 && part < 2 * wsum && sums_agree() |->
      $onehot(
      chg_msel_s14
  ) && int'(chg_path_s14) == member_of(
      part % wsum
  ));

endmodule

// ---------------------------------------------------------------- binds
bind asl_chg asl_chg_sva u_chg_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .csr_win_req      (csr_win_req),
    .csr_win_write    (csr_win_write),
    .csr_win_group    (csr_win_group),
    .csr_win_quad     (csr_win_quad),
    .csr_win_wdata    (csr_win_wdata),
    .csr_win_strb     (csr_win_strb),
    .chg_win_ack      (chg_win_ack),
    .chg_clr_busy_q   (chg_clr_busy_q),
    .chg_cmt_rd_now   (chg_cmt_rd_now),
    .chg_win_start    (chg_win_start),
    .chg_win_wr_now   (chg_win_wr_now),
    .chg_cmd          (chg_cmd),
    .chg_cmt_busy_q   (chg_cmt_busy_q),
    .chg_cmt_wait_q   (chg_cmt_wait_q),
    .chg_cmt_load_q   (chg_cmt_load_q),
    .chg_cmt_build_q  (chg_cmt_build_q),
    .chg_cmt_rd_pend_q(chg_cmt_rd_pend_q),
    .chg_switch       (chg_switch),
    .chg_serve_q      (chg_serve_q),
    .chg_ev_q         (chg_ev_q),
    .chg_ev_wait_q    (chg_ev_wait_q),
    .chg_done_q       (chg_done_q),
    .chg_wr_done      (chg_wr_done),
    .chg_grp_valid_q  (chg_grp_valid_q),
    .chg_commit_busy  (chg_commit_busy),
    .csr_weight       (csr_weight),
    .csr_weight_wr    (csr_weight_wr),
    .chg_weight_line  (chg_weight_line)
);

bind asl_chg_lane asl_chg_lane_sva u_lane_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .lane_group_s8      (lane_group_s8),
    .chg_macro_s8       (chg_macro_s8),
    .chg_reuse_s8       (chg_reuse_s8),
    .chg_reuse_s9       (chg_reuse_s9),
    .chg_rd_en_s8       (chg_rd_en_s8),
    .chg_bank_word_s9   (chg_bank_word_s9),
    .chg_word_s9        (chg_word_s9),
    .chg_wr_pend        (chg_wr_pend),
    .chg_wr_done        (chg_wr_done),
    .chg_buf_group_q    (chg_buf_group_q),
    .chg_serve_q        (chg_serve_q),
    .chg_snap           (chg_snap),
    .flt_settled        (flt_settled),
    .chg_base_q         (chg_base_q),
    .chg_stand_q        (chg_stand_q),
    .chg_ok_s9          (chg_ok_s9),
    .chg_snap_s9        (chg_snap_s9),
    .chg_stand_s9       (chg_stand_s9),
    .chg_mask_s9        (chg_mask_s9),
    .chg_level_q        (chg_level_q),
    .chg_open_use_s9    (chg_open_use_s9),
    .chg_ok_s10         (chg_ok_s10),
    .chg_live_s10       (chg_live_s10),
    .chg_settled_s10    (chg_settled_s10),
    .chg_settled_s14    (chg_settled_s14),
    .chg_weight_s10     (chg_weight_s10),
    .chg_weight_s14     (chg_weight_s14),
    .chg_base_weight_s10(chg_base_weight_s10),
    .chg_base_weight_s14(chg_base_weight_s14),
    .chg_base_s10       (chg_base_s10),
    .chg_div_s10        (chg_div_s10),
    .chg_base_s14       (chg_base_s14),
    .chg_path_s14       (chg_path_s14),
    .chg_ok_s14         (chg_ok_s14),
    .chg_found_s14      (chg_found_s14),
    .chg_msel_s14       (u_wsel.chg_msel_s14),
    .chg_live_s14       (chg_live_s14),
    .chg_mask_s15       (chg_mask_s15),
    .chg_hash_path_s15  (chg_hash_path_s15),
    .chg_hash_kind_s15  (chg_hash_kind_s15),
    .chg_grp_ok_s15     (chg_grp_ok_s15),
    .chg_walk_s15       (chg_walk_s15)
);

bind asl_chg_wsum asl_chg_wsum_sva #(
    .PATHS(PATHS)
) u_wsum_sva (
    .clk           (clk),
    .chg_live_s10  (chg_live_s10),
    .chg_weight_s10(chg_weight_s10),
    .chg_wsum_s11  (chg_wsum_s11),
    .chg_bsum_s11  (chg_bsum_s11)
);

bind asl_chg_mod asl_chg_mod_sva #(
    .PATHS(PATHS)
) u_mod_sva (
    .clk         (clk),
    .chg_div_s11 (chg_div_s11),
    .chg_wsum_s11(chg_wsum_s11),
    .chg_part_s14(chg_part_s14)
);

bind asl_chg_wsel asl_chg_wsel_sva #(
    .PATHS(PATHS)
) u_wsel_sva (
    .clk           (clk),
    .chg_bsum_s11  (chg_bsum_s11),
    .chg_wsum_s11  (chg_wsum_s11),
    .chg_live_s14  (chg_live_s14),
    .chg_weight_s14(chg_weight_s14),
    .chg_part_s14  (chg_part_s14),
    .chg_path_s14  (chg_path_s14),
    .chg_found_s14 (chg_found_s14),
    .chg_msel_s14  (chg_msel_s14)
);
