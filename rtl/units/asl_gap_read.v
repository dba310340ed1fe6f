// ============================================================================
// asl_gap_read.v : gap lookup of one lane's descriptors
// ============================================================================

module asl_gap_read (
    clk,
    rst_n,
    lane_valid_s1,
    lane_leaf_s1,
    gap_fresh,
    gap_clear_q,
    csr_adapt_en,
    csr_stamp_shift,
    csr_gap_min,
    csr_gap_margin,
    gap_ren_s1,
    gap_raddr_s1,
    gap_rdata_s2,
    gap_use_s3,
    gap_value_s3
);

  `include "asl_defs.vh"

  localparam ROW_W = ASL_LEAF_W - 3;
  localparam COL_W = 3;
  localparam COLS = 1 << COL_W;
  localparam TABLE_W = COLS * ASL_SKEW_W;

  input wire clk;
  input wire rst_n;

  // descriptor of cycle t, in cycle t+1
  input wire lane_valid_s1;
  input wire [ASL_LEAF_W-1:0] lane_leaf_s1;

  // freshness and configuration of cycle t+1
  input wire [ASL_LEAVES-1:0] gap_fresh;
  input wire gap_clear_q;
  input wire csr_adapt_en;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire [ASL_TS_W-1:0] csr_gap_min;
  input wire [ASL_TS_W-1:0] csr_gap_margin;

  // gap table of the lane
  output wire gap_ren_s1;
  output wire [ROW_W-1:0] gap_raddr_s1;
  input wire [TABLE_W-1:0] gap_rdata_s2;

  // gap of the descriptor, in cycle t+3
  output wire gap_use_s3;
  output wire [ASL_TS_W-1:0] gap_value_s3;

  // ---------------------------------------------------------------- stage s1
  // The freshness of the leaf's row is picked here and its column in s2, so
  // the 1,024-to-1 select is split over the two cycles of the table read.
  // No leaf is fresh in the cycle after a clear.
  wire [ROW_W-1:0] gap_row_s1 = lane_leaf_s1[ASL_LEAF_W-1:COL_W];
  wire [ COLS-1:0] gap_row_fresh_s1 = gap_fresh[gap_row_s1*COLS+:COLS] & {COLS{~gap_clear_q}};

  assign gap_ren_s1   = lane_valid_s1;
  assign gap_raddr_s1 = gap_row_s1;

  reg gap_valid_s2;
  reg [COLS-1:0] gap_row_fresh_s2;
  reg [COL_W-1:0] gap_col_s2;
  reg gap_adapt_s2;
  reg [ASL_STAMP_SHIFT_W-1:0] gap_shift_s2;
  reg [ASL_TS_W-1:0] gap_min_s2;
  reg [ASL_TS_W-1:0] gap_margin_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_valid_s2 <= 1'b0;
    else gap_valid_s2 <= lane_valid_s1;
  end

  always @(posedge clk) begin
    if (lane_valid_s1) begin
      gap_row_fresh_s2 <= gap_row_fresh_s1;
      gap_col_s2       <= lane_leaf_s1[COL_W-1:0];
      gap_adapt_s2     <= csr_adapt_en;
      gap_shift_s2     <= csr_stamp_shift;
      gap_min_s2       <= csr_gap_min;
      gap_margin_s2    <= csr_gap_margin;
    end
  end

  // ---------------------------------------------------------------- stage s2
  wire [ASL_SKEW_W-1:0] gap_report_s2 = gap_rdata_s2[gap_col_s2*ASL_SKEW_W+:ASL_SKEW_W];
  wire gap_fresh_s2 = gap_row_fresh_s2[gap_col_s2];
  wire [ASL_TS_W-1:0] gap_value_s2;

  asl_gap_clamp u_clamp (
      .gap_report(gap_report_s2),
      .gap_shift (gap_shift_s2),
      .gap_min   (gap_min_s2),
      .gap_margin(gap_margin_s2),
      .gap_value (gap_value_s2)
  );

  // ---------------------------------------------------------------- stage s3
  reg gap_use_q;
  reg [ASL_TS_W-1:0] gap_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_use_q <= 1'b0;
    else if (gap_valid_s2) gap_use_q <= gap_adapt_s2 & gap_fresh_s2;
  end

  always @(posedge clk) begin
    if (gap_valid_s2) gap_value_q <= gap_value_s2;
  end

  assign gap_use_s3   = gap_use_q;
  assign gap_value_s3 = gap_value_q;

endmodule
