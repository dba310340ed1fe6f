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

  // ---------------------------------------------------------------- CRC constants
  localparam [ASL_HASH_W-1:0] HASH_POLY = 32'hEDB88320;
  localparam HASH_BYTES = ASL_KEY_W / 8;
  localparam HASH_HALF_W = ASL_KEY_W / 2;

  // Raw CRC register after a 16-byte message, zero start value and no final
  // inversion. The message bytes are given as one 128-bit vector, byte 0 in
  // bits 7:0, so a single set bit yields one column of the key matrix.
  function [ASL_HASH_W-1:0] hash_crc_raw;
    input [ASL_HASH_W-1:0] start;
    input [ASL_KEY_W-1:0] message;
    reg [ASL_HASH_W-1:0] crc;
    integer byte_index;
    integer bit_index;
    begin
      crc = start;
      for (byte_index = 0; byte_index < HASH_BYTES; byte_index = byte_index + 1) begin
        crc[7:0] = crc[7:0] ^ message[8*byte_index+:8];
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          crc = crc[0] ? ((crc >> 1) ^ HASH_POLY) : (crc >> 1);
        end
      end
      hash_crc_raw = crc;
    end
  endfunction

  // Key matrix, one 128-bit row per hash bit. H0 sends key[127:120] first and
  // H1 sends key[7:0] first, so key bit k sits in message byte 15 - k/8 for
  // H0 and in byte k/8 for H1, at bit k%8 in both.
  function [ASL_HASH_W*ASL_KEY_W-1:0] hash_key_rows;
    input reversed;
    reg [ASL_KEY_W-1:0] message;
    reg [ASL_HASH_W-1:0] column;
    integer key_bit;
    integer hash_bit;
    begin
      hash_key_rows = {ASL_HASH_W * ASL_KEY_W{1'b0}};
      for (key_bit = 0; key_bit < ASL_KEY_W; key_bit = key_bit + 1) begin
        message = {ASL_KEY_W{1'b0}};
        if (reversed) message[key_bit] = 1'b1;
        else message[8*(HASH_BYTES-1-key_bit/8)+key_bit%8] = 1'b1;
        column = hash_crc_raw({ASL_HASH_W{1'b0}}, message);
        for (hash_bit = 0; hash_bit < ASL_HASH_W; hash_bit = hash_bit + 1) begin
          hash_key_rows[ASL_KEY_W*hash_bit+key_bit] = column[hash_bit];
        end
      end
    end
  endfunction

  // Seed matrix, one 32-bit row per hash bit, taken over an all-zero message.
  function [ASL_HASH_W*ASL_HASH_W-1:0] hash_seed_rows;
    input [ASL_KEY_W-1:0] zero_message;
    reg [ASL_HASH_W-1:0] column;
    integer seed_bit;
    integer hash_bit;
    begin
      hash_seed_rows = {ASL_HASH_W * ASL_HASH_W{1'b0}};
      for (seed_bit = 0; seed_bit < ASL_HASH_W; seed_bit = seed_bit + 1) begin
        column = hash_crc_raw({{ASL_HASH_W - 1{1'b0}}, 1'b1} << seed_bit, zero_message);
        for (hash_bit = 0; hash_bit < ASL_HASH_W; hash_bit = hash_bit + 1) begin
          hash_seed_rows[ASL_HASH_W*hash_bit+seed_bit] = column[hash_bit];
        end
      end
    end
  endfunction

  localparam [ASL_HASH_W*ASL_KEY_W-1:0] HASH_H0_ROWS = hash_key_rows(1'b0);
  localparam [ASL_HASH_W*ASL_KEY_W-1:0] HASH_H1_ROWS = hash_key_rows(1'b1);
  localparam [ASL_HASH_W*ASL_HASH_W-1:0] HASH_SEED_ROWS = hash_seed_rows({ASL_KEY_W{1'b0}});

  // crc32(0, 16 zero bytes), the seed term of a zero seed
  localparam [ASL_HASH_W-1:0] HASH_SEED_CONST = hash_crc_raw(
      {ASL_HASH_W{1'b1}}, {ASL_KEY_W{1'b0}}
  ) ^ {ASL_HASH_W{1'b1}};

  // ---------------------------------------------------------------- seed terms
  // crc32(seed, key) = K(key) ^ crc32(seed, 16 zero bytes). The seed term is
  // loaded at the end of the init start cycle F and is added in stage s1, which
  // descriptors of cycle F reach in F+1, so older descriptors keep the old term.
  reg [ASL_HASH_W-1:0] hash_seed0_term;
  reg [ASL_HASH_W-1:0] hash_seed1_term;
  integer seed_row;

  always @(*) begin
    for (seed_row = 0; seed_row < ASL_HASH_W; seed_row = seed_row + 1) begin
      hash_seed0_term[seed_row] = HASH_SEED_CONST[seed_row]
          ^ (^(csr_seed0 & HASH_SEED_ROWS[ASL_HASH_W*seed_row+:ASL_HASH_W]));
      hash_seed1_term[seed_row] = HASH_SEED_CONST[seed_row]
          ^ (^(csr_seed1 & HASH_SEED_ROWS[ASL_HASH_W*seed_row+:ASL_HASH_W]));
    end
  end

  // Each lane holds its own copy of the terms, placed with its key matrix,
  // and the keep attribute stops synthesis from merging the copies. The
  // reset value matches the SEED0 and SEED1 reset values of zero.
  reg [ASL_LANES*ASL_HASH_W-1:0] hash_seed0_term_q;
  reg [ASL_LANES*ASL_HASH_W-1:0] hash_seed1_term_q;

  genvar copy;
  generate
    for (copy = 0; copy < ASL_LANES; copy = copy + 1) begin : g_seed
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hash_seed0_term_q[copy*ASL_HASH_W+:ASL_HASH_W] <= HASH_SEED_CONST;
          hash_seed1_term_q[copy*ASL_HASH_W+:ASL_HASH_W] <= HASH_SEED_CONST;
        end else if (age_seed_load) begin
          hash_seed0_term_q[copy*ASL_HASH_W+:ASL_HASH_W] <= hash_seed0_term;
          hash_seed1_term_q[copy*ASL_HASH_W+:ASL_HASH_W] <= hash_seed1_term;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- lanes
  reg [ASL_LANES-1:0] hash_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hash_valid_s2 <= {ASL_LANES{1'b0}};
    else hash_valid_s2 <= lane_valid_s1;
  end

  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      wire [ASL_KEY_W-1:0] hash_key_s1 = lane_key_s1[lane*ASL_KEY_W+:ASL_KEY_W];
      reg [ASL_HASH_W-1:0] hash_h0_upper_s1;
      reg [ASL_HASH_W-1:0] hash_h0_lower_s1;
      reg [ASL_HASH_W-1:0] hash_h1_upper_s1;
      reg [ASL_HASH_W-1:0] hash_h1_lower_s1;
      reg [ASL_HASH_W-1:0] hash_h0_upper_s2;
      reg [ASL_HASH_W-1:0] hash_h0_lower_s2;
      reg [ASL_HASH_W-1:0] hash_h1_upper_s2;
      reg [ASL_HASH_W-1:0] hash_h1_lower_s2;
      reg [ASL_HASH_W-1:0] hash_h0_q;
      reg [ASL_HASH_W-1:0] hash_h1_q;
      wire [ASL_HASH_W-1:0] hash_seed0_s1 = hash_seed0_term_q[lane*ASL_HASH_W+:ASL_HASH_W];
      wire [ASL_HASH_W-1:0] hash_seed1_s1 = hash_seed1_term_q[lane*ASL_HASH_W+:ASL_HASH_W];
      integer row;

      // key halves, seed term folded into the lower half
      always @(*) begin
        for (row = 0; row < ASL_HASH_W; row = row + 1) begin
          hash_h0_upper_s1[row] = ^(hash_key_s1[ASL_KEY_W-1:HASH_HALF_W]
              & HASH_H0_ROWS[ASL_KEY_W*row+HASH_HALF_W+:HASH_HALF_W]);
          hash_h0_lower_s1[row] = hash_seed0_s1[row]
              ^ (^(hash_key_s1[HASH_HALF_W-1:0] & HASH_H0_ROWS[ASL_KEY_W*row+:HASH_HALF_W]));
          hash_h1_upper_s1[row] = ^(hash_key_s1[ASL_KEY_W-1:HASH_HALF_W]
              & HASH_H1_ROWS[ASL_KEY_W*row+HASH_HALF_W+:HASH_HALF_W]);
          hash_h1_lower_s1[row] = hash_seed1_s1[row]
              ^ (^(hash_key_s1[HASH_HALF_W-1:0] & HASH_H1_ROWS[ASL_KEY_W*row+:HASH_HALF_W]));
        end
      end

      // stage s2
      always @(posedge clk) begin
        if (lane_valid_s1[lane]) begin
          hash_h0_upper_s2 <= hash_h0_upper_s1;
          hash_h0_lower_s2 <= hash_h0_lower_s1;
          hash_h1_upper_s2 <= hash_h1_upper_s1;
          hash_h1_lower_s2 <= hash_h1_lower_s1;
        end
      end

      // stage s3
      always @(posedge clk) begin
        if (hash_valid_s2[lane]) begin
          hash_h0_q <= hash_h0_upper_s2 ^ hash_h0_lower_s2;
          hash_h1_q <= hash_h1_upper_s2 ^ hash_h1_lower_s2;
        end
      end

      assign hash_h0_s3[lane*ASL_HASH_W+:ASL_HASH_W] = hash_h0_q;
      assign hash_h1_s3[lane*ASL_HASH_W+:ASL_HASH_W] = hash_h1_q;
    end
  endgenerate

endmodule
