// ============================================================================
// asl_chg_mod.v : remap dividend modulo the live weight total
// ============================================================================

module asl_chg_mod (
    clk,
    chg_div_s11,
    chg_wsum_s11,
    chg_part_s14
);

  parameter PATHS = 64;

  `include "asl_defs.vh"

  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam SUM_MAX = PATHS * ASL_WEIGHT_MAX;
  localparam PART_W = SUM_W + 1;
  localparam TABLE = 1 << SUM_W;
  localparam PROD_W = 2 * ASL_DIV_W;

  input wire clk;
  input wire [ASL_DIV_W-1:0] chg_div_s11;
  input wire [SUM_W-1:0] chg_wsum_s11;
  output reg [SUM_W:0] chg_part_s14;

  // ---------------------------------------------------------------- reciprocal table
  // Entry n is floor(2^16 / n), so the quotient estimate is the true quotient
  // or one below it. Entry 1 is 2^16 - 1 to fit 16 bits, which keeps that bound.
  function integer recip_of;
    input integer total;
    begin
      if (total < 1 || total > SUM_MAX) recip_of = 0;
      else if (total == 1) recip_of = (1 << ASL_DIV_W) - 1;
      else recip_of = (1 << ASL_DIV_W) / total;
    end
  endfunction

  // Each bit of the table is its own ROM. Synthesis takes a whole table read
  // by one index for a memory, and 1024 x 16 bits is above the flow's limit.
  wire [ASL_DIV_W-1:0] chg_recip_s11;

  genvar n;
  genvar k;
  generate
    for (k = 0; k < ASL_DIV_W; k = k + 1) begin : g_recip
      wire [TABLE-1:0] chg_column;

      for (n = 0; n < TABLE; n = n + 1) begin : g_entry
        localparam integer RECIP = recip_of(n);
        assign chg_column[n] = RECIP[k];
      end

      assign chg_recip_s11[k] = chg_column[chg_wsum_s11];
    end
  endgenerate

  // ---------------------------------------------------------------- s11 lookup
  reg [ASL_DIV_W-1:0] chg_recip_s12;
  reg [ASL_DIV_W-1:0] chg_div_s12;
  reg [SUM_W-1:0] chg_wsum_s12;

  always @(posedge clk) begin
    chg_recip_s12 <= chg_recip_s11;
    chg_div_s12   <= chg_div_s11;
    chg_wsum_s12  <= chg_wsum_s11;
  end

  // ---------------------------------------------------------------- s12 quotient estimate
  // The partial remainder lies in [0, 2W), so only its low PART_W bits are
  // formed, and with them only the low bits of the quotient and dividend.
  wire [PROD_W-1:0] chg_prod_s12 = chg_div_s12 * chg_recip_s12;
  wire unused_prod = ^{chg_prod_s12[ASL_DIV_W-1:0], chg_prod_s12[PROD_W-1:ASL_DIV_W+PART_W]};

  reg [PART_W-1:0] chg_quot_s13;
  reg [PART_W-1:0] chg_div_s13;
  reg [SUM_W-1:0] chg_wsum_s13;

  always @(posedge clk) begin
    chg_quot_s13 <= chg_prod_s12[ASL_DIV_W+:PART_W];
    chg_div_s13  <= chg_div_s12[PART_W-1:0];
    chg_wsum_s13 <= chg_wsum_s12;
  end

  // ---------------------------------------------------------------- s13 partial remainder
  wire [PART_W-1:0] chg_back_s13 = chg_quot_s13 * {1'b0, chg_wsum_s13};
  wire [PART_W-1:0] chg_rem_s13 = chg_div_s13 - chg_back_s13;

  always @(posedge clk) begin
    if (chg_wsum_s13 == {SUM_W{1'b0}}) chg_part_s14 <= {PART_W{1'b0}};
    else chg_part_s14 <= chg_rem_s13;
  end

endmodule
