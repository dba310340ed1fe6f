// ============================================================================
// asl_flt.v : per-lane flowlet banks, write buffer and forwarding
// ============================================================================

module asl_flt (
    clk,
    rst_n,
    lane_flt_valid_s3,
    lane_index_s3,
    flt_entry_s7,
    flt_match_s7,
    flt_entry_s8,
    flt_dep_s8,
    flt_cover_s8,
    flt_mark_s8,
    flt_run_s8,
    flt_run_age_s8,
    flt_entry_s14,
    flt_match_s14,
    flt_entry_s15,
    flt_match_s15,
    lane_wr_v_s16,
    lane_wr_hit_s16,
    lane_wr_entry_s16,
    lane_wr_ts_s16,
    age_now_q,
    csr_gap,
    age_clr_en,
    age_clr_bank,
    age_clr_row,
    flt_settled,
    flt_events,
    flt_wr_count
);

  `include "asl_defs.vh"

  parameter ROWS = ASL_FLT_ROWS;
  parameter ROW_W = ASL_FLT_ROW_W;
  parameter WB_DEPTH = ASL_FLT_WB_DEPTH;

  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam BANK_W = ASL_FLT_BANK_W;
  localparam HALF = ASL_FLT_BANKS / 2;

  // tracked stages s4..s15, entry state held for s5..s16
  localparam FIRST = 4;
  localparam LAST = 15;
  localparam FLIGHT = LAST - FIRST + 1;
  localparam LOOK_RUN = 5;
  localparam DEP_LAST = 11;
  localparam OUT8 = 8;
  localparam AHEAD8 = 7;
  localparam AHEAD15 = 14;

  // a write pushed in s16 is covered by the slots held in s7 and the
  // descriptors of s8 to s16
  localparam COVER_FIRST = 8;
  localparam COVER_STAGES = LAST - COVER_FIRST + 2;
  localparam COVER_W = $clog2(WB_DEPTH + COVER_STAGES + 1);
  localparam MARK_W = ROW_W < ASL_FLT_MARK_W ? ROW_W : ASL_FLT_MARK_W;
  localparam MARKS = 1 << MARK_W;
  localparam [COVER_W-1:0] COVER_MAX = WB_DEPTH - 1;

  // a lookup pins its slot from s4 to s16
  localparam PIN_W = $clog2(FLIGHT + 2);
  localparam [PIN_W-1:0] PIN_SPAN = FLIGHT + 1;

  input wire clk;
  input wire rst_n;
  input wire lane_flt_valid_s3;
  input wire [ROW_W+ASL_FLT_BANK_W-1:0] lane_index_s3;
  output wire [ASL_ENT_DATA_W-1:0] flt_entry_s7;
  output wire flt_match_s7;
  output wire [ASL_ENT_DATA_W-1:0] flt_entry_s8;
  output wire flt_dep_s8;
  output wire flt_cover_s8;
  output wire flt_mark_s8;
  output wire flt_run_s8;
  output wire [ASL_TS_W-1:0] flt_run_age_s8;
  output wire [ASL_ENT_DATA_W-1:0] flt_entry_s14;
  output wire flt_match_s14;
  output wire [ASL_ENT_DATA_W-1:0] flt_entry_s15;
  output wire flt_match_s15;
  input wire lane_wr_v_s16;
  input wire lane_wr_hit_s16;
  input wire [ASL_ENT_DATA_W-1:0] lane_wr_entry_s16;
  input wire [ASL_TS_W-1:0] lane_wr_ts_s16;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire age_clr_en;
  input wire [ASL_FLT_BANKS-1:0] age_clr_bank;
  input wire [ASL_FLT_ROW_W-1:0] age_clr_row;
  output wire flt_settled;
  output wire [ASL_FEV_W-1:0] flt_events;
  output wire [ASL_FLT_WCNT_W-1:0] flt_wr_count;

  integer k;
  genvar b;

  // ---------------------------------------------------------------- stage registers
  reg [LAST:FIRST] flt_v_q;
  reg [IDX_W-1:0] flt_idx_q[LAST:FIRST];
  reg [OUT8:FIRST] flt_dep_q;
  reg [OUT8:FIRST] flt_mark_q;
  reg flt_v_s16;
  reg [ASL_ENT_DATA_W-1:0] flt_st_q[FIRST+1:LAST+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_v_q   <= {FLIGHT{1'b0}};
      flt_v_s16 <= 1'b0;
    end else begin
      flt_v_q   <= {flt_v_q[LAST-1:FIRST], lane_flt_valid_s3};
      flt_v_s16 <= flt_v_q[LAST];
    end
  end

  always @(posedge clk) begin
    flt_idx_q[FIRST] <= lane_index_s3;
    for (k = FIRST; k < LAST; k = k + 1) begin
      flt_idx_q[k+1] <= flt_idx_q[k];
    end
  end

  // ---------------------------------------------------------------- write s16
  // The lane registers its own write, so the write of s16 enters here from
  // lane flops and only the index is held in this unit.
  wire                      flt_wr_v_s16 = lane_wr_v_s16;
  reg  [         IDX_W-1:0] flt_wr_idx_s16;
  wire [ASL_ENT_DATA_W-1:0] flt_wr_data_s16 = lane_wr_entry_s16;
  wire [     ASL_ENT_W-1:0] flt_wr_ent_s16 = {^flt_wr_data_s16, flt_wr_data_s16};

  always @(posedge clk) begin
    flt_wr_idx_s16 <= flt_idx_q[LAST];
  end

  // ---------------------------------------------------------------- match flags
  // The lane forwards its own write to the entries of s7, s14 and s15, which
  // it reads a cycle early, under these flags: the index of that stage is
  // the index of s16. They are registered from the index compares of the
  // cycle before and carry no lane term, so no path crosses into the lane
  // and back in one cycle.
  reg flt_match_s7_q;
  reg flt_match_s14_q;
  reg flt_match_s15_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_match_s7_q  <= 1'b0;
      flt_match_s14_q <= 1'b0;
      flt_match_s15_q <= 1'b0;
    end else begin
      flt_match_s7_q  <= flt_v_q[LAST] & (flt_idx_q[AHEAD8-1] == flt_idx_q[LAST]);
      flt_match_s14_q <= flt_v_q[LAST] & (flt_idx_q[AHEAD15-1] == flt_idx_q[LAST]);
      flt_match_s15_q <= flt_v_q[LAST] & (flt_idx_q[LAST-1] == flt_idx_q[LAST]);
    end
  end

  // broadcast hits, one per tracked stage
  reg [LAST:FIRST] flt_bc_hit;

  always @(*) begin
    for (k = FIRST; k <= LAST; k = k + 1) begin
      flt_bc_hit[k] = flt_wr_v_s16 & (flt_wr_idx_s16 == flt_idx_q[k]);
    end
  end

  // ---------------------------------------------------------------- lookup s3
  // youngest hit wins
  reg  [LAST:FIRST] flt_fl_hit_s3;
  wire [LAST:FIRST] flt_fsel_s3;

  asl_flt_first #(
      .WIDTH(FLIGHT)
  ) u_first (
      .request(flt_fl_hit_s3),
      .first  (flt_fsel_s3)
  );

  always @(*) begin
    for (k = FIRST; k <= LAST; k = k + 1) begin
      flt_fl_hit_s3[k] = flt_v_q[k] & (flt_idx_q[k] == lane_index_s3);
    end
  end

  wire flt_fwd_s3 = |flt_fl_hit_s3;
  wire flt_dep_s3 = |flt_fl_hit_s3[DEP_LAST:FIRST];
  wire flt_bc_s3 = flt_wr_v_s16 & (flt_wr_idx_s16 == lane_index_s3);

  wire flt_wb_hit_s3;
  wire [ASL_ENT_W-1:0] flt_wb_ent_s3;

  // The bank is read only when no newer copy exists in the lane.
  wire flt_rd_s3 = lane_flt_valid_s3 & ~flt_fwd_s3 & ~flt_wb_hit_s3 & ~flt_bc_s3;

  reg flt_rd_s4;
  reg flt_use_data_s4;
  reg [ASL_ENT_DATA_W-1:0] flt_data_s4;
  reg [LAST:FIRST] flt_fsel_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_rd_s4       <= 1'b0;
      flt_use_data_s4 <= 1'b0;
      flt_fsel_s4     <= {FLIGHT{1'b0}};
    end else begin
      flt_rd_s4       <= flt_rd_s3;
      flt_use_data_s4 <= lane_flt_valid_s3 & (flt_bc_s3 | (~flt_fwd_s3 & flt_wb_hit_s3));
      flt_fsel_s4     <= {FLIGHT{lane_flt_valid_s3 & ~flt_bc_s3}} & flt_fsel_s3;
    end
  end

  // Buffered entries carry their parity only toward the banks.
  wire unused_wb_parity = flt_wb_ent_s3[ASL_ENT_W-1];

  // Loaded in every cycle and read only under flt_use_data_s4, to keep the
  // lane's s3 valid off its enables.
  always @(posedge clk) begin
    flt_data_s4 <= flt_bc_s3 ? flt_wr_data_s16 : flt_wb_ent_s3[ASL_ENT_DATA_W-1:0];
  end

  // ---------------------------------------------------------------- dependence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_dep_q <= {(OUT8 - FIRST + 1) {1'b0}};
    end else begin
      flt_dep_q <= {flt_dep_q[OUT8-1:FIRST], lane_flt_valid_s3 & flt_dep_s3};
    end
  end

  // ---------------------------------------------------------------- banks
  wire [ASL_FLT_BANKS*ASL_ENT_W-1:0] flt_ram_rdata;
  wire [          ASL_FLT_BANKS-1:0] flt_lane_rd;
  wire [          ASL_FLT_BANKS-1:0] flt_bank_busy;
  wire [          ASL_FLT_BANKS-1:0] flt_drain_go;
  wire [          ASL_FLT_BANKS-1:0] flt_drain_go_idle;
  wire [          ASL_FLT_BANKS-1:0] flt_drain_go_read;
  wire [          ASL_FLT_BANKS-1:0] flt_bank_hit_s3;
  wire [          ASL_FLT_BANKS-1:0] flt_bank_free;
  wire [          ASL_FLT_BANKS-1:0] flt_bank_we;
  wire [          ASL_FLT_BANKS-1:0] flt_sw_ce;
  wire [          ASL_FLT_BANKS-1:0] flt_sw_we;
  wire [    ASL_FLT_BANKS*ROW_W-1:0] flt_sw_row;
  wire [ASL_FLT_BANKS*ASL_ENT_W-1:0] flt_sw_ent;
  wire [                  ROW_W-1:0] flt_drain_row_lo;
  wire [                  ROW_W-1:0] flt_drain_row_hi;
  wire [              ASL_ENT_W-1:0] flt_drain_ent_lo;
  wire [              ASL_ENT_W-1:0] flt_drain_ent_hi;
  wire [                  ROW_W-1:0] flt_clr_row = age_clr_row[ROW_W-1:0];
  wire [                  ROW_W-1:0] flt_row_s3 = lane_index_s3[IDX_W-1:BANK_W];
  wire [                 BANK_W-1:0] flt_bank_s3 = lane_index_s3[BANK_W-1:0];

  generate
    for (b = 0; b < ASL_FLT_BANKS; b = b + 1) begin : g_bank
      wire                 flt_drain_hi = b >= HALF;
      wire [    ROW_W-1:0] flt_drain_row = flt_drain_hi ? flt_drain_row_hi : flt_drain_row_lo;
      wire [ASL_ENT_W-1:0] flt_drain_ent = flt_drain_hi ? flt_drain_ent_hi : flt_drain_ent_lo;
      wire                 flt_ce;
      wire [    ROW_W-1:0] flt_addr;
      wire [ASL_ENT_W-1:0] flt_wdata;

      assign flt_bank_hit_s3[b] = flt_bank_s3 == b;
      assign flt_lane_rd[b] = flt_rd_s3 & flt_bank_hit_s3[b];
      assign flt_bank_busy[b] = age_clr_bank[b] | flt_lane_rd[b];
      assign flt_ce = flt_bank_busy[b] | flt_drain_go[b] | flt_sw_ce[b];
      assign flt_bank_we[b] = age_clr_bank[b] | flt_drain_go[b] | flt_sw_we[b];

      assign flt_addr = age_clr_bank[b] ? flt_clr_row
          : flt_lane_rd[b] ? flt_row_s3
          : flt_drain_go[b] ? flt_drain_row
          : flt_sw_row[b*ROW_W+:ROW_W];

      assign flt_wdata = age_clr_bank[b] ? {ASL_ENT_W{1'b0}}
          : flt_drain_go[b] ? flt_drain_ent
          : flt_sw_ent[b*ASL_ENT_W+:ASL_ENT_W];

      asl_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (ASL_ENT_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .ce   (flt_ce),
          .we   (flt_bank_we[b]),
          .addr (flt_addr),
          .wdata(flt_wdata),
          .rdata(flt_ram_rdata[b*ASL_ENT_W+:ASL_ENT_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- write buffer
  // Lane writes are discarded for the whole clear, and the buffer is emptied.
  wire flt_push_v = flt_wr_v_s16 & ~age_clr_en;
  wire flt_drop;
  wire [WB_DEPTH-1:0] flt_wb_v;

  // Pin count of a filled slot from the youngest lookup of the pushed index
  // between s4 and s15, which stays in flight for 16 - s more cycles.
  wire [LAST:FIRST] flt_pin_hit = flt_bc_hit & flt_v_q;
  wire [LAST:FIRST] flt_pin_first;
  wire [FLIGHT*PIN_W-1:0] flt_pin_term;
  reg [PIN_W-1:0] flt_push_pin;

  asl_flt_first #(
      .WIDTH(FLIGHT)
  ) u_pin_first (
      .request(flt_pin_hit),
      .first  (flt_pin_first)
  );

  generate
    for (b = FIRST; b <= LAST; b = b + 1) begin : g_pin
      localparam [PIN_W-1:0] LEFT = LAST + 1 - b;
      assign flt_pin_term[(b-FIRST)*PIN_W+:PIN_W] = {PIN_W{flt_pin_first[b]}} & LEFT;
    end
  endgenerate

  always @(*) begin
    flt_push_pin = {PIN_W{1'b0}};
    for (k = 0; k < FLIGHT; k = k + 1) begin
      flt_push_pin = flt_push_pin | flt_pin_term[k*PIN_W+:PIN_W];
    end
  end

  asl_flt_wbuf #(
      .ROW_W   (ROW_W),
      .DEPTH   (WB_DEPTH),
      .PIN_W   (PIN_W),
      .PIN_SPAN(PIN_SPAN)
  ) u_wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (age_clr_en),
      .push_v       (flt_push_v),
      .push_hit     (lane_wr_hit_s16),
      .push_idx     (flt_wr_idx_s16),
      .push_ent     (flt_wr_ent_s16),
      .push_pin     (flt_push_pin),
      .push_drop    (flt_drop),
      .age_now_q    (age_now_q),
      .csr_gap      (csr_gap),
      .look_v       (lane_flt_valid_s3),
      .look_idx     (lane_index_s3),
      .look_hit     (flt_wb_hit_s3),
      .look_ent     (flt_wb_ent_s3),
      .look_rd      (flt_rd_s3),
      .drain_go     (flt_drain_go),
      .drain_go_idle(flt_drain_go_idle),
      .drain_go_read(flt_drain_go_read),
      .drain_row_lo (flt_drain_row_lo),
      .drain_ent_lo (flt_drain_ent_lo),
      .drain_row_hi (flt_drain_row_hi),
      .drain_ent_hi (flt_drain_ent_hi),
      .wb_v         (flt_wb_v)
  );

  // ---------------------------------------------------------------- drop marks
  // The mark bit of the lookup index is read beside the bank read and only
  // registered here, so it never gates the s3 read. Runs are looked up at
  // s5 by the run key of the entry state.
  wire [MARKS-1:0] flt_marked;
  wire flt_mark_s3 = flt_marked[flt_row_s3[MARK_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_mark_q <= {(OUT8 - FIRST + 1) {1'b0}};
    end else begin
      flt_mark_q <= {flt_mark_q[OUT8-1:FIRST], lane_flt_valid_s3 & flt_mark_s3};
    end
  end

  asl_flt_mark #(
      .IDX_W (IDX_W),
      .MARK_W(MARK_W)
  ) u_mark (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (age_clr_en),
      .age_now_q  (age_now_q),
      .csr_gap    (csr_gap),
      .drop       (flt_drop),
      .drop_hit   (lane_wr_hit_s16),
      .drop_idx   (flt_wr_idx_s16),
      .drop_tag   (flt_wr_data_s16[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W]),
      .drop_ts    (lane_wr_ts_s16),
      .look_v_s5  (flt_v_q[LOOK_RUN]),
      .look_idx_s5(flt_idx_q[LOOK_RUN]),
      .look_tag_s5(flt_st_q[LOOK_RUN][ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W]),
      .marked     (flt_marked),
      .run_s8     (flt_run_s8),
      .run_age_s8 (flt_run_age_s8)
  );

  // ---------------------------------------------------------------- cover s7
  // Slots held in s7 plus the pushes still to come before s16. Both counts
  // are taken from flops and the compare is registered for the s8 request.
  reg [COVER_W-1:0] flt_cover_sum;
  reg flt_cover_q;

  always @(*) begin
    flt_cover_sum = {COVER_W{1'b0}};
    for (k = 0; k < WB_DEPTH; k = k + 1) begin
      flt_cover_sum = flt_cover_sum + {{(COVER_W - 1) {1'b0}}, flt_wb_v[k]};
    end
    for (k = COVER_FIRST; k <= LAST; k = k + 1) begin
      flt_cover_sum = flt_cover_sum + {{(COVER_W - 1) {1'b0}}, flt_v_q[k]};
    end
    flt_cover_sum = flt_cover_sum + {{(COVER_W - 1) {1'b0}}, flt_v_s16};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_cover_q <= 1'b0;
    end else begin
      flt_cover_q <= flt_cover_sum <= COVER_MAX;
    end
  end

  // ---------------------------------------------------------------- settled
  // The lane is settled while no mark was set in the last 8 cycles and no
  // uncovered lookup passed s7 in the last 17. The flag is registered once
  // more so that it lines up with the status snapshot that s8 samples.
  localparam [ASL_FLT_SETTLE_W-1:0] SETTLE_MARK = ASL_FLT_SETTLE_MARK;
  localparam [ASL_FLT_SETTLE_W-1:0] SETTLE_SPAN = ASL_FLT_SETTLE_SPAN;

  wire flt_uncovered_s7 = flt_v_q[AHEAD8] & (flt_cover_sum > COVER_MAX);
  reg [ASL_FLT_SETTLE_W-1:0] flt_mark_hold_q;
  reg [ASL_FLT_SETTLE_W-1:0] flt_span_hold_q;
  reg flt_settled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_mark_hold_q <= {ASL_FLT_SETTLE_W{1'b0}};
      flt_span_hold_q <= {ASL_FLT_SETTLE_W{1'b0}};
      flt_settled_q   <= 1'b1;
    end else begin
      if (|flt_marked) flt_mark_hold_q <= SETTLE_MARK;
      else if (flt_mark_hold_q != {ASL_FLT_SETTLE_W{1'b0}})
        flt_mark_hold_q <= flt_mark_hold_q - 1'b1;

      if (flt_uncovered_s7) flt_span_hold_q <= SETTLE_SPAN;
      else if (flt_span_hold_q != {ASL_FLT_SETTLE_W{1'b0}})
        flt_span_hold_q <= flt_span_hold_q - 1'b1;

      flt_settled_q <= (flt_mark_hold_q == {ASL_FLT_SETTLE_W{1'b0}})
          & (flt_span_hold_q == {ASL_FLT_SETTLE_W{1'b0}});
    end
  end

  assign flt_settled = flt_settled_q;

  // ---------------------------------------------------------------- sweeper
  // Free banks for both outcomes of the lane read, chosen by it last.
  assign flt_bank_free = ~age_clr_bank
      & (({ASL_FLT_BANKS{flt_rd_s3}} & ~flt_bank_hit_s3 & ~flt_drain_go_read)
      | ({ASL_FLT_BANKS{~flt_rd_s3}} & ~flt_drain_go_idle));

  wire [FLIGHT-1:0] flt_fl_v;
  wire [FLIGHT*IDX_W-1:0] flt_fl_idx;
  wire flt_sw_ovr;

  generate
    for (b = FIRST; b <= LAST; b = b + 1) begin : g_flight
      assign flt_fl_v[b-FIRST] = flt_v_q[b];
      assign flt_fl_idx[(b-FIRST)*IDX_W+:IDX_W] = flt_idx_q[b];
    end
  endgenerate

  asl_flt_sweep #(
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .FLIGHT(FLIGHT)
  ) u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (age_clr_en),
      .age_now_q   (age_now_q),
      .csr_gap     (csr_gap),
      .bank_free   (flt_bank_free),
      .ram_rdata   (flt_ram_rdata),
      .drain_go    (flt_drain_go),
      .drain_row_lo(flt_drain_row_lo),
      .drain_row_hi(flt_drain_row_hi),
      .fl_v        (flt_fl_v),
      .fl_idx      (flt_fl_idx),
      .wr_v        (flt_wr_v_s16),
      .wr_idx      (flt_wr_idx_s16),
      .sw_ce       (flt_sw_ce),
      .sw_we       (flt_sw_we),
      .sw_row      (flt_sw_row),
      .sw_ent      (flt_sw_ent),
      .sw_ovr      (flt_sw_ovr)
  );

  // ---------------------------------------------------------------- merge s4
  wire [BANK_W-1:0] flt_bank_s4 = flt_idx_q[FIRST][BANK_W-1:0];
  reg [ASL_ENT_W-1:0] flt_ram_s4;

  always @(*) begin
    flt_ram_s4 = {ASL_ENT_W{1'b0}};
    for (k = 0; k < ASL_FLT_BANKS; k = k + 1) begin
      if (flt_bank_s4 == k[BANK_W-1:0]) flt_ram_s4 = flt_ram_rdata[k*ASL_ENT_W+:ASL_ENT_W];
    end
  end

  wire flt_bad_s4 = ^flt_ram_s4;
  wire flt_perr_s4 = flt_rd_s4 & flt_bad_s4;

  // Parity is checked here and formed again on every write, so the entry
  // state in flight carries the data bits only.
  reg [ASL_ENT_DATA_W-1:0] flt_fwd_s4;

  always @(*) begin
    flt_fwd_s4 = {ASL_ENT_DATA_W{1'b0}};
    for (k = FIRST; k <= LAST; k = k + 1) begin
      flt_fwd_s4 = flt_fwd_s4 | ({ASL_ENT_DATA_W{flt_fsel_s4[k]}} & flt_st_q[k+1]);
    end
  end

  wire [ASL_ENT_DATA_W-1:0] flt_ent_s4 = flt_use_data_s4 ? flt_data_s4
      : (|flt_fsel_s4) ? flt_fwd_s4
      : flt_bad_s4 ? {ASL_ENT_DATA_W{1'b0}}
      : flt_ram_s4[ASL_ENT_DATA_W-1:0];

  // ---------------------------------------------------------------- entry state s5..s16
  always @(posedge clk) begin
    if (flt_v_q[FIRST]) begin
      flt_st_q[FIRST+1] <= flt_bc_hit[FIRST] ? flt_wr_data_s16 : flt_ent_s4;
    end
    for (k = FIRST + 1; k <= LAST; k = k + 1) begin
      if (flt_v_q[k]) begin
        flt_st_q[k+1] <= flt_bc_hit[k] ? flt_wr_data_s16 : flt_st_q[k];
      end
    end
  end

  assign flt_entry_s7  = flt_st_q[AHEAD8];
  assign flt_match_s7  = flt_match_s7_q;
  assign flt_entry_s8  = flt_st_q[OUT8];
  assign flt_dep_s8    = flt_dep_q[OUT8];
  assign flt_cover_s8  = flt_cover_q;
  assign flt_mark_s8   = flt_mark_q[OUT8];
  assign flt_entry_s14 = flt_st_q[AHEAD15];
  assign flt_match_s14 = flt_match_s14_q;
  assign flt_entry_s15 = flt_st_q[LAST];
  assign flt_match_s15 = flt_match_s15_q;

  // ---------------------------------------------------------------- events
  // The bank write enables are registered as they are and counted after the
  // register, so the count adds nothing to the drain and sweep paths into
  // the banks. The count still reaches the register block one cycle after
  // the writes.
  reg [ASL_FEV_W-1:0] flt_events_q;
  reg [ASL_FLT_BANKS-1:0] flt_bank_we_q;
  reg [ASL_FLT_WCNT_W-1:0] flt_wr_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_events_q  <= {ASL_FEV_W{1'b0}};
      flt_bank_we_q <= {ASL_FLT_BANKS{1'b0}};
    end else begin
      flt_events_q[ASL_FEV_PERR]      <= flt_v_q[FIRST] & flt_perr_s4;
      flt_events_q[ASL_FEV_WB_DROP]   <= flt_drop;
      flt_events_q[ASL_FEV_SWEEP_OVR] <= flt_sw_ovr;
      flt_bank_we_q                   <= flt_bank_we;
    end
  end

  always @(*) begin
    flt_wr_sum = {ASL_FLT_WCNT_W{1'b0}};
    for (k = 0; k < ASL_FLT_BANKS; k = k + 1) begin
      flt_wr_sum = flt_wr_sum + {{(ASL_FLT_WCNT_W - 1) {1'b0}}, flt_bank_we_q[k]};
    end
  end

  assign flt_events   = flt_events_q;
  assign flt_wr_count = flt_wr_sum;

endmodule
