// ============================================================================
// asl_chg_mod.v : remap dividend modulo the live count
// ============================================================================

module asl_chg_mod (
    clk,
    chg_div_s11,
    chg_count_s11,
    chg_rank_s13
);

  parameter PATHS = 64;

  `include "asl_defs.vh"

  localparam COUNT_W = $clog2(PATHS + 1);
  localparam RANK_W = $clog2(PATHS);
  localparam REM_W = RANK_W + 1;
  localparam TABLE = 1 << COUNT_W;
  localparam PROD_W = 2 * ASL_DIV_W;

  input wire clk;
  input wire [ASL_DIV_W-1:0] chg_div_s11;
  input wire [COUNT_W-1:0] chg_count_s11;
  output reg [RANK_W-1:0] chg_rank_s13;

  // ---------------------------------------------------------------- reciprocal table
  // Entry n is floor(2^16 / n), so the quotient estimate is the true quotient
  // or one below it. Entry 1 is 2^16 - 1 to fit 16 bits, which keeps that bound.
  function integer recip_of;
    input integer count;
    begin
      if (count < 1 || count > PATHS) recip_of = 0;
      else if (count == 1) recip_of = (1 << ASL_DIV_W) - 1;
      else recip_of = (1 << ASL_DIV_W) / count;
    end
  endfunction

  wire [ASL_DIV_W-1:0] chg_recip_tab[0:TABLE-1];

  genvar n;
  generate
    for (n = 0; n < TABLE; n = n + 1) begin : g_recip
      localparam integer RECIP = recip_of(n);
      assign chg_recip_tab[n] = RECIP[ASL_DIV_W-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------- quotient estimate
  wire [ PROD_W-1:0] chg_prod_s11 = chg_div_s11 * chg_recip_tab[chg_count_s11];

  reg  [  REM_W-1:0] chg_quot_s12;
  reg  [  REM_W-1:0] chg_div_s12;
  reg  [COUNT_W-1:0] chg_count_s12;

  always @(posedge clk) begin
    chg_quot_s12  <= chg_prod_s11[ASL_DIV_W+:REM_W];
    chg_div_s12   <= chg_div_s11[REM_W-1:0];
    chg_count_s12 <= chg_count_s11;
  end

  // ---------------------------------------------------------------- remainder and correction
  // The partial remainder lies in [0, 2n), so its low REM_W bits are exact and
  // only those bits of the product and the dividend are formed.
  wire [REM_W-1:0] chg_back_s12 = chg_quot_s12 * chg_count_s12[REM_W-1:0];
  wire [REM_W-1:0] chg_part_s12 = chg_div_s12 - chg_back_s12;
  wire [REM_W-1:0] chg_fix_s12 = chg_part_s12 - chg_count_s12[REM_W-1:0];
  wire             chg_over_s12 = chg_part_s12 >= chg_count_s12[REM_W-1:0];
  wire [REM_W-1:0] chg_rem_s12 = chg_over_s12 ? chg_fix_s12 : chg_part_s12;

  always @(posedge clk) begin
    if (chg_count_s12 == {COUNT_W{1'b0}}) chg_rank_s13 <= {RANK_W{1'b0}};
    else chg_rank_s13 <= chg_rem_s12[RANK_W-1:0];
  end

endmodule
