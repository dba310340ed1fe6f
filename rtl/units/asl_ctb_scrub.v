// ============================================================================
// asl_ctb_scrub.v : from-leaf scrub pass control and bank engines
// ============================================================================

module asl_ctb_scrub (
    clk,
    rst_n,
    ctb_clr_q,
    age_rmt_epoch,
    ctb_tile_hit,
    ctb_rdata,
    ctb_head_valid,
    ctb_head_row,
    ctb_head_path,
    ctb_scrub_rd_en,
    ctb_scrub_rd_row,
    ctb_scrub_wr_en,
    ctb_scrub_wr_row,
    ctb_scrub_wr_mask,
    ctb_scrub_ovr_q
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam PATH_W = 3;
  localparam ENTRIES = 8;
  localparam WORD_W = ENTRIES * ASL_RMT_W;
  localparam ROW_W = ASL_CTB_COLS * WORD_W;
  localparam MACROS = ASL_CTB_BANKS * ASL_CTB_COLS;
  localparam PORTS = ASL_TILES * ASL_CTB_BANKS;
  localparam AGES_W = 3;

  // A pass that sees this many epoch advances is over its time. Two passes
  // back to back then span at most seven advances, which bounds the gap
  // between two visits of any row and keeps stamps from wrapping.
  localparam [AGES_W-1:0] OVR_AGES = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire ctb_clr_q;
  input wire [ASL_RMT_STAMP_W-1:0] age_rmt_epoch;
  input wire [PORTS-1:0] ctb_tile_hit;
  input wire [PORTS*ROW_W-1:0] ctb_rdata;
  input wire [MACROS-1:0] ctb_head_valid;
  input wire [MACROS*ASL_CTB_ROW_W-1:0] ctb_head_row;
  input wire [MACROS*PATH_W-1:0] ctb_head_path;
  output wire [PORTS-1:0] ctb_scrub_rd_en;
  output wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] ctb_scrub_rd_row;
  output wire [MACROS-1:0] ctb_scrub_wr_en;
  output wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] ctb_scrub_wr_row;
  output wire [MACROS*ENTRIES-1:0] ctb_scrub_wr_mask;
  output reg ctb_scrub_ovr_q;

  // ---------------------------------------------------------------- pass control
  reg [ASL_RMT_STAMP_W-1:0] ctb_epoch_q;
  reg ctb_pend_q;
  reg ctb_run_q;
  reg [AGES_W-1:0] ctb_ages_q;
  wire [ASL_CTB_BANKS-1:0] ctb_bank_idle;

  wire ctb_advance = age_rmt_epoch != ctb_epoch_q;
  wire ctb_pass_done = ctb_run_q & (&ctb_bank_idle);
  wire ctb_pass_start = ~ctb_run_q & ctb_pend_q & ~ctb_clr_q;
  wire ctb_pass_late = ctb_run_q & ~ctb_pass_done & ctb_advance & (ctb_ages_q == OVR_AGES - 3'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctb_epoch_q     <= {ASL_RMT_STAMP_W{1'b0}};
      ctb_pend_q      <= 1'b0;
      ctb_run_q       <= 1'b0;
      ctb_ages_q      <= {AGES_W{1'b0}};
      ctb_scrub_ovr_q <= 1'b0;
    end else begin
      ctb_epoch_q     <= age_rmt_epoch;
      ctb_scrub_ovr_q <= ctb_pass_late & ~ctb_clr_q;

      // The table reads as zero after a clear, so a clear drops the pass.
      if (ctb_clr_q) begin
        ctb_pend_q <= 1'b0;
        ctb_run_q  <= 1'b0;
        ctb_ages_q <= {AGES_W{1'b0}};
      end else begin
        ctb_pend_q <= (ctb_pend_q & ~ctb_pass_start) | ctb_advance;
        if (ctb_pass_start) begin
          ctb_run_q  <= 1'b1;
          ctb_ages_q <= {AGES_W{1'b0}};
        end else if (ctb_pass_done) begin
          ctb_run_q <= 1'b0;
        end else if (ctb_run_q & ctb_advance & (ctb_ages_q != OVR_AGES)) begin
          ctb_ages_q <= ctb_ages_q + 3'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- bank engines
  genvar bank;
  generate
    for (bank = 0; bank < ASL_CTB_BANKS; bank = bank + 1) begin : g_bank
      wire [ASL_CTB_ROW_W-1:0] ctb_row;

      assign ctb_scrub_rd_row[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] = ctb_row;
      assign ctb_scrub_wr_row[bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] = ctb_row;

      asl_ctb_scrub_bank u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .ctb_clr_q(ctb_clr_q),
          .age_rmt_epoch(age_rmt_epoch),
          .ctb_run_q(ctb_run_q),
          .ctb_pass_start(ctb_pass_start),
          .ctb_tile_hit({ctb_tile_hit[ASL_CTB_BANKS+bank], ctb_tile_hit[bank]}),
          .ctb_rdata({ctb_rdata[(ASL_CTB_BANKS+bank)*ROW_W+:ROW_W], ctb_rdata[bank*ROW_W+:ROW_W]}),
          .ctb_head_valid(ctb_head_valid[bank*ASL_CTB_COLS+:ASL_CTB_COLS]),
          .ctb_head_row(ctb_head_row[bank*ASL_CTB_COLS*ASL_CTB_ROW_W+:ASL_CTB_COLS*ASL_CTB_ROW_W]),
          .ctb_head_path(ctb_head_path[bank*ASL_CTB_COLS*PATH_W+:ASL_CTB_COLS*PATH_W]),
          .ctb_scrub_rd_en({ctb_scrub_rd_en[ASL_CTB_BANKS+bank], ctb_scrub_rd_en[bank]}),
          .ctb_scrub_row(ctb_row),
          .ctb_scrub_wr_en(ctb_scrub_wr_en[bank*ASL_CTB_COLS+:ASL_CTB_COLS]),
          .ctb_scrub_wr_mask(ctb_scrub_wr_mask[bank*ASL_CTB_COLS*ENTRIES+:ASL_CTB_COLS*ENTRIES]),
          .ctb_bank_idle(ctb_bank_idle[bank])
      );
    end
  endgenerate

endmodule
