// ============================================================================
// asl_ctb.v : congestion tables and remote metric ageing
// ============================================================================

module asl_ctb (
    clk,
    rst_n,
    fbrx_fl_valid,
    fbrx_fl_leaf,
    fbrx_fl_tag,
    fbrx_fl_metric,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
    sel_rd_en_s9,
    sel_rd_leaf_s9,
    ctb_row_s10,
    age_rmt_epoch,
    age_clr_en,
    age_clr_row,
    ctb_perr_count,
    ctb_drop_count,
    ctb_ev_scrub_ovr,
    ctb_tl_clr_q,
    fbtx_tl_rd_en,
    fbtx_tl_rd_row,
    ctb_tl_rd_data,
    ctb_tl_rd_ptr,
    fbtx_tl_clr_valid,
    fbtx_tl_clr_leaf,
    fbtx_tl_clr_tag,
    fbtx_tl_clr_metric,
    fbtx_tl_clr_par,
    fbtx_tl_ptr_wen,
    fbtx_tl_ptr_row,
    fbtx_tl_ptr_value,
    fbtx_tl_pend_clr,
    skew_res_valid,
    skew_res_leaf,
    skew_res_value,
    skew_res_shift,
    ctb_tl_drop_count,
    ctb_ev_lost
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam BANK_W = 3;
  localparam COL_W = 3;
  localparam PATH_W = 3;
  localparam ENTRIES = 8;
  localparam WORD_W = ENTRIES * ASL_RMT_W;
  localparam ROW_W = ASL_CTB_COLS * WORD_W;
  localparam MACROS = ASL_CTB_BANKS * ASL_CTB_COLS;
  localparam PORTS = ASL_TILES * ASL_CTB_BANKS;
  localparam VALUE_W = ASL_RMT_STAMP_W + ASL_METRIC_W;
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_BEFORE_SCRUB = 3'd6;

  // The from-leaf table clears row r - 5 while the init row counter is r.
  localparam [ASL_FLT_ROW_W-1:0] CLR_FIRST = 11'd5;
  localparam [ASL_FLT_ROW_W-1:0] CLR_LAST = CLR_FIRST + ASL_CTB_ROWS - 1;
  localparam [ASL_CTB_ROW_W-1:0] CLR_OFFSET = CLR_FIRST[ASL_CTB_ROW_W-1:0] - 7'd1;

  input wire clk;
  input wire rst_n;

  // from-leaf and to-leaf updates
  input wire [ASL_LANES-1:0] fbrx_fl_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_fl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_fl_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_fl_metric;
  input wire [ASL_LANES-1:0] fbrx_tl_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;

  // tile row reads
  input wire [ASL_TILES-1:0] sel_rd_en_s9;
  input wire [ASL_TILES*ASL_LEAF_W-1:0] sel_rd_leaf_s9;
  output wire [ASL_TILES*ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s10;

  // ageing and init
  input wire [ASL_RMT_STAMP_W-1:0] age_rmt_epoch;
  input wire age_clr_en;
  input wire [ASL_FLT_ROW_W-1:0] age_clr_row;

  // events
  output wire [1:0] ctb_perr_count;
  output wire [2:0] ctb_drop_count;
  output wire ctb_ev_scrub_ovr;

  // to-leaf picks
  output wire ctb_tl_clr_q;
  input wire [ASL_CTB_BANKS-1:0] fbtx_tl_rd_en;
  input wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_rd_row;
  output wire [ASL_CTB_BANKS*ASL_TL_LEAF_W-1:0] ctb_tl_rd_data;
  output wire [ASL_CTB_BANKS*ASL_PW_W-1:0] ctb_tl_rd_ptr;
  input wire [ASL_LANES-1:0] fbtx_tl_clr_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_tl_clr_metric;
  input wire [ASL_LANES-1:0] fbtx_tl_clr_par;
  input wire [ASL_CTB_BANKS-1:0] fbtx_tl_ptr_wen;
  input wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  input wire [ASL_CTB_BANKS*ASL_PW_PICK_W-1:0] fbtx_tl_ptr_value;
  input wire [ASL_CTB_BANKS-1:0] fbtx_tl_pend_clr;
  input wire skew_res_valid;
  input wire [ASL_LEAF_W-1:0] skew_res_leaf;
  input wire [ASL_SKEW_W-1:0] skew_res_value;
  input wire [ASL_STAMP_SHIFT_W-1:0] skew_res_shift;
  output wire [2:0] ctb_tl_drop_count;
  output wire ctb_ev_lost;

  // ---------------------------------------------------------------- clear window
  // The window is decoded a cycle early from the init row counter, which
  // steps by one, so that the wide clear fan-out starts at a register.
  reg ctb_clr_q;

  wire [ASL_CTB_ROW_W-1:0] ctb_clr_offset = age_clr_row[ASL_CTB_ROW_W-1:0] - CLR_OFFSET;
  wire ctb_clr_next = age_clr_en &
      (age_clr_row >= CLR_FIRST - 11'd1) &
      (age_clr_row <= CLR_LAST - 11'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctb_clr_q <= 1'b0;
    else ctb_clr_q <= ctb_clr_next;
  end

  // ---------------------------------------------------------------- clear copies
  // Every bank of each table has its own copy of the flag and row for its
  // queues and write ports, and the scrub and the pick port use the register
  // above. All copies load with that register, and the keep attribute stops
  // synthesis from merging them.
  reg [ASL_CTB_BANKS-1:0] ctb_clr_bank_q;
  reg [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] ctb_clr_row_q;
  reg [ASL_CTB_BANKS-1:0] ctb_tl_clr_bank_q;
  reg [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] ctb_tl_clr_row_q;

  genvar clr_bank;
  generate
    for (clr_bank = 0; clr_bank < ASL_CTB_BANKS; clr_bank = clr_bank + 1) begin : g_clr_copy
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctb_clr_bank_q[clr_bank] <= 1'b0;
          ctb_clr_row_q[clr_bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] <= {ASL_CTB_ROW_W{1'b0}};
        end else begin
          ctb_clr_bank_q[clr_bank] <= ctb_clr_next;
          ctb_clr_row_q[clr_bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] <= ctb_clr_offset;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctb_tl_clr_bank_q[clr_bank] <= 1'b0;
          ctb_tl_clr_row_q[clr_bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] <= {ASL_CTB_ROW_W{1'b0}};
        end else begin
          ctb_tl_clr_bank_q[clr_bank] <= ctb_clr_next;
          ctb_tl_clr_row_q[clr_bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] <= ctb_clr_offset;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- scrub cycles
  // Cycle c is a scrub cycle when c mod 8 is 7. The flag is registered so
  // that the hold into the 64 queues starts at a flop.
  reg [PHASE_W-1:0] ctb_phase_q;
  reg ctb_scrub_cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctb_phase_q       <= {PHASE_W{1'b0}};
      ctb_scrub_cycle_q <= 1'b0;
    end else begin
      ctb_phase_q       <= ctb_phase_q + {{PHASE_W - 1{1'b0}}, 1'b1};
      ctb_scrub_cycle_q <= ctb_phase_q == PHASE_BEFORE_SCRUB;
    end
  end

  // ---------------------------------------------------------------- from-leaf queues
  // An arrival takes the epoch of the cycle in which it enters the queue.
  wire [ASL_LANES*VALUE_W-1:0] ctb_lane_value;
  wire [MACROS-1:0] ctb_head_valid;
  wire [MACROS*ASL_CTB_ROW_W-1:0] ctb_head_row;
  wire [MACROS*PATH_W-1:0] ctb_head_path;
  wire [MACROS*VALUE_W-1:0] ctb_head_value;
  wire [MACROS*ASL_CTB_QUEUE-1:0] ctb_queue_wait;
  wire [MACROS*ASL_CTB_QUEUE*(ASL_CTB_ROW_W+PATH_W)-1:0] ctb_queue_key;
  wire [ASL_CTB_BANKS*ASL_LANES-1:0] ctb_bank_drop_q;

  genvar lane;
  genvar bank;
  genvar col;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      assign ctb_lane_value[lane*VALUE_W+:VALUE_W] = {
        age_rmt_epoch, fbrx_fl_metric[lane*ASL_METRIC_W+:ASL_METRIC_W]
      };
    end

    for (bank = 0; bank < ASL_CTB_BANKS; bank = bank + 1) begin : g_qbank
      localparam [BANK_W-1:0] BANK_ID = bank;
      localparam FIRST = bank * ASL_CTB_COLS;

      asl_ctb_arrival #(
          .VALUE_W(VALUE_W),
          .COLS   (ASL_CTB_COLS)
      ) u_arrival (
          .clk(clk),
          .rst_n(rst_n),
          .ctb_bank(BANK_ID),
          .ctb_flush_q(ctb_clr_bank_q[bank]),
          .ctb_hold({ASL_CTB_COLS{ctb_scrub_cycle_q}}),
          .ctb_lane_valid(fbrx_fl_valid),
          .ctb_lane_leaf(fbrx_fl_leaf),
          .ctb_lane_tag(fbrx_fl_tag),
          .ctb_lane_value(ctb_lane_value),
          .ctb_head_valid(ctb_head_valid[FIRST+:ASL_CTB_COLS]),
          .ctb_head_row(ctb_head_row[FIRST*ASL_CTB_ROW_W+:ASL_CTB_COLS*ASL_CTB_ROW_W]),
          .ctb_head_path(ctb_head_path[FIRST*PATH_W+:ASL_CTB_COLS*PATH_W]),
          .ctb_head_value(ctb_head_value[FIRST*VALUE_W+:ASL_CTB_COLS*VALUE_W]),
          .ctb_wait_valid(ctb_queue_wait[FIRST*ASL_CTB_QUEUE+:ASL_CTB_COLS*ASL_CTB_QUEUE]),
          .ctb_wait_key  (ctb_queue_key[FIRST*ASL_CTB_QUEUE*(ASL_CTB_ROW_W+PATH_W)+:ASL_CTB_COLS*ASL_CTB_QUEUE*(ASL_CTB_ROW_W+PATH_W)]),
          .ctb_drop_q(ctb_bank_drop_q[bank*ASL_LANES+:ASL_LANES])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- drop count
  asl_ctb_drop #(
      .BANKS(ASL_CTB_BANKS)
  ) u_drop (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctb_bank_drop_q(ctb_bank_drop_q),
      .ctb_drop_count (ctb_drop_count)
  );

  // ---------------------------------------------------------------- tile read requests
  wire [PORTS-1:0] ctb_tile_hit;
  wire [ASL_TILES*ASL_CTB_ROW_W-1:0] ctb_tile_row;
  wire [ASL_TILES*BANK_W-1:0] ctb_tile_bank;

  genvar tile;
  generate
    for (tile = 0; tile < ASL_TILES; tile = tile + 1) begin : g_tile_req
      wire [ASL_LEAF_W-1:0] ctb_leaf = sel_rd_leaf_s9[tile*ASL_LEAF_W+:ASL_LEAF_W];

      assign ctb_tile_bank[tile*BANK_W+:BANK_W] = ctb_leaf[BANK_W-1:0];
      assign ctb_tile_row[tile*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] = ctb_leaf[BANK_W+:ASL_CTB_ROW_W];

      for (bank = 0; bank < ASL_CTB_BANKS; bank = bank + 1) begin : g_bank
        assign ctb_tile_hit[tile*ASL_CTB_BANKS+bank] =
            sel_rd_en_s9[tile] & (ctb_leaf[BANK_W-1:0] == bank);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- scrub
  wire [PORTS-1:0] ctb_scrub_rd_en;
  wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] ctb_scrub_rd_row;
  wire [MACROS-1:0] ctb_scrub_wr_en;
  wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] ctb_scrub_wr_row;
  wire [MACROS*ENTRIES-1:0] ctb_scrub_wr_mask;
  wire [PORTS*ROW_W-1:0] ctb_rdata;

  asl_ctb_scrub u_scrub (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctb_clr_q        (ctb_clr_q),
      .age_rmt_epoch    (age_rmt_epoch),
      .ctb_tile_hit     (ctb_tile_hit),
      .ctb_rdata        (ctb_rdata),
      .ctb_head_valid   (ctb_head_valid),
      .ctb_head_row     (ctb_head_row),
      .ctb_head_path    (ctb_head_path),
      .ctb_scrub_rd_en  (ctb_scrub_rd_en),
      .ctb_scrub_rd_row (ctb_scrub_rd_row),
      .ctb_scrub_wr_en  (ctb_scrub_wr_en),
      .ctb_scrub_wr_row (ctb_scrub_wr_row),
      .ctb_scrub_wr_mask(ctb_scrub_wr_mask),
      .ctb_scrub_ovr_q  (ctb_ev_scrub_ovr)
  );

  // ---------------------------------------------------------------- macro write ports
  // Clear, queue head and scrub share one write port, in that order. The
  // scrub asks only for cycles that the other two leave idle, which include
  // every scrub cycle outside a clear. A scrubbed entry is written as all
  // zeros, because metric 0 reads as 0 whatever its stamp.
  wire [MACROS-1:0] ctb_wr_en;
  wire [MACROS*ASL_CTB_ROW_W-1:0] ctb_wr_addr;
  wire [MACROS*WORD_W-1:0] ctb_wr_data;
  wire [MACROS*WORD_W-1:0] ctb_wr_mask;

  genvar macro;
  generate
    for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_wport
      localparam BANK = macro >> COL_W;
      wire [VALUE_W-1:0] ctb_value = ctb_head_value[macro*VALUE_W+:VALUE_W];
      wire [ASL_RMT_W-1:0] ctb_head_entry = {^ctb_value, ctb_value};
      wire [PATH_W-1:0] ctb_path = ctb_head_path[macro*PATH_W+:PATH_W];
      wire [ENTRIES-1:0] ctb_head_bytes = {{ENTRIES - 1{1'b0}}, 1'b1} << ctb_path;
      wire [ENTRIES-1:0] ctb_scrub_bytes = ctb_scrub_wr_mask[macro*ENTRIES+:ENTRIES];
      reg [WORD_W-1:0] ctb_mask;
      reg [WORD_W-1:0] ctb_data;
      reg [ASL_CTB_ROW_W-1:0] ctb_addr;
      integer byte_index;

      always @(*) begin
        if (ctb_clr_bank_q[BANK]) begin
          ctb_addr = ctb_clr_row_q[BANK*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
          ctb_data = {WORD_W{1'b0}};
          ctb_mask = {WORD_W{1'b1}};
        end else if (ctb_head_valid[macro]) begin
          ctb_addr = ctb_head_row[macro*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
          ctb_data = {ENTRIES{ctb_head_entry}};
          for (byte_index = 0; byte_index < ENTRIES; byte_index = byte_index + 1) begin
            ctb_mask[byte_index*ASL_RMT_W+:ASL_RMT_W] = {ASL_RMT_W{ctb_head_bytes[byte_index]}};
          end
        end else begin
          ctb_addr = ctb_scrub_wr_row[BANK*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
          ctb_data = {WORD_W{1'b0}};
          for (byte_index = 0; byte_index < ENTRIES; byte_index = byte_index + 1) begin
            ctb_mask[byte_index*ASL_RMT_W+:ASL_RMT_W] = {ASL_RMT_W{ctb_scrub_bytes[byte_index]}};
          end
        end
      end

      assign ctb_wr_en[macro] = ctb_clr_bank_q[BANK] | ctb_head_valid[macro] |
          ctb_scrub_wr_en[macro];
      assign ctb_wr_addr[macro*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] = ctb_addr;
      assign ctb_wr_data[macro*WORD_W+:WORD_W] = ctb_data;
      assign ctb_wr_mask[macro*WORD_W+:WORD_W] = ctb_mask;
    end
  endgenerate

  // ---------------------------------------------------------------- macros
  // Copy k serves tile k and every write goes to both copies.
  genvar copy;
  generate
    for (copy = 0; copy < ASL_TILES; copy = copy + 1) begin : g_copy
      for (bank = 0; bank < ASL_CTB_BANKS; bank = bank + 1) begin : g_bank
        localparam PORT = copy * ASL_CTB_BANKS + bank;
        wire ctb_ren = ctb_tile_hit[PORT] | ctb_scrub_rd_en[PORT];
        wire [ASL_CTB_ROW_W-1:0] ctb_raddr = ctb_tile_hit[PORT] ?
            ctb_tile_row[copy*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] :
            ctb_scrub_rd_row[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];

        for (col = 0; col < ASL_CTB_COLS; col = col + 1) begin : g_col
          localparam MACRO = bank * ASL_CTB_COLS + col;

          asl_ram_rf #(
              .DEPTH (ASL_CTB_ROWS),
              .WIDTH (WORD_W),
              .ADDR_W(ASL_CTB_ROW_W)
          ) u_ram (
              .clk  (clk),
              .ren  (ctb_ren),
              .raddr(ctb_raddr),
              .rdata(ctb_rdata[PORT*ROW_W+col*WORD_W+:WORD_W]),
              .wen  (ctb_wr_en[MACRO]),
              .waddr(ctb_wr_addr[MACRO*ASL_CTB_ROW_W+:ASL_CTB_ROW_W]),
              .wdata(ctb_wr_data[MACRO*WORD_W+:WORD_W]),
              .wmask(ctb_wr_mask[MACRO*WORD_W+:WORD_W])
          );
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- tile rows
  reg [ASL_TILES-1:0] ctb_rd_en_s10;
  reg [ASL_TILES*ASL_RMT_STAMP_W-1:0] ctb_epoch_s10;
  wire [ASL_TILES-1:0] ctb_row_perr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctb_rd_en_s10 <= {ASL_TILES{1'b0}};
    else ctb_rd_en_s10 <= sel_rd_en_s9;
  end

  // Each decoder ages its row against its own copy of the read cycle's
  // epoch. The copies are kept apart in synthesis to split the fan-out.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctb_epoch_s10 <= {ASL_TILES * ASL_RMT_STAMP_W{1'b0}};
    else ctb_epoch_s10 <= {ASL_TILES{age_rmt_epoch}};
  end

  generate
    for (tile = 0; tile < ASL_TILES; tile = tile + 1) begin : g_tile_row
      wire [ROW_W-1:0] ctb_data;

      // The read bank selects a whole row from eight banks, so it is held
      // one-hot in a copy per column to keep each copy's load to one word.
      for (col = 0; col < ASL_CTB_COLS; col = col + 1) begin : g_col
        wire [BANK_W-1:0] ctb_bank_s9 = ctb_tile_bank[tile*BANK_W+:BANK_W];
        reg [ASL_CTB_BANKS-1:0] ctb_bank_hot_s10;
        wire [ASL_CTB_BANKS*WORD_W-1:0] ctb_col_words;

        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) ctb_bank_hot_s10 <= {{ASL_CTB_BANKS - 1{1'b0}}, 1'b1};
          else ctb_bank_hot_s10 <= {{ASL_CTB_BANKS - 1{1'b0}}, 1'b1} << ctb_bank_s9;
        end

        for (bank = 0; bank < ASL_CTB_BANKS; bank = bank + 1) begin : g_way
          assign ctb_col_words[bank*WORD_W+:WORD_W] =
              ctb_rdata[((tile*ASL_CTB_BANKS+bank)*ASL_CTB_COLS+col)*WORD_W+:WORD_W];
        end

        asl_onehot_mux #(
            .WIDTH(WORD_W),
            .WAYS (ASL_CTB_BANKS)
        ) u_word (
            .select(ctb_bank_hot_s10),
            .ways  (ctb_col_words),
            .word  (ctb_data[col*WORD_W+:WORD_W])
        );
      end

      asl_ctb_decode u_decode (
          .ctb_row_data  (ctb_data),
          .ctb_epoch_s10 (ctb_epoch_s10[tile*ASL_RMT_STAMP_W+:ASL_RMT_STAMP_W]),
          .ctb_row_metric(ctb_row_s10[tile*ASL_UPLINKS*ASL_METRIC_W+:ASL_UPLINKS*ASL_METRIC_W]),
          .ctb_row_perr  (ctb_row_perr[tile])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- parity count
  reg [1:0] ctb_perr_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctb_perr_s11 <= 2'd0;
    else
      ctb_perr_s11 <= {1'b0, ctb_rd_en_s10[0] & ctb_row_perr[0]} +
          {1'b0, ctb_rd_en_s10[1] & ctb_row_perr[1]};
  end

  assign ctb_perr_count = ctb_perr_s11;

  // The from-leaf queues are never probed.
  wire unused_queue_wait = ^{ctb_queue_wait, ctb_queue_key};

  // ---------------------------------------------------------------- to-leaf table
  assign ctb_tl_clr_q = ctb_clr_q;

  asl_ctb_tol u_tol (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctb_clr_q         (ctb_tl_clr_bank_q),
      .ctb_clr_row_q     (ctb_tl_clr_row_q),
      .fbrx_tl_valid     (fbrx_tl_valid),
      .fbrx_tl_leaf      (fbrx_tl_leaf),
      .fbrx_tl_tag       (fbrx_tl_tag),
      .fbrx_tl_metric    (fbrx_tl_metric),
      .fbtx_tl_rd_en     (fbtx_tl_rd_en),
      .fbtx_tl_rd_row    (fbtx_tl_rd_row),
      .ctb_tl_rd_data    (ctb_tl_rd_data),
      .ctb_tl_rd_ptr     (ctb_tl_rd_ptr),
      .fbtx_tl_clr_valid (fbtx_tl_clr_valid),
      .fbtx_tl_clr_leaf  (fbtx_tl_clr_leaf),
      .fbtx_tl_clr_tag   (fbtx_tl_clr_tag),
      .fbtx_tl_clr_metric(fbtx_tl_clr_metric),
      .fbtx_tl_clr_par   (fbtx_tl_clr_par),
      .fbtx_tl_ptr_wen   (fbtx_tl_ptr_wen),
      .fbtx_tl_ptr_row   (fbtx_tl_ptr_row),
      .fbtx_tl_ptr_value (fbtx_tl_ptr_value),
      .fbtx_tl_pend_clr  (fbtx_tl_pend_clr),
      .skew_res_valid    (skew_res_valid),
      .skew_res_leaf     (skew_res_leaf),
      .skew_res_value    (skew_res_value),
      .skew_res_shift    (skew_res_shift),
      .ctb_ev_lost       (ctb_ev_lost),
      .ctb_tl_drop_count (ctb_tl_drop_count)
  );

endmodule
