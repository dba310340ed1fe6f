// ============================================================================
// asl_ctb_tol.v : to-leaf table, change bits and pick pointers
// ============================================================================

module asl_ctb_tol (
    clk,
    rst_n,
    ctb_clr_q,
    ctb_clr_row_q,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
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

  // Table size. The defaults are the built table, and the formal harness
  // shrinks it.
  parameter BANKS = ASL_CTB_BANKS;
  parameter COLS = ASL_CTB_COLS;
  parameter ROWS = ASL_CTB_ROWS;

  // ---------------------------------------------------------------- local sizes
  localparam BANK_W = 3;
  localparam COL_W = 3;
  localparam PATH_W = 3;
  localparam ENTRIES = 8;
  localparam KEY_W = ASL_CTB_ROW_W + PATH_W;
  localparam WORD_W = ENTRIES * ASL_TL_W;
  localparam MACROS = BANKS * COLS;
  localparam BANK_ROW_W = COLS * WORD_W;
  localparam HISTORY = ASL_PICK_CLEAR - ASL_PICK_READ;

  input wire clk;
  input wire rst_n;

  // init clear, one copy a bank
  input wire [BANKS-1:0] ctb_clr_q;
  input wire [BANKS*ASL_CTB_ROW_W-1:0] ctb_clr_row_q;

  // arrivals
  input wire [ASL_LANES-1:0] fbrx_tl_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;

  // pick row reads, one leaf a bank
  input wire [BANKS-1:0] fbtx_tl_rd_en;
  input wire [BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_rd_row;
  output wire [BANKS*BANK_ROW_W-1:0] ctb_tl_rd_data;
  output wire [BANKS*ASL_PW_W-1:0] ctb_tl_rd_ptr;

  // pick clears and pointer writes
  input wire [ASL_LANES-1:0] fbtx_tl_clr_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_tl_clr_metric;
  input wire [ASL_LANES-1:0] fbtx_tl_clr_par;
  input wire [BANKS-1:0] fbtx_tl_ptr_wen;
  input wire [BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  input wire [BANKS*ASL_PW_PICK_W-1:0] fbtx_tl_ptr_value;
  input wire [BANKS-1:0] fbtx_tl_pend_clr;

  // skew results, one a cycle
  input wire skew_res_valid;
  input wire [ASL_LEAF_W-1:0] skew_res_leaf;
  input wire [ASL_SKEW_W-1:0] skew_res_value;
  input wire [ASL_STAMP_SHIFT_W-1:0] skew_res_shift;

  // events
  output wire [2:0] ctb_tl_drop_count;
  output wire ctb_ev_lost;

  // ---------------------------------------------------------------- pick clears
  wire [ASL_LANES*BANK_W-1:0] tol_clr_bank;
  wire [ ASL_LANES*COL_W-1:0] tol_clr_col;
  wire [ ASL_LANES*KEY_W-1:0] tol_clr_key;

  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_clr_lane
      wire [  ASL_LEAF_W-1:0] tol_leaf = fbtx_tl_clr_leaf[lane*ASL_LEAF_W+:ASL_LEAF_W];
      wire [ASL_UPLINK_W-1:0] tol_tag = fbtx_tl_clr_tag[lane*ASL_UPLINK_W+:ASL_UPLINK_W];

      assign tol_clr_bank[lane*BANK_W+:BANK_W] = tol_leaf[BANK_W-1:0];
      assign tol_clr_col[lane*COL_W+:COL_W] = tol_tag[PATH_W+:COL_W];
      assign tol_clr_key[lane*KEY_W+:KEY_W] = {
        tol_leaf[BANK_W+:ASL_CTB_ROW_W], tol_tag[PATH_W-1:0]
      };
    end
  endgenerate

  // ---------------------------------------------------------------- banks
  wire [BANKS*ASL_LANES-1:0] tol_bank_drop_q;
  wire [MACROS-1:0] tol_head_valid;
  wire [MACROS*KEY_W-1:0] tol_head_key;
  wire [MACROS*ASL_CTB_QUEUE-1:0] tol_queue_wait;
  wire [MACROS*ASL_CTB_QUEUE*KEY_W-1:0] tol_queue_key;
  wire [MACROS-1:0] tol_pick_wen;
  wire [MACROS*ENTRIES-1:0] tol_pick_bytes;
  wire [BANKS*ASL_CTB_ROW_W-1:0] tol_pick_row;
  wire [BANKS-1:0] tol_bank_lost;
  wire [BANKS-1:0] tol_pw_wen;
  wire [BANKS*ASL_CTB_ROW_W-1:0] tol_pw_row;
  wire [BANKS*ASL_PW_W-1:0] tol_pw_wdata;
  wire [BANKS*ASL_PW_W-1:0] tol_pw_wmask;

  genvar bank;
  genvar col;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = bank;
      wire tol_init = ctb_clr_q[bank];
      wire [ASL_CTB_ROW_W-1:0] tol_init_row = ctb_clr_row_q[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
      wire [ASL_CTB_ROW_W-1:0] tol_rd_row = fbtx_tl_rd_row[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];

      wire [ASL_LANES-1:0] tol_clr_bank_hit;
      wire [COLS-1:0] tol_hold;
      wire [COLS*ASL_CTB_ROW_W-1:0] tol_bank_head_row;
      wire [COLS*PATH_W-1:0] tol_bank_head_path;
      wire [COLS*ASL_METRIC_W-1:0] tol_bank_head_metric;
      reg [ASL_CTB_ROW_W-1:0] tol_clr_row;
      integer row_lane;

      // The init clear wins at the write ports, so pick clears and pointer
      // writes are dropped there. Pick clears are not gated before that, to
      // keep the clear out of the queue holds, which it flushes anyway.
      for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_bank_hit
        assign tol_clr_bank_hit[lane] = fbtx_tl_clr_valid[lane] &
            (tol_clr_bank[lane*BANK_W+:BANK_W] == bank);
      end

      // The clears of one bank in one cycle share a leaf, so their rows are
      // merged by an OR.
      always @(*) begin
        tol_clr_row = {ASL_CTB_ROW_W{1'b0}};
        for (row_lane = 0; row_lane < ASL_LANES; row_lane = row_lane + 1) begin
          tol_clr_row = tol_clr_row | ({ASL_CTB_ROW_W{tol_clr_bank_hit[row_lane]}} &
              tol_clr_key[row_lane*KEY_W+PATH_W+:ASL_CTB_ROW_W]);
        end
      end

      assign tol_pick_row[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] = tol_clr_row;

      // ------------------------------------------------------------ write queues
      asl_ctb_arrival #(
          .VALUE_W(ASL_METRIC_W),
          .COLS   (COLS)
      ) u_arrival (
          .clk           (clk),
          .rst_n         (rst_n),
          .ctb_bank      (BANK_ID),
          .ctb_flush_q   (tol_init),
          .ctb_hold      (tol_hold),
          .ctb_lane_valid(fbrx_tl_valid),
          .ctb_lane_leaf (fbrx_tl_leaf),
          .ctb_lane_tag  (fbrx_tl_tag),
          .ctb_lane_value(fbrx_tl_metric),
          .ctb_head_valid(tol_head_valid[bank*COLS+:COLS]),
          .ctb_head_row  (tol_bank_head_row),
          .ctb_head_path (tol_bank_head_path),
          .ctb_head_value(tol_bank_head_metric),
          .ctb_wait_valid(tol_queue_wait[bank*COLS*ASL_CTB_QUEUE+:COLS*ASL_CTB_QUEUE]),
          .ctb_wait_key  (tol_queue_key[bank*COLS*ASL_CTB_QUEUE*KEY_W+:COLS*ASL_CTB_QUEUE*KEY_W]),
          .ctb_drop_q    (tol_bank_drop_q[bank*ASL_LANES+:ASL_LANES])
      );

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam MACRO = bank * COLS + col;
        wire [ASL_LANES-1:0] tol_clr_hit;
        wire [ASL_LANES-1:0] tol_clr_keep;
        wire [ASL_CTB_QUEUE-1:0] tol_wait_valid = tol_queue_wait[MACRO*ASL_CTB_QUEUE+:ASL_CTB_QUEUE];
        wire [ASL_CTB_QUEUE*KEY_W-1:0] tol_wait_key =
            tol_queue_key[MACRO*ASL_CTB_QUEUE*KEY_W+:ASL_CTB_QUEUE*KEY_W];
        wire [ASL_CTB_ROW_W-1:0] tol_head_row = tol_bank_head_row[col*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
        wire [PATH_W-1:0] tol_head_path = tol_bank_head_path[col*PATH_W+:PATH_W];
        wire [ASL_METRIC_W-1:0] tol_head_metric =
            tol_bank_head_metric[col*ASL_METRIC_W+:ASL_METRIC_W];
        reg [HISTORY-1:0] tol_hist_valid_q;
        reg [KEY_W-1:0] tol_hist_key_q[0:HISTORY-1];
        integer step;

        for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_hit
          assign tol_clr_hit[lane] = tol_clr_bank_hit[lane] &
              (tol_clr_col[lane*COL_W+:COL_W] == col);
        end

        // ---------------------------------------------------------- clear cancel
        // A clear is cancelled by an arrival to its entry that reached the
        // macro after the pick's read, or that still waits in the queue.
        for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_cancel
          wire [KEY_W-1:0] tol_key = tol_clr_key[lane*KEY_W+:KEY_W];
          reg tol_seen;
          integer slot;
          integer age;

          always @(*) begin
            tol_seen = 1'b0;
            for (age = 0; age < HISTORY; age = age + 1) begin
              tol_seen = tol_seen | (tol_hist_valid_q[age] & (tol_hist_key_q[age] == tol_key));
            end
            for (slot = 0; slot < ASL_CTB_QUEUE; slot = slot + 1) begin
              tol_seen = tol_seen | (tol_wait_valid[slot] &
                  (tol_wait_key[slot*KEY_W+:KEY_W] == tol_key));
            end
          end

          assign tol_clr_keep[lane] = tol_clr_hit[lane] & ~tol_seen;
        end

        // A pick clear owns the write port, so the queue head waits.
        wire tol_pick_write = |tol_clr_keep;
        reg [ENTRIES-1:0] tol_bytes;
        integer byte_lane;

        always @(*) begin
          tol_bytes = {ENTRIES{1'b0}};
          for (byte_lane = 0; byte_lane < ASL_LANES; byte_lane = byte_lane + 1) begin
            tol_bytes = tol_bytes | ({ENTRIES{tol_clr_keep[byte_lane]}} &
                ({{ENTRIES - 1{1'b0}}, 1'b1} << tol_clr_key[byte_lane*KEY_W+:PATH_W]));
          end
        end

        assign tol_pick_wen[MACRO] = tol_pick_write & ~tol_init;
        assign tol_pick_bytes[MACRO*ENTRIES+:ENTRIES] = tol_bytes;
        assign tol_hold[col] = tol_pick_write;
        assign tol_head_key[MACRO*KEY_W+:KEY_W] = {tol_head_row, tol_head_path};

        // ---------------------------------------------------------- head history
        // Entry k holds the head write of k + 1 cycles back.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tol_hist_valid_q <= {HISTORY{1'b0}};
          end else begin
            tol_hist_valid_q <= {tol_hist_valid_q[HISTORY-2:0], tol_head_valid[MACRO]};
          end
        end

        always @(posedge clk) begin
          tol_hist_key_q[0] <= {tol_head_row, tol_head_path};
          for (step = 1; step < HISTORY; step = step + 1) begin
            tol_hist_key_q[step] <= tol_hist_key_q[step-1];
          end
        end

        // ---------------------------------------------------------- write port
        // Init clear, pick clear and queue head share the port in that order.
        wire [ASL_TL_W-1:0] tol_arrival_entry = {
          ~^tol_head_metric, {ASL_TL_PAR_BIT - ASL_TL_CHANGE_BIT - 1{1'b0}}, 1'b1, tol_head_metric
        };
        wire [ENTRIES-1:0] tol_head_bytes = {{ENTRIES - 1{1'b0}}, 1'b1} << tol_head_path;
        reg [WORD_W-1:0] tol_wr_data;
        reg [WORD_W-1:0] tol_wr_mask;
        reg [ASL_CTB_ROW_W-1:0] tol_wr_addr;
        integer entry;

        always @(*) begin
          for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
            if (tol_init) begin
              tol_wr_data[entry*ASL_TL_W+:ASL_TL_W] = {ASL_TL_W{1'b0}};
              tol_wr_mask[entry*ASL_TL_W+:ASL_TL_W] = {ASL_TL_W{1'b1}};
            end else if (tol_pick_write) begin
              tol_wr_data[entry*ASL_TL_W+:ASL_TL_W] = 8'd0;
              for (byte_lane = 0; byte_lane < ASL_LANES; byte_lane = byte_lane + 1) begin
                if (tol_clr_keep[byte_lane] &&
                    tol_clr_key[byte_lane*KEY_W+:PATH_W] == entry[PATH_W-1:0]) begin
                  tol_wr_data[entry*ASL_TL_W+:ASL_TL_W] = {
                    fbtx_tl_clr_par[byte_lane],
                    {ASL_TL_PAR_BIT - ASL_TL_CHANGE_BIT{1'b0}},
                    fbtx_tl_clr_metric[byte_lane*ASL_METRIC_W+:ASL_METRIC_W]
                  };
                end
              end
              tol_wr_mask[entry*ASL_TL_W+:ASL_TL_W] = {ASL_TL_W{tol_bytes[entry]}};
            end else begin
              tol_wr_data[entry*ASL_TL_W+:ASL_TL_W] = tol_arrival_entry;
              tol_wr_mask[entry*ASL_TL_W+:ASL_TL_W] = {ASL_TL_W{tol_head_bytes[entry]}};
            end
          end

          if (tol_init) begin
            tol_wr_addr = tol_init_row;
          end else if (tol_pick_write) begin
            tol_wr_addr = tol_clr_row;
          end else begin
            tol_wr_addr = tol_head_row;
          end
        end

        asl_ram_rf #(
            .DEPTH (ROWS),
            .WIDTH (WORD_W),
            .ADDR_W(ASL_CTB_ROW_W)
        ) u_ram (
            .clk  (clk),
            .ren  (fbtx_tl_rd_en[bank]),
            .raddr(tol_rd_row),
            .rdata(ctb_tl_rd_data[bank*BANK_ROW_W+col*WORD_W+:WORD_W]),
            .wen  (tol_init | tol_pick_write | tol_head_valid[MACRO]),
            .waddr(tol_wr_addr),
            .wdata(tol_wr_data),
            .wmask(tol_wr_mask)
        );
      end

      // ------------------------------------------------------------ result slot
      // One skew result waits here for the pointer macro's write port, which
      // serves the init clear, then the pick pointer write, then the slot.
      wire tol_res_hit = skew_res_valid & (skew_res_leaf[BANK_W-1:0] == BANK_ID);
      wire [ASL_CTB_ROW_W-1:0] tol_res_row = skew_res_leaf[BANK_W+:ASL_CTB_ROW_W];
      wire [ASL_CTB_ROW_W-1:0] tol_ptr_row = fbtx_tl_ptr_row[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
      reg tol_slot_valid_q;
      reg [ASL_CTB_ROW_W-1:0] tol_slot_row_q;
      reg [ASL_SKEW_W-1:0] tol_slot_value_q;
      reg [ASL_STAMP_SHIFT_W-1:0] tol_slot_shift_q;
      reg tol_slot_par_q;

      wire tol_ptr_write = fbtx_tl_ptr_wen[bank] & ~tol_init;
      wire tol_merge = tol_slot_valid_q & tol_ptr_write & (tol_slot_row_q == tol_ptr_row);
      wire tol_alone = tol_slot_valid_q & ~fbtx_tl_ptr_wen[bank] & ~tol_init;
      wire tol_res_write = tol_merge | tol_alone;

      // A result still waiting is replaced by the new one, and is lost when
      // it was for another leaf. The clear discards the slot.
      assign tol_bank_lost[bank] = tol_slot_valid_q & ~tol_res_write & tol_res_hit & ~tol_init &
          (tol_slot_row_q != tol_res_row);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) tol_slot_valid_q <= 1'b0;
        else if (tol_init) tol_slot_valid_q <= 1'b0;
        else if (tol_res_hit) tol_slot_valid_q <= 1'b1;
        else if (tol_res_write) tol_slot_valid_q <= 1'b0;
      end

      // The parity is formed on the way into the slot, so the write path
      // carries no parity tree.
      always @(posedge clk) begin
        if (tol_res_hit) begin
          tol_slot_row_q   <= tol_res_row;
          tol_slot_value_q <= skew_res_value;
          tol_slot_shift_q <= skew_res_shift;
          tol_slot_par_q   <= ^{skew_res_value, skew_res_shift};
        end
      end

      // ------------------------------------------------------------ pending clear cancel
      // Entry k holds the row of the result written k + 1 cycles back. A
      // pick that carried the report leaves the pending bit set when a
      // result of its leaf was written after its read, or merges with it.
      reg [HISTORY-1:0] tol_rhist_valid_q;
      reg [ASL_CTB_ROW_W-1:0] tol_rhist_row_q[0:HISTORY-1];
      reg tol_res_seen;
      integer rstep;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tol_rhist_valid_q <= {HISTORY{1'b0}};
        end else begin
          tol_rhist_valid_q <= {tol_rhist_valid_q[HISTORY-2:0], tol_res_write};
        end
      end

      always @(posedge clk) begin
        tol_rhist_row_q[0] <= tol_slot_row_q;
        for (rstep = 1; rstep < HISTORY; rstep = rstep + 1) begin
          tol_rhist_row_q[rstep] <= tol_rhist_row_q[rstep-1];
        end
      end

      always @(*) begin
        tol_res_seen = tol_merge;
        for (rstep = 0; rstep < HISTORY; rstep = rstep + 1) begin
          tol_res_seen = tol_res_seen |
              (tol_rhist_valid_q[rstep] & (tol_rhist_row_q[rstep] == tol_ptr_row));
        end
      end

      wire tol_pend_clear = tol_ptr_write & fbtx_tl_pend_clr[bank] & ~tol_res_seen;

      // ------------------------------------------------------------ pointers
      // A pick write always writes the pointer and the count. The result,
      // its shift and parity are written only with a result, which sets the
      // pending bit; a pick that carried the report clears it.
      wire [ASL_PW_W-1:0] tol_res_word = {
        tol_slot_par_q,
        tol_slot_shift_q,
        tol_slot_value_q,
        1'b1,
        {ASL_PW_PICK_W{1'b0}}
      };
      wire [ASL_PW_W-1:0] tol_res_mask = {
        {ASL_PW_W - ASL_PW_PEND_BIT{1'b1}}, {ASL_PW_PICK_W{1'b0}}
      };
      wire [ASL_PW_W-1:0] tol_pick_word = {
        {ASL_PW_W - ASL_PW_PICK_W{1'b0}}, fbtx_tl_ptr_value[bank*ASL_PW_PICK_W+:ASL_PW_PICK_W]
      };
      wire [ASL_PW_W-1:0] tol_pick_mask = {
        {ASL_PW_W - ASL_PW_PEND_BIT - 1{tol_merge}},
        tol_merge | tol_pend_clear,
        {ASL_PW_PICK_W{1'b1}}
      };
      reg [ASL_PW_W-1:0] tol_pw_data;
      reg [ASL_PW_W-1:0] tol_pw_mask;
      reg [ASL_CTB_ROW_W-1:0] tol_ptr_waddr;

      always @(*) begin
        if (tol_init) begin
          tol_pw_data   = {ASL_PW_W{1'b0}};
          tol_pw_mask   = {ASL_PW_W{1'b1}};
          tol_ptr_waddr = tol_init_row;
        end else if (fbtx_tl_ptr_wen[bank]) begin
          tol_pw_data   = tol_pick_word | ({ASL_PW_W{tol_merge}} & tol_res_word);
          tol_pw_mask   = tol_pick_mask;
          tol_ptr_waddr = tol_ptr_row;
        end else begin
          tol_pw_data   = tol_res_word;
          tol_pw_mask   = tol_res_mask;
          tol_ptr_waddr = tol_slot_row_q;
        end
      end

      wire tol_ptr_wen = tol_init | tol_ptr_write | tol_alone;
      wire [WORD_W-1:0] tol_ptr_rdata;

      // The words of the pointer write port, for the bound checker.
      assign tol_pw_wen[bank] = tol_ptr_wen;
      assign tol_pw_row[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] = tol_ptr_waddr;
      assign tol_pw_wdata[bank*ASL_PW_W+:ASL_PW_W] = tol_pw_data;
      assign tol_pw_wmask[bank*ASL_PW_W+:ASL_PW_W] = tol_pw_mask;

      asl_ram_rf #(
          .DEPTH (ROWS),
          .WIDTH (WORD_W),
          .ADDR_W(ASL_CTB_ROW_W)
      ) u_ptr_ram (
          .clk  (clk),
          .ren  (fbtx_tl_rd_en[bank]),
          .raddr(tol_rd_row),
          .rdata(tol_ptr_rdata),
          .wen  (tol_ptr_wen),
          .waddr(tol_ptr_waddr),
          .wdata({{WORD_W - ASL_PW_W{1'b0}}, tol_pw_data}),
          .wmask({{WORD_W - ASL_PW_W{1'b0}}, tol_pw_mask})
      );

      assign ctb_tl_rd_ptr[bank*ASL_PW_W+:ASL_PW_W] = tol_ptr_rdata[ASL_PW_W-1:0];

      // Only the pointer word bits of the row are used.
      wire unused_ptr = ^tol_ptr_rdata[WORD_W-1:ASL_PW_W];
    end
  endgenerate

  // ---------------------------------------------------------------- drop count
  asl_ctb_drop #(
      .BANKS(BANKS)
  ) u_drop (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctb_bank_drop_q(tol_bank_drop_q),
      .ctb_drop_count (ctb_tl_drop_count)
  );

  // ---------------------------------------------------------------- lost results
  // Event cycle p + 1 for a result replaced in cycle p, shown one cycle
  // after it as the other events are.
  reg [1:0] tol_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tol_lost_q <= 2'b00;
    else tol_lost_q <= {tol_lost_q[0], |tol_bank_lost};
  end

  assign ctb_ev_lost = tol_lost_q[1];

endmodule
