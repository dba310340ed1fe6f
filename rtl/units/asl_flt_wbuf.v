// ============================================================================
// asl_flt_wbuf.v : flowlet write buffer with lookup and drain
// ============================================================================

module asl_flt_wbuf (
    clk,
    rst_n,
    flush,
    push_v,
    push_hit,
    push_idx,
    push_ent,
    push_pin,
    push_drop,
    age_now_q,
    csr_gap,
    look_v,
    look_idx,
    look_hit,
    look_ent,
    look_rd,
    drain_go,
    drain_go_idle,
    drain_go_read,
    drain_row_lo,
    drain_ent_lo,
    drain_row_hi,
    drain_ent_hi,
    wb_v
);

  `include "asl_defs.vh"

  parameter ROW_W = ASL_FLT_ROW_W;
  parameter DEPTH = 16;
  parameter PIN_W = 4;
  parameter [PIN_W-1:0] PIN_SPAN = 4'd13;

  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam DRAIN_W = ROW_W + ASL_ENT_W;
  localparam DATA_W = ASL_FLT_BANKS + DRAIN_W;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // push from the write register
  input wire push_v;
  input wire push_hit;
  input wire [IDX_W-1:0] push_idx;
  input wire [ASL_ENT_W-1:0] push_ent;
  input wire [PIN_W-1:0] push_pin;
  output wire push_drop;

  // slot expiry
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;

  // lookup
  input wire look_v;
  input wire [IDX_W-1:0] look_idx;
  output wire look_hit;
  output reg [ASL_ENT_W-1:0] look_ent;

  // lane bank read of this cycle, at the lookup index
  input wire look_rd;

  // drain, one port for banks 0-3 and one for banks 4-7
  output wire [ASL_FLT_BANKS-1:0] drain_go;
  output wire [ASL_FLT_BANKS-1:0] drain_go_idle;
  output wire [ASL_FLT_BANKS-1:0] drain_go_read;
  output reg [ROW_W-1:0] drain_row_lo;
  output reg [ASL_ENT_W-1:0] drain_ent_lo;
  output reg [ROW_W-1:0] drain_row_hi;
  output reg [ASL_ENT_W-1:0] drain_ent_hi;

  // held slots for the cover count
  output wire [DEPTH-1:0] wb_v;

  // ---------------------------------------------------------------- storage
  reg     [    DEPTH-1:0] wb_v_q;
  reg     [    IDX_W-1:0] wb_idx_q      [0:DEPTH-1];
  reg     [ASL_ENT_W-1:0] wb_ent_q      [0:DEPTH-1];

  // ---------------------------------------------------------------- compares
  reg     [    DEPTH-1:0] wb_push_match;
  reg     [    DEPTH-1:0] wb_look_match;
  wire                    wb_push_hit;
  wire                    wb_full;

  integer                 e;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wb_push_match[e] = wb_v_q[e] & (wb_idx_q[e] == push_idx);
      wb_look_match[e] = wb_v_q[e] & (wb_idx_q[e] == look_idx);
    end
  end

  assign wb_push_hit = |wb_push_match;
  assign wb_full     = &wb_v_q;
  assign look_hit    = |wb_look_match;

  // ---------------------------------------------------------------- expiry
  // A held slot expires when its entry was older than GAP in the cycle
  // before, no push wrote it then and no lookup in flight pins it.
  reg  [   DEPTH-1:0] wb_expired_q;
  reg  [   DEPTH-1:0] wb_old;
  reg  [ASL_TS_W-1:0] wb_age;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wb_age = age_now_q - wb_ent_q[e][ASL_ENT_TS_LSB+:ASL_TS_W];
      wb_old[e] = wb_age > csr_gap;
    end
  end

  // ---------------------------------------------------------------- pins
  // A slot is pinned, and does not expire, while a lookup of its index is
  // between s3 and its push at s16. The count holds the cycles left to the
  // youngest such lookup. The lookup of this cycle pins its slot at once,
  // and a fill takes the count of the pushed index from the stages in
  // flight.
  reg  [DEPTH*PIN_W-1:0] wb_pin_q;
  reg  [      DEPTH-1:0] wb_pinned;
  wire [      DEPTH-1:0] wb_look_pin = {DEPTH{look_v}} & wb_look_match;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wb_pinned[e] = |wb_pin_q[e*PIN_W+:PIN_W];
    end
  end

  wire [DEPTH-1:0] wb_stale = wb_v_q & wb_expired_q & ~wb_pinned;

  // An entry updated by this cycle's push is held back from draining, so
  // the bank never receives the value that the push replaces. An entry in
  // the bank that the lane reads is held back too. Both signals arrive late
  // in the cycle, the push from a lane flop across the block, so every pick
  // and its drain data are formed from registered state with and without
  // the pushed entry, and the push and then the lane read choose among them
  // last.
  reg [DEPTH-1:0] wb_free_lo;
  reg [DEPTH-1:0] wb_free_hi;
  reg [DEPTH-1:0] wb_avoid_lo;
  reg [DEPTH-1:0] wb_avoid_hi;
  reg wb_ready;
  reg wb_lane_bank;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wb_ready = wb_v_q[e] & ~flush;
      wb_lane_bank = wb_idx_q[e][ASL_FLT_BANK_W-1:0] == look_idx[ASL_FLT_BANK_W-1:0];
      wb_free_lo[e] = wb_ready & ~wb_idx_q[e][ASL_FLT_BANK_W-1];
      wb_free_hi[e] = wb_ready & wb_idx_q[e][ASL_FLT_BANK_W-1];
      wb_avoid_lo[e] = wb_free_lo[e] & ~wb_lane_bank;
      wb_avoid_hi[e] = wb_free_hi[e] & ~wb_lane_bank;
    end
  end

  // ---------------------------------------------------------------- lookup data
  always @(*) begin
    look_ent = {ASL_ENT_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      look_ent = look_ent | ({ASL_ENT_W{wb_look_match[e]}} & wb_ent_q[e]);
    end
  end

  // ---------------------------------------------------------------- drain select
  // first eligible entry of each half, with and without the lane's bank,
  // each with and without the entry at the push index, the first free
  // entry and the first expired one
  wire [DEPTH-1:0] wb_keep_idle_lo;
  wire [DEPTH-1:0] wb_keep_idle_hi;
  wire [DEPTH-1:0] wb_keep_read_lo;
  wire [DEPTH-1:0] wb_keep_read_hi;
  wire [DEPTH-1:0] wb_skip_idle_lo;
  wire [DEPTH-1:0] wb_skip_idle_hi;
  wire [DEPTH-1:0] wb_skip_read_lo;
  wire [DEPTH-1:0] wb_skip_read_hi;
  wire [DEPTH-1:0] wb_alloc;
  wire [DEPTH-1:0] wb_replace_low;
  wire [DEPTH-1:0] wb_replace_next;

  asl_flt_first #(
      .WIDTH(DEPTH),
      .COUNT(10)
  ) u_first (
      .request({
        wb_stale,
        ~wb_v_q,
        wb_avoid_hi & ~wb_push_match,
        wb_avoid_lo & ~wb_push_match,
        wb_free_hi & ~wb_push_match,
        wb_free_lo & ~wb_push_match,
        wb_avoid_hi,
        wb_avoid_lo,
        wb_free_hi,
        wb_free_lo
      }),
      .first({
        wb_replace_low,
        wb_alloc,
        wb_skip_read_hi,
        wb_skip_read_lo,
        wb_skip_idle_hi,
        wb_skip_idle_lo,
        wb_keep_read_hi,
        wb_keep_read_lo,
        wb_keep_idle_hi,
        wb_keep_idle_lo
      })
  );

  wire [DEPTH-1:0] wb_pick_idle_lo = push_v ? wb_skip_idle_lo : wb_keep_idle_lo;
  wire [DEPTH-1:0] wb_pick_idle_hi = push_v ? wb_skip_idle_hi : wb_keep_idle_hi;
  wire [DEPTH-1:0] wb_pick_read_lo = push_v ? wb_skip_read_lo : wb_keep_read_lo;
  wire [DEPTH-1:0] wb_pick_read_hi = push_v ? wb_skip_read_hi : wb_keep_read_hi;

  wire [DEPTH-1:0] wb_sel_lo = look_rd ? wb_pick_read_lo : wb_pick_idle_lo;
  wire [DEPTH-1:0] wb_sel_hi = look_rd ? wb_pick_read_hi : wb_pick_idle_hi;

  // One-hot bank, row and entry of the picked entry, zero if there is none.
  function [DATA_W-1:0] wb_pick_data;
    input [DEPTH-1:0] pick;
    input [DEPTH*DATA_W-1:0] data;
    integer node;
    begin
      wb_pick_data = {DATA_W{1'b0}};
      for (node = 0; node < DEPTH; node = node + 1) begin
        wb_pick_data = wb_pick_data | ({DATA_W{pick[node]}} & data[node*DATA_W+:DATA_W]);
      end
    end
  endfunction

  reg [ASL_FLT_BANKS-1:0] wb_hot;
  reg [ DEPTH*DATA_W-1:0] wb_data;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wb_hot = {{(ASL_FLT_BANKS - 1) {1'b0}}, 1'b1} << wb_idx_q[e][ASL_FLT_BANK_W-1:0];
      wb_data[e*DATA_W+:DATA_W] = {wb_hot, wb_idx_q[e][IDX_W-1:ASL_FLT_BANK_W], wb_ent_q[e]};
    end
  end

  // The pushed entry lies in one half, and only that half's pick changes
  // when it is skipped. Its skip picks are read out once, steered by the
  // registered push index, so the push selects after the data trees.
  wire wb_push_hi = push_idx[ASL_FLT_BANK_W-1];
  wire wb_push_lo_v = push_v & ~wb_push_hi;
  wire wb_push_hi_v = push_v & wb_push_hi;
  wire [DEPTH-1:0] wb_skip_idle = wb_push_hi ? wb_skip_idle_hi : wb_skip_idle_lo;
  wire [DEPTH-1:0] wb_skip_read = wb_push_hi ? wb_skip_read_hi : wb_skip_read_lo;

  wire [DATA_W-1:0] wb_data_keep_idle_lo = wb_pick_data(wb_keep_idle_lo, wb_data);
  wire [DATA_W-1:0] wb_data_keep_idle_hi = wb_pick_data(wb_keep_idle_hi, wb_data);
  wire [DATA_W-1:0] wb_data_keep_read_lo = wb_pick_data(wb_keep_read_lo, wb_data);
  wire [DATA_W-1:0] wb_data_keep_read_hi = wb_pick_data(wb_keep_read_hi, wb_data);
  wire [DATA_W-1:0] wb_data_skip_idle = wb_pick_data(wb_skip_idle, wb_data);
  wire [DATA_W-1:0] wb_data_skip_read = wb_pick_data(wb_skip_read, wb_data);

  // push choice, then the lane read chooses last
  wire [DATA_W-1:0] wb_data_idle_lo = wb_push_lo_v ? wb_data_skip_idle : wb_data_keep_idle_lo;
  wire [DATA_W-1:0] wb_data_idle_hi = wb_push_hi_v ? wb_data_skip_idle : wb_data_keep_idle_hi;
  wire [DATA_W-1:0] wb_data_read_lo = wb_push_lo_v ? wb_data_skip_read : wb_data_keep_read_lo;
  wire [DATA_W-1:0] wb_data_read_hi = wb_push_hi_v ? wb_data_skip_read : wb_data_keep_read_hi;
  wire [DRAIN_W-1:0] wb_take_lo = look_rd ? wb_data_read_lo[DRAIN_W-1:0]
      : wb_data_idle_lo[DRAIN_W-1:0];
  wire [DRAIN_W-1:0] wb_take_hi = look_rd ? wb_data_read_hi[DRAIN_W-1:0]
      : wb_data_idle_hi[DRAIN_W-1:0];

  always @(*) begin
    drain_row_lo = {ROW_W{1'b0}};
    drain_ent_lo = {ASL_ENT_W{1'b0}};
    drain_row_hi = {ROW_W{1'b0}};
    drain_ent_hi = {ASL_ENT_W{1'b0}};
    {drain_row_lo, drain_ent_lo} = {drain_row_lo, drain_ent_lo} | wb_take_lo;
    {drain_row_hi, drain_ent_hi} = {drain_row_hi, drain_ent_hi} | wb_take_hi;
  end

  // ---------------------------------------------------------------- drain banks
  // The banks that drain are worked out for both picks, and the lane read
  // only chooses between them. The sweeper's free banks come from the same
  // two vectors.
  wire [ASL_FLT_BANKS-1:0] wb_go_idle = wb_data_idle_lo[DATA_W-1:DRAIN_W]
      | wb_data_idle_hi[DATA_W-1:DRAIN_W];
  wire [ASL_FLT_BANKS-1:0] wb_go_read = wb_data_read_lo[DATA_W-1:DRAIN_W]
      | wb_data_read_hi[DATA_W-1:DRAIN_W];

  assign drain_go_idle = wb_go_idle;
  assign drain_go_read = wb_go_read;
  assign drain_go      = look_rd ? wb_go_read : wb_go_idle;

  // ---------------------------------------------------------------- push
  // A new index takes the first free slot or, in a full buffer, the first
  // expired one, which only a hit's write may take. The lookup of this cycle
  // pins at most one slot, so the expired slot after the lowest is also
  // found from flops. Both choices are formed with the push, and the lookup
  // chooses between them last.
  asl_flt_first #(
      .WIDTH(DEPTH)
  ) u_next (
      .request(wb_stale & ~wb_replace_low),
      .first  (wb_replace_next)
  );

  wire wb_look_low = look_v & (|(wb_replace_low & wb_look_match));
  wire wb_new = push_v & ~wb_push_hit;
  wire wb_take_en = wb_new & (~wb_full | push_hit);
  wire [DEPTH-1:0] wb_take_low = wb_full ? wb_replace_low : wb_alloc;
  wire [DEPTH-1:0] wb_take_next = wb_full ? wb_replace_next : wb_alloc;
  wire [DEPTH-1:0] wb_fill_low = {DEPTH{wb_take_en}} & wb_take_low;
  wire [DEPTH-1:0] wb_fill_next = {DEPTH{wb_take_en}} & wb_take_next;
  wire [DEPTH-1:0] wb_fill = wb_look_low ? wb_fill_next : wb_fill_low;
  wire [DEPTH-1:0] wb_written = ({DEPTH{push_v}} & wb_push_match) | wb_fill;

  wire wb_drop_low = wb_new & wb_full & ~(push_hit & (|wb_replace_low));
  wire wb_drop_next = wb_new & wb_full & ~(push_hit & (|wb_replace_next));

  assign push_drop = wb_look_low ? wb_drop_next : wb_drop_low;

  // A lookup at the pushed index pins the filled slot for the full span.
  wire wb_look_push = look_v & (look_idx == push_idx);
  wire [PIN_W-1:0] wb_fill_pin = wb_look_push ? PIN_SPAN : push_pin;

  // ---------------------------------------------------------------- update
  // A replaced slot may drain in the same cycle. The drain takes the old
  // entry from the flops, and the slot stays held with the new one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_v_q       <= {DEPTH{1'b0}};
      wb_expired_q <= {DEPTH{1'b0}};
    end else if (flush) begin
      wb_v_q       <= {DEPTH{1'b0}};
      wb_expired_q <= {DEPTH{1'b0}};
    end else begin
      wb_v_q       <= (wb_v_q & ~wb_sel_lo & ~wb_sel_hi) | wb_fill;
      wb_expired_q <= wb_v_q & wb_old & ~wb_written;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pin_q <= {(DEPTH * PIN_W) {1'b0}};
    end else begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (wb_fill[e]) wb_pin_q[e*PIN_W+:PIN_W] <= wb_fill_pin;
        else if (wb_look_pin[e]) wb_pin_q[e*PIN_W+:PIN_W] <= PIN_SPAN;
        else if (wb_pinned[e]) wb_pin_q[e*PIN_W+:PIN_W] <= wb_pin_q[e*PIN_W+:PIN_W] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (wb_fill[e]) begin
        wb_idx_q[e] <= push_idx;
      end
      if (wb_written[e]) begin
        wb_ent_q[e] <= push_ent;
      end
    end
  end

  assign wb_v = wb_v_q;

endmodule
