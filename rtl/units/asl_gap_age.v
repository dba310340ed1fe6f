// ============================================================================
// asl_gap_age.v : report age counters of every destination leaf
// ============================================================================

module asl_gap_age (
    clk,
    rst_n,
    gap_clear,
    gap_set_valid,
    gap_set_leaf,
    csr_skew_age,
    age_win_step,
    gap_fresh,
    gap_age
);

  `include "asl_defs.vh"

  localparam ROW_W = ASL_LEAF_W - 3;
  localparam ROWS = 1 << ROW_W;
  localparam COLS = 8;

  input wire clk;
  input wire rst_n;
  input wire gap_clear;
  input wire gap_set_valid;
  input wire [ASL_LEAF_W-1:0] gap_set_leaf;
  input wire [ASL_SKEW_AGE_W-1:0] csr_skew_age;
  input wire age_win_step;
  output wire [ASL_LEAVES-1:0] gap_fresh;
  output wire [ASL_LEAVES*ASL_SKEW_AGE_W-1:0] gap_age;

  // ---------------------------------------------------------------- set decode
  wire [ROWS-1:0] gap_set_row = {{(ROWS - 1) {1'b0}}, gap_set_valid} << gap_set_leaf[ASL_LEAF_W-1:3];
  wire [COLS-1:0] gap_set_col = {{(COLS - 1) {1'b0}}, 1'b1} << gap_set_leaf[2:0];

  // ---------------------------------------------------------------- counters
  // The clear empties every counter and wins over the window step. A counter
  // set in a boundary cycle takes the new age and skips that step.
  genvar leaf;
  generate
    for (leaf = 0; leaf < ASL_LEAVES; leaf = leaf + 1) begin : g_leaf
      reg [ASL_SKEW_AGE_W-1:0] gap_count_q;
      wire gap_set = gap_set_row[leaf/COLS] & gap_set_col[leaf%COLS];
      wire gap_live = |gap_count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gap_count_q <= {ASL_SKEW_AGE_W{1'b0}};
        end else if (gap_clear) begin
          gap_count_q <= {ASL_SKEW_AGE_W{1'b0}};
        end else if (gap_set) begin
          gap_count_q <= csr_skew_age;
        end else if (age_win_step & gap_live) begin
          gap_count_q <= gap_count_q - 1'b1;
        end
      end

      assign gap_fresh[leaf] = gap_live;
      assign gap_age[leaf*ASL_SKEW_AGE_W+:ASL_SKEW_AGE_W] = gap_count_q;
    end
  endgenerate

endmodule
