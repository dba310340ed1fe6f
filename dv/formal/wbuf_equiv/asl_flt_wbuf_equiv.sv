// ============================================================================
// asl_flt_wbuf_equiv.sv : write buffer against its reference revision
// ============================================================================

module asl_flt_wbuf_equiv (
    clk,
    rst_n,
    flush,
    push_v,
    push_hit,
    push_idx,
    push_ent,
    age_now_q,
    csr_gap,
    look_idx,
    look_rd
);

  `include "asl_defs.vh"

  localparam ROW_W = ASL_FLT_ROW_W;
  localparam DEPTH = 16;
  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;

  genvar entry;
  integer e;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire push_v;
  input wire push_hit;
  input wire [IDX_W-1:0] push_idx;
  input wire [ASL_ENT_W-1:0] push_ent;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [IDX_W-1:0] look_idx;
  input wire look_rd;

  // ---------------------------------------------------------------- reset
  // Reset is held over the first two clock edges and is free after them.
  reg [1:0] start_q = 2'b11;

  always @(posedge clk) start_q <= {start_q[0], 1'b0};

  always @(*) begin
    if (start_q != 2'b00) assume (!rst_n);
  end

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
  wire [DEPTH*IDX_W-1:0] ref_wb_idx;

  // ---------------------------------------------------------------- revised outputs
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

  // ---------------------------------------------------------------- reference revision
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

  // ---------------------------------------------------------------- revised unit
  asl_flt_wbuf #(
      .ROW_W(ROW_W),
      .DEPTH(DEPTH)
  ) u_new (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .push_v       (push_v),
      .push_hit     (push_hit),
      .push_idx     (push_idx),
      .push_ent     (push_ent),
      .push_drop    (new_push_drop),
      .age_now_q    (age_now_q),
      .csr_gap      (csr_gap),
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

  // ---------------------------------------------------------------- no replacement
  // The revised unit lets a hit's write with a new index take an expired
  // slot of a full buffer, where the reference drops it. That case is
  // assumed away, so the proof covers every other push, hit or not, with
  // free timestamps and gaps. The expiry flags are the revised unit's own.
  reg [DEPTH-1:0] ref_at_push;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      ref_at_push[e] = u_ref.wb_v_q[e] && u_ref.wb_idx_q[e] == push_idx;
    end
    assume (!(push_v && push_hit && ref_at_push == {DEPTH{1'b0}} && &u_ref.wb_v_q
        && |(u_new.wb_v_q & u_new.wb_expired_q)));
  end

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

endmodule
