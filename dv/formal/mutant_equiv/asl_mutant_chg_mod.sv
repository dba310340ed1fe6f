// ============================================================================
// asl_mutant_chg_mod.sv : modulo stage against its M49 copy
// ============================================================================

module asl_mutant_chg_mod (
    clk,
    chg_live_s10,
    chg_weight_s10,
    chg_free_sum_s11,
    chg_div_s11
);

  `include "asl_defs.vh"

  localparam PATHS = ASL_UPLINKS;
  localparam SUM_W = ASL_WSUM_W;
  localparam BLOCKS = PATHS / 8;
  localparam BSUM_W = $clog2(8 * ASL_WEIGHT_MAX + 1);

  input wire clk;
  input wire [PATHS-1:0] chg_live_s10;
  input wire [PATHS*ASL_WEIGHT_W-1:0] chg_weight_s10;
  input wire [SUM_W-1:0] chg_free_sum_s11;
  input wire [ASL_DIV_W-1:0] chg_div_s11;

  // ---------------------------------------------------------------- history
  reg [3:0] primed_q = 4'b0000;

  always @(posedge clk) primed_q <= {primed_q[2:0], 1'b1};

  // ---------------------------------------------------------------- weight total
  // The negative control feeds both copies a free total instead, so the
  // totals above ASL_WSUM_MAX are reachable.
  wire [SUM_W-1:0] chg_wsum_s11;
  wire [SUM_W-1:0] chg_sum_s11;
  wire [BLOCKS*BSUM_W-1:0] chg_bsum_s11;

  asl_chg_wsum #(
      .PATHS(PATHS)
  ) u_wsum (
      .clk           (clk),
      .chg_live_s10  (chg_live_s10),
      .chg_weight_s10(chg_weight_s10),
      .chg_wsum_s11  (chg_sum_s11),
      .chg_bsum_s11  (chg_bsum_s11)
  );

`ifdef MUTANT_EQUIV_FREE_SUM
  assign chg_wsum_s11 = chg_free_sum_s11;
`else
  assign chg_wsum_s11 = chg_sum_s11;
`endif

  // ---------------------------------------------------------------- both copies
  wire [SUM_W:0] gold_part_s14;
  wire [SUM_W:0] mut_part_s14;

  asl_chg_mod #(
      .PATHS(PATHS)
  ) u_gold (
      .clk         (clk),
      .chg_div_s11 (chg_div_s11),
      .chg_wsum_s11(chg_wsum_s11),
      .chg_part_s14(gold_part_s14)
  );

  asl_chg_mod_mut #(
      .PATHS(PATHS)
  ) u_mut (
      .clk         (clk),
      .chg_div_s11 (chg_div_s11),
      .chg_wsum_s11(chg_wsum_s11),
      .chg_part_s14(mut_part_s14)
  );

  // ---------------------------------------------------------------- zero totals in flight
  reg [2:0] zero_q;

  always @(posedge clk) zero_q <= {zero_q[1:0], chg_wsum_s11 == {SUM_W{1'b0}}};

  // ---------------------------------------------------------------- properties
  // The two product stages are not compared, because the solver cannot match
  // two multipliers whose inputs are equal only under a condition. Both
  // copies carry them unchanged from the RTL, so equal lookups give equal
  // remainders.
  always @(*) begin
    if (primed_q[0]) begin
      a_total : assert (chg_wsum_s11 <= ASL_WSUM_MAX);
`ifdef MUTANT_EQUIV_NO_GUARD
      a_table : assert (u_gold.chg_recip_s11 == u_mut.chg_recip_s11);
`else
      if (chg_wsum_s11 != {SUM_W{1'b0}}) begin
        a_table : assert (u_gold.chg_recip_s11 == u_mut.chg_recip_s11);
      end
`endif
    end
    if (primed_q[3] && zero_q[2]) begin
      a_gold_zero : assert (gold_part_s14 == {(SUM_W + 1) {1'b0}});
      a_mut_zero : assert (mut_part_s14 == {(SUM_W + 1) {1'b0}});
    end
  end

endmodule
