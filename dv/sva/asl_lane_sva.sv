// ============================================================================
// asl_lane_sva.sv : bound checker for the lane pipeline
// ============================================================================

module asl_lane_sva #(
    parameter int ASL_CONG    = 1,
    parameter int ASL_FLOWLET = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        desc_valid,
    input logic [11:0] csr_gap,
    input logic        lane_valid_s3,
    input logic        gap_use_s3,
    input logic [11:0] gap_value_s3,
    input logic        lane_valid_s8,
    input logic        lane_valid_s15,
    input logic        lane_tracked_s15,
    input logic        lane_tracked_s8,
    input logic [11:0] lane_ts_s8,
    input logic [11:0] lane_low_s8,
    input logic        lane_wrap_s8,
    input logic [11:0] lane_low_g_s8,
    input logic        lane_wrap_g_s8,
    input logic [16:0] lane_tag_s8,
    input logic [37:0] flt_entry_s8,
    input logic        flt_mark_s8,
    input logic [11:0] flt_run_age_s8,
    input logic        flt_run_s8,
    input logic        lane_fresh_s8,
    input logic        lane_held_s8,
    input logic        lane_tag_hit_s8,
    input logic [11:0] lane_ts_s15,
    input logic [16:0] lane_tag_s15,
    input logic [37:0] lane_ent_s15,
    input logic        lane_fresh_s15,
    input logic        lane_keep_s15,
    input logic        lane_held_s15,
    input logic        lane_tag_hit_s15,
    input logic        lane_ts_new_s15,
    input logic        lane_granted_s15,
    input logic        lane_flt_valid_s3,
    input logic        lane_mem_valid_s8,
    input logic        lane_tile_req_s8,
    input logic        flt_cover_s8,
    input logic        lane_tile_req_s9,
    input logic        sel_grant_s9,
    input logic        sel_found_s15,
    input logic        chg_grp_ok_s15,
    input logic [63:0] chg_walk_s15,
    input logic [ 5:0] chg_hash_path_s15,
    input logic [ 5:0] lane_uplink_s15,
    input logic [ 2:0] lane_kind_s15,
    input logic        lane_wr_en_s15,
    input logic [37:0] lane_wr_entry_s15,
    input logic        lane_wr_v_s16,
    input logic        lane_wr_hit_s16,
    input logic [37:0] lane_wr_entry_s16,
    input logic [11:0] lane_wr_ts_s16,
    input logic        dec_valid,
    input logic [ 5:0] dec_uplink,
    input logic [ 2:0] dec_kind,
    input logic [ 8:0] lane_events,
    input logic [13:0] lane_bytes
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- cycles since reset
  localparam int LATENCY = ASL_LATENCY;
  logic [4:0] sva_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_cycle_q <= '0;
    else if (sva_cycle_q != 5'(LATENCY)) sva_cycle_q <= sva_cycle_q + 5'd1;
  end

  // ---------------------------------------------------------------- latency
  // Simulation flops keep their random start value until the first edge, so
  // the reset check is armed from the second edge on.
  logic sva_armed;

  initial sva_armed = 1'b0;

  always @(posedge clk) sva_armed <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) sva_armed && !rst_n |-> !dec_valid && lane_events == '0);

  a_no_early_decision :
  assert property (@(posedge clk) disable iff (!rst_n) sva_cycle_q != 5'(LATENCY) |-> !dec_valid);

  logic [LATENCY-1:0] sva_desc_history_q;

  always_ff @(posedge clk) sva_desc_history_q <= {sva_desc_history_q[LATENCY-2:0], desc_valid};

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_cycle_q == 5'(LATENCY) |-> dec_valid == sva_desc_history_q[LATENCY-1]);

  // ---------------------------------------------------------------- unit requests
  a_flt_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_flt_valid_s3 |-> lane_valid_s3 && ASL_FLOWLET != 0);

  a_mem_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lane_mem_valid_s8 == lane_valid_s8);

  a_tile_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tile_req_s8 |-> lane_valid_s8 && ASL_CONG != 0);

  a_fallback_no_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tile_req_s8 |-> flt_cover_s8 && !flt_mark_s8);

  a_req_registered :
  assert property (@(posedge clk) disable iff (!rst_n) lane_tile_req_s8 |=> lane_tile_req_s9);

  a_grant_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) sel_grant_s9 |-> lane_tile_req_s9);

  a_found_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_found_s15 |-> lane_valid_s15 && lane_granted_s15);

  // ---------------------------------------------------------------- gaps in flight
  // GAP of the descriptor's cycle and its own gap G, carried beside the
  // pipeline. G is the adaptive value of s3 when it is in use and below
  // GAP, and GAP otherwise.
  localparam int LAST = 15;

  logic [11:0] sva_gap_q  [1:LAST];
  logic        sva_use_q  [4:LAST];
  logic [11:0] sva_value_q[4:LAST];
  logic [11:0] sva_gap_s8, sva_own_s8, sva_gap_s15, sva_own_s15;

  always_ff @(posedge clk) begin
    sva_gap_q[1]   <= csr_gap;
    sva_use_q[4]   <= gap_use_s3;
    sva_value_q[4] <= gap_value_s3;
    for (int stage = 2; stage <= LAST; stage++) sva_gap_q[stage] <= sva_gap_q[stage-1];
    for (int stage = 5; stage <= LAST; stage++) begin
      sva_use_q[stage]   <= sva_use_q[stage-1];
      sva_value_q[stage] <= sva_value_q[stage-1];
    end
  end

  function automatic logic [11:0] own_gap(input logic use_value, input logic [11:0] value,
                                          input logic [11:0] gap);
    return ASL_CONG != 0 && use_value && value < gap ? value : gap;
  endfunction

  assign sva_gap_s8  = sva_gap_q[8];
  assign sva_own_s8  = own_gap(sva_use_q[8], sva_value_q[8], sva_gap_q[8]);
  assign sva_gap_s15 = sva_gap_q[LAST];
  assign sva_own_s15 = own_gap(sva_use_q[LAST], sva_value_q[LAST], sva_gap_q[LAST]);

  // ---------------------------------------------------------------- fallback runs
  // Run flag, run age, mark and cover of s8 carried to s15. A fallback start
  // whose entry's key is in a run is kept when its run age r is at most G
  // and held when r is at most GAP, whatever the entry's age and valid bit.
  logic        sva_run_bit_q    [9:LAST];
  logic [11:0] sva_run_age_q    [9:LAST];
  logic        sva_fb_q         [9:LAST];
  logic        sva_fallback_s15;
  logic        sva_run_keep_s15;
  logic        sva_run_hold_s15;

  always_ff @(posedge clk) begin
    sva_run_bit_q[9] <= flt_run_s8;
    sva_run_age_q[9] <= flt_run_age_s8;
    sva_fb_q[9]      <= !flt_cover_s8 || flt_mark_s8;
    for (int stage = 10; stage <= LAST; stage++) begin
      sva_run_bit_q[stage] <= sva_run_bit_q[stage-1];
      sva_run_age_q[stage] <= sva_run_age_q[stage-1];
      sva_fb_q[stage]      <= sva_fb_q[stage-1];
    end
  end

  assign sva_fallback_s15 = sva_fb_q[LAST];
  assign sva_run_keep_s15 = sva_fallback_s15 && sva_run_bit_q[LAST]
      && sva_run_age_q[LAST] <= sva_own_s15;
  assign sva_run_hold_s15 = sva_fallback_s15 && sva_run_bit_q[LAST]
      && sva_run_age_q[LAST] <= sva_gap_s15;

  // An uncovered or marked start takes no tile.
  a_fallback_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && sva_fallback_s15 |-> !lane_granted_s15);

  // ---------------------------------------------------------------- windows
  // A window wraps when it reaches below 0.
  a_window_s8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s8 |-> lane_ts_s8 - lane_low_s8 == sva_gap_s8
      && lane_ts_s8 - lane_low_g_s8 == sva_own_s8);

  a_wrap_s8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s8 |-> lane_wrap_s8 == (sva_gap_s8 > lane_ts_s8)
      && lane_wrap_g_s8 == (sva_own_s8 > lane_ts_s8));

  // ---------------------------------------------------------------- class compares
  // The class bits worked out a cycle ahead match the rules of sections 5.3
  // and 5.11 applied to the entry the stage holds: fresh when the age is at
  // most G and held when it is at most GAP. In s15 keep is fresh or kept
  // through a run, and held also takes a start held through a run.
  function automatic logic [11:0] age(input logic [37:0] ent, input logic [11:0] now);
    return now - ent[ASL_ENT_TS_LSB+:ASL_TS_W];
  endfunction

  function automatic logic fresh(input logic [37:0] ent, input logic [11:0] now,
                                 input logic [11:0] gap);
    return ent[ASL_ENT_VALID_BIT] && age(ent, now) <= gap;
  endfunction

  a_fresh_s8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s8 && lane_tracked_s8 |-> lane_fresh_s8 == fresh(
      flt_entry_s8, lane_ts_s8, sva_own_s8
  ));

  a_held_s8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s8 && lane_tracked_s8 |-> lane_held_s8 == fresh(
      flt_entry_s8, lane_ts_s8, sva_gap_s8
  ));

  a_tag_s8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s8 && lane_tracked_s8 |->
      lane_tag_hit_s8 == (flt_entry_s8[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] == lane_tag_s8));

  a_fresh_s15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && lane_tracked_s15 |-> lane_fresh_s15 == fresh(
      lane_ent_s15, lane_ts_s15, sva_own_s15
  ));

  a_keep_s15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && lane_tracked_s15 |-> lane_keep_s15 == (fresh(
      lane_ent_s15, lane_ts_s15, sva_own_s15
  ) || sva_run_keep_s15));

  a_held_s15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && lane_tracked_s15 |-> lane_held_s15 == (fresh(
      lane_ent_s15, lane_ts_s15, sva_gap_s15
  ) || sva_run_hold_s15));

  a_tag_s15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && lane_tracked_s15 |->
      lane_tag_hit_s15 == (lane_ent_s15[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] == lane_tag_s15));

  // A hit writes whenever the entry does not hold T or is not valid.
  logic [11:0] sva_age_s15;

  assign sva_age_s15 = age(lane_ent_s15, lane_ts_s15);

  a_ts_new_s15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && lane_tracked_s15 |->
      lane_ts_new_s15 == (sva_age_s15 != 12'd0 || !lane_ent_s15[ASL_ENT_VALID_BIT]));

  // ---------------------------------------------------------------- flowlet writes
  a_write_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_wr_en_s15 |-> lane_valid_s15 && lane_tracked_s15 && chg_grp_ok_s15);

  // A start or a hit writes a valid entry that holds T. A collision only
  // sets the contended bit, so its entry can stay invalid when it came
  // from a run.
  logic [37:0] sva_ent_s16;
  logic [37:0] sva_contended_s16;

  always_ff @(posedge clk) sva_ent_s16 <= lane_ent_s15;

  always_comb begin
    sva_contended_s16 = sva_ent_s16;
    sva_contended_s16[ASL_ENT_CON_BIT] = 1'b1;
  end

  a_write_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_wr_v_s16 && !lane_events[ASL_LEV_COLLISION] |-> lane_wr_entry_s16[ASL_ENT_VALID_BIT]
      && lane_wr_entry_s16[ASL_ENT_TS_LSB+:ASL_TS_W] == lane_wr_ts_s16);

  a_write_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_wr_v_s16 && lane_events[ASL_LEV_COLLISION] |-> lane_wr_entry_s16 == sva_contended_s16
      && !sva_ent_s16[ASL_ENT_CON_BIT]);

  // A hit's write changes only the timestamp and the valid bit.
  localparam int KEPT_W = ASL_ENT_VALID_BIT - ASL_TS_W;

  a_write_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_wr_hit_s16 |-> lane_wr_entry_s16[ASL_TS_W+:KEPT_W] == sva_ent_s16[ASL_TS_W+:KEPT_W]);

  // The write leaves the lane from its own registers, one cycle after s15.
  a_write_s16 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_wr_v_s16 == $past(
      lane_wr_en_s15
  ) && (lane_wr_v_s16 -> lane_wr_entry_s16 == $past(
      lane_wr_entry_s15
  )));

  // The hit flag rides with the write of every hit, fallback hits
  // included, and with no other write.
  a_write_hit_s16 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_wr_hit_s16 == (lane_wr_v_s16 && lane_events[ASL_LEV_HIT]));

  // The write carries the descriptor's T, which a hit and a start also
  // store in the entry.
  a_write_ts_s16 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_wr_v_s16 |-> lane_wr_ts_s16 == $past(
      lane_ts_s15
  ));

  // ---------------------------------------------------------------- decision and events
  a_event_decision :
  assert property (@(posedge clk) disable iff (!rst_n) lane_events[ASL_LEV_DECISION] == dec_valid);

  a_event_class_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lane_events[ASL_LEV_START], lane_events[ASL_LEV_HIT], lane_events[ASL_LEV_COLLISION]}
  ));

  a_event_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dec_valid |-> lane_events == '0 && lane_bytes == '0);

  a_event_nopath :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_events[ASL_LEV_NOPATH] == (dec_valid && dec_kind == ASL_KIND_NOPATH));

  a_event_cong :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_events[ASL_LEV_CONG] == (dec_valid && dec_kind == ASL_KIND_CONG));

  a_event_remap :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_events[ASL_LEV_REMAP] == (dec_valid && dec_kind == ASL_KIND_REMAP));

  a_kind_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec_kind <= ASL_KIND_NOPATH);

  a_nopath_uplink :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_kind == ASL_KIND_NOPATH |-> dec_uplink == '0);

  a_keep_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_kind == ASL_KIND_KEEP |-> lane_events[ASL_LEV_HIT]);

  // ---------------------------------------------------------------- remap walk
  // A remap decision takes an uplink of the walk vector, and no uplink of
  // that vector lies from the start up to it, counting past uplink 63.
  function automatic logic walk_skips(input logic [63:0] vec, input logic [5:0] from,
                                      input logic [5:0] path);
    logic [5:0] m;
    walk_skips = 1'b0;
    for (int step = 0; step < 64; step++) begin
      m = from + 6'(step);
      if (m == path) break;
      if (vec[m]) walk_skips = 1'b1;
    end
  endfunction

  a_remap_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && chg_grp_ok_s15 && lane_kind_s15 == ASL_KIND_REMAP
      |-> chg_walk_s15[lane_uplink_s15]);

  a_remap_first_from_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_s15 && chg_grp_ok_s15 && lane_kind_s15 == ASL_KIND_REMAP
      |-> !walk_skips(
      chg_walk_s15, chg_hash_path_s15, lane_uplink_s15
  ));

  a_cong_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_kind == ASL_KIND_CONG |-> ASL_CONG != 0 && lane_events[ASL_LEV_START]);

