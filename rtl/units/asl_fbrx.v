// ============================================================================
// asl_fbrx.v : fabric shim ingress
// ============================================================================

module asl_fbrx (
    clk,
    rst_n,
    arr_valid,
    arr_shim,
    fbrx_fl_valid,
    fbrx_fl_leaf,
    fbrx_fl_tag,
    fbrx_fl_metric,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
    fbrx_ev_bad,
    fbrx_ev_arrival
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] arr_valid;
  input wire [ASL_LANES*ASL_SHIM_W-1:0] arr_shim;
  output wire [ASL_LANES-1:0] fbrx_fl_valid;
  output wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_fl_leaf;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_fl_tag;
  output wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_fl_metric;
  output wire [ASL_LANES-1:0] fbrx_tl_valid;
  output wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  output wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;
  output wire [ASL_LANES-1:0] fbrx_ev_bad;
  output wire [ASL_LANES-1:0] fbrx_ev_arrival;

  // STUB
  assign fbrx_fl_valid   = {ASL_LANES{1'b0}};
  assign fbrx_fl_leaf    = {ASL_LANES * ASL_LEAF_W{1'b0}};
  assign fbrx_fl_tag     = {ASL_LANES * ASL_UPLINK_W{1'b0}};
  assign fbrx_fl_metric  = {ASL_LANES * ASL_METRIC_W{1'b0}};
  assign fbrx_tl_valid   = {ASL_LANES{1'b0}};
  assign fbrx_tl_leaf    = {ASL_LANES * ASL_LEAF_W{1'b0}};
  assign fbrx_tl_tag     = {ASL_LANES * ASL_UPLINK_W{1'b0}};
  assign fbrx_tl_metric  = {ASL_LANES * ASL_METRIC_W{1'b0}};
  assign fbrx_ev_bad     = {ASL_LANES{1'b0}};
  assign fbrx_ev_arrival = {ASL_LANES{1'b0}};

endmodule
