// ============================================================================
// asl_ctb_arrival.v : arrival decode and merge queues of one bank
// ============================================================================

module asl_ctb_arrival (
    clk,
    rst_n,
    ctb_bank,
    ctb_flush_q,
    ctb_hold,
    ctb_lane_valid,
    ctb_lane_leaf,
    ctb_lane_tag,
    ctb_lane_value,
    ctb_head_valid,
    ctb_head_row,
    ctb_head_path,
    ctb_head_value,
    ctb_wait_valid,
    ctb_wait_key,
    ctb_drop_q
);

  `include "asl_defs.vh"

  parameter VALUE_W = ASL_RMT_STAMP_W + ASL_METRIC_W;
  parameter COLS = ASL_CTB_COLS;

  // ---------------------------------------------------------------- local sizes
  localparam BANK_W = 3;
  localparam COL_W = 3;
  localparam PATH_W = 3;
  localparam KEY_W = ASL_CTB_ROW_W + PATH_W;
  localparam PAIRS = ASL_LANES * (ASL_LANES - 1) / 2;

  input wire clk;
  input wire rst_n;

  // bank number, tied off by the table
  input wire [BANK_W-1:0] ctb_bank;

  // init clear and per-column hold of the queue heads
  input wire ctb_flush_q;
  input wire [COLS-1:0] ctb_hold;

  // arrivals
  input wire [ASL_LANES-1:0] ctb_lane_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] ctb_lane_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] ctb_lane_tag;
  input wire [ASL_LANES*VALUE_W-1:0] ctb_lane_value;

  // queue heads and waiting writes, one set a column
  output wire [COLS-1:0] ctb_head_valid;
  output wire [COLS*ASL_CTB_ROW_W-1:0] ctb_head_row;
  output wire [COLS*PATH_W-1:0] ctb_head_path;
  output wire [COLS*VALUE_W-1:0] ctb_head_value;
  output wire [COLS*ASL_CTB_QUEUE-1:0] ctb_wait_valid;
  output wire [COLS*ASL_CTB_QUEUE*KEY_W-1:0] ctb_wait_key;

  // dropped lanes of the previous cycle
  output wire [ASL_LANES-1:0] ctb_drop_q;

  // ---------------------------------------------------------------- lane decode
  // Two lanes that hit one queue share the bank and column, so the rest of
  // the key decides whether they write the same entry. The init clear does
  // not gate the hits. It empties the queues and discards the drops at
  // their registers instead, which keeps it out of the merge logic.
  wire [ASL_LANES-1:0] ctb_lane_bank_hit;
  wire [ASL_LANES*COL_W-1:0] ctb_lane_col;
  wire [ASL_LANES*ASL_CTB_ROW_W-1:0] ctb_lane_row;
  wire [ASL_LANES*PATH_W-1:0] ctb_lane_path;
  wire [ASL_LANES*KEY_W-1:0] ctb_lane_key;
  wire [PAIRS-1:0] ctb_lane_same;

  genvar lane;
  genvar other;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      wire [  ASL_LEAF_W-1:0] ctb_leaf = ctb_lane_leaf[lane*ASL_LEAF_W+:ASL_LEAF_W];
      wire [ASL_UPLINK_W-1:0] ctb_tag = ctb_lane_tag[lane*ASL_UPLINK_W+:ASL_UPLINK_W];

      assign ctb_lane_bank_hit[lane] = ctb_lane_valid[lane] & (ctb_leaf[BANK_W-1:0] == ctb_bank);
      assign ctb_lane_col[lane*COL_W+:COL_W] = ctb_tag[PATH_W+:COL_W];
      assign ctb_lane_row[lane*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] = ctb_leaf[BANK_W+:ASL_CTB_ROW_W];
      assign ctb_lane_path[lane*PATH_W+:PATH_W] = ctb_tag[PATH_W-1:0];
      assign ctb_lane_key[lane*KEY_W+:KEY_W] = {
        ctb_leaf[BANK_W+:ASL_CTB_ROW_W], ctb_tag[PATH_W-1:0]
      };

      // same entry as an earlier lane
      for (other = 0; other < lane; other = other + 1) begin : g_pair
        assign ctb_lane_same[lane*(lane-1)/2+other] =
            ctb_lane_key[lane*KEY_W+:KEY_W] == ctb_lane_key[other*KEY_W+:KEY_W];
      end
    end
  endgenerate

  // ---------------------------------------------------------------- queues
  wire [COLS*ASL_LANES-1:0] ctb_queue_drop;

  genvar col;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      wire [ASL_LANES-1:0] ctb_hit;

      for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_hit
        assign ctb_hit[lane] = ctb_lane_bank_hit[lane] & (ctb_lane_col[lane*COL_W+:COL_W] == col);
      end

      asl_ctb_queue #(
          .VALUE_W(VALUE_W)
      ) u_queue (
          .clk           (clk),
          .rst_n         (rst_n),
          .ctb_flush_q   (ctb_flush_q),
          .ctb_hold      (ctb_hold[col]),
          .ctb_lane_hit  (ctb_hit),
          .ctb_lane_row  (ctb_lane_row),
          .ctb_lane_path (ctb_lane_path),
          .ctb_lane_value(ctb_lane_value),
          .ctb_lane_same (ctb_lane_same),
          .ctb_head_valid(ctb_head_valid[col]),
          .ctb_head_row  (ctb_head_row[col*ASL_CTB_ROW_W+:ASL_CTB_ROW_W]),
          .ctb_head_path (ctb_head_path[col*PATH_W+:PATH_W]),
          .ctb_head_value(ctb_head_value[col*VALUE_W+:VALUE_W]),
          .ctb_lane_drop (ctb_queue_drop[col*ASL_LANES+:ASL_LANES]),
          .ctb_wait_valid(ctb_wait_valid[col*ASL_CTB_QUEUE+:ASL_CTB_QUEUE]),
          .ctb_wait_key  (ctb_wait_key[col*ASL_CTB_QUEUE*KEY_W+:ASL_CTB_QUEUE*KEY_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- bank drops
  // The queue drops are registered before the OR over the columns, which
  // keeps that OR out of the merge cycle. Each lane lands in one queue, so
  // the OR keeps one bit a lane, and the table's count trails the queue
  // cycle by two.
  reg [COLS*ASL_LANES-1:0] ctb_queue_drop_q;
  reg ctb_flushed_q;
  reg [ASL_LANES-1:0] ctb_drop;
  integer drop_col;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctb_queue_drop_q <= {COLS * ASL_LANES{1'b0}};
      ctb_flushed_q    <= 1'b0;
    end else begin
      ctb_queue_drop_q <= ctb_queue_drop;
      ctb_flushed_q    <= ctb_flush_q;
    end
  end

  always @(*) begin
    ctb_drop = {ASL_LANES{1'b0}};
    for (drop_col = 0; drop_col < COLS; drop_col = drop_col + 1) begin
      ctb_drop = ctb_drop | ctb_queue_drop_q[drop_col*ASL_LANES+:ASL_LANES];
    end
  end

  assign ctb_drop_q = ctb_drop & {ASL_LANES{~ctb_flushed_q}};

endmodule