endmodule

bind asl_lane asl_lane_sva #(
    .ASL_CONG   (ASL_CONG),
    .ASL_FLOWLET(ASL_FLOWLET)
) u_lane_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .desc_valid       (desc_valid),
    .csr_gap          (csr_gap),
    .lane_valid_s3    (lane_stage_valid[3]),
    .gap_use_s3       (gap_use_s3),
    .gap_value_s3     (gap_value_s3),
    .lane_valid_s8    (lane_valid_s8),
    .lane_valid_s15   (lane_valid_s15),
    .lane_tracked_s15 (lane_tracked_s15),
    .lane_tracked_s8  (lane_tracked_s8),
    .lane_ts_s8       (lane_ts_s8),
    .lane_low_s8      (lane_low_s8),
    .lane_wrap_s8     (lane_wrap_s8),
    .lane_low_g_s8    (lane_low_g_s8),
    .lane_wrap_g_s8   (lane_wrap_g_s8),
    .lane_tag_s8      (lane_tag_s8),
    .flt_entry_s8     (flt_entry_s8),
    .flt_mark_s8      (flt_mark_s8),
    .flt_run_age_s8   (flt_run_age_s8),
    .flt_run_s8       (flt_run_s8),
    .lane_fresh_s8    (lane_fresh_s8),
    .lane_held_s8     (lane_held_s8),
    .lane_tag_hit_s8  (lane_tag_hit_s8),
    .lane_ts_s15      (lane_ts_s15),
    .lane_tag_s15     (lane_tag_s15),
    .lane_ent_s15     (lane_ent_s15),
    .lane_fresh_s15   (lane_fresh_s15),
    .lane_keep_s15    (lane_keep_s15),
    .lane_held_s15    (lane_held_s15),
    .lane_tag_hit_s15 (lane_tag_hit_s15),
    .lane_ts_new_s15  (lane_ts_new_s15),
    .lane_granted_s15 (lane_granted_s15),
    .lane_flt_valid_s3(lane_flt_valid_s3),
    .lane_mem_valid_s8(lane_mem_valid_s8),
    .lane_tile_req_s8 (lane_tile_req_s8),
    .flt_cover_s8     (flt_cover_s8),
    .lane_tile_req_s9 (lane_tile_req_s9),
    .sel_grant_s9     (sel_grant_s9),
    .sel_found_s15    (sel_found_s15),
    .chg_grp_ok_s15   (chg_grp_ok_s15),
    .chg_walk_s15     (chg_walk_s15),
    .chg_hash_path_s15(chg_hash_path_s15),
    .lane_uplink_s15  (lane_uplink_s15),
    .lane_kind_s15    (lane_kind_s15),
    .lane_wr_en_s15   (lane_wr_en_s15),
    .lane_wr_entry_s15(lane_wr_entry_s15),
    .lane_wr_v_s16    (lane_wr_v_s16),
    .lane_wr_hit_s16  (lane_wr_hit_s16),
    .lane_wr_entry_s16(lane_wr_entry_s16),
    .lane_wr_ts_s16   (lane_wr_ts_s16),
    .dec_valid        (dec_valid),
    .dec_uplink       (dec_uplink),
    .dec_kind         (dec_kind),
    .lane_events      (lane_events),
    .lane_bytes       (lane_bytes)
);
