// ============================================================================
// asl_sel_sva.sv : bound assertions for arbitration and selector tiles
// ============================================================================

module asl_sel_sva (
    clk,
    rst_n,
    lane_tile_req_s9,
    sel_grant_s9,
    sel_rd_en_s9,
    sel_rd_leaf_s9,
    sel_tile_use,
    sel_tile_rsv,
    sel_found_s15,
    sel_rr_q,
    sel_vld_s14,
    sel_lane_s14
);

  `include "asl_defs.vh"

  localparam SEL_LANE_W = $clog2(ASL_LANES);

  input logic clk;
  input logic rst_n;
  input logic [ASL_LANES-1:0] lane_tile_req_s9;
  input logic [ASL_LANES-1:0] sel_grant_s9;
  input logic [ASL_TILES-1:0] sel_rd_en_s9;
  input logic [ASL_TILES*ASL_LEAF_W-1:0] sel_rd_leaf_s9;
  input logic [ASL_TILES-1:0] sel_tile_use;
  input logic sel_tile_rsv;
  input logic [ASL_LANES-1:0] sel_found_s15;
  input logic [SEL_LANE_W-1:0] sel_rr_q;
  input logic [ASL_TILES-1:0] sel_vld_s14;
  input logic [ASL_TILES*SEL_LANE_W-1:0] sel_lane_s14;

  // ---------------------------------------------------------------- grants
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (sel_grant_s9 & ~lane_tile_req_s9) == '0);

  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n) !sel_tile_rsv |-> $countones(
      sel_grant_s9
  ) == ($countones(
      lane_tile_req_s9
  ) < ASL_TILES ? $countones(
      lane_tile_req_s9
  ) : ASL_TILES));

  // Tiles fill from tile 0 upward, so the enables form a low mask.
  a_tiles_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sel_rd_en_s9 & (sel_rd_en_s9 + 1'b1)) == '0);

  a_tiles_match_grants :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      sel_rd_en_s9
  ) == $countones(
      sel_grant_s9
  ) && sel_tile_use == sel_rd_en_s9);

  a_pointer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sel_grant_s9 == '0 |=> $stable(sel_rr_q));

  // ---------------------------------------------------------------- bank runs
  // Cycles in a row with both tiles on one from-leaf bank, counted here from
  // the read enables and leaves.
  localparam BANK_W = $clog2(ASL_CTB_BANKS);

  int run[ASL_CTB_BANKS];
  logic [ASL_CTB_BANKS-1:0] both;
  logic [ASL_CTB_BANKS-1:0] reserved;

  always_comb begin
    for (int bank = 0; bank < ASL_CTB_BANKS; bank++) begin
      both[bank] = &sel_rd_en_s9 && sel_rd_leaf_s9[0+:BANK_W] == BANK_W'(bank)
          && sel_rd_leaf_s9[ASL_LEAF_W+:BANK_W] == BANK_W'(bank);
      reserved[bank] = run[bank] >= ASL_TILE_RSV_RUN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < ASL_CTB_BANKS; bank++) run[bank] <= 0;
    end else begin
      for (int bank = 0; bank < ASL_CTB_BANKS; bank++) run[bank] <= both[bank] ? run[bank] + 1 : 0;
    end
  end

  a_bank_run_limit :
  assert property (@(posedge clk) disable iff (!rst_n) (both & reserved) == '0);

  // A refusal leaves exactly one grant, with at least one more request, and
  // needs a reserved bank.
  a_refusal_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) sel_tile_rsv |-> $countones(
      sel_grant_s9
  ) == 1 && $countones(
      lane_tile_req_s9
  ) >= 2);

  a_refusal_needs_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) sel_tile_rsv |-> reserved != '0);

  a_refusal_only_tile0 :
  assert property (@(posedge clk) disable iff (!rst_n) sel_tile_rsv |-> sel_rd_en_s9 == 2'b01);

  // ---------------------------------------------------------------- results
  a_result_granted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 6
  ) |-> (sel_found_s15 & ~$past(
      sel_grant_s9, 6
  )) == '0);

  genvar first;
  genvar second;
  generate
    for (first = 0; first < ASL_TILES; first = first + 1) begin : g_first
      for (second = first + 1; second < ASL_TILES; second = second + 1) begin : g_second
        a_tile_lanes_differ :
        assert property (@(posedge clk) disable iff (!rst_n)
            sel_vld_s14[first] && sel_vld_s14[second] |->
            sel_lane_s14[first*SEL_LANE_W+:SEL_LANE_W] != sel_lane_s14[second*SEL_LANE_W+:SEL_LANE_W]);
      end
    end
  endgenerate

endmodule

module asl_sel_tile_sva (
    clk,
    rst_n,
    sel_vld_s10,
    sel_vld_s11,
    sel_vld_s12,
    sel_value_s11,
    sel_lane_s10,
    sel_lane_hot_s10,
    sel_live_s11,
    sel_tie_s11,
    sel_tie_s12,
    sel_multi_s12,
    sel_entry_s12,
    sel_group_s12,
    chg_weight_s12,
    sel_found_s12,
    sel_path_s12,
    sel_write_s12,
    sel_next_entry_s12
);

  `include "asl_defs.vh"

  localparam SEL_LANE_W = $clog2(ASL_LANES);

  input logic clk;
  input logic rst_n;
  input logic sel_vld_s10;
  input logic sel_vld_s11;
  input logic sel_vld_s12;
  input logic [ASL_UPLINKS*ASL_METRIC_W-1:0] sel_value_s11;
  input logic [SEL_LANE_W-1:0] sel_lane_s10;
  input logic [ASL_LANES-1:0] sel_lane_hot_s10;
  input logic [ASL_UPLINKS-1:0] sel_live_s11;
  input logic [ASL_UPLINKS-1:0] sel_tie_s11;
  input logic [ASL_UPLINKS-1:0] sel_tie_s12;
  input logic sel_multi_s12;
  input logic [ASL_TIE_W-1:0] sel_entry_s12;
  input logic [ASL_GROUP_W-1:0] sel_group_s12;
  input logic [ASL_WEIGHT_VEC_W-1:0] chg_weight_s12;
  input logic sel_found_s12;
  input logic [ASL_UPLINK_W-1:0] sel_path_s12;
  input logic sel_write_s12;
  input logic [ASL_TIE_W-1:0] sel_next_entry_s12;

  // ---------------------------------------------------------------- entry fields
  logic [ASL_UPLINK_W-1:0] pointer;
  logic [ASL_TIE_COUNT_W-1:0] count;
  logic [ASL_UPLINK_W-1:0] next_pointer;
  logic [ASL_TIE_COUNT_W-1:0] next_count;

  assign pointer      = sel_entry_s12[ASL_TIE_COUNT_W+:ASL_UPLINK_W];
  assign count        = sel_entry_s12[0+:ASL_TIE_COUNT_W];
  assign next_pointer = sel_next_entry_s12[ASL_TIE_COUNT_W+:ASL_UPLINK_W];
  assign next_count   = sel_next_entry_s12[0+:ASL_TIE_COUNT_W];

  // Ties seen from the pointer, and the winner's distance from it.
  logic [ ASL_UPLINKS-1:0] rotated;
  logic [ASL_UPLINK_W-1:0] distance;

  assign rotated  = (sel_tie_s12 >> pointer) | (sel_tie_s12 << (ASL_UPLINKS - pointer));
  assign distance = sel_path_s12 - pointer;

  // Ties by the definition: live uplinks whose value equals the smallest
  // live value.
  logic [ ASL_UPLINKS-1:0] ref_tie;
  logic [ASL_METRIC_W-1:0] ref_min;

  always_comb begin
    ref_min = '1;
    for (int m = 0; m < ASL_UPLINKS; m++) begin
      if (sel_live_s11[m] && sel_value_s11[m*ASL_METRIC_W+:ASL_METRIC_W] < ref_min)
        ref_min = sel_value_s11[m*ASL_METRIC_W+:ASL_METRIC_W];
    end
    for (int m = 0; m < ASL_UPLINKS; m++) begin
      ref_tie[m] = sel_live_s11[m] && sel_value_s11[m*ASL_METRIC_W+:ASL_METRIC_W] == ref_min;
    end
  end

  // Live vector of the decision in s12.
  logic [ASL_UPLINKS-1:0] live_s12;

  always_ff @(posedge clk) begin
    if (sel_vld_s11) live_s12 <= sel_live_s11;
  end

  // Next state by the rule, with the winner's weight looked up directly.
  logic [ASL_WEIGHT_W-1:0] winner_weight;
  logic [ASL_WEIGHT_W:0] run;
  logic [ASL_TIE_W-1:0] ref_next;

  always_comb begin
    winner_weight = chg_weight_s12[sel_path_s12*ASL_WEIGHT_W+:ASL_WEIGHT_W];
    run = sel_path_s12 == pointer ? count + 1 : 1;
    if (run >= {1'b0, winner_weight})
      ref_next = {ASL_UPLINK_W'(sel_path_s12 + 1'b1), ASL_TIE_COUNT_W'(0)};
    else ref_next = {sel_path_s12, run[ASL_TIE_COUNT_W-1:0]};
  end

  // Shadow of the tie state, written from the decisions alone.
  logic [ASL_TIE_W-1:0] shadow[ASL_GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < ASL_GROUPS; group++) shadow[group] <= '0;
    end else if (sel_write_s12) begin
      shadow[sel_group_s12] <= sel_next_entry_s12;
    end
  end

  // ---------------------------------------------------------------- s10 live select
  a_lane_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s10 |-> sel_lane_hot_s10 == ASL_LANES'(1) << sel_lane_s10);

  // ---------------------------------------------------------------- s11 minimum
  a_ties_minimal :
  assert property (@(posedge clk) disable iff (!rst_n) sel_vld_s11 |-> sel_tie_s11 == ref_tie);

  // ---------------------------------------------------------------- gated stages
  a_value_gated :
  assert property (@(posedge clk) disable iff (!rst_n) !sel_vld_s10 |=> $stable(sel_value_s11));

  a_live_gated :
  assert property (@(posedge clk) disable iff (!rst_n) !sel_vld_s10 |=> $stable(sel_live_s11));

  a_tie_gated :
  assert property (@(posedge clk) disable iff (!rst_n) !sel_vld_s11 |=> $stable(
      sel_tie_s12
  ) && $stable(
      sel_multi_s12
  ) && $stable(
      sel_entry_s12
  ));

  // ---------------------------------------------------------------- s12 choice
  a_winner_tied :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s12 && sel_found_s12 |-> sel_tie_s12[sel_path_s12] && live_s12[sel_path_s12]);

  a_found_when_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s12 |-> sel_found_s12 == (live_s12 != '0));

  a_winner_first_from_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s12 && sel_found_s12 |->
      (rotated & ((64'd1 << distance) - 64'd1)) == '0);

  // ---------------------------------------------------------------- tie state
  a_multi_counts :
  assert property (@(posedge clk) disable iff (!rst_n) sel_vld_s12 |-> sel_multi_s12 == ($countones(
      sel_tie_s12
  ) >= 2));

  a_write_on_ties :
  assert property (@(posedge clk) disable iff (!rst_n) sel_write_s12 == (sel_vld_s12 && $countones(
      sel_tie_s12
  ) >= 2));

  a_next_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_write_s12 |-> sel_next_entry_s12 == ref_next);

  // The count stays below the weight of the pointed uplink, so below 15.
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_write_s12 |-> next_count < ASL_WEIGHT_MAX && (next_count == 0
      || next_count < chg_weight_s12[next_pointer*ASL_WEIGHT_W+:ASL_WEIGHT_W]));

  a_entry_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s12 |-> sel_entry_s12 == shadow[sel_group_s12]);

  a_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_write_s12 ##1 sel_vld_s12 && sel_group_s12 == $past(
      sel_group_s12
  ) |-> sel_entry_s12 == $past(
      sel_next_entry_s12
  ));

