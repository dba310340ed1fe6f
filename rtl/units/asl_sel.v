// ============================================================================
// asl_sel.v : tile arbitration and two congestion selector tiles
// ============================================================================

module asl_sel (
    clk,
    rst_n,
    lane_tile_req_s9,
    lane_leaf_s9,
    lane_group_s8,
    sel_grant_s9,
    chg_live_s10,
    chg_weight_s12,
    dre_metric,
    sel_rd_en_s9,
    sel_rd_leaf_s9,
    ctb_row_s10,
    sel_found_s15,
    sel_path_s15,
    sel_tile_use,
    sel_tile_rsv
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] lane_tile_req_s9;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] lane_leaf_s9;
  input wire [ASL_LANES*ASL_GROUP_W-1:0] lane_group_s8;
  output wire [ASL_LANES-1:0] sel_grant_s9;
  input wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  input wire [ASL_WEIGHT_VEC_W-1:0] chg_weight_s12;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;
  output wire [ASL_TILES-1:0] sel_rd_en_s9;
  output wire [ASL_TILES*ASL_LEAF_W-1:0] sel_rd_leaf_s9;
  input wire [ASL_TILES*ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s10;
  output wire [ASL_LANES-1:0] sel_found_s15;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] sel_path_s15;
  output wire [ASL_TILES-1:0] sel_tile_use;
  output wire sel_tile_rsv;

  // ---------------------------------------------------------------- widths
  localparam SEL_LANE_W = $clog2(ASL_LANES);
  localparam SEL_COUNT_W = $clog2(ASL_TILES + 1);
  localparam SEL_ROW_W = ASL_UPLINKS * ASL_METRIC_W;
  localparam SEL_BANK_W = $clog2(ASL_CTB_BANKS);
  localparam SEL_RUN_W = $clog2(ASL_TILE_RSV_RUN + 1);
  localparam [SEL_RUN_W-1:0] SEL_RUN_MAX = ASL_TILE_RSV_RUN;
  localparam [SEL_COUNT_W-1:0] SEL_RSV_SLOT = 1;

  // ---------------------------------------------------------------- reserved banks
  // Looked up per lane from registers only, beside the rotating priority, so
  // no bank compare is added on the path to the read enables.
  reg [ASL_CTB_BANKS-1:0] sel_rsv_q;
  reg [ASL_LANES-1:0] sel_lane_rsv;
  integer rsv_lane;

  always @(*) begin
    for (rsv_lane = 0; rsv_lane < ASL_LANES; rsv_lane = rsv_lane + 1) begin
      sel_lane_rsv[rsv_lane] = sel_rsv_q[lane_leaf_s9[rsv_lane*ASL_LEAF_W+:SEL_BANK_W]];
    end
  end

  // ---------------------------------------------------------------- arbitration
  // Lanes are taken in order from the rotating pointer, and the k-th request
  // found gets tile k. A second request on a reserved bank gets no tile and
  // ends the cycle's grants.
  reg [SEL_LANE_W-1:0] sel_rr_q;
  reg [ASL_LANES-1:0] sel_grant;
  reg [ASL_TILES-1:0] sel_start_s9;
  reg [ASL_TILES*SEL_LANE_W-1:0] sel_lane_s9;
  reg [SEL_LANE_W-1:0] sel_last_lane;
  reg [SEL_LANE_W-1:0] sel_lane;
  reg [SEL_COUNT_W-1:0] sel_count;
  reg sel_refuse_s9;
  integer position;
  integer tile_slot;

  always @(*) begin
    sel_grant     = {ASL_LANES{1'b0}};
    sel_start_s9  = {ASL_TILES{1'b0}};
    sel_lane_s9   = {ASL_TILES * SEL_LANE_W{1'b0}};
    sel_last_lane = sel_rr_q;
    sel_count     = {SEL_COUNT_W{1'b0}};
    sel_refuse_s9 = 1'b0;
    for (position = 0; position < ASL_LANES; position = position + 1) begin
      sel_lane = sel_rr_q + position[SEL_LANE_W-1:0];
      if (lane_tile_req_s9[sel_lane] && sel_count < ASL_TILES[SEL_COUNT_W-1:0]) begin
        if (sel_count == SEL_RSV_SLOT && sel_lane_rsv[sel_lane]) begin
          sel_refuse_s9 = 1'b1;
          sel_count     = ASL_TILES[SEL_COUNT_W-1:0];
        end else begin
          for (tile_slot = 0; tile_slot < ASL_TILES; tile_slot = tile_slot + 1) begin
            if (sel_count == tile_slot[SEL_COUNT_W-1:0]) begin
              sel_start_s9[tile_slot] = 1'b1;
              sel_lane_s9[tile_slot*SEL_LANE_W+:SEL_LANE_W] = sel_lane;
            end
          end
          sel_grant[sel_lane] = 1'b1;
          sel_last_lane = sel_lane;
          sel_count = sel_count + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_rr_q <= {SEL_LANE_W{1'b0}};
    else if (|sel_grant) sel_rr_q <= sel_last_lane + 1'b1;
  end

  assign sel_grant_s9 = sel_grant;
  assign sel_rd_en_s9 = sel_start_s9;
  assign sel_tile_use = sel_start_s9;
  assign sel_tile_rsv = sel_refuse_s9;

  // ---------------------------------------------------------------- bank run counts
  // Cycles in a row with both tiles on one bank. A bank whose count reaches
  // the run limit is reserved in the next cycle, which ends the run, so the
  // count never passes the limit.
  wire [SEL_BANK_W-1:0] sel_bank0_s9 = sel_rd_leaf_s9[0+:SEL_BANK_W];
  wire [SEL_BANK_W-1:0] sel_bank1_s9 = sel_rd_leaf_s9[ASL_LEAF_W+:SEL_BANK_W];
  wire sel_same_bank_s9 = sel_start_s9[0] & sel_start_s9[1] & (sel_bank0_s9 == sel_bank1_s9);
  reg [ASL_CTB_BANKS*SEL_RUN_W-1:0] sel_run_q;
  reg [ASL_CTB_BANKS*SEL_RUN_W-1:0] sel_run_next;
  reg [ASL_CTB_BANKS-1:0] sel_rsv_next;
  reg [SEL_RUN_W-1:0] sel_run;
  integer run_bank;

  always @(*) begin
    for (run_bank = 0; run_bank < ASL_CTB_BANKS; run_bank = run_bank + 1) begin
      sel_run = sel_run_q[run_bank*SEL_RUN_W+:SEL_RUN_W] + 1'b1;
      if (!sel_same_bank_s9 || sel_bank0_s9 != run_bank[SEL_BANK_W-1:0]) begin
        sel_run = {SEL_RUN_W{1'b0}};
      end
      sel_run_next[run_bank*SEL_RUN_W+:SEL_RUN_W] = sel_run;
      sel_rsv_next[run_bank] = sel_run == SEL_RUN_MAX;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_run_q <= {ASL_CTB_BANKS * SEL_RUN_W{1'b0}};
      sel_rsv_q <= {ASL_CTB_BANKS{1'b0}};
    end else begin
      sel_run_q <= sel_run_next;
      sel_rsv_q <= sel_rsv_next;
    end
  end

  // ---------------------------------------------------------------- local metrics
  // The tiles merge in s10, when the row read of s9 returns, and use the
  // metrics of s9 from this shared copy. It loads only in cycles with a grant.
  reg [SEL_ROW_W-1:0] sel_local_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_local_q <= {SEL_ROW_W{1'b0}};
    else if (|sel_start_s9) sel_local_q <= dre_metric;
  end

  // ---------------------------------------------------------------- lane groups
  reg [ASL_LANES*ASL_GROUP_W-1:0] sel_lane_group_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_lane_group_s9 <= {ASL_LANES * ASL_GROUP_W{1'b0}};
    else sel_lane_group_s9 <= lane_group_s8;
  end

  // ---------------------------------------------------------------- tiles
  wire [ASL_TILES-1:0] sel_vld_s14;
  wire [ASL_TILES*SEL_LANE_W-1:0] sel_lane_s14;
  wire [ASL_TILES-1:0] sel_found_s14;
  wire [ASL_TILES*ASL_UPLINK_W-1:0] sel_path_s14;

  genvar tile;
  generate
    for (tile = 0; tile < ASL_TILES; tile = tile + 1) begin : g_tile
      wire [SEL_LANE_W-1:0] sel_tile_lane_s9 = sel_lane_s9[tile*SEL_LANE_W+:SEL_LANE_W];

      assign sel_rd_leaf_s9[tile*ASL_LEAF_W+:ASL_LEAF_W] =
          sel_start_s9[tile] ? lane_leaf_s9[sel_tile_lane_s9*ASL_LEAF_W+:ASL_LEAF_W]
                             : {ASL_LEAF_W{1'b0}};

      wire [ASL_GROUP_W-1:0] sel_tile_group_s9 =
          sel_lane_group_s9[sel_tile_lane_s9*ASL_GROUP_W+:ASL_GROUP_W];

      asl_sel_tile u_tile (
          .clk           (clk),
          .rst_n         (rst_n),
          .sel_start_s9  (sel_start_s9[tile]),
          .sel_lane_s9   (sel_tile_lane_s9),
          .sel_group_s9  (sel_tile_group_s9),
          .sel_local_s10 (sel_local_q),
          .ctb_row_s10   (ctb_row_s10[tile*SEL_ROW_W+:SEL_ROW_W]),
          .chg_live_s10  (chg_live_s10),
          .chg_weight_s12(chg_weight_s12),
          .sel_vld_s14   (sel_vld_s14[tile]),
          .sel_lane_s14  (sel_lane_s14[tile*SEL_LANE_W+:SEL_LANE_W]),
          .sel_found_s14 (sel_found_s14[tile]),
          .sel_path_s14  (sel_path_s14[tile*ASL_UPLINK_W+:ASL_UPLINK_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- results to lanes
  // Tiles granted in one cycle serve different lanes, so at most one tile
  // matches each lane.
  reg [ASL_LANES-1:0] sel_found_next;
  reg [ASL_LANES*ASL_UPLINK_W-1:0] sel_path_next;
  reg [ASL_LANES-1:0] sel_found_q;
  reg [ASL_LANES*ASL_UPLINK_W-1:0] sel_path_q;
  integer result_lane;
  integer result_tile;

  always @(*) begin
    sel_found_next = {ASL_LANES{1'b0}};
    sel_path_next  = {ASL_LANES * ASL_UPLINK_W{1'b0}};
    for (result_lane = 0; result_lane < ASL_LANES; result_lane = result_lane + 1) begin
      for (result_tile = 0; result_tile < ASL_TILES; result_tile = result_tile + 1) begin
        if (sel_vld_s14[result_tile] && sel_found_s14[result_tile]
            && sel_lane_s14[result_tile*SEL_LANE_W+:SEL_LANE_W]
               == result_lane[SEL_LANE_W-1:0]) begin
          sel_found_next[result_lane] = 1'b1;
          sel_path_next[result_lane*ASL_UPLINK_W+:ASL_UPLINK_W] =
              sel_path_s14[result_tile*ASL_UPLINK_W+:ASL_UPLINK_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_found_q <= {ASL_LANES{1'b0}};
      sel_path_q  <= {ASL_LANES * ASL_UPLINK_W{1'b0}};
    end else begin
      sel_found_q <= sel_found_next;
      sel_path_q  <= sel_path_next;
    end
  end

  assign sel_found_s15 = sel_found_q;
  assign sel_path_s15  = sel_path_q;

endmodule
