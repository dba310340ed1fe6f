// ============================================================================
// asl_ctb_scrub_bank.v : from-leaf scrub engine of one bank
// ============================================================================

module asl_ctb_scrub_bank (
    clk,
    rst_n,
    ctb_clr_q,
    age_rmt_epoch,
    ctb_run_q,
    ctb_pass_start,
    ctb_tile_hit,
    ctb_rdata,
    ctb_head_valid,
    ctb_head_row,
    ctb_head_path,
    ctb_scrub_rd_en,
    ctb_scrub_row,
    ctb_scrub_wr_en,
    ctb_scrub_wr_mask,
    ctb_bank_idle
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam PATH_W = 3;
  localparam ENTRIES = 8;
  localparam WORD_W = ENTRIES * ASL_RMT_W;
  localparam ROW_W = ASL_CTB_COLS * WORD_W;
  localparam [ASL_CTB_ROW_W-1:0] LAST_ROW = {ASL_CTB_ROW_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire ctb_clr_q;
  input wire [ASL_RMT_STAMP_W-1:0] age_rmt_epoch;

  // pass control
  input wire ctb_run_q;
  input wire ctb_pass_start;

  // tile ports of the bank and their row words
  input wire [ASL_TILES-1:0] ctb_tile_hit;
  input wire [ASL_TILES*ROW_W-1:0] ctb_rdata;

  // queue heads, one a column
  input wire [ASL_CTB_COLS-1:0] ctb_head_valid;
  input wire [ASL_CTB_COLS*ASL_CTB_ROW_W-1:0] ctb_head_row;
  input wire [ASL_CTB_COLS*PATH_W-1:0] ctb_head_path;

  // reads and rewrites
  output wire [ASL_TILES-1:0] ctb_scrub_rd_en;
  output wire [ASL_CTB_ROW_W-1:0] ctb_scrub_row;
  output wire [ASL_CTB_COLS-1:0] ctb_scrub_wr_en;
  output wire [ASL_CTB_COLS*ENTRIES-1:0] ctb_scrub_wr_mask;
  output wire ctb_bank_idle;

  // ---------------------------------------------------------------- row state
  reg [ASL_CTB_ROW_W-1:0] ctb_row_q;
  reg ctb_active_q;
  reg ctb_rd_q;
  reg ctb_rd_copy_q;
  reg [ASL_CTB_COLS-1:0] ctb_kill_valid_q;
  reg [ASL_CTB_COLS*PATH_W-1:0] ctb_kill_path_q;
  reg [ASL_CTB_COLS*ENTRIES-1:0] ctb_mask_q;
  reg [ASL_RMT_STAMP_W-1:0] ctb_rd_epoch_q;

  // ---------------------------------------------------------------- read port choice
  wire ctb_free0 = ~ctb_tile_hit[0];
  wire ctb_free1 = ~ctb_tile_hit[1];
  wire ctb_want = ctb_run_q & ctb_active_q & ~ctb_rd_q & ~(|ctb_mask_q) & ~ctb_clr_q;
  wire ctb_issue = ctb_want & (ctb_free0 | ctb_free1);

  assign ctb_scrub_rd_en[0] = ctb_want & ctb_free0;
  assign ctb_scrub_rd_en[1] = ctb_want & ~ctb_free0 & ctb_free1;
  assign ctb_scrub_row = ctb_row_q;

  // row data of the copy that was read
  wire [ROW_W-1:0] ctb_data0 = ctb_rdata[0+:ROW_W];
  wire [ROW_W-1:0] ctb_data1 = ctb_rdata[ROW_W+:ROW_W];
  wire [ROW_W-1:0] ctb_data = ctb_rd_copy_q ? ctb_data1 : ctb_data0;

  wire [ASL_CTB_COLS*ENTRIES-1:0] ctb_need;
  wire [ASL_CTB_COLS*ENTRIES-1:0] ctb_kill;
  wire [ASL_CTB_COLS*ENTRIES-1:0] ctb_cancel;
  wire [ASL_CTB_COLS*ENTRIES-1:0] ctb_written;
  wire [ASL_CTB_COLS-1:0] ctb_same_row;

  // ---------------------------------------------------------------- columns
  genvar col;
  genvar entry;
  generate
    for (col = 0; col < ASL_CTB_COLS; col = col + 1) begin : g_col
      wire ctb_head = ctb_head_valid[col];
      wire [ASL_CTB_ROW_W-1:0] ctb_col_row = ctb_head_row[col*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
      wire [PATH_W-1:0] ctb_col_path = ctb_head_path[col*PATH_W+:PATH_W];
      wire [ENTRIES-1:0] ctb_head_bit = {{ENTRIES - 1{1'b0}}, 1'b1} << ctb_col_path;
      wire [PATH_W-1:0] ctb_kill_path = ctb_kill_path_q[col*PATH_W+:PATH_W];
      wire [ENTRIES-1:0] ctb_kill_bit = {{ENTRIES - 1{1'b0}}, 1'b1} << ctb_kill_path;
      wire [ENTRIES-1:0] ctb_pending = ctb_mask_q[col*ENTRIES+:ENTRIES];
      wire ctb_port_free = ~ctb_head & ~ctb_clr_q;

      // Macro writes from the read cycle on cancel the rewrite of their
      // entry. One compare serves the read, the data and the write cycles,
      // because the row pointer holds until the row is done.
      assign ctb_same_row[col] = ctb_head & (ctb_col_row == ctb_row_q);
      assign ctb_kill[col*ENTRIES+:ENTRIES] =
          ({ENTRIES{ctb_same_row[col]}} & ctb_head_bit) |
          ({ENTRIES{ctb_kill_valid_q[col]}} & ctb_kill_bit);
      assign ctb_cancel[col*ENTRIES+:ENTRIES] = {ENTRIES{ctb_same_row[col]}} & ctb_head_bit;

      // Rewrites use the cycles in which the queue leaves the port idle,
      // which include every scrub cycle.
      assign ctb_scrub_wr_en[col] = (|ctb_pending) & ctb_port_free;
      assign ctb_scrub_wr_mask[col*ENTRIES+:ENTRIES] = ctb_pending;
      assign ctb_written[col*ENTRIES+:ENTRIES] = {ENTRIES{ctb_port_free}};
    end

    // Entries that already read as zero but hold a metric. An age of 8 or
    // more epochs, taken against the epoch of the read cycle, is the top bit
    // of epoch - stamp.
    for (entry = 0; entry < ASL_CTB_COLS * ENTRIES; entry = entry + 1) begin : g_entry
      wire [ASL_RMT_W-1:0] ctb_value = ctb_data[entry*ASL_RMT_W+:ASL_RMT_W];
      wire [ASL_RMT_STAMP_W-1:0] ctb_stamp = ctb_value[ASL_RMT_STAMP_LSB+:ASL_RMT_STAMP_W];
      wire [ASL_RMT_STAMP_W-1:0] ctb_age = ctb_rd_epoch_q - ctb_stamp;
      wire ctb_aged = ctb_age[ASL_RMT_STAMP_W-1];
      assign ctb_need[entry] =
          ~(^ctb_value) & (|ctb_value[ASL_RMT_METRIC_LSB+:ASL_METRIC_W]) & ctb_aged;
    end
  endgenerate

  assign ctb_bank_idle = ~ctb_active_q & ~ctb_rd_q & ~(|ctb_mask_q);

  // ---------------------------------------------------------------- row sequence
  // row done: nothing to rewrite, or the last rewrite goes out
  wire [ASL_CTB_COLS*ENTRIES-1:0] ctb_rewrite = ctb_need & ~ctb_kill;
  wire [ASL_CTB_COLS*ENTRIES-1:0] ctb_left = ctb_mask_q & ~ctb_cancel & ~ctb_written;
  wire ctb_row_done = ctb_rd_q ? ~(|ctb_rewrite) : (|ctb_mask_q) & ~(|ctb_left);

  // Epoch of the read cycle, one copy a bank, kept apart in synthesis.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctb_rd_epoch_q <= {ASL_RMT_STAMP_W{1'b0}};
    else ctb_rd_epoch_q <= age_rmt_epoch;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctb_row_q        <= {ASL_CTB_ROW_W{1'b0}};
      ctb_active_q     <= 1'b0;
      ctb_rd_q         <= 1'b0;
      ctb_rd_copy_q    <= 1'b0;
      ctb_kill_valid_q <= {ASL_CTB_COLS{1'b0}};
      ctb_kill_path_q  <= {ASL_CTB_COLS * PATH_W{1'b0}};
      ctb_mask_q       <= {ASL_CTB_COLS * ENTRIES{1'b0}};
    end else if (ctb_clr_q) begin
      ctb_active_q <= 1'b0;
      ctb_rd_q     <= 1'b0;
      ctb_mask_q   <= {ASL_CTB_COLS * ENTRIES{1'b0}};
    end else begin
      ctb_rd_q <= ctb_issue;

      if (ctb_pass_start) begin
        ctb_row_q    <= {ASL_CTB_ROW_W{1'b0}};
        ctb_active_q <= 1'b1;
      end else if (ctb_row_done) begin
        ctb_row_q    <= ctb_row_q + {{ASL_CTB_ROW_W - 1{1'b0}}, 1'b1};
        ctb_active_q <= ctb_row_q != LAST_ROW;
      end

      if (ctb_issue) begin
        ctb_rd_copy_q    <= ~ctb_free0;
        ctb_kill_valid_q <= ctb_same_row;
        ctb_kill_path_q  <= ctb_head_path;
      end

      if (ctb_rd_q) begin
        ctb_mask_q <= ctb_need & ~ctb_kill;
      end else begin
        ctb_mask_q <= ctb_left;
      end
    end
  end

endmodule
