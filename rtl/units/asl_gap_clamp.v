// ============================================================================
// asl_gap_clamp.v : adaptive gap from a skew report
// ============================================================================

module asl_gap_clamp (
    gap_report,
    gap_shift,
    gap_min,
    gap_margin,
    gap_value
);

  `include "asl_defs.vh"

  localparam SHIFTED_W = ASL_SKEW_W + (1 << ASL_STAMP_SHIFT_W) - 1;
  localparam [ASL_TS_W-1:0] SAT = ASL_GAP_SAT;

  input wire [ASL_SKEW_W-1:0] gap_report;
  input wire [ASL_STAMP_SHIFT_W-1:0] gap_shift;
  input wire [ASL_TS_W-1:0] gap_min;
  input wire [ASL_TS_W-1:0] gap_margin;
  output wire [ASL_TS_W-1:0] gap_value;

  // ---------------------------------------------------------------- report in quanta
  wire [SHIFTED_W-1:0] gap_shifted = {{(SHIFTED_W - ASL_SKEW_W) {1'b0}}, gap_report} << gap_shift;
  wire gap_shift_over = |gap_shifted[SHIFTED_W-1:ASL_TS_W];
  wire [ASL_TS_W-1:0] gap_skew = gap_shift_over ? SAT : gap_shifted[ASL_TS_W-1:0];

  // ---------------------------------------------------------------- margin and floor
  wire [ASL_TS_W:0] gap_sum = {1'b0, gap_skew} + {1'b0, gap_margin};
  wire gap_below_min = gap_sum < {1'b0, gap_min};
  wire [ASL_TS_W:0] gap_floored = gap_below_min ? {1'b0, gap_min} : gap_sum;

  assign gap_value = gap_floored[ASL_TS_W] ? SAT : gap_floored[ASL_TS_W-1:0];

endmodule
