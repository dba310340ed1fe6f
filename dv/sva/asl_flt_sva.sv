// ============================================================================
// asl_flt_sva.sv : bound assertions for the flowlet store
// ============================================================================

module asl_flt_sva (
    clk,
    rst_n,
    lane_flt_valid_s3,
    lane_wr_v_s16,
    age_clr_en,
    age_clr_bank,
    flt_v_q,
    flt_dep_q,
    flt_fsel_s4,
    flt_lane_rd,
    flt_drain_go,
    flt_sw_ce,
    flt_sw_we,
    flt_sw_row,
    flt_bank_we,
    flt_wb_v,
    flt_drop,
    flt_wr_v_s16,
    flt_wr_idx_s16,
    flt_bc_hit,
    flt_match_s7,
    flt_match_s14,
    flt_match_s15,
    flt_wr_data_s16,
    flt_fl_idx,
    flt_perr_s4,
    flt_rd_s4,
    flt_entry_s7,
    flt_entry_s8,
    flt_entry_s14,
    flt_st_s15,
    lane_index_s3,
    flt_cover_s8,
    flt_mark_q,
    flt_marked,
    flt_running,
    flt_run_bit_q,
    flt_settled,
    flt_mark_ts_s8,
    flt_run_s8,
    lane_wr_hit_s16,
    lane_wr_ts_s16,
    mark_run,
    csr_gap,
    sw_clear_age,
    sw_limit
);

  `include "asl_defs.vh"

  parameter ROW_W = ASL_FLT_ROW_W;
  parameter WB_DEPTH = 16;
  parameter FLIGHT = 12;
  parameter MARK_W = ASL_FLT_MARK_W;

  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam BANKS = ASL_FLT_BANKS;
  localparam MARKS = 1 << MARK_W;
  localparam [ASL_TS_W:0] CLEAR_MIN = ASL_FLT_CLEAR_MIN;
  localparam [ASL_TS_W:0] TS_MAX = (1 << ASL_TS_W) - 1;

  input logic clk;
  input logic rst_n;
  input logic lane_flt_valid_s3;
  input logic lane_wr_v_s16;
  input logic age_clr_en;
  input logic [BANKS-1:0] age_clr_bank;
  input logic [FLIGHT+3:4] flt_bc_hit;
  input logic flt_match_s7;
  input logic flt_match_s14;
  input logic flt_match_s15;
  input logic [ASL_ENT_DATA_W-1:0] flt_wr_data_s16;
  input logic [FLIGHT+3:4] flt_v_q;
  input logic [8:4] flt_dep_q;
  input logic [FLIGHT+3:4] flt_fsel_s4;
  input logic [BANKS-1:0] flt_lane_rd;
  input logic [BANKS-1:0] flt_drain_go;
  input logic [BANKS-1:0] flt_sw_ce;
  input logic [BANKS-1:0] flt_sw_we;
  input logic [BANKS*ROW_W-1:0] flt_sw_row;
  input logic [BANKS-1:0] flt_bank_we;
  input logic [WB_DEPTH-1:0] flt_wb_v;
  input logic flt_drop;
  input logic flt_wr_v_s16;
  input logic [IDX_W-1:0] flt_wr_idx_s16;
  input logic [FLIGHT*IDX_W-1:0] flt_fl_idx;
  input logic flt_perr_s4;
  input logic flt_rd_s4;
  input logic [ASL_ENT_DATA_W-1:0] flt_entry_s7;
  input logic [ASL_ENT_DATA_W-1:0] flt_entry_s8;
  input logic [ASL_ENT_DATA_W-1:0] flt_entry_s14;
  input logic [ASL_ENT_DATA_W-1:0] flt_st_s15;
  input logic [IDX_W-1:0] lane_index_s3;
  input logic flt_cover_s8;
  input logic [8:4] flt_mark_q;
  input logic [MARKS-1:0] flt_marked;
  input logic [MARKS-1:0] flt_running;
  input logic [8:4] flt_run_bit_q;
  input logic flt_settled;
  input logic [ASL_TS_W-1:0] flt_mark_ts_s8;
  input logic flt_run_s8;
  input logic lane_wr_hit_s16;
  input logic [ASL_TS_W-1:0] lane_wr_ts_s16;
  input logic [MARKS*ASL_TS_W-1:0] mark_run;
  input logic [ASL_TS_W-1:0] csr_gap;
  input logic [ASL_TS_W-1:0] sw_clear_age;
  input logic [ASL_TS_W-1:0] sw_limit;

  // ---------------------------------------------------------------- helpers
  // A slot may hold the index of a sweep write, so only the descriptors in
  // flight and the write register count here.
  function automatic logic pending(input logic [IDX_W-1:0] idx);
    logic hit;
    hit = flt_wr_v_s16 && flt_wr_idx_s16 == idx;
    for (int k = 0; k < FLIGHT; k++) begin
      if (flt_v_q[k+4] && flt_fl_idx[k*IDX_W+:IDX_W] == idx) hit = 1'b1;
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------- lane contract
  a_no_lookup_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) age_clr_en |-> !lane_flt_valid_s3);

  a_clr_bank_copies :
  assert property (@(posedge clk) disable iff (!rst_n) age_clr_bank == {BANKS{age_clr_en}});

  // The registered match flags, taken with the lane's write valid, are the
  // broadcast compares of the stages that the lane forwards to.
  a_match_s7 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flt_match_s7 && lane_wr_v_s16) == flt_bc_hit[7]);

  a_match_s14 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flt_match_s14 && lane_wr_v_s16) == flt_bc_hit[14]);

  a_match_s15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flt_match_s15 && lane_wr_v_s16) == flt_bc_hit[FLIGHT+3]);

  // The views that the lane forms from the flags are what s8 and s15 load
  // at the next edge.
  a_ahead_s7 :
  assert property (@(posedge clk) disable iff (!rst_n) flt_v_q[7] |=> flt_entry_s8 == $past(
      flt_bc_hit[7] ? flt_wr_data_s16 : flt_entry_s7
  ));

  a_ahead_s14 :
  assert property (@(posedge clk) disable iff (!rst_n) flt_v_q[14] |=> flt_st_s15 == $past(
      flt_bc_hit[14] ? flt_wr_data_s16 : flt_entry_s14
  ));

  a_write_is_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) lane_wr_v_s16 |-> $past(flt_v_q[FLIGHT+3]));

  // ---------------------------------------------------------------- forwarding
  a_fsel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(flt_fsel_s4));

  a_perr_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n) flt_perr_s4 |-> flt_rd_s4);

  // ---------------------------------------------------------------- bank ports
  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {age_clr_en, flt_lane_rd[b], flt_drain_go[b], flt_sw_ce[b]}
      ));

      // A sweep write never lands on an entry that a descriptor in flight or
      // the write register still holds.
      a_sweep_not_pending :
      assert property (@(posedge clk) disable iff (!rst_n) flt_sw_we[b] |-> !pending(
          {flt_sw_row[b*ROW_W+:ROW_W], 3'(b)}
      ));
    end
  endgenerate

  a_clear_all_banks :
  assert property (@(posedge clk) disable iff (!rst_n) age_clr_en |-> &flt_bank_we);

  // ---------------------------------------------------------------- write buffer
  // in-flight state out of reset: no descriptor and no dependence
  a_flight_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> flt_v_q == '0 && flt_dep_q == '0);

  a_dep_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (flt_dep_q & ~flt_v_q[8:4]) == '0);

  a_wb_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) flt_drop |-> &flt_wb_v);

  a_wr_hit_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n) lane_wr_hit_s16 |-> lane_wr_v_s16);

  a_wb_empty_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(age_clr_en) |-> flt_wb_v == '0);

  // ---------------------------------------------------------------- cover and marks
  // The descriptor of s8 pushes eight cycles later.
  a_covered_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) flt_v_q[8] && flt_cover_s8 |-> ##8 !flt_drop);

  logic [MARK_W-1:0] sva_drop_mark_q;
  logic sva_look_mark_q;

  always_ff @(posedge clk) begin
    sva_drop_mark_q <= flt_wr_idx_s16[ASL_FLT_BANK_W+:MARK_W];
    sva_look_mark_q <= flt_marked[lane_index_s3[ASL_FLT_BANK_W+:MARK_W]];
  end

  a_drop_sets_mark :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      flt_drop
  ) |-> flt_marked[sva_drop_mark_q]);

  a_mark_read_s4 :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lane_flt_valid_s3
  ) |-> flt_mark_q[4] == sva_look_mark_q);

  a_marks_empty_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(age_clr_en) |-> flt_marked == '0);

  a_mark_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (flt_mark_q & ~flt_v_q[8:4]) == '0);

  // ---------------------------------------------------------------- runs
  // A hit's drop sets the run bit of its index. Run bits set nothing else,
  // roll over with the marks, and so never stand without their mark.
  logic [MARKS-1:0] sva_run_set_vec_q;
  logic sva_look_running_q;

  always_ff @(posedge clk) begin
    sva_run_set_vec_q <= MARKS'(flt_drop && lane_wr_hit_s16) << flt_wr_idx_s16[ASL_FLT_BANK_W+:MARK_W];
    sva_look_running_q <= flt_running[lane_index_s3[ASL_FLT_BANK_W+:MARK_W]];
  end

  a_run_implies_mark :
  assert property (@(posedge clk) disable iff (!rst_n) (flt_running & ~flt_marked) == '0);

  a_hit_drop_sets_run :
  assert property (@(posedge clk) disable iff (!rst_n) (sva_run_set_vec_q & ~flt_running) == '0);

  a_run_only_by_hit_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (flt_running & ~$past(
      flt_running
  ) & ~sva_run_set_vec_q) == '0);

  a_runs_empty_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(age_clr_en) |-> flt_running == '0);

  a_run_read_s4 :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lane_flt_valid_s3
  ) |-> flt_run_bit_q[4] == sva_look_running_q);

  a_run_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (flt_run_bit_q & ~flt_v_q[8:4]) == '0);

  a_run_s8 :
  assert property (@(posedge clk) disable iff (!rst_n) flt_run_s8 == flt_run_bit_q[8]);

  a_run_s8_marked :
  assert property (@(posedge clk) disable iff (!rst_n) flt_run_s8 |-> flt_mark_q[8]);

  // ---------------------------------------------------------------- run times
  // The first dropped hit write of a run writes the descriptor's T as the
  // run time. No other event changes a run time.
  logic sva_run_start_q;
  logic [ASL_TS_W-1:0] sva_drop_ts_q;

  always_ff @(posedge clk) begin
    sva_run_start_q <= flt_drop && lane_wr_hit_s16
        && !flt_running[flt_wr_idx_s16[ASL_FLT_BANK_W+:MARK_W]];
    sva_drop_ts_q <= lane_wr_ts_s16;
  end

  a_run_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_run_start_q |-> mark_run[sva_drop_mark_q*ASL_TS_W+:ASL_TS_W] == sva_drop_ts_q);

  a_run_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !sva_run_start_q |-> mark_run == $past(
      mark_run
  ));

  // The run time reaching s8 is the one of the lookup index as it stood in
  // the run read cycle, whenever the index is in a run.
  logic [ASL_TS_W-1:0] sva_look_run_q[4:8];

  always_ff @(posedge clk) begin
    sva_look_run_q[4] <= mark_run[lane_index_s3[ASL_FLT_BANK_W+:MARK_W]*ASL_TS_W+:ASL_TS_W];
    for (int stage = 5; stage <= 8; stage++) sva_look_run_q[stage] <= sva_look_run_q[stage-1];
  end

  a_run_read_s8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_run_s8 |-> flt_mark_ts_s8 == sva_look_run_q[8]);

  // ---------------------------------------------------------------- sweeper age
  // The clear age is max(GAP, 2047) and the pass limit (4095 - A) / 2,
  // formed here one bit wider than in the sweeper.
  logic [ASL_TS_W:0] sva_gap;
  logic [ASL_TS_W:0] sva_clear_age;

  assign sva_gap       = {1'b0, csr_gap};
  assign sva_clear_age = sva_gap > CLEAR_MIN ? sva_gap : CLEAR_MIN;

  a_clear_age :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, sw_clear_age} == sva_clear_age);

  a_pass_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, sw_limit} == (TS_MAX - sva_clear_age) >> 1);

  // ---------------------------------------------------------------- settled
  // A mark shown in cycle m keeps the lane unsettled in cycles m+1 to m+8.
  // The flag is that of the previous cycle, so it is low from m+2 to m+9.
  a_marked_unsettled :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_marked != '0 |-> ##2 !flt_settled [* 8]);

endmodule

bind asl_flt asl_flt_sva #(
    .ROW_W   (ROW_W),
    .WB_DEPTH(WB_DEPTH),
    .FLIGHT  (FLIGHT),
    .MARK_W  (MARK_W)
) u_flt_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_flt_valid_s3(lane_flt_valid_s3),
    .lane_wr_v_s16    (lane_wr_v_s16),
    .age_clr_en       (age_clr_en),
    .age_clr_bank     (age_clr_bank),
    .flt_bc_hit       (flt_bc_hit),
    .flt_match_s7     (flt_match_s7),
    .flt_match_s14    (flt_match_s14),
    .flt_match_s15    (flt_match_s15),
    .flt_wr_data_s16  (flt_wr_data_s16),
    .flt_v_q          (flt_v_q),
    .flt_dep_q        (flt_dep_q),
    .flt_fsel_s4      (flt_fsel_s4),
    .flt_lane_rd      (flt_lane_rd),
    .flt_drain_go     (flt_drain_go),
    .flt_sw_ce        (flt_sw_ce),
    .flt_sw_we        (flt_sw_we),
    .flt_sw_row       (flt_sw_row),
    .flt_bank_we      (flt_bank_we),
    .flt_wb_v         (flt_wb_v),
    .flt_drop         (flt_drop),
    .flt_wr_v_s16     (flt_wr_v_s16),
    .flt_wr_idx_s16   (flt_wr_idx_s16),
    .flt_fl_idx       (flt_fl_idx),
    .flt_perr_s4      (flt_perr_s4),
    .flt_rd_s4        (flt_rd_s4),
    .flt_entry_s7     (flt_entry_s7),
    .flt_entry_s8     (flt_entry_s8),
    .flt_entry_s14    (flt_entry_s14),
    .flt_st_s15       (flt_st_q[LAST]),
    .lane_index_s3    (lane_index_s3),
    .flt_cover_s8     (flt_cover_s8),
    .flt_mark_q       (flt_mark_q),
    .flt_marked       (flt_marked),
    .flt_running      (flt_running),
    .flt_run_bit_q    (flt_run_bit_q),
    .flt_settled      (flt_settled),
    .flt_mark_ts_s8   (flt_mark_ts_s8),
    .flt_run_s8       (flt_run_s8),
    .lane_wr_hit_s16  (lane_wr_hit_s16),
    .lane_wr_ts_s16   (lane_wr_ts_s16),
    .mark_run         (u_mark.mark_run_q),
    .csr_gap          (csr_gap),
    .sw_clear_age     (u_sweep.sw_clear_age),
    .sw_limit         (u_sweep.sw_limit)
);

// ============================================================================
// Write buffer slots, expiry and replacement
// ============================================================================

module asl_flt_wbuf_sva (
    clk,
    rst_n,
    flush,
    push_v,
    push_hit,
    push_idx,
    push_drop,
    age_now_q,
    csr_gap,
    wb_v_q,
    wb_idx_q,
    wb_ent_q,
    wb_expired_q,
    wb_push_match,
    wb_fill
);

  `include "asl_defs.vh"

  parameter ROW_W = ASL_FLT_ROW_W;
  parameter DEPTH = 16;

  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic push_v;
  input logic push_hit;
  input logic [IDX_W-1:0] push_idx;
  input logic push_drop;
  input logic [ASL_TS_W-1:0] age_now_q;
  input logic [ASL_TS_W-1:0] csr_gap;
  input logic [DEPTH-1:0] wb_v_q;
  input logic [IDX_W-1:0] wb_idx_q[0:DEPTH-1];
  input logic [ASL_ENT_W-1:0] wb_ent_q[0:DEPTH-1];
  input logic [DEPTH-1:0] wb_expired_q;
  input logic [DEPTH-1:0] wb_push_match;
  input logic [DEPTH-1:0] wb_fill;

  // ---------------------------------------------------------------- slots
  function automatic logic shared_index();
    logic shared;
    shared = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        if (wb_v_q[i] && wb_v_q[j] && wb_idx_q[i] == wb_idx_q[j]) shared = 1'b1;
      end
    end
    return shared;
  endfunction

  a_slots_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_index());

  // ---------------------------------------------------------------- replacement
  // A held slot that a push fills is replaced. Only a hit's write with a new
  // index at a full buffer replaces, and it takes the lowest expired slot.
  logic [DEPTH-1:0] sva_expired;
  logic [DEPTH-1:0] sva_replaced;

  assign sva_expired  = wb_v_q & wb_expired_q;
  assign sva_replaced = wb_fill & wb_v_q;

  a_replace_only_hit :
  assert property (@(posedge clk) disable iff (!rst_n) sva_replaced != '0 |-> push_v && push_hit);

  a_replace_full_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_replaced != '0 |-> &wb_v_q && wb_push_match == '0);

  a_replace_expired :
  assert property (@(posedge clk) disable iff (!rst_n) (sva_replaced & ~sva_expired) == '0);

  a_replace_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_replaced != '0 |-> sva_replaced == (sva_expired & (~sva_expired + 1'b1)));

  a_hit_takes_expired :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_v && push_hit && sva_expired != '0 |-> !push_drop);

  // ---------------------------------------------------------------- expiry
  // A held slot is expired when it was held in the cycle before, no push
  // merged into it or replaced it then, and its entry was older than GAP.
  generate
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
      logic sva_old_q;
      logic sva_held_q;
      logic sva_merged_q;
      logic sva_flush_q;
      logic [IDX_W-1:0] sva_idx_q;

      always_ff @(posedge clk) begin
        sva_old_q    <= 12'(age_now_q - wb_ent_q[slot][ASL_ENT_TS_LSB+:ASL_TS_W]) > csr_gap;
        sva_held_q   <= wb_v_q[slot];
        sva_merged_q <= push_v && wb_v_q[slot] && wb_idx_q[slot] == push_idx;
        sva_flush_q  <= flush;
        sva_idx_q    <= wb_idx_q[slot];
      end

      a_expiry :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && wb_v_q[slot] |-> wb_expired_q[slot] == (sva_held_q && !sva_merged_q && !sva_flush_q &&
                                                   wb_idx_q[slot] == sva_idx_q && sva_old_q));
    end
  endgenerate

endmodule

bind asl_flt_wbuf asl_flt_wbuf_sva #(
    .ROW_W(ROW_W),
    .DEPTH(DEPTH)
) u_wbuf_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .push_v       (push_v),
    .push_hit     (push_hit),
    .push_idx     (push_idx),
    .push_drop    (push_drop),
    .age_now_q    (age_now_q),
    .csr_gap      (csr_gap),
    .wb_v_q       (wb_v_q),
    .wb_idx_q     (wb_idx_q),
    .wb_ent_q     (wb_ent_q),
    .wb_expired_q (wb_expired_q),
    .wb_push_match(wb_push_match),
    .wb_fill      (wb_fill)
);
