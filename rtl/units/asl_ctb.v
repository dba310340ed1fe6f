// ============================================================================
// asl_ctb.v : congestion tables and remote metric ageing
// ============================================================================

module asl_ctb (
    clk,
    rst_n,
    fbrx_fl_valid,
    fbrx_fl_leaf,
    fbrx_fl_tag,
    fbrx_fl_metric,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
    sel_rd_en_s8,
    sel_rd_leaf_s8,
    ctb_row_s9,
    age_rmt_epoch,
    age_clr_en,
    age_clr_row,
    ctb_perr_count,
    ctb_drop_count,
    ctb_ev_scrub_ovr
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;

  // from-leaf and to-leaf updates
  input wire [ASL_LANES-1:0] fbrx_fl_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_fl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_fl_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_fl_metric;
  input wire [ASL_LANES-1:0] fbrx_tl_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;

  // tile row reads
  input wire [ASL_TILES-1:0] sel_rd_en_s8;
  input wire [ASL_TILES*ASL_LEAF_W-1:0] sel_rd_leaf_s8;
  output wire [ASL_TILES*ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s9;

  // ageing and init
  input wire [ASL_RMT_STAMP_W-1:0] age_rmt_epoch;
  input wire age_clr_en;
  input wire [ASL_FLT_ROW_W-1:0] age_clr_row;

  // events
  output wire [1:0] ctb_perr_count;
  output wire [2:0] ctb_drop_count;
  output wire ctb_ev_scrub_ovr;

  // STUB
  assign ctb_row_s9       = {ASL_TILES * ASL_UPLINKS * ASL_METRIC_W{1'b0}};
  assign ctb_perr_count   = 2'd0;
  assign ctb_drop_count   = 3'd0;
  assign ctb_ev_scrub_ovr = 1'b0;

endmodule
