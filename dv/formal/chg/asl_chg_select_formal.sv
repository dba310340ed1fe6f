// ============================================================================
// asl_chg_select_formal.sv : weighted select properties at 16 paths
// ============================================================================

module asl_chg_select_formal (
    clk,
    chg_live_s10,
    chg_weight_s10,
    chg_part_s14,
    chk_focus_s14
);

  // Member whose choice is proved; PATHS proves the sums and found instead.
  parameter MEMBER = 16;

  `include "asl_defs.vh"

  localparam PATHS = 16;
  localparam PATH_W = $clog2(PATHS);
  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * ASL_WEIGHT_MAX + 1);
  localparam VEC_W = PATHS * ASL_WEIGHT_W;
  localparam PART_W = SUM_W + 1;

  input wire clk;
  input wire [PATHS-1:0] chg_live_s10;
  input wire [VEC_W-1:0] chg_weight_s10;
  input wire [PART_W-1:0] chg_part_s14;
  input wire chk_focus_s14;

  // ---------------------------------------------------------------- reference sums
  function [SUM_W-1:0] weight_below;
    input [PATHS-1:0] live;
    input [VEC_W-1:0] weight;
    input integer first;
    input [PATH_W:0] top;
    integer i;
    begin
      weight_below = {SUM_W{1'b0}};
      for (i = 0; i < PATHS; i = i + 1)
      if (i >= first && i < top && live[i])
        weight_below = weight_below + {{(SUM_W - ASL_WEIGHT_W) {1'b0}}, weight[i*ASL_WEIGHT_W+:ASL_WEIGHT_W]};
    end
  endfunction

  // ---------------------------------------------------------------- descriptor delay
  reg [3:0] chk_primed = 4'd0;
  reg [PATHS-1:0] chg_live_s11;
  reg [PATHS-1:0] chg_live_s12;
  reg [PATHS-1:0] chg_live_s13;
  reg [PATHS-1:0] chg_live_s14;
  reg [VEC_W-1:0] chg_weight_s11;
  reg [VEC_W-1:0] chg_weight_s12;
  reg [VEC_W-1:0] chg_weight_s13;
  reg [VEC_W-1:0] chg_weight_s14;

  always @(posedge clk) begin
    chk_primed     <= {chk_primed[2:0], 1'b1};
    chg_live_s11   <= chg_live_s10;
    chg_live_s12   <= chg_live_s11;
    chg_live_s13   <= chg_live_s12;
    chg_live_s14   <= chg_live_s13;
    chg_weight_s11 <= chg_weight_s10;
    chg_weight_s12 <= chg_weight_s11;
    chg_weight_s13 <= chg_weight_s12;
    chg_weight_s14 <= chg_weight_s13;
  end

  // ---------------------------------------------------------------- sum and select
  wire [SUM_W-1:0] chg_wsum_s11;
  wire [BLOCKS*BSUM_W-1:0] chg_bsum_s11;
  wire [PATH_W-1:0] chg_path_s14;
  wire chg_found_s14;

  asl_chg_wsum #(
      .PATHS(PATHS)
  ) u_wsum (
      .clk           (clk),
      .chg_live_s10  (chg_live_s10),
      .chg_weight_s10(chg_weight_s10),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_bsum_s11  (chg_bsum_s11)
  );

  asl_chg_wsel #(
      .PATHS(PATHS)
  ) u_wsel (
      .clk           (clk),
      .chg_bsum_s11  (chg_bsum_s11),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_live_s14  (chg_live_s14),
      .chg_weight_s14(chg_weight_s14),
      .chg_part_s14  (chg_part_s14),
      .chg_path_s14  (chg_path_s14),
      .chg_found_s14 (chg_found_s14)
  );

  // ---------------------------------------------------------------- reference at s14
  // P(m) of every member side by side, so that the chosen member is checked
  // without a sum up to a variable index.
  reg [(PATHS+1)*PART_W-1:0] ref_below_s14;
  reg [PATHS-1:0] ref_share_s14;
  integer j;

  always @(*) begin
    ref_below_s14[0+:PART_W] = {PART_W{1'b0}};
    for (j = 0; j < PATHS; j = j + 1)
    ref_below_s14[(j+1)*PART_W+:PART_W] = ref_below_s14[j*PART_W+:PART_W] +
        (chg_live_s14[j] ? {{(PART_W - ASL_WEIGHT_W) {1'b0}}, chg_weight_s14[j*ASL_WEIGHT_W+:ASL_WEIGHT_W]} :
         {PART_W{1'b0}});
  end

  wire [SUM_W-1:0] ref_wsum_s14 = ref_below_s14[PATHS*PART_W+:SUM_W];
  wire [PART_W-1:0] ref_wsum_wide_s14 = {1'b0, ref_wsum_s14};
  wire ref_high_s14 = chg_part_s14 >= ref_wsum_wide_s14;
  wire [PART_W-1:0] ref_k_s14 = ref_high_s14 ? chg_part_s14 - ref_wsum_wide_s14 : chg_part_s14;

  integer n;

  always @(*) begin
    for (n = 0; n < PATHS; n = n + 1)
    ref_share_s14[n] = ref_below_s14[n*PART_W+:PART_W] <= ref_k_s14 &&
        ref_k_s14 < ref_below_s14[n*PART_W+:PART_W] +
        {{(PART_W - ASL_WEIGHT_W) {1'b0}}, chg_weight_s14[n*ASL_WEIGHT_W+:ASL_WEIGHT_W]};
  end

  // ---------------------------------------------------------------- reference at s11
  wire [SUM_W-1:0] ref_wsum_s11 = weight_below(chg_live_s11, chg_weight_s11, 0, PATHS);
  reg ref_bsum_ok_s11;
  integer b;

  always @(*) begin
    ref_bsum_ok_s11 = 1'b1;
    for (b = 0; b < BLOCKS; b = b + 1)
    if ({{(SUM_W - BSUM_W) {1'b0}}, chg_bsum_s11[b*BSUM_W+:BSUM_W]} != weight_below(
            chg_live_s11, chg_weight_s11, b * BLOCK, b * BLOCK + BLOCK
        ))
      ref_bsum_ok_s11 = 1'b0;
  end

  // ---------------------------------------------------------------- environment
  // Weights are 1 to 15. The modulo gives k or k + W, and 0 when W is 0.
  integer m;

  always @(*) begin
    for (m = 0; m < PATHS; m = m + 1)
    assume (chg_weight_s10[m*ASL_WEIGHT_W+:ASL_WEIGHT_W] != {ASL_WEIGHT_W{1'b0}});
    assume (ref_wsum_s14 == {SUM_W{1'b0}} ? chg_part_s14 == {PART_W{1'b0}} :
            chg_part_s14 < {ref_wsum_s14, 1'b0});
  end

  // ---------------------------------------------------------------- member case
  // The choice is proved one member at a time to keep each solver run short.
  // A run for member c takes, in the cycles where the free focus is high,
  // only descriptors whose reference member is c, and the other descriptors
  // in flight stay free. The runs for every c together cover every
  // descriptor with W not 0.
  localparam CASE = MEMBER < PATHS;
  localparam [PATH_W-1:0] CASE_PATH = MEMBER % PATHS;

  wire ref_case_s14 = chg_live_s14[CASE_PATH] && ref_share_s14[CASE_PATH];
  wire chk_pick_s14 = CASE && chk_focus_s14 && ref_wsum_s14 != {SUM_W{1'b0}};

  always @(*) assume (!chk_pick_s14 || ref_case_s14);

  // ---------------------------------------------------------------- properties
  always @(*) begin
    a_wsum : assert (CASE || !chk_primed[0] || chg_wsum_s11 == ref_wsum_s11);
    a_bsum : assert (CASE || !chk_primed[0] || ref_bsum_ok_s11);
    a_found : assert (CASE || !chk_primed[3] || chg_found_s14 == (ref_wsum_s14 != {SUM_W{1'b0}}));
    a_pick : assert (!chk_primed[3] || !chk_pick_s14 || chg_found_s14 && chg_path_s14 == CASE_PATH);
  end

endmodule
