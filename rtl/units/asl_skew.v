// ============================================================================
// asl_skew.v : path-delay skew measurement of source leaves
// ============================================================================

module asl_skew (
    clk,
    rst_n,
    csr_skew_en,
    csr_stamp_shift,
    csr_skew_classes,
    csr_path_class,
    age_stamp,
    age_win_num,
    age_tbl_clear,
    fbrx_st_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_payload,
    skew_res_valid,
    skew_res_leaf,
    skew_res_value,
    skew_res_shift,
    skew_ev_sample,
    skew_ev_skip,
    skew_ev_result,
    skew_ev_perr
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;

  // configuration
  input wire csr_skew_en;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire [ASL_SKEW_CLASSES_W-1:0] csr_skew_classes;
  input wire [ASL_PATH_CLASS_W-1:0] csr_path_class;

  // time and init
  input wire [ASL_STAMP_W-1:0] age_stamp;
  input wire [ASL_SKEW_WNUM_W-1:0] age_win_num;
  input wire age_tbl_clear;

  // stamp arrivals, registered by the shim ingress
  input wire [ASL_LANES-1:0] fbrx_st_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  input wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;

  // results to the pick pointer words
  output wire skew_res_valid;
  output wire [ASL_LEAF_W-1:0] skew_res_leaf;
  output wire [ASL_SKEW_W-1:0] skew_res_value;
  output wire [ASL_STAMP_SHIFT_W-1:0] skew_res_shift;

  // events, one cycle after their event cycles
  output wire skew_ev_sample;
  output wire [2:0] skew_ev_skip;
  output wire skew_ev_result;
  output wire skew_ev_perr;

  assign skew_res_valid = 1'b0;
  assign skew_res_leaf  = {ASL_LEAF_W{1'b0}};
  assign skew_res_value = {ASL_SKEW_W{1'b0}};
  assign skew_res_shift = {ASL_STAMP_SHIFT_W{1'b0}};
  assign skew_ev_sample = 1'b0;
  assign skew_ev_skip   = 3'd0;
  assign skew_ev_result = 1'b0;
  assign skew_ev_perr   = 1'b0;

  wire unused_inputs = ^{
    clk,
    rst_n,
    csr_skew_en,
    csr_stamp_shift,
    csr_skew_classes,
    csr_path_class,
    age_stamp,
    age_win_num,
    age_tbl_clear,
    fbrx_st_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_payload
  };

endmodule
