// ============================================================================
// asl_flt_sweep.v : flowlet sweeper, one engine per bank
// ============================================================================

module asl_flt_sweep (
    clk,
    rst_n,
    clr,
    age_now_q,
    csr_gap,
    bank_free,
    ram_rdata,
    drain_go,
    drain_row_lo,
    drain_row_hi,
    fl_v,
    fl_idx,
    wr_v,
    wr_idx,
    sw_ce,
    sw_we,
    sw_row,
    sw_ent,
    sw_ovr
);

  `include "asl_defs.vh"

  parameter ROWS = ASL_FLT_ROWS;
  parameter ROW_W = ASL_FLT_ROW_W;
  parameter FLIGHT = 12;

  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam HALF = ASL_FLT_BANKS / 2;

  localparam [1:0] SW_READ = 2'd0;
  localparam [1:0] SW_WAIT = 2'd1;
  localparam [1:0] SW_WRITE = 2'd2;
  localparam [1:0] SW_DONE = 2'd3;

  localparam [ASL_TS_W-1:0] TS_MAX = {ASL_TS_W{1'b1}};
  localparam [ASL_TS_W-1:0] CLEAR_MIN = ASL_FLT_CLEAR_MIN;
  localparam [ROW_W-1:0] LAST_ROW = ROWS[ROW_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;

  // banks
  input wire [ASL_FLT_BANKS-1:0] bank_free;
  input wire [ASL_FLT_BANKS*ASL_ENT_W-1:0] ram_rdata;

  // lane lookups and drains since the sweep read
  input wire [ASL_FLT_BANKS-1:0] drain_go;
  input wire [ROW_W-1:0] drain_row_lo;
  input wire [ROW_W-1:0] drain_row_hi;

  // pending entries: descriptors in flight and the write register
  input wire [FLIGHT-1:0] fl_v;
  input wire [FLIGHT*IDX_W-1:0] fl_idx;
  input wire wr_v;
  input wire [IDX_W-1:0] wr_idx;

  // bank requests
  output wire [ASL_FLT_BANKS-1:0] sw_ce;
  output wire [ASL_FLT_BANKS-1:0] sw_we;
  output wire [ASL_FLT_BANKS*ROW_W-1:0] sw_row;
  output wire [ASL_FLT_BANKS*ASL_ENT_W-1:0] sw_ent;
  output wire sw_ovr;

  // ---------------------------------------------------------------- pass control
  wire [ASL_FLT_BANKS-1:0] sw_done;
  wire                     sw_pass_done = &sw_done;
  wire                     sw_restart = clr | sw_pass_done;

  reg  [     ASL_TS_W-1:0] sw_prev_q;
  reg  [     ASL_TS_W-1:0] sw_quanta_q;
  reg                      sw_over_q;

  // clear age and pass limit
  wire                     sw_gap_large = csr_gap > CLEAR_MIN;
  wire [     ASL_TS_W-1:0] sw_clear_age = sw_gap_large ? csr_gap : CLEAR_MIN;
  wire [     ASL_TS_W-1:0] sw_limit = (TS_MAX - sw_clear_age) >> 1;
  wire                     sw_tick = age_now_q != sw_prev_q;
  wire                     sw_over = sw_quanta_q > sw_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_prev_q   <= {ASL_TS_W{1'b0}};
      sw_quanta_q <= {ASL_TS_W{1'b0}};
      sw_over_q   <= 1'b0;
    end else begin
      sw_prev_q <= age_now_q;
      if (sw_restart) begin
        sw_quanta_q <= {ASL_TS_W{1'b0}};
        sw_over_q   <= 1'b0;
      end else begin
        if (sw_tick && sw_quanta_q != TS_MAX) begin
          sw_quanta_q <= sw_quanta_q + 1'b1;
        end
        sw_over_q <= sw_over_q | sw_over;
      end
    end
  end

  assign sw_ovr = sw_over & ~sw_over_q & ~sw_restart;

  // ---------------------------------------------------------------- engines
  genvar b;
  generate
    for (b = 0; b < ASL_FLT_BANKS; b = b + 1) begin : g_eng
      reg [1:0] sw_state_q;
      reg [ROW_W-1:0] sw_row_q;
      reg sw_touch_q;
      reg [ASL_ENT_W-1:0] sw_ent_q;

      wire [IDX_W-1:0] sw_idx = {sw_row_q, b[ASL_FLT_BANK_W-1:0]};
      wire [ASL_ENT_W-1:0] sw_rd = ram_rdata[b*ASL_ENT_W+:ASL_ENT_W];
      // Aged from the timestamp of the read cycle. The first descriptor that
      // can read the cleared entry is of that cycle, so its age is as large.
      wire [ASL_TS_W-1:0] sw_age = sw_prev_q - sw_rd[ASL_ENT_TS_LSB+:ASL_TS_W];
      wire sw_stale = ~(^sw_rd) & sw_rd[ASL_ENT_VALID_BIT] & (sw_age > sw_clear_age);
      wire [ROW_W-1:0] sw_drain_row = (b < HALF) ? drain_row_lo : drain_row_hi;

      // staled entry, valid cleared and parity redone
      wire [ASL_ENT_DATA_W-1:0] sw_clean = sw_rd[ASL_ENT_DATA_W-1:0]
          & ~({{(ASL_ENT_DATA_W - 1) {1'b0}}, 1'b1} << ASL_ENT_VALID_BIT);

      // Pending in flight or in the write register. A slot that holds the
      // index does not cancel the write, because its entry is newer than the
      // bank's and either drains over the sweep write or is discarded as
      // expired.
      reg [FLIGHT-1:0] sw_fl_hit;
      integer k;
      always @(*) begin
        for (k = 0; k < FLIGHT; k = k + 1) begin
          sw_fl_hit[k] = fl_v[k] & (fl_idx[k*IDX_W+:IDX_W] == sw_idx);
        end
      end

      wire sw_pending = (wr_v & (wr_idx == sw_idx)) | (|sw_fl_hit);

      wire sw_drain = drain_go[b] & (sw_drain_row == sw_row_q);
      wire sw_write_ok = ~sw_touch_q & ~sw_pending;
      wire sw_cancel = (sw_state_q == SW_WRITE) & ~sw_write_ok;
      wire sw_req = (sw_state_q == SW_READ) | ((sw_state_q == SW_WRITE) & sw_write_ok);
      wire sw_go = sw_req & bank_free[b];
      wire sw_last = sw_row_q == LAST_ROW;
      wire sw_advance = sw_cancel | ((sw_state_q == SW_WRITE) & sw_go)
          | ((sw_state_q == SW_WAIT) & ~sw_stale);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sw_state_q <= SW_READ;
          sw_row_q   <= {ROW_W{1'b0}};
          sw_touch_q <= 1'b0;
        end else if (sw_restart) begin
          sw_state_q <= SW_READ;
          sw_row_q   <= {ROW_W{1'b0}};
          sw_touch_q <= 1'b0;
        end else begin
          // Only drains are recorded. A lookup of the entry is in flight
          // from the next cycle, so the pending check already cancels the
          // write.
          if (sw_state_q == SW_READ) begin
            sw_touch_q <= 1'b0;
          end else begin
            sw_touch_q <= sw_touch_q | sw_drain;
          end

          if (sw_advance) begin
            sw_state_q <= sw_last ? SW_DONE : SW_READ;
            sw_row_q   <= sw_last ? sw_row_q : sw_row_q + 1'b1;
          end else if ((sw_state_q == SW_READ) & sw_go) begin
            sw_state_q <= SW_WAIT;
          end else if (sw_state_q == SW_WAIT) begin
            sw_state_q <= SW_WRITE;
          end
        end
      end

      always @(posedge clk) begin
        if ((sw_state_q == SW_WAIT) & sw_stale) begin
          sw_ent_q <= {^sw_clean, sw_clean};
        end
      end

      assign sw_done[b]                     = sw_state_q == SW_DONE;
      assign sw_ce[b]                       = sw_go;
      assign sw_we[b]                       = sw_go & (sw_state_q == SW_WRITE);
      assign sw_row[b*ROW_W+:ROW_W]         = sw_row_q;
      assign sw_ent[b*ASL_ENT_W+:ASL_ENT_W] = sw_ent_q;
    end
  endgenerate

endmodule
