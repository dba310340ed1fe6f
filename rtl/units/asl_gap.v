// ============================================================================
// asl_gap.v : skew report queue, gap tables and adaptive gap
// ============================================================================

module asl_gap (
    clk,
    rst_n,
    fbrx_rp_valid,
    fbrx_tl_leaf,
    fbrx_payload,
    age_win_step,
    age_seed_load,
    csr_adapt_en,
    csr_stamp_shift,
    csr_shift_change,
    csr_skew_age,
    csr_gap,
    csr_gap_min,
    csr_gap_margin,
    csr_skew_leaf,
    csr_info_rd,
    lane_valid_s1,
    lane_leaf_s1,
    gap_use_s3,
    gap_value_s3,
    gap_info,
    gap_ev_drop
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;

  // skew report arrivals, registered by the shim ingress
  input wire [ASL_LANES-1:0] fbrx_rp_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;

  // window boundaries and init start
  input wire age_win_step;
  input wire age_seed_load;

  // configuration
  input wire csr_adapt_en;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire csr_shift_change;
  input wire [ASL_SKEW_AGE_W-1:0] csr_skew_age;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [ASL_TS_W-1:0] csr_gap_min;
  input wire [ASL_TS_W-1:0] csr_gap_margin;
  input wire [ASL_LEAF_W-1:0] csr_skew_leaf;
  input wire csr_info_rd;

  // descriptor leaves and their gaps
  input wire [ASL_LANES-1:0] lane_valid_s1;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] lane_leaf_s1;
  output wire [ASL_LANES-1:0] gap_use_s3;
  output wire [ASL_LANES*ASL_TS_W-1:0] gap_value_s3;

  // register read and events
  output wire [31:0] gap_info;
  output wire [2:0] gap_ev_drop;

  // ---------------------------------------------------------------- local sizes
  localparam ROW_W = ASL_LEAF_W - 3;
  localparam ROWS = 1 << ROW_W;
  localparam COL_W = 3;
  localparam COLS = 1 << COL_W;
  localparam TABLE_W = COLS * ASL_SKEW_W;
  localparam TABLES = ASL_LANES + 1;
  localparam INFO_TABLE = ASL_LANES;
  localparam PAIRS = ASL_LANES * (ASL_LANES - 1) / 2;

  // ---------------------------------------------------------------- clear
  // An init start or a STAMP_SHIFT change empties the queue and the age
  // counters at the end of its cycle. The STAMP_SHIFT change comes late from
  // the register write decode, so the clear is taken into a flop and acts in
  // the next cycle instead. In that cycle every leaf reads as stale, the
  // queue reads as empty and the drops of the clear cycle are discarded, and
  // the counters are emptied at its end. The ports then show what a clear
  // at the end of the clear cycle would have left. Only the table write
  // enable still takes the clear of its own cycle.
  wire gap_clear = age_seed_load | csr_shift_change;
  reg  gap_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_clear_q <= 1'b0;
    else gap_clear_q <= gap_clear;
  end

  // ---------------------------------------------------------------- report fields
  wire [ASL_LANES*ASL_SKEW_W-1:0] gap_lane_value;
  wire [PAIRS-1:0] gap_lane_same;

  genvar lane;
  genvar other;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_report
      wire [ASL_SHIM_PAY_W-1:0] gap_payload = fbrx_payload[lane*ASL_SHIM_PAY_W+:ASL_SHIM_PAY_W];
      wire gap_over = |gap_payload[ASL_SHIM_PAY_W-1:ASL_SKEW_W];

      assign gap_lane_value[lane*ASL_SKEW_W+:ASL_SKEW_W] =
          gap_over ? {ASL_SKEW_W{1'b1}} : gap_payload[ASL_SKEW_W-1:0];

      // same leaf as an earlier lane
      for (other = 0; other < lane; other = other + 1) begin : g_pair
        assign gap_lane_same[lane*(lane-1)/2+other] =
            fbrx_tl_leaf[lane*ASL_LEAF_W+:ASL_LEAF_W] == fbrx_tl_leaf[other*ASL_LEAF_W+:ASL_LEAF_W];
      end
    end
  endgenerate

  // ---------------------------------------------------------------- report queue
  // The head is written in every cycle, so the queue never holds.
  wire gap_wr_valid;
  wire [ASL_LEAF_W-1:0] gap_wr_leaf;
  wire [ASL_SKEW_W-1:0] gap_wr_value;
  wire [ASL_LANES-1:0] gap_lane_drop;

  asl_gap_queue u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .gap_clear_q   (gap_clear_q),
      .gap_lane_hit  (fbrx_rp_valid),
      .gap_lane_leaf (fbrx_tl_leaf),
      .gap_lane_value(gap_lane_value),
      .gap_lane_same (gap_lane_same),
      .gap_head_valid(gap_wr_valid),
      .gap_head_leaf (gap_wr_leaf),
      .gap_head_value(gap_wr_value),
      .gap_lane_drop (gap_lane_drop)
  );

  // ---------------------------------------------------------------- drops
  // Reports that meet a clear are discarded, not counted.
  reg [ASL_LANES-1:0] gap_drop_q;
  reg [2:0] gap_drop_count;
  integer drop_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_drop_q <= {ASL_LANES{1'b0}};
    else gap_drop_q <= gap_lane_drop;
  end

  wire [ASL_LANES-1:0] gap_drop_kept = gap_drop_q & {ASL_LANES{~gap_clear_q}};

  always @(*) begin
    gap_drop_count = 3'd0;
    for (drop_lane = 0; drop_lane < ASL_LANES; drop_lane = drop_lane + 1) begin
      gap_drop_count = gap_drop_count + {2'd0, gap_drop_kept[drop_lane]};
    end
  end

  assign gap_ev_drop = gap_drop_count;

  // ---------------------------------------------------------------- age counters
  wire [ASL_LEAVES-1:0] gap_fresh;
  wire [ASL_LEAVES*ASL_SKEW_AGE_W-1:0] gap_age;

  asl_gap_age u_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .gap_clear    (gap_clear_q),
      .gap_set_valid(gap_wr_valid),
      .gap_set_leaf (gap_wr_leaf),
      .csr_skew_age (csr_skew_age),
      .age_win_step (age_win_step),
      .gap_fresh    (gap_fresh),
      .gap_age      (gap_age)
  );

  // ---------------------------------------------------------------- gap tables
  // One copy for each lane and one for register reads, all written alike.
  // A report writes one byte of its leaf's row through the bit mask.
  //
  // The write enable is gated by the clear of its own cycle. A report
  // written in the clear cycle would change the value that lane reads return
  // for its leaf while the leaf is stale, and a write held over to the next
  // cycle would be lost to a reset that starts there. The path ends at the
  // five write enables.
  wire [TABLES-1:0] gap_ren;
  wire [TABLES*ROW_W-1:0] gap_raddr;
  wire [TABLES*TABLE_W-1:0] gap_rdata;

  wire gap_wen = gap_wr_valid & ~gap_clear;
  wire [ROW_W-1:0] gap_wr_row = gap_wr_leaf[ASL_LEAF_W-1:COL_W];
  wire [COL_W-1:0] gap_wr_col = gap_wr_leaf[COL_W-1:0];
  wire [TABLE_W-1:0] gap_wdata = {COLS{gap_wr_value}};
  wire [TABLE_W-1:0] gap_wmask = {{(TABLE_W - ASL_SKEW_W) {1'b0}}, {ASL_SKEW_W{1'b1}}}
      << (gap_wr_col * ASL_SKEW_W);

  genvar table_id;
  generate
    for (table_id = 0; table_id < TABLES; table_id = table_id + 1) begin : g_table
      asl_ram_rf #(
          .DEPTH (ROWS),
          .WIDTH (TABLE_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .ren  (gap_ren[table_id]),
          .raddr(gap_raddr[table_id*ROW_W+:ROW_W]),
          .rdata(gap_rdata[table_id*TABLE_W+:TABLE_W]),
          .wen  (gap_wen),
          .waddr(gap_wr_row),
          .wdata(gap_wdata),
          .wmask(gap_wmask)
      );
    end
  endgenerate

  // ---------------------------------------------------------------- lane reads
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      asl_gap_read u_read (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_valid_s1  (lane_valid_s1[lane]),
          .lane_leaf_s1   (lane_leaf_s1[lane*ASL_LEAF_W+:ASL_LEAF_W]),
          .gap_fresh      (gap_fresh),
          .gap_clear_q    (gap_clear_q),
          .csr_adapt_en   (csr_adapt_en),
          .csr_stamp_shift(csr_stamp_shift),
          .csr_gap_min    (csr_gap_min),
          .csr_gap_margin (csr_gap_margin),
          .gap_ren_s1     (gap_ren[lane]),
          .gap_raddr_s1   (gap_raddr[lane*ROW_W+:ROW_W]),
          .gap_rdata_s2   (gap_rdata[lane*TABLE_W+:TABLE_W]),
          .gap_use_s3     (gap_use_s3[lane]),
          .gap_value_s3   (gap_value_s3[lane*ASL_TS_W+:ASL_TS_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- register read
  asl_gap_info u_info (
      .clk            (clk),
      .csr_info_rd    (csr_info_rd),
      .csr_skew_leaf  (csr_skew_leaf),
      .gap_age        (gap_age),
      .gap_clear_q    (gap_clear_q),
      .csr_adapt_en   (csr_adapt_en),
      .csr_stamp_shift(csr_stamp_shift),
      .csr_gap        (csr_gap),
      .csr_gap_min    (csr_gap_min),
      .csr_gap_margin (csr_gap_margin),
      .gap_ren_s1     (gap_ren[INFO_TABLE]),
      .gap_raddr_s1   (gap_raddr[INFO_TABLE*ROW_W+:ROW_W]),
      .gap_rdata_s2   (gap_rdata[INFO_TABLE*TABLE_W+:TABLE_W]),
      .gap_info       (gap_info)
  );

endmodule
