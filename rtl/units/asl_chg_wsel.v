// ============================================================================
// asl_chg_wsel.v : weighted select of the remap member
// ============================================================================

module asl_chg_wsel (
    clk,
    chg_bsum_s11,
    chg_wsum_s11,
    chg_live_s14,
    chg_weight_s14,
    chg_part_s14,
    chg_path_s14,
    chg_found_s14
);

  parameter PATHS = 64;

  `include "asl_defs.vh"

  localparam PATH_W = $clog2(PATHS);
  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam PART_W = SUM_W + 1;
  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BLOCK_W = $clog2(BLOCK);
  localparam BSUM_W = $clog2(BLOCK * ASL_WEIGHT_MAX + 1);

  input wire clk;

  // block sums and total of the descriptor
  input wire [BLOCKS*BSUM_W-1:0] chg_bsum_s11;
  input wire [SUM_W-1:0] chg_wsum_s11;

  // the same live vector and weights, and the partial remainder
  input wire [PATHS-1:0] chg_live_s14;
  input wire [PATHS*ASL_WEIGHT_W-1:0] chg_weight_s14;
  input wire [SUM_W:0] chg_part_s14;

  output reg [PATH_W-1:0] chg_path_s14;
  output wire chg_found_s14;

  integer b;
  integer i;
  integer span;

  // ---------------------------------------------------------------- s11 carry
  reg [BLOCKS*BSUM_W-1:0] chg_bsum_s12;
  reg [SUM_W-1:0] chg_wsum_s12;

  always @(posedge clk) begin
    chg_bsum_s12 <= chg_bsum_s11;
    chg_wsum_s12 <= chg_wsum_s11;
  end

  // ---------------------------------------------------------------- s12 block prefix sums
  // Entry b is the weight of blocks 0 to b. The last entry is the total
  // itself, so the adders behind it fall away.
  reg [BLOCKS*SUM_W-1:0] chg_incl_s12;

  always @(*) begin
    chg_incl_s12 = {BLOCKS * SUM_W{1'b0}};
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_incl_s12[b*SUM_W+:BSUM_W] = chg_bsum_s12[b*BSUM_W+:BSUM_W];
    end
    for (span = 1; span < BLOCKS; span = span * 2) begin
      for (b = BLOCKS - 1; b >= span; b = b - 1) begin
        chg_incl_s12[b*SUM_W+:SUM_W] = chg_incl_s12[b*SUM_W+:SUM_W]
            + chg_incl_s12[(b-span)*SUM_W+:SUM_W];
      end
    end
    chg_incl_s12[(BLOCKS-1)*SUM_W+:SUM_W] = chg_wsum_s12;
  end

  reg [BLOCKS*SUM_W-1:0] chg_incl_s13;

  always @(posedge clk) begin
    chg_incl_s13 <= chg_incl_s12;
  end

  // ---------------------------------------------------------------- s13 raised bounds
  // A partial remainder at or above the total stands for itself less the
  // total, so each bound is also kept raised by the total.
  wire [SUM_W-1:0] chg_wsum_s13 = chg_incl_s13[(BLOCKS-1)*SUM_W+:SUM_W];
  reg [BLOCKS*PART_W-1:0] chg_raised_s13;

  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_raised_s13[b*PART_W+:PART_W] = {1'b0, chg_incl_s13[b*SUM_W+:SUM_W]}
          + {1'b0, chg_wsum_s13};
    end
  end

  reg [ BLOCKS*SUM_W-1:0] chg_incl_s14;
  reg [BLOCKS*PART_W-1:0] chg_raised_s14;

  always @(posedge clk) begin
    chg_incl_s14   <= chg_incl_s13;
    chg_raised_s14 <= chg_raised_s13;
  end

  // ---------------------------------------------------------------- s14 block select
  // Both readings of the remainder are compared at once, and the wrap flag
  // picks one, so no subtraction sits ahead of the compares.
  wire [SUM_W-1:0] chg_wsum_s14 = chg_incl_s14[(BLOCKS-1)*SUM_W+:SUM_W];
  wire chg_wrap_s14 = chg_part_s14 >= {1'b0, chg_wsum_s14};

  // first path of each block
  wire [BLOCKS*PATH_W-1:0] chg_bfirst;

  genvar g;
  generate
    for (g = 0; g < BLOCKS; g = g + 1) begin : g_first
      localparam integer FIRST = g * BLOCK;
      assign chg_bfirst[g*PATH_W+:PATH_W] = FIRST[PATH_W-1:0];
    end
  endgenerate

  reg [BLOCKS-1:0] chg_above_s14;
  reg [BLOCKS-1:0] chg_bsel_s14;
  reg [BSUM_W-1:0] chg_base_s14;
  reg [PATH_W-1:0] chg_bcode_s14;
  reg [BSUM_W-1:0] chg_low_s14;
  reg [BSUM_W-1:0] chg_high_s14;
  reg chg_bprev_s14;

  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_above_s14[b] = chg_wrap_s14 ? chg_part_s14 < chg_raised_s14[b*PART_W+:PART_W]
          : chg_part_s14 < {1'b0, chg_incl_s14[b*SUM_W+:SUM_W]};
    end

    chg_bprev_s14 = 1'b0;
    chg_base_s14  = {BSUM_W{1'b0}};
    chg_bcode_s14 = {PATH_W{1'b0}};
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_bsel_s14[b] = chg_above_s14[b] & ~chg_bprev_s14;
      chg_bprev_s14   = chg_above_s14[b];
      if (b == 0) begin
        chg_low_s14  = {BSUM_W{1'b0}};
        chg_high_s14 = chg_wsum_s14[BSUM_W-1:0];
      end else begin
        chg_low_s14  = chg_incl_s14[(b-1)*SUM_W+:BSUM_W];
        chg_high_s14 = chg_raised_s14[(b-1)*PART_W+:BSUM_W];
      end
      if (chg_bsel_s14[b]) begin
        chg_base_s14  = chg_base_s14 | (chg_wrap_s14 ? chg_high_s14 : chg_low_s14);
        chg_bcode_s14 = chg_bcode_s14 | chg_bfirst[b*PATH_W+:PATH_W];
      end
    end
  end

  // ---------------------------------------------------------------- s14 member in block
  // The offset is below the block's own weight, so its low bits are exact.
  wire [BSUM_W-1:0] chg_offset_s14 = chg_part_s14[BSUM_W-1:0] - chg_base_s14;

  reg [ASL_WEIGHT_W-1:0] chg_bweight_s14[0:BLOCK-1];
  reg [BSUM_W-1:0] chg_bincl_s14[0:BLOCK-1];
  reg [BLOCK-1:0] chg_below_s14;
  reg [BLOCK-1:0] chg_msel_s14;
  reg [BLOCK_W-1:0] chg_mcode_s14;
  reg chg_mprev_s14;

  always @(*) begin
    for (i = 0; i < BLOCK; i = i + 1) begin
      chg_bweight_s14[i] = {ASL_WEIGHT_W{1'b0}};
      for (b = 0; b < BLOCKS; b = b + 1) begin
        chg_bweight_s14[i] = chg_bweight_s14[i]
            | (chg_weight_s14[(b*BLOCK+i)*ASL_WEIGHT_W+:ASL_WEIGHT_W]
            & {ASL_WEIGHT_W{chg_bsel_s14[b] & chg_live_s14[b*BLOCK+i]}});
      end
      chg_bincl_s14[i] = {BSUM_W{1'b0}};
      chg_bincl_s14[i][ASL_WEIGHT_W-1:0] = chg_bweight_s14[i];
    end

    for (span = 1; span < BLOCK; span = span * 2) begin
      for (i = BLOCK - 1; i >= span; i = i - 1) begin
        chg_bincl_s14[i] = chg_bincl_s14[i] + chg_bincl_s14[i-span];
      end
    end

    chg_mprev_s14 = 1'b0;
    chg_mcode_s14 = {BLOCK_W{1'b0}};
    for (i = 0; i < BLOCK; i = i + 1) begin
      chg_below_s14[i] = chg_offset_s14 < chg_bincl_s14[i];
      chg_msel_s14[i] = chg_below_s14[i] & ~chg_mprev_s14;
      chg_mprev_s14 = chg_below_s14[i];
      if (chg_msel_s14[i]) chg_mcode_s14 = chg_mcode_s14 | i[BLOCK_W-1:0];
    end

    chg_path_s14 = chg_bcode_s14;
    chg_path_s14[BLOCK_W-1:0] = chg_mcode_s14;
  end

  assign chg_found_s14 = chg_wsum_s14 != {SUM_W{1'b0}};

endmodule
