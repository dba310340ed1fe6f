// ============================================================================
// asl_hash_sva.sv : bound checker for the hash lanes
// ============================================================================

module asl_hash_sva (
    input logic            clk,
    input logic            rst_n,
    input logic            age_seed_load,
    input logic [     3:0] lane_valid_s1,
    input logic [     3:0] hash_valid_s2,
    input logic [4*32-1:0] seed0_term,
    input logic [4*32-1:0] seed1_term,
    input logic [4*32-1:0] hash_h0_s3,
    input logic [4*32-1:0] hash_h1_s3
);

  localparam int LANES = 4;
  localparam int HASH_W = 32;

  // ---------------------------------------------------------------- reset history
  // The first edge after reset compares against inputs sampled in reset.
  logic sva_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_running_q <= 1'b0;
    else sva_running_q <= 1'b1;
  end

  // ---------------------------------------------------------------- previous cycle
  logic [LANES-1:0] sva_valid_s1_q;
  logic [LANES-1:0] sva_valid_s2_q;
  logic sva_load_q;
  logic [LANES*HASH_W-1:0] sva_seed0_q;
  logic [LANES*HASH_W-1:0] sva_seed1_q;
  logic [LANES*HASH_W-1:0] sva_h0_q;
  logic [LANES*HASH_W-1:0] sva_h1_q;

  always_ff @(posedge clk) begin
    sva_valid_s1_q <= lane_valid_s1;
    sva_valid_s2_q <= hash_valid_s2;
    sva_load_q     <= age_seed_load;
    sva_seed0_q    <= seed0_term;
    sva_seed1_q    <= seed1_term;
    sva_h0_q       <= hash_h0_s3;
    sva_h1_q       <= hash_h1_s3;
  end

  // ---------------------------------------------------------------- stage valids
  a_valid_s2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_running_q |-> hash_valid_s2 == sva_valid_s1_q);

  // ---------------------------------------------------------------- seed terms
  a_seed_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_running_q && !sva_load_q |-> seed0_term == sva_seed0_q && seed1_term == sva_seed1_q);

  for (genvar lane = 1; lane < LANES; lane++) begin : g_copy
    a_seed_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        seed0_term[lane*HASH_W+:HASH_W] == seed0_term[HASH_W-1:0]
        && seed1_term[lane*HASH_W+:HASH_W] == seed1_term[HASH_W-1:0]);
  end

  // ---------------------------------------------------------------- idle lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_idle_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        sva_running_q && !sva_valid_s2_q[lane]
        |-> hash_h0_s3[lane*HASH_W+:HASH_W] == sva_h0_q[lane*HASH_W+:HASH_W]
        && hash_h1_s3[lane*HASH_W+:HASH_W] == sva_h1_q[lane*HASH_W+:HASH_W]);
  end

endmodule

bind asl_hash asl_hash_sva u_hash_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .age_seed_load(age_seed_load),
    .lane_valid_s1(lane_valid_s1),
    .hash_valid_s2(hash_valid_s2),
    .seed0_term   (hash_seed0_term_q),
    .seed1_term   (hash_seed1_term_q),
    .hash_h0_s3   (hash_h0_s3),
    .hash_h1_s3   (hash_h1_s3)
);