endmodule

module asl_sel_tie_sva (
    clk,
    rst_n,
    sel_wr_en_s12,
    sel_wr_group_s12,
    sel_wr_entry_s12,
    sel_table
);

  `include "asl_defs.vh"

  localparam TABLE_W = ASL_GROUPS * ASL_TIE_W;

  input logic clk;
  input logic rst_n;
  input logic sel_wr_en_s12;
  input logic [ASL_GROUP_W-1:0] sel_wr_group_s12;
  input logic [ASL_TIE_W-1:0] sel_wr_entry_s12;
  input logic [TABLE_W-1:0] sel_table;

  // The table as it must stand after the write of this cycle.
  logic [TABLE_W-1:0] written;

  always_comb begin
    written = sel_table;
    if (sel_wr_en_s12) written[sel_wr_group_s12*ASL_TIE_W+:ASL_TIE_W] = sel_wr_entry_s12;
  end

  // ---------------------------------------------------------------- entries
  // Only the written entry changes, and only to the written value.
  a_table_written :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> sel_table == $past(written));

endmodule

bind asl_sel asl_sel_sva u_sel_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .lane_tile_req_s9(lane_tile_req_s9),
    .sel_grant_s9    (sel_grant_s9),
    .sel_rd_en_s9    (sel_rd_en_s9),
    .sel_rd_leaf_s9  (sel_rd_leaf_s9),
    .sel_tile_use    (sel_tile_use),
    .sel_tile_rsv    (sel_tile_rsv),
    .sel_found_s15   (sel_found_s15),
    .sel_rr_q        (sel_rr_q),
    .sel_vld_s14     (sel_vld_s14),
    .sel_lane_s14    (sel_lane_s14)
);

bind asl_sel_tile asl_sel_tile_sva u_sel_tile_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .sel_vld_s10       (sel_vld_s10),
    .sel_vld_s11       (sel_vld_s11),
    .sel_vld_s12       (sel_vld_s12),
    .sel_value_s11     (sel_value_s11),
    .sel_lane_s10      (sel_lane_s10),
    .sel_lane_hot_s10  (sel_lane_hot_s10),
    .sel_live_s11      (sel_live_s11),
    .sel_tie_s11       (sel_tie_s11),
    .sel_tie_s12       (sel_tie_s12),
    .sel_multi_s12     (sel_multi_s12),
    .sel_entry_s12     (sel_entry_s12),
    .sel_group_s12     (sel_group_s12),
    .chg_weight_s12    (chg_weight_s12),
    .sel_found_s12     (sel_found_s12),
    .sel_path_s12      (sel_path_s12),
    .sel_write_s12     (sel_write_s12),
    .sel_next_entry_s12(sel_next_entry_s12)
);

bind asl_sel_tie asl_sel_tie_sva u_sel_tie_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .sel_wr_en_s12   (sel_wr_en_s12),
    .sel_wr_group_s12(sel_wr_group_s12),
    .sel_wr_entry_s12(sel_wr_entry_s12),
    .sel_table       (sel_table)
);
