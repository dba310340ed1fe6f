// ============================================================================
// asl_chg_mod_formal.sv : remap modulo properties at 4 paths
// ============================================================================

module asl_chg_mod_formal (
    clk,
    chg_div_s11,
    chg_wsum_s11
);

  `include "asl_defs.vh"

  localparam PATHS = 4;
  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam [SUM_W-1:0] WSUM_MAX = PATHS * ASL_WEIGHT_MAX;

  input wire clk;
  input wire [ASL_DIV_W-1:0] chg_div_s11;
  input wire [SUM_W-1:0] chg_wsum_s11;

  // ---------------------------------------------------------------- modulo
  wire [SUM_W:0] chg_part_s14;

  asl_chg_mod #(
      .PATHS(PATHS)
  ) u_mod (
      .clk         (clk),
      .chg_div_s11 (chg_div_s11),
      .chg_wsum_s11(chg_wsum_s11),
      .chg_part_s14(chg_part_s14)
  );

  // ---------------------------------------------------------------- input history
  reg [2:0] chk_primed = 3'd0;
  reg [ASL_DIV_W-1:0] chk_div_s12;
  reg [ASL_DIV_W-1:0] chk_div_s13;
  reg [ASL_DIV_W-1:0] chk_div_s14;
  reg [SUM_W-1:0] chk_wsum_s12;
  reg [SUM_W-1:0] chk_wsum_s13;
  reg [SUM_W-1:0] chk_wsum_s14;

  always @(posedge clk) begin
    chk_primed   <= {chk_primed[1:0], 1'b1};
    chk_div_s12  <= chg_div_s11;
    chk_div_s13  <= chk_div_s12;
    chk_div_s14  <= chk_div_s13;
    chk_wsum_s12 <= chg_wsum_s11;
    chk_wsum_s13 <= chk_wsum_s12;
    chk_wsum_s14 <= chk_wsum_s13;
  end

  // ---------------------------------------------------------------- reference remainder
  wire chk_zero_s14 = chk_wsum_s14 == {SUM_W{1'b0}};
  wire [ASL_DIV_W-1:0] chk_wsum_wide_s14 = {{(ASL_DIV_W - SUM_W) {1'b0}}, chk_wsum_s14};
  wire [ASL_DIV_W-1:0] chk_k_s14 = chk_zero_s14 ? {ASL_DIV_W{1'b0}} : chk_div_s14 % chk_wsum_wide_s14;
  wire [ASL_DIV_W-1:0] chk_part_wide_s14 = {{(ASL_DIV_W - SUM_W - 1) {1'b0}}, chg_part_s14};

  // ---------------------------------------------------------------- environment
  // The sum of four weights is at most 60.
  always @(*) assume (chg_wsum_s11 <= WSUM_MAX);

  // ---------------------------------------------------------------- properties
  // Below 2W and congruent is the same as k or k + W.
  always @(*) begin
    a_zero : assert (!chk_primed[2] || !chk_zero_s14 || chg_part_s14 == {(SUM_W + 1) {1'b0}});
    a_below :
    assert (!chk_primed[2] || chk_zero_s14 || chk_part_wide_s14 < {chk_wsum_wide_s14[ASL_DIV_W-2:0], 1'b0});
    a_class :
    assert (!chk_primed[2] || chk_zero_s14 || chk_part_wide_s14 == chk_k_s14 ||
                      chk_part_wide_s14 == chk_k_s14 + chk_wsum_wide_s14);
  end

endmodule
