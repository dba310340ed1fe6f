// ============================================================================
// asl_flt_wbuf_equiv.sv : write buffer against its earlier revisions
// ============================================================================

module asl_flt_wbuf_equiv (
    clk,
    rst_n,
    flush,
    push_v,
    push_hit,
    push_idx,
    push_ent,
    push_pin,
    age_now_q,
    csr_gap,
    look_v,
    look_idx,
    look_rd
);

  `include "asl_defs.vh"

  localparam ROW_W = ASL_FLT_ROW_W;
  localparam DEPTH = 16;
  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam PIN_W = 4;
  localparam [PIN_W-1:0] PIN_SPAN = 4'd13;

  genvar entry;
  integer e;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire push_v;
  input wire push_hit;
  input wire [IDX_W-1:0] push_idx;
  input wire [ASL_ENT_W-1:0] push_ent;
  input wire [PIN_W-1:0] push_pin;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire look_v;
  input wire [IDX_W-1:0] look_idx;
  input wire look_rd;

  // ---------------------------------------------------------------- reset
  // Reset is held over the first two clock edges and is free after them.
  reg [1:0] start_q = 2'b11;

  always @(posedge clk) start_q <= {start_q[0], 1'b0};

  always @(*) begin
    if (start_q != 2'b00) assume (!rst_n);
  end

  // ---------------------------------------------------------------- revised unit
  wire new_push_drop;
  wire new_look_hit;
  wire [ASL_ENT_W-1:0] new_look_ent;
  wire [ASL_FLT_BANKS-1:0] new_drain_go;
  wire [ASL_FLT_BANKS-1:0] new_drain_go_idle;
  wire [ASL_FLT_BANKS-1:0] new_drain_go_read;
  wire [ROW_W-1:0] new_drain_row_lo;
  wire [ASL_ENT_W-1:0] new_drain_ent_lo;
  wire [ROW_W-1:0] new_drain_row_hi;
  wire [ASL_ENT_W-1:0] new_drain_ent_hi;
  wire [DEPTH-1:0] new_wb_v;

  asl_flt_wbuf #(
      .ROW_W   (ROW_W),
      .DEPTH   (DEPTH),
      .PIN_W   (PIN_W),
      .PIN_SPAN(PIN_SPAN)
  ) u_new (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .push_v       (push_v),
      .push_hit     (push_hit),
      .push_idx     (push_idx),
      .push_ent     (push_ent),
      .push_pin     (push_pin),
      .push_drop    (new_push_drop),
      .age_now_q    (age_now_q),
      .csr_gap      (csr_gap),
      .look_v       (look_v),
      .look_idx     (look_idx),
      .look_hit     (new_look_hit),
      .look_ent     (new_look_ent),
      .look_rd      (look_rd),
      .drain_go     (new_drain_go),
      .drain_go_idle(new_drain_go_idle),
      .drain_go_read(new_drain_go_read),
      .drain_row_lo (new_drain_row_lo),
      .drain_ent_lo (new_drain_ent_lo),
      .drain_row_hi (new_drain_row_hi),
      .drain_ent_hi (new_drain_ent_hi),
      .wb_v         (new_wb_v)
  );

  // ---------------------------------------------------------------- expiry rule
  // A held slot is expired when its flag from the cycle before is set, its
  // pin count is zero and the lookup of the cycle does not have its index.
  reg [DEPTH-1:0] rule_expired;
  reg [DEPTH-1:0] rule_at_push;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      rule_expired[e] = u_new.wb_v_q[e] && u_new.wb_expired_q[e]
          && u_new.wb_pin_q[e*PIN_W+:PIN_W] == {PIN_W{1'b0}}
          && !(look_v && u_new.wb_idx_q[e] == look_idx);
      rule_at_push[e] = u_new.wb_v_q[e] && u_new.wb_idx_q[e] == push_idx;
    end
  end

  wire rule_new = push_v && rule_at_push == {DEPTH{1'b0}};
  wire rule_full = &u_new.wb_v_q;

  // No two held slots share an index. The induction steps need this, since
  // the lookup of a cycle pins at most one slot only then.
  reg rule_unique;
  integer f;

  always @(*) begin
    rule_unique = 1'b1;
    for (e = 0; e < DEPTH; e = e + 1) begin
      for (f = e + 1; f < DEPTH; f = f + 1) begin
        if (u_new.wb_v_q[e] && u_new.wb_v_q[f] && u_new.wb_idx_q[e] == u_new.wb_idx_q[f]) begin
          rule_unique = 1'b0;
        end
      end
    end
    if (rst_n) assert (rule_unique);
  end

`ifdef WBUF_EQUIV_RULE
  // ---------------------------------------------------------------- rule
  // The revised unit alone: a push with a new index at a full buffer
  // replaces the lowest expired slot when it is a hit's write and is
  // dropped otherwise. A filled slot takes the pin count of the push, or
  // the full span when the lookup of the cycle has the pushed index.
  wire [DEPTH-1:0] rule_lowest = rule_expired & (~rule_expired + 1'b1);
  wire [DEPTH-1:0] rule_replaced = u_new.wb_fill & u_new.wb_v_q;
  wire [PIN_W-1:0] rule_fill_pin = (look_v && look_idx == push_idx) ? PIN_SPAN : push_pin;
  reg  [DEPTH-1:0] rule_filled_q = {DEPTH{1'b0}};
  reg  [PIN_W-1:0] rule_fill_pin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rule_filled_q <= {DEPTH{1'b0}};
    else rule_filled_q <= u_new.wb_fill;
  end

  always @(posedge clk) rule_fill_pin_q <= rule_fill_pin;

  always @(*) begin
    if (rst_n) begin
      assert (rule_replaced == ((rule_new && rule_full && push_hit) ? rule_lowest : {DEPTH{1'b0}}));
      assert (new_push_drop == (rule_new && rule_full && !(push_hit && rule_expired != {DEPTH{1'b0}})));
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (rule_filled_q[e]) assert (u_new.wb_pin_q[e*PIN_W+:PIN_W] == rule_fill_pin_q);
      end
    end
  end

`else
  // ---------------------------------------------------------------- reference outputs
  wire ref_push_drop;
  wire ref_look_hit;
  wire [ASL_ENT_W-1:0] ref_look_ent;
  wire [ASL_FLT_BANKS-1:0] ref_drain_go;
  wire [ASL_FLT_BANKS-1:0] ref_drain_go_idle;
  wire [ASL_FLT_BANKS-1:0] ref_drain_go_read;
  wire [ROW_W-1:0] ref_drain_row_lo;
  wire [ASL_ENT_W-1:0] ref_drain_ent_lo;
  wire [ROW_W-1:0] ref_drain_row_hi;
  wire [ASL_ENT_W-1:0] ref_drain_ent_hi;
  wire [DEPTH-1:0] ref_wb_v;

`ifdef WBUF_EQUIV_PREV
  // ---------------------------------------------------------------- revision without pins
  // With no lookup valid and no pin count pushed, the pins stay at zero and
  // the revised unit must equal the revision before them on every trace,
  // replacements by a hit's write included.
  asl_flt_wbuf_prev #(
      .ROW_W(ROW_W),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .push_v       (push_v),
      .push_hit     (push_hit),
      .push_idx     (push_idx),
      .push_ent     (push_ent),
      .push_drop    (ref_push_drop),
      .age_now_q    (age_now_q),
      .csr_gap      (csr_gap),
      .look_idx     (look_idx),
      .look_hit     (ref_look_hit),
      .look_ent     (ref_look_ent),
      .look_rd      (look_rd),
      .drain_go     (ref_drain_go),
      .drain_go_idle(ref_drain_go_idle),
      .drain_go_read(ref_drain_go_read),
      .drain_row_lo (ref_drain_row_lo),
      .drain_ent_lo (ref_drain_ent_lo),
      .drain_row_hi (ref_drain_row_hi),
      .drain_ent_hi (ref_drain_ent_hi),
      .wb_v         (ref_wb_v)
  );

  always @(*) begin
    assume (!look_v);
    assume (push_pin == {PIN_W{1'b0}});
    if (rst_n) begin
      assert (u_new.wb_pin_q == {(DEPTH * PIN_W) {1'b0}});
      assert (u_new.wb_expired_q == u_ref.wb_expired_q);
    end
  end

`else
  // ---------------------------------------------------------------- reference revision
  wire [DEPTH*IDX_W-1:0] ref_wb_idx;

  asl_flt_wbuf_ref #(
      .ROW_W(ROW_W),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .push_v       (push_v),
      .push_idx     (push_idx),
      .push_ent     (push_ent),
      .push_drop    (ref_push_drop),
      .look_idx     (look_idx),
      .look_hit     (ref_look_hit),
      .look_ent     (ref_look_ent),
      .look_rd      (look_rd),
      .drain_go     (ref_drain_go),
      .drain_go_idle(ref_drain_go_idle),
      .drain_go_read(ref_drain_go_read),
      .drain_row_lo (ref_drain_row_lo),
      .drain_ent_lo (ref_drain_ent_lo),
      .drain_row_hi (ref_drain_row_hi),
      .drain_ent_hi (ref_drain_ent_hi),
      .wb_v         (ref_wb_v),
      .wb_idx       (ref_wb_idx)
  );

  // The reference has no replacement. A hit's write with a new index at a
  // full buffer that holds an expired slot, by the rule above with its pins
  // and the lookup of the cycle, is assumed away. Every other push, hit or
  // not, is in the proof with free timestamps, gaps, pin counts and
  // lookups.
  always @(*) begin
    assume (!(rule_new && rule_full && push_hit && rule_expired != {DEPTH{1'b0}}));
  end

  // The reference's index view has no port in the revised unit, so it is
  // compared against the revised index storage.
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_view
      always @(*) begin
`ifdef WBUF_EQUIV_SAME_INIT
        assert (u_new.wb_idx_q[entry] == ref_wb_idx[entry*IDX_W+:IDX_W]);
`else
        if (ref_wb_v[entry]) begin
          assert (u_new.wb_idx_q[entry] == ref_wb_idx[entry*IDX_W+:IDX_W]);
        end
`endif
      end
    end
  endgenerate
`endif

  // ---------------------------------------------------------------- power-up storage
  // The index and entry storage has no reset. With WBUF_EQUIV_SAME_INIT the
  // two copies power up with the same contents, as one flop array would, and
  // every output and register is compared in every cycle. Without it the
  // contents start unrelated, and the index and entry of an entry are
  // compared only while it is valid.
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_init
`ifdef WBUF_EQUIV_SAME_INIT
      always @(*) begin
        if (start_q == 2'b11) begin
          assume (u_new.wb_idx_q[entry] == u_ref.wb_idx_q[entry]);
          assume (u_new.wb_ent_q[entry] == u_ref.wb_ent_q[entry]);
        end
      end
`endif
    end
  endgenerate

  // ---------------------------------------------------------------- outputs
  always @(*) begin
    assert (new_push_drop == ref_push_drop);
    assert (new_look_hit == ref_look_hit);
    assert (new_look_ent == ref_look_ent);
    assert (new_drain_go == ref_drain_go);
    assert (new_drain_go_idle == ref_drain_go_idle);
    assert (new_drain_go_read == ref_drain_go_read);
    assert (new_drain_row_lo == ref_drain_row_lo);
    assert (new_drain_ent_lo == ref_drain_ent_lo);
    assert (new_drain_row_hi == ref_drain_row_hi);
    assert (new_drain_ent_hi == ref_drain_ent_hi);
    assert (new_wb_v == ref_wb_v);
  end

  // ---------------------------------------------------------------- state
  always @(*) begin
    assert (u_new.wb_v_q == u_ref.wb_v_q);
  end

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_state
      always @(*) begin
`ifdef WBUF_EQUIV_SAME_INIT
        assert (u_new.wb_idx_q[entry] == u_ref.wb_idx_q[entry]);
        assert (u_new.wb_ent_q[entry] == u_ref.wb_ent_q[entry]);
`else
        if (u_ref.wb_v_q[entry]) begin
          assert (u_new.wb_idx_q[entry] == u_ref.wb_idx_q[entry]);
          assert (u_new.wb_ent_q[entry] == u_ref.wb_ent_q[entry]);
        end
`endif
      end
    end
  endgenerate
`endif

endmodule
