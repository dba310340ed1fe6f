// ============================================================================
// asl_chg_kth.v : k-th set bit of the live vector
// ============================================================================

module asl_chg_kth (
    clk,
    chg_live_s13,
    chg_rank_s13,
    chg_path_s14,
    chg_found_s14
);

  parameter PATHS = 64;

  localparam PATH_W = $clog2(PATHS);
  localparam COUNT_W = $clog2(PATHS + 1);
  localparam BLOCK_W = (PATH_W + 1) / 2;
  localparam BLOCK = 1 << BLOCK_W;
  localparam INDEX_W = PATH_W - BLOCK_W;
  localparam BLOCKS = 1 << INDEX_W;
  localparam BCOUNT_W = BLOCK_W + 1;

  input wire clk;
  input wire [PATHS-1:0] chg_live_s13;
  input wire [PATH_W-1:0] chg_rank_s13;
  output wire [PATH_W-1:0] chg_path_s14;
  output wire chg_found_s14;

  // ---------------------------------------------------------------- block counts
  reg [BCOUNT_W-1:0] chg_bcount_s13[0:BLOCKS-1];

  integer b;
  integer i;

  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_bcount_s13[b] = {BCOUNT_W{1'b0}};
      for (i = 0; i < BLOCK; i = i + 1) begin
        chg_bcount_s13[b] = chg_bcount_s13[b] + {{BLOCK_W{1'b0}}, chg_live_s13[b*BLOCK+i]};
      end
    end
  end

  // ---------------------------------------------------------------- block prefix sums
  // Log-depth prefix over the block counts, giving the number of set bits up
  // to and including each block.
  reg [COUNT_W-1:0] chg_prefix_s13[0:BLOCKS-1];
  reg [COUNT_W-1:0] chg_step_s13[0:BLOCKS-1];

  integer level;

  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_prefix_s13[b] = {{(COUNT_W - BCOUNT_W) {1'b0}}, chg_bcount_s13[b]};
    end
    for (level = 0; level < INDEX_W; level = level + 1) begin
      for (b = 0; b < BLOCKS; b = b + 1) begin
        chg_step_s13[b] = chg_prefix_s13[b];
        if (b >= (1 << level)) chg_step_s13[b] = chg_prefix_s13[b] + chg_prefix_s13[b-(1<<level)];
      end
      for (b = 0; b < BLOCKS; b = b + 1) begin
        chg_prefix_s13[b] = chg_step_s13[b];
      end
    end
  end

  // ---------------------------------------------------------------- block select
  // The chosen block is the first whose inclusive count exceeds the rank.
  reg [ BLOCKS-1:0] chg_above_s13;
  reg [ BLOCKS-1:0] chg_bsel_s13;
  reg [INDEX_W-1:0] chg_index_s13;
  reg [  BLOCK-1:0] chg_bits_s13;
  reg [BLOCK_W-1:0] chg_base_s13;

  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      chg_above_s13[b] = chg_prefix_s13[b] > {1'b0, chg_rank_s13};
    end
    chg_bsel_s13  = chg_above_s13 & ~{chg_above_s13[BLOCKS-2:0], 1'b0};
    chg_index_s13 = {INDEX_W{1'b0}};
    chg_bits_s13  = {BLOCK{1'b0}};
    chg_base_s13  = {BLOCK_W{1'b0}};
    for (b = 0; b < BLOCKS; b = b + 1) begin
      if (chg_bsel_s13[b]) begin
        chg_index_s13 = chg_index_s13 | b[INDEX_W-1:0];
        chg_bits_s13  = chg_bits_s13 | chg_live_s13[b*BLOCK+:BLOCK];
        if (b > 0) chg_base_s13 = chg_base_s13 | chg_prefix_s13[b-1][BLOCK_W-1:0];
      end
    end
  end

  reg [INDEX_W-1:0] chg_index_s14;
  reg [BLOCK-1:0] chg_bits_s14;
  reg [BLOCK_W-1:0] chg_base_s14;
  reg [BLOCK_W-1:0] chg_low_s14;
  reg chg_bfound_s14;

  always @(posedge clk) begin
    chg_index_s14  <= chg_index_s13;
    chg_bits_s14   <= chg_bits_s13;
    chg_base_s14   <= chg_base_s13;
    chg_low_s14    <= chg_rank_s13[BLOCK_W-1:0];
    chg_bfound_s14 <= |chg_bsel_s13;
  end

  // ---------------------------------------------------------------- bit select in block
  // Only the low bits of the rank and the block base are kept, because the
  // offset inside the block is below the block size.
  wire [BLOCK_W-1:0] chg_offset_s14 = chg_low_s14 - chg_base_s14;

  reg  [BLOCK_W-1:0] chg_inpre_s14;
  reg  [  BLOCK-1:0] chg_hit_s14;
  reg  [BLOCK_W-1:0] chg_bit_s14;

  always @(*) begin
    chg_inpre_s14 = {BLOCK_W{1'b0}};
    chg_bit_s14   = {BLOCK_W{1'b0}};
    for (i = 0; i < BLOCK; i = i + 1) begin
      chg_hit_s14[i] = chg_bits_s14[i] & (chg_inpre_s14 == chg_offset_s14);
      chg_inpre_s14  = chg_inpre_s14 + {{(BLOCK_W - 1) {1'b0}}, chg_bits_s14[i]};
    end
    for (i = 0; i < BLOCK; i = i + 1) begin
      if (chg_hit_s14[i]) chg_bit_s14 = chg_bit_s14 | i[BLOCK_W-1:0];
    end
  end

  assign chg_path_s14  = {chg_index_s14, chg_bit_s14};
  assign chg_found_s14 = chg_bfound_s14 & (|chg_hit_s14);

endmodule
