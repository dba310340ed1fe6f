// ============================================================================
// asl_hash.v : four lanes of two seeded CRC-32 hashes
// ============================================================================

module asl_hash (
    clk,
    rst_n,
    csr_seed0,
    csr_seed1,
    age_seed_load,
    lane_valid_s1,
    lane_key_s1,
    hash_h0_s3,
    hash_h1_s3
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_HASH_W-1:0] csr_seed0;
  input wire [ASL_HASH_W-1:0] csr_seed1;
  input wire age_seed_load;
  input wire [ASL_LANES-1:0] lane_valid_s1;
  input wire [ASL_LANES*ASL_KEY_W-1:0] lane_key_s1;
  output wire [ASL_LANES*ASL_HASH_W-1:0] hash_h0_s3;
  output wire [ASL_LANES*ASL_HASH_W-1:0] hash_h1_s3;

  // STUB
  assign hash_h0_s3 = {ASL_LANES * ASL_HASH_W{1'b0}};
  assign hash_h1_s3 = {ASL_LANES * ASL_HASH_W{1'b0}};

endmodule
