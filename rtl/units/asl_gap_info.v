// ============================================================================
// asl_gap_info.v : SKEW_INFO read of one destination leaf
// ============================================================================

module asl_gap_info (
    clk,
    csr_info_rd,
    csr_skew_leaf,
    gap_age,
    gap_clear_q,
    csr_adapt_en,
    csr_stamp_shift,
    csr_gap,
    csr_gap_min,
    csr_gap_margin,
    gap_ren_s1,
    gap_raddr_s1,
    gap_rdata_s2,
    gap_info
);

  `include "asl_defs.vh"

  localparam ROW_W = ASL_LEAF_W - 3;
  localparam COL_W = 3;
  localparam COLS = 1 << COL_W;
  localparam TABLE_W = COLS * ASL_SKEW_W;
  localparam INFO_PAD_W = 32 - ASL_TS_W - 1 - ASL_SKEW_AGE_W - ASL_SKEW_W;

  input wire clk;

  // read request, in the cycle after the setup cycle
  input wire csr_info_rd;
  input wire [ASL_LEAF_W-1:0] csr_skew_leaf;

  // counters and configuration of that cycle
  input wire [ASL_LEAVES*ASL_SKEW_AGE_W-1:0] gap_age;
  input wire gap_clear_q;
  input wire csr_adapt_en;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [ASL_TS_W-1:0] csr_gap_min;
  input wire [ASL_TS_W-1:0] csr_gap_margin;

  // register-read table
  output wire gap_ren_s1;
  output wire [ROW_W-1:0] gap_raddr_s1;
  input wire [TABLE_W-1:0] gap_rdata_s2;

  // report, age and gap, in the next cycle
  output wire [31:0] gap_info;

  // ---------------------------------------------------------------- request cycle
  assign gap_ren_s1   = csr_info_rd;
  assign gap_raddr_s1 = csr_skew_leaf[ASL_LEAF_W-1:COL_W];

  // Every age reads 0 in the cycle after a clear.
  wire [ASL_SKEW_AGE_W-1:0] gap_age_s1 =
      gap_age[csr_skew_leaf*ASL_SKEW_AGE_W+:ASL_SKEW_AGE_W] & {ASL_SKEW_AGE_W{~gap_clear_q}};

  // The request's values are held until the next one, like the table's read
  // data, so the result below does not toggle between reads.
  reg [COL_W-1:0] gap_col_s2;
  reg [ASL_SKEW_AGE_W-1:0] gap_age_s2;
  reg gap_adapt_s2;
  reg [ASL_STAMP_SHIFT_W-1:0] gap_shift_s2;
  reg [ASL_TS_W-1:0] gap_gap_s2;
  reg [ASL_TS_W-1:0] gap_min_s2;
  reg [ASL_TS_W-1:0] gap_margin_s2;

  always @(posedge clk) begin
    if (csr_info_rd) begin
      gap_col_s2    <= csr_skew_leaf[COL_W-1:0];
      gap_age_s2    <= gap_age_s1;
      gap_adapt_s2  <= csr_adapt_en;
      gap_shift_s2  <= csr_stamp_shift;
      gap_gap_s2    <= csr_gap;
      gap_min_s2    <= csr_gap_min;
      gap_margin_s2 <= csr_gap_margin;
    end
  end

  // ---------------------------------------------------------------- result cycle
  wire [ASL_SKEW_W-1:0] gap_report_s2 = gap_rdata_s2[gap_col_s2*ASL_SKEW_W+:ASL_SKEW_W];
  wire [  ASL_TS_W-1:0] gap_value_s2;

  asl_gap_clamp u_clamp (
      .gap_report(gap_report_s2),
      .gap_shift (gap_shift_s2),
      .gap_min   (gap_min_s2),
      .gap_margin(gap_margin_s2),
      .gap_value (gap_value_s2)
  );

  // A stale report reads 0, because the tables are never cleared.
  wire gap_fresh_s2 = |gap_age_s2;
  wire [ASL_SKEW_W-1:0] gap_shown_s2 = gap_report_s2 & {ASL_SKEW_W{gap_fresh_s2}};
  wire gap_use_s2 = gap_adapt_s2 & gap_fresh_s2;
  wire gap_narrow_s2 = gap_use_s2 & (gap_value_s2 < gap_gap_s2);
  wire [ASL_TS_W-1:0] gap_g_s2 = gap_narrow_s2 ? gap_value_s2 : gap_gap_s2;

  assign gap_info = {{INFO_PAD_W{1'b0}}, gap_g_s2, 1'b0, gap_age_s2, gap_shown_s2};

endmodule
