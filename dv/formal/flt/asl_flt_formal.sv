// ============================================================================
// asl_flt_formal.sv : flowlet store against an in-order reference memory
// ============================================================================

module asl_flt_formal (
    clk,
    lane_flt_valid_s3,
    lane_index_s3,
    lane_wr_en_s15,
    lane_wr_entry_s15,
    age_now_q,
    csr_gap,
    age_clr_en,
    age_clr_row
);

  `include "asl_defs.vh"

  parameter WB_DEPTH = 16;

  localparam ROWS = 2;
  localparam ROW_W = 1;
  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam ENTRIES = ROWS * ASL_FLT_BANKS;

  input wire clk;
  input wire lane_flt_valid_s3;
  input wire [IDX_W-1:0] lane_index_s3;
  input wire lane_wr_en_s15;
  input wire [ASL_ENT_DATA_W-1:0] lane_wr_entry_s15;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire age_clr_en;
  input wire [ASL_FLT_ROW_W-1:0] age_clr_row;

  // ---------------------------------------------------------------- reset
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------- design
  wire [     ASL_ENT_W-1:0] flt_entry_s8;
  wire                      flt_dep_s8;
  wire [     ASL_ENT_W-1:0] flt_entry_s15;
  wire [     ASL_FEV_W-1:0] flt_events;
  wire [ASL_FLT_WCNT_W-1:0] flt_wr_count;

  asl_flt #(
      .ROWS    (ROWS),
      .ROW_W   (ROW_W),
      .WB_DEPTH(WB_DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_flt_valid_s3(lane_flt_valid_s3),
      .lane_index_s3    (lane_index_s3),
      .flt_entry_s8     (flt_entry_s8),
      .flt_dep_s8       (flt_dep_s8),
      .flt_entry_s15    (flt_entry_s15),
      .lane_wr_en_s15   (lane_wr_en_s15),
      .lane_wr_entry_s15(lane_wr_entry_s15),
      .age_now_q        (age_now_q),
      .csr_gap          (csr_gap),
      .age_clr_en       (age_clr_en),
      .age_clr_row      (age_clr_row),
      .flt_events       (flt_events),
      .flt_wr_count     (flt_wr_count)
  );

  // ---------------------------------------------------------------- descriptor history
  // Stage k holds the descriptor that was at s3 k-3 cycles ago.
  reg [16:4] h_v = 13'd0;
  reg [IDX_W-1:0] h_idx[4:16];
  integer k;

  always @(posedge clk) begin
    h_v[4]   <= rst_n & lane_flt_valid_s3;
    h_idx[4] <= lane_index_s3;
    for (k = 4; k < 16; k = k + 1) begin
      h_v[k+1]   <= h_v[k];
      h_idx[k+1] <= h_idx[k];
    end
  end

  // ---------------------------------------------------------------- reference memory
  // Writes are applied in descriptor order at their broadcast cycle.
  reg                      ref_wr_v = 1'b0;
  reg [         IDX_W-1:0] ref_wr_idx;
  reg [ASL_ENT_DATA_W-1:0] ref_wr_data;
  reg [ASL_ENT_DATA_W-1:0] ref_mem                     [0:ENTRIES-1];
  reg [       ENTRIES-1:0] ref_known = {ENTRIES{1'b0}};

  always @(posedge clk) begin
    ref_wr_v    <= rst_n & lane_wr_en_s15 & h_v[15];
    ref_wr_idx  <= h_idx[15];
    ref_wr_data <= lane_wr_entry_s15;
    if (ref_wr_v) begin
      ref_mem[ref_wr_idx]   <= ref_wr_data;
      ref_known[ref_wr_idx] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- environment
  reg [ASL_TS_W-1:0] prev_now;
  reg [ASL_TS_W-1:0] prev_gap;
  reg                started = 1'b0;

  always @(posedge clk) begin
    prev_now <= age_now_q;
    prev_gap <= csr_gap;
    started  <= 1'b1;
  end

  always @(*) begin
    assume (!age_clr_en);
    assume (!flt_events[ASL_FEV_WB_DROP]);
    if (!rst_n) assume (!lane_flt_valid_s3);
    if (lane_wr_en_s15) assume (h_v[15]);
    if (lane_wr_en_s15) assume (lane_wr_entry_s15[ASL_ENT_TS_LSB+:ASL_TS_W] == age_now_q);
    if (started) begin
      assume (age_now_q == prev_now || age_now_q == prev_now + 1'b1);
      assume (csr_gap == prev_gap);
    end
  end

  // ---------------------------------------------------------------- expected entries
  function [ASL_ENT_W-1:0] full;
    input [ASL_ENT_DATA_W-1:0] data;
    full = {^data, data};
  endfunction

  // The sweeper may have cleared valid on an entry older than the gap.
  function accept;
    input [ASL_ENT_W-1:0] got;
    input [ASL_ENT_DATA_W-1:0] want;
    reg [ASL_ENT_DATA_W-1:0] cleared;
    reg [ASL_TS_W-1:0] age;
    begin
      cleared = want;
      cleared[ASL_ENT_VALID_BIT] = 1'b0;
      age = age_now_q - want[ASL_ENT_TS_LSB+:ASL_TS_W];
      accept = (got == full(want)) ||
          (want[ASL_ENT_VALID_BIT] && age > csr_gap && got == full(cleared));
    end
  endfunction

  wire                      bc15 = ref_wr_v && ref_wr_idx == h_idx[15];
  wire [ASL_ENT_DATA_W-1:0] want15 = bc15 ? ref_wr_data : ref_mem[h_idx[15]];
  wire                      known15 = bc15 || ref_known[h_idx[15]];
  wire [ASL_ENT_DATA_W-1:0] want8 = ref_mem[h_idx[8]];
  wire                      known8 = ref_known[h_idx[8]];

  reg                       dep8;
  always @(*) begin
    dep8 = 1'b0;
    for (k = 9; k <= 16; k = k + 1) begin
      if (h_v[k] && h_idx[k] == h_idx[8]) dep8 = 1'b1;
    end
  end

  // ---------------------------------------------------------------- properties
  always @(*) begin
    if (rst_n && h_v[15] && known15) assert (accept(flt_entry_s15, want15));
    if (rst_n && h_v[8] && known8) assert (accept(flt_entry_s8, want8));
    if (rst_n && h_v[8]) assert (flt_dep_s8 == dep8);
  end

endmodule
