// ============================================================================
// asl_flt.v : per-lane flowlet banks, write buffer and forwarding
// ============================================================================

module asl_flt (
    clk,
    rst_n,
    lane_flt_valid_s3,
    lane_index_s3,
    flt_entry_s8,
    flt_dep_s8,
    flt_entry_s15,
    lane_wr_en_s15,
    lane_wr_entry_s15,
    age_now_q,
    csr_gap,
    age_clr_en,
    age_clr_row,
    flt_events,
    flt_wr_count
);

  `include "asl_defs.vh"

  parameter ROWS  = ASL_FLT_ROWS;
  parameter ROW_W = ASL_FLT_ROW_W;

  input wire clk;
  input wire rst_n;
  input wire lane_flt_valid_s3;
  input wire [ROW_W+ASL_FLT_BANK_W-1:0] lane_index_s3;
  output wire [ASL_ENT_W-1:0] flt_entry_s8;
  output wire flt_dep_s8;
  output wire [ASL_ENT_W-1:0] flt_entry_s15;
  input wire lane_wr_en_s15;
  input wire [ASL_ENT_DATA_W-1:0] lane_wr_entry_s15;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire age_clr_en;
  input wire [ASL_FLT_ROW_W-1:0] age_clr_row;
  output wire [ASL_FEV_W-1:0] flt_events;
  output wire [ASL_FLT_WCNT_W-1:0] flt_wr_count;

  // STUB
  assign flt_entry_s8  = {ASL_ENT_W{1'b0}};
  assign flt_dep_s8    = 1'b0;
  assign flt_entry_s15 = {ASL_ENT_W{1'b0}};
  assign flt_events    = {ASL_FEV_W{1'b0}};
  assign flt_wr_count  = {ASL_FLT_WCNT_W{1'b0}};

endmodule
