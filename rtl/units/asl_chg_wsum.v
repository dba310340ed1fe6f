// ============================================================================
// asl_chg_wsum.v : live weight total and block sums
// ============================================================================

module asl_chg_wsum (
    clk,
    chg_live_s10,
    chg_weight_s10,
    chg_wsum_s11,
    chg_bsum_s11
);

  parameter PATHS = 64;

  `include "asl_defs.vh"

  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * ASL_WEIGHT_MAX + 1);

  input wire clk;
  input wire [PATHS-1:0] chg_live_s10;
  input wire [PATHS*ASL_WEIGHT_W-1:0] chg_weight_s10;
  output reg [SUM_W-1:0] chg_wsum_s11;
  output reg [BLOCKS*BSUM_W-1:0] chg_bsum_s11;

  // ---------------------------------------------------------------- block sums
  reg [BSUM_W-1:0] chg_node_s10[0:BLOCK-1];
  reg [BLOCKS*BSUM_W-1:0] chg_bsum_s10;
  reg [SUM_W-1:0] chg_total_s10[0:BLOCKS-1];

  integer b;
  integer i;
  integer span;

  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      for (i = 0; i < BLOCK; i = i + 1) begin
        chg_node_s10[i] = {BSUM_W{1'b0}};
        chg_node_s10[i][ASL_WEIGHT_W-1:0] =
            chg_weight_s10[(b*BLOCK+i)*ASL_WEIGHT_W+:ASL_WEIGHT_W]
            & {ASL_WEIGHT_W{chg_live_s10[b*BLOCK+i]}};
      end
      for (span = 1; span < BLOCK; span = span * 2) begin
        for (i = 0; i + span < BLOCK; i = i + 2 * span) begin
          chg_node_s10[i] = chg_node_s10[i] + chg_node_s10[i+span];
        end
      end
      chg_bsum_s10[b*BSUM_W+:BSUM_W] = chg_node_s10[0];
    end
  end

  // ---------------------------------------------------------------- total
  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_total_s10[b] = {SUM_W{1'b0}};
      chg_total_s10[b][BSUM_W-1:0] = chg_bsum_s10[b*BSUM_W+:BSUM_W];
    end
    for (span = 1; span < BLOCKS; span = span * 2) begin
      for (b = 0; b + span < BLOCKS; b = b + 2 * span) begin
        chg_total_s10[b] = chg_total_s10[b] + chg_total_s10[b+span];
      end
    end
  end

  always @(posedge clk) begin
    chg_wsum_s11 <= chg_total_s10[0];
    chg_bsum_s11 <= chg_bsum_s10;
  end

endmodule
