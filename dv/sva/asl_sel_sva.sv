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
  assert property (@(posedge clk) disable iff (!rst_n)
      (both & reserved) == '0);

  // A refusal leaves exactly one grant, with at least one more request, and
  // needs a reserved bank.
  a_refusal_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_tile_rsv |-> $countones(sel_grant_s9) == 1 && $countones(lane_tile_req_s9) >= 2);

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
    sel_found_s12,
    sel_path_s12,
    sel_ptr_q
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
  input logic sel_found_s12;
  input logic [ASL_UPLINK_W-1:0] sel_path_s12;
  input logic [ASL_UPLINK_W-1:0] sel_ptr_q;

  // Ties seen from the pointer, and the winner's distance from it.
  logic [ ASL_UPLINKS-1:0] rotated;
  logic [ASL_UPLINK_W-1:0] distance;

  assign rotated  = (sel_tie_s12 >> sel_ptr_q) | (sel_tie_s12 << (ASL_UPLINKS - sel_ptr_q));
  assign distance = sel_path_s12 - sel_ptr_q;

  // Ties by the definition: live uplinks whose value equals the smallest
  // live value.
  logic [ASL_UPLINKS-1:0] ref_tie;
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
  assert property (@(posedge clk) disable iff (!rst_n) !sel_vld_s11 |=> $stable(sel_tie_s12));

  // ---------------------------------------------------------------- tie pointer
  a_winner_tied :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s12 && sel_found_s12 |-> sel_tie_s12[sel_path_s12]);

  a_winner_first_from_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s12 && sel_found_s12 |->
      (rotated & ((64'd1 << distance) - 64'd1)) == '0);

  a_pointer_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld_s12 && sel_found_s12 |=> sel_ptr_q == $past(
      sel_path_s12
  ) + 1'b1);

  a_pointer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !(sel_vld_s12 && sel_found_s12) |=> $stable(
      sel_ptr_q
  ));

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
    .clk             (clk),
    .rst_n           (rst_n),
    .sel_vld_s10     (sel_vld_s10),
    .sel_vld_s11     (sel_vld_s11),
    .sel_vld_s12     (sel_vld_s12),
    .sel_value_s11   (sel_value_s11),
    .sel_lane_s10    (sel_lane_s10),
    .sel_lane_hot_s10(sel_lane_hot_s10),
    .sel_live_s11    (sel_live_s11),
    .sel_tie_s11     (sel_tie_s11),
    .sel_tie_s12     (sel_tie_s12),
    .sel_found_s12   (sel_found_s12),
    .sel_path_s12    (sel_path_s12),
    .sel_ptr_q       (sel_ptr_q)
);
