// ============================================================================
// asl_sel.v : tile arbitration and two congestion selector tiles
// ============================================================================

module asl_sel (
    clk,
    rst_n,
    lane_tile_req_s8,
    lane_leaf_s8,
    sel_grant_s8,
    chg_live_s10,
    dre_metric,
    sel_rd_en_s8,
    sel_rd_leaf_s8,
    ctb_row_s9,
    sel_found_s15,
    sel_path_s15,
    sel_tile_use
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] lane_tile_req_s8;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] lane_leaf_s8;
  output wire [ASL_LANES-1:0] sel_grant_s8;
  input wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;
  output wire [ASL_TILES-1:0] sel_rd_en_s8;
  output wire [ASL_TILES*ASL_LEAF_W-1:0] sel_rd_leaf_s8;
  input wire [ASL_TILES*ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s9;
  output wire [ASL_LANES-1:0] sel_found_s15;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] sel_path_s15;
  output wire [ASL_TILES-1:0] sel_tile_use;

  // STUB
  assign sel_grant_s8   = {ASL_LANES{1'b0}};
  assign sel_rd_en_s8   = {ASL_TILES{1'b0}};
  assign sel_rd_leaf_s8 = {ASL_TILES * ASL_LEAF_W{1'b0}};
  assign sel_found_s15  = {ASL_LANES{1'b0}};
  assign sel_path_s15   = {ASL_LANES * ASL_UPLINK_W{1'b0}};
  assign sel_tile_use   = {ASL_TILES{1'b0}};

endmodule
