// ============================================================================
// asl_gap.v : skew report queue, gap tables and adaptive gap
// ============================================================================

module asl_gap (
    clk,
    rst_n,
    fbrx_rp_valid,
    fbrx_tl_leaf,
    fbrx_payload,
    age_win_step,
    age_seed_load,
    csr_adapt_en,
    csr_stamp_shift,
    csr_shift_change,
    csr_skew_age,
    csr_gap,
    csr_gap_min,
    csr_gap_margin,
    csr_skew_leaf,
    csr_info_rd,
    lane_valid_s1,
    lane_leaf_s1,
    gap_use_s3,
    gap_value_s3,
    gap_info,
    gap_ev_drop
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;

  // skew report arrivals, registered by the shim ingress
  input wire [ASL_LANES-1:0] fbrx_rp_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;

  // window boundaries and init start
  input wire age_win_step;
  input wire age_seed_load;

  // configuration
  input wire csr_adapt_en;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire csr_shift_change;
  input wire [ASL_SKEW_AGE_W-1:0] csr_skew_age;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [ASL_TS_W-1:0] csr_gap_min;
  input wire [ASL_TS_W-1:0] csr_gap_margin;
  input wire [ASL_LEAF_W-1:0] csr_skew_leaf;
  input wire csr_info_rd;

  // descriptor leaves and their gaps
  input wire [ASL_LANES-1:0] lane_valid_s1;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] lane_leaf_s1;
  output wire [ASL_LANES-1:0] gap_use_s3;
  output wire [ASL_LANES*ASL_TS_W-1:0] gap_value_s3;

  // register read and events
  output wire [31:0] gap_info;
  output wire [2:0] gap_ev_drop;

  assign gap_use_s3   = {ASL_LANES{1'b0}};
  assign gap_value_s3 = {ASL_LANES * ASL_TS_W{1'b0}};
  assign gap_info     = 32'd0;
  assign gap_ev_drop  = 3'd0;

  wire unused_inputs = ^{
    clk,
    rst_n,
    fbrx_rp_valid,
    fbrx_tl_leaf,
    fbrx_payload,
    age_win_step,
    age_seed_load,
    csr_adapt_en,
    csr_stamp_shift,
    csr_shift_change,
    csr_skew_age,
    csr_gap,
    csr_gap_min,
    csr_gap_margin,
    csr_skew_leaf,
    csr_info_rd,
    lane_valid_s1,
    lane_leaf_s1
  };

endmodule
