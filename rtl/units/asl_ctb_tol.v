// ============================================================================
// asl_ctb_tol.v : to-leaf table, change bits and pick pointers
// ============================================================================

module asl_ctb_tol (
    clk,
    rst_n,
    ctb_clr_q,
    ctb_clr_row_q,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
    fbtx_tl_rd_en,
    fbtx_tl_rd_row,
    ctb_tl_rd_data,
    ctb_tl_rd_ptr,
    fbtx_tl_clr_valid,
    fbtx_tl_clr_leaf,
    fbtx_tl_clr_tag,
    fbtx_tl_clr_metric,
    fbtx_tl_ptr_wen,
    fbtx_tl_ptr_row,
    fbtx_tl_ptr_value,
    ctb_tl_drop_count
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;

  // init clear
  input wire ctb_clr_q;
  input wire [ASL_CTB_ROW_W-1:0] ctb_clr_row_q;

  // arrivals
  input wire [ASL_LANES-1:0] fbrx_tl_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;

  // pick row reads, one leaf a bank
  input wire [ASL_CTB_BANKS-1:0] fbtx_tl_rd_en;
  input wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_rd_row;
  output wire [ASL_CTB_BANKS*ASL_TL_LEAF_W-1:0] ctb_tl_rd_data;
  output wire [ASL_CTB_BANKS*ASL_PTR_W-1:0] ctb_tl_rd_ptr;

  // pick clears and pointer writes
  input wire [ASL_LANES-1:0] fbtx_tl_clr_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_tl_clr_metric;
  input wire [ASL_CTB_BANKS-1:0] fbtx_tl_ptr_wen;
  input wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  input wire [ASL_CTB_BANKS*ASL_PTR_W-1:0] fbtx_tl_ptr_value;

  // events
  output wire [2:0] ctb_tl_drop_count;

  // ---------------------------------------------------------------- placeholder
  wire unused_tol = ^{
    clk,
    rst_n,
    ctb_clr_q,
    ctb_clr_row_q,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
    fbtx_tl_rd_en,
    fbtx_tl_rd_row,
    fbtx_tl_clr_valid,
    fbtx_tl_clr_leaf,
    fbtx_tl_clr_tag,
    fbtx_tl_clr_metric,
    fbtx_tl_ptr_wen,
    fbtx_tl_ptr_row,
    fbtx_tl_ptr_value
  };

  assign ctb_tl_rd_data    = {ASL_CTB_BANKS * ASL_TL_LEAF_W{1'b0}};
  assign ctb_tl_rd_ptr     = {ASL_CTB_BANKS * ASL_PTR_W{1'b0}};
  assign ctb_tl_drop_count = 3'd0;

endmodule
