// ============================================================================
// asl_flt_wbuf.v : flowlet write buffer with lookup and drain
// ============================================================================

module asl_flt_wbuf (
    clk,
    rst_n,
    flush,
    push_v,
    push_idx,
    push_ent,
    push_drop,
    look_idx,
    look_hit,
    look_ent,
    bank_busy,
    drain_go,
    drain_row_lo,
    drain_ent_lo,
    drain_row_hi,
    drain_ent_hi,
    wb_v,
    wb_idx
);

  `include "asl_defs.vh"

  parameter ROW_W = ASL_FLT_ROW_W;
  parameter DEPTH = 16;

  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam HALF = ASL_FLT_BANKS / 2;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // push from the write register
  input wire push_v;
  input wire [IDX_W-1:0] push_idx;
  input wire [ASL_ENT_W-1:0] push_ent;
  output wire push_drop;

  // lookup
  input wire [IDX_W-1:0] look_idx;
  output wire look_hit;
  output reg [ASL_ENT_W-1:0] look_ent;

  // drain, one port for banks 0-3 and one for banks 4-7
  input wire [ASL_FLT_BANKS-1:0] bank_busy;
  output wire [ASL_FLT_BANKS-1:0] drain_go;
  output reg [ROW_W-1:0] drain_row_lo;
  output reg [ASL_ENT_W-1:0] drain_ent_lo;
  output reg [ROW_W-1:0] drain_row_hi;
  output reg [ASL_ENT_W-1:0] drain_ent_hi;

  // contents for the sweeper
  output wire [DEPTH-1:0] wb_v;
  output wire [DEPTH*IDX_W-1:0] wb_idx;

  // ---------------------------------------------------------------- storage
  reg     [    DEPTH-1:0] wb_v_q;
  reg     [    IDX_W-1:0] wb_idx_q      [0:DEPTH-1];
  reg     [ASL_ENT_W-1:0] wb_ent_q      [0:DEPTH-1];

  // ---------------------------------------------------------------- compares
  reg     [    DEPTH-1:0] wb_push_match;
  reg     [    DEPTH-1:0] wb_look_match;
  reg     [    DEPTH-1:0] wb_elig_lo;
  reg     [    DEPTH-1:0] wb_elig_hi;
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
  assign push_drop   = push_v & ~wb_push_hit & wb_full;
  assign look_hit    = |wb_look_match;

  // An entry updated by this cycle's push is held back from draining, so
  // the bank never receives the value that the push replaces.
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wb_elig_lo[e] = wb_v_q[e] & ~bank_busy[wb_idx_q[e][ASL_FLT_BANK_W-1:0]]
          & ~wb_idx_q[e][ASL_FLT_BANK_W-1] & ~(push_v & wb_push_match[e]);
      wb_elig_hi[e] = wb_v_q[e] & ~bank_busy[wb_idx_q[e][ASL_FLT_BANK_W-1:0]]
          & wb_idx_q[e][ASL_FLT_BANK_W-1] & ~(push_v & wb_push_match[e]);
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
  reg [DEPTH-1:0] wb_sel_lo;
  reg [DEPTH-1:0] wb_sel_hi;
  reg [DEPTH-1:0] wb_alloc;
  reg             wb_seen_lo;
  reg             wb_seen_hi;
  reg             wb_seen_free;

  always @(*) begin
    wb_seen_lo   = 1'b0;
    wb_seen_hi   = 1'b0;
    wb_seen_free = 1'b0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      wb_sel_lo[e] = wb_elig_lo[e] & ~wb_seen_lo;
      wb_sel_hi[e] = wb_elig_hi[e] & ~wb_seen_hi;
      wb_alloc[e]  = ~wb_v_q[e] & ~wb_seen_free;
      wb_seen_lo   = wb_seen_lo | wb_elig_lo[e];
      wb_seen_hi   = wb_seen_hi | wb_elig_hi[e];
      wb_seen_free = wb_seen_free | ~wb_v_q[e];
    end
  end

  reg [ASL_FLT_BANK_W-1:0] drain_bank_lo;
  reg [ASL_FLT_BANK_W-1:0] drain_bank_hi;

  always @(*) begin
    drain_row_lo  = {ROW_W{1'b0}};
    drain_ent_lo  = {ASL_ENT_W{1'b0}};
    drain_bank_lo = {ASL_FLT_BANK_W{1'b0}};
    drain_row_hi  = {ROW_W{1'b0}};
    drain_ent_hi  = {ASL_ENT_W{1'b0}};
    drain_bank_hi = {ASL_FLT_BANK_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      drain_row_lo = drain_row_lo | ({ROW_W{wb_sel_lo[e]}} & wb_idx_q[e][IDX_W-1:ASL_FLT_BANK_W]);
      drain_ent_lo = drain_ent_lo | ({ASL_ENT_W{wb_sel_lo[e]}} & wb_ent_q[e]);
      drain_bank_lo = drain_bank_lo
          | ({ASL_FLT_BANK_W{wb_sel_lo[e]}} & wb_idx_q[e][ASL_FLT_BANK_W-1:0]);
      drain_row_hi = drain_row_hi | ({ROW_W{wb_sel_hi[e]}} & wb_idx_q[e][IDX_W-1:ASL_FLT_BANK_W]);
      drain_ent_hi = drain_ent_hi | ({ASL_ENT_W{wb_sel_hi[e]}} & wb_ent_q[e]);
      drain_bank_hi = drain_bank_hi
          | ({ASL_FLT_BANK_W{wb_sel_hi[e]}} & wb_idx_q[e][ASL_FLT_BANK_W-1:0]);
    end
  end

  genvar b;
  generate
    for (b = 0; b < ASL_FLT_BANKS; b = b + 1) begin : g_go
      if (b < HALF) begin : g_lo
        assign drain_go[b] = wb_seen_lo & (drain_bank_lo == b);
      end else begin : g_hi
        assign drain_go[b] = wb_seen_hi & (drain_bank_hi == b);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- update
  wire wb_alloc_en = push_v & ~wb_push_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_v_q <= {DEPTH{1'b0}};
    end else if (flush) begin
      wb_v_q <= {DEPTH{1'b0}};
    end else begin
      wb_v_q <= (wb_v_q & ~wb_sel_lo & ~wb_sel_hi) | ({DEPTH{wb_alloc_en}} & wb_alloc);
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (wb_alloc_en & wb_alloc[e]) begin
        wb_idx_q[e] <= push_idx;
      end
      if (push_v & (wb_push_match[e] | (~wb_push_hit & wb_alloc[e]))) begin
        wb_ent_q[e] <= push_ent;
      end
    end
  end

  // ---------------------------------------------------------------- sweeper view
  genvar s;
  generate
    for (s = 0; s < DEPTH; s = s + 1) begin : g_view
      assign wb_idx[s*IDX_W+:IDX_W] = wb_idx_q[s];
    end
  endgenerate

  assign wb_v = wb_v_q;

endmodule
