// ============================================================================
// asl_chg_wsel_tb.v : weighted remap chain for unit tests
// ============================================================================

module asl_chg_wsel_tb (
    clk,
    chg_live_s10,
    chg_weight_s10,
    chg_div_s10,
    chg_part_force_s14,
    chg_part_value_s14,
    chg_wsum_s11,
    chg_bsum_s11,
    chg_part_s14,
    chg_path_s14,
    chg_found_s14
);

  parameter PATHS = 64;

  `include "asl_defs.vh"

  localparam PATH_W = $clog2(PATHS);
  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * ASL_WEIGHT_MAX + 1);
  localparam VEC_W = PATHS * ASL_WEIGHT_W;

  input wire clk;
  input wire [PATHS-1:0] chg_live_s10;
  input wire [VEC_W-1:0] chg_weight_s10;
  input wire [ASL_DIV_W-1:0] chg_div_s10;
  input wire chg_part_force_s14;
  input wire [SUM_W:0] chg_part_value_s14;
  output wire [SUM_W-1:0] chg_wsum_s11;
  output wire [BLOCKS*BSUM_W-1:0] chg_bsum_s11;
  output wire [SUM_W:0] chg_part_s14;
  output wire [PATH_W-1:0] chg_path_s14;
  output wire chg_found_s14;

  // ---------------------------------------------------------------- descriptor delay
  // The live vector and weights of each descriptor move with it from s10 to
  // s14, as the lane delay line carries them.
  reg [PATHS-1:0] chg_live_s11;
  reg [PATHS-1:0] chg_live_s12;
  reg [PATHS-1:0] chg_live_s13;
  reg [PATHS-1:0] chg_live_s14;
  reg [VEC_W-1:0] chg_weight_s11;
  reg [VEC_W-1:0] chg_weight_s12;
  reg [VEC_W-1:0] chg_weight_s13;
  reg [VEC_W-1:0] chg_weight_s14;
  reg [ASL_DIV_W-1:0] chg_div_s11;

  always @(posedge clk) begin
    chg_live_s11   <= chg_live_s10;
    chg_live_s12   <= chg_live_s11;
    chg_live_s13   <= chg_live_s12;
    chg_live_s14   <= chg_live_s13;
    chg_weight_s11 <= chg_weight_s10;
    chg_weight_s12 <= chg_weight_s11;
    chg_weight_s13 <= chg_weight_s12;
    chg_weight_s14 <= chg_weight_s13;
    chg_div_s11    <= chg_div_s10;
  end

  // ---------------------------------------------------------------- total weight
  asl_chg_wsum #(
      .PATHS(PATHS)
  ) u_wsum (
      .clk           (clk),
      .chg_live_s10  (chg_live_s10),
      .chg_weight_s10(chg_weight_s10),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_bsum_s11  (chg_bsum_s11)
  );

  // ---------------------------------------------------------------- modulo
  asl_chg_mod #(
      .PATHS(PATHS)
  ) u_mod (
      .clk         (clk),
      .chg_div_s11 (chg_div_s11),
      .chg_wsum_s11(chg_wsum_s11),
      .chg_part_s14(chg_part_s14)
  );

  // ---------------------------------------------------------------- select
  // The testbench can replace the modulo result with its own value of the
  // same class, to reach both k and k + W at the select.
  wire [SUM_W:0] chg_sel_part_s14 = chg_part_force_s14 ? chg_part_value_s14 : chg_part_s14;

  asl_chg_wsel #(
      .PATHS(PATHS)
  ) u_wsel (
      .clk           (clk),
      .chg_bsum_s11  (chg_bsum_s11),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_live_s14  (chg_live_s14),
      .chg_weight_s14(chg_weight_s14),
      .chg_part_s14  (chg_sel_part_s14),
      .chg_path_s14  (chg_path_s14),
      .chg_found_s14 (chg_found_s14)
  );

endmodule
