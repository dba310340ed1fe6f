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
    flt_v_s16,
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
    flt_st_s5,
    flt_st_s15,
    lane_index_s3,
    flt_cover_s8,
    flt_mark_q,
    flt_marked,
    flt_settled,
    flt_run_s8,
    flt_run_age_s8,
    lane_wr_hit_s16,
    lane_wr_ts_s16,
    age_now_q,
    mark_previous,
    mark_current,
    run_previous,
    run_current,
    run_time,
    wb_idx,
    wb_pin,
    wb_expired_q,
    wb_push_match,
    wb_fill,
    csr_gap,
    sw_clear_age,
    sw_limit
);

  `include "asl_defs.vh"

  parameter ROW_W = ASL_FLT_ROW_W;
  parameter WB_DEPTH = 16;
  parameter FLIGHT = 12;
  parameter MARK_W = ASL_FLT_MARK_W;
  parameter PIN_W = 4;

  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam BANKS = ASL_FLT_BANKS;
  localparam MARKS = 1 << MARK_W;
  localparam KEY_W = 8;
  localparam KEYS = 1 << KEY_W;
  localparam ABS_W = 32;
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
  input logic flt_v_s16;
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
  input logic [ASL_ENT_DATA_W-1:0] flt_st_s5;
  input logic [ASL_ENT_DATA_W-1:0] flt_st_s15;
  input logic [IDX_W-1:0] lane_index_s3;
  input logic flt_cover_s8;
  input logic [8:4] flt_mark_q;
  input logic [MARKS-1:0] flt_marked;
  input logic flt_settled;
  input logic flt_run_s8;
  input logic [ASL_TS_W-1:0] flt_run_age_s8;
  input logic lane_wr_hit_s16;
  input logic [ASL_TS_W-1:0] lane_wr_ts_s16;
  input logic [ASL_TS_W-1:0] age_now_q;
  input logic [MARKS-1:0] mark_previous;
  input logic [MARKS-1:0] mark_current;
  input logic [KEYS-1:0] run_previous;
  input logic [KEYS-1:0] run_current;
  input logic [KEYS*ASL_TS_W-1:0] run_time;
  input logic [IDX_W-1:0] wb_idx[0:WB_DEPTH-1];
  input logic [WB_DEPTH*PIN_W-1:0] wb_pin;
  input logic [WB_DEPTH-1:0] wb_expired_q;
  input logic [WB_DEPTH-1:0] wb_push_match;
  input logic [WB_DEPTH-1:0] wb_fill;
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

  // Youngest tracked lookup of idx from s3 to s16, as the cycles it stays in
  // flight after this one (13 for s3 down to 0 for s16), or -1 for none.
  function automatic int lookup_left(input logic [IDX_W-1:0] idx, input logic with_s3);
    int left;
    left = -1;
    if (flt_v_s16 && flt_wr_idx_s16 == idx) left = 0;
    for (int k = FLIGHT - 1; k >= 0; k--) begin
      if (flt_v_q[k+4] && flt_fl_idx[k*IDX_W+:IDX_W] == idx) left = FLIGHT - k;
    end
    if (with_s3 && lane_flt_valid_s3 && lane_index_s3 == idx) left = FLIGHT + 1;
    return left;
  endfunction

  // run key of section 5.11 from an index and a tag
  function automatic logic [KEY_W-1:0] run_key(input logic [IDX_W-1:0] idx,
                                               input logic [ASL_FLT_TAG_W-1:0] tag);
    logic [30:0] h0;
    h0 = '0;
    h0[IDX_W-1:0] = idx;
    h0[30:ASL_H0_TAG_LSB] = tag;
    return h0[7:0] ^ h0[15:8] ^ h0[23:16] ^ {1'b0, h0[30:24]};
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

  // ---------------------------------------------------------------- slot expiry
  // A held slot is expired when its flag from the cycle before is set and
  // no tracked lookup of its index is between s3 and s16. Its pin count is
  // the cycles left to the youngest of those from s4 on. A push with a new
  // index at a full buffer replaces the lowest expired slot when it is a
  // hit's write and is dropped otherwise.
  logic [WB_DEPTH-1:0] sva_slot_expired;
  logic [WB_DEPTH-1:0] sva_pin_ok;
  logic sva_push_new;
  logic sva_full;
  int sva_left;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      sva_slot_expired[e] = flt_wb_v[e] && wb_expired_q[e] && lookup_left(wb_idx[e], 1'b1) < 0;
      sva_left = lookup_left(wb_idx[e], 1'b0);
      sva_pin_ok[e] = !flt_wb_v[e] || int'(wb_pin[e*PIN_W+:PIN_W]) == sva_left + 1;
    end
  end

  assign sva_push_new = flt_wr_v_s16 && !age_clr_en && wb_push_match == '0;
  assign sva_full     = &flt_wb_v;

  a_pin_count :
  assert property (@(posedge clk) disable iff (!rst_n) &sva_pin_ok);

  a_replace_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_fill & flt_wb_v) == ((sva_push_new && sva_full && lane_wr_hit_s16)
      ? (sva_slot_expired & (~sva_slot_expired + 1'b1)) : '0));

  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_drop == (sva_push_new && sva_full && !(lane_wr_hit_s16 && sva_slot_expired != '0)));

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

  // ---------------------------------------------------------------- roll-over
  // Roll time and roll-over from the timestamp and GAP of the cycle before,
  // and the exact next state of the mark and run vectors. A hit's drop sets
  // the run bit of its entry's key, and every drop the mark of its index.
  logic [ASL_TS_W-1:0] sva_now_last_q;
  logic [ASL_TS_W-1:0] sva_gap_last_q;
  logic [ASL_TS_W-1:0] sva_roll_ts_q;
  logic sva_started_q;
  logic sva_roll;
  logic [KEY_W-1:0] sva_drop_key;
  logic [MARKS-1:0] sva_mark_set;
  logic [KEYS-1:0] sva_run_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_started_q  <= 1'b0;
      sva_now_last_q <= '0;
      sva_gap_last_q <= '0;
      sva_roll_ts_q  <= '0;
    end else begin
      sva_started_q  <= 1'b1;
      sva_now_last_q <= age_now_q;
      sva_gap_last_q <= csr_gap;
      if (age_clr_en) sva_roll_ts_q <= age_now_q;
      else if (sva_roll) sva_roll_ts_q <= sva_now_last_q;
    end
  end

  assign sva_roll = sva_started_q && !age_clr_en
      && ASL_TS_W'(sva_now_last_q - sva_roll_ts_q) > sva_gap_last_q;
  assign sva_drop_key = run_key(flt_wr_idx_s16, flt_wr_data_s16[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W]);
  assign sva_mark_set = MARKS'(flt_drop) << flt_wr_idx_s16[ASL_FLT_BANK_W+:MARK_W];
  assign sva_run_set = KEYS'(flt_drop && lane_wr_hit_s16) << sva_drop_key;

  logic [MARKS-1:0] sva_mark_previous_q;
  logic [MARKS-1:0] sva_mark_current_q;
  logic [KEYS-1:0] sva_run_previous_q;
  logic [KEYS-1:0] sva_run_current_q;
  logic sva_vectors_q;

  always_ff @(posedge clk) begin
    sva_vectors_q       <= !age_clr_en;
    sva_mark_previous_q <= sva_roll ? mark_current : mark_previous;
    sva_mark_current_q  <= sva_roll ? sva_mark_set : mark_current | sva_mark_set;
    sva_run_previous_q  <= sva_roll ? run_current : run_previous;
    sva_run_current_q   <= sva_roll ? sva_run_set : run_current | sva_run_set;
  end

  a_mark_vectors :
  assert property (@(posedge clk) disable iff (!rst_n) sva_started_q && sva_vectors_q |->
      mark_previous == sva_mark_previous_q && mark_current == sva_mark_current_q);

  a_run_vectors :
  assert property (@(posedge clk) disable iff (!rst_n) sva_started_q && sva_vectors_q |->
      run_previous == sva_run_previous_q && run_current == sva_run_current_q);

  a_runs_empty_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sva_started_q && !sva_vectors_q |->
      run_current == '0 && run_previous == '0);

  // ---------------------------------------------------------------- run times
  // A hit's drop writes the descriptor's T as the run time of its key, and
  // nothing else changes a run time.
  logic [KEYS*ASL_TS_W-1:0] sva_run_time_q;

  always_ff @(posedge clk) begin
    for (int key = 0; key < KEYS; key++) begin
      sva_run_time_q[key*ASL_TS_W+:ASL_TS_W] <= sva_run_set[key] ? lane_wr_ts_s16
          : run_time[key*ASL_TS_W+:ASL_TS_W];
    end
  end

  a_run_time :
  assert property (@(posedge clk) disable iff (!rst_n) sva_started_q |-> run_time == sva_run_time_q);

  // ---------------------------------------------------------------- run age
  // Timestamps and run times unwrapped into a count of quanta that does not
  // wrap. The lookup of s5 takes the key of its entry state and the run bits
  // and times of that cycle, and r = T(t) - D is due at s8, exact below 8192
  // and shown saturated at 4095.
  localparam LOOK = 5;

  logic [ABS_W-1:0] sva_abs_q;
  logic [ABS_W-1:0] sva_abs;
  logic [ABS_W-1:0] sva_abs_hist_q[1:LOOK];
  logic [ABS_W-1:0] sva_time_abs_q[KEYS];
  logic [KEY_W-1:0] sva_look_key;
  logic sva_look_run;
  logic [ABS_W-1:0] sva_look_age;
  logic sva_run_q[LOOK+1:8];
  logic [ABS_W-1:0] sva_age_q[LOOK+1:8];

  assign sva_abs = sva_abs_q + ABS_W'(ASL_TS_W'(age_now_q - sva_now_last_q));
  assign sva_look_key = run_key(
      flt_fl_idx[(LOOK-4)*IDX_W+:IDX_W], flt_st_s5[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W]
  );
  assign sva_look_run = flt_v_q[LOOK] && (run_current[sva_look_key] || run_previous[sva_look_key]);
  assign sva_look_age = sva_abs_hist_q[LOOK] - sva_time_abs_q[sva_look_key];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_abs_q <= '0;
      for (int stage = 1; stage <= LOOK; stage++) sva_abs_hist_q[stage] <= '0;
      for (int stage = LOOK + 1; stage <= 8; stage++) sva_run_q[stage] <= 1'b0;
    end else begin
      sva_abs_q <= sva_abs;
      sva_abs_hist_q[1] <= sva_abs;
      for (int stage = 2; stage <= LOOK; stage++) sva_abs_hist_q[stage] <= sva_abs_hist_q[stage-1];
      sva_run_q[LOOK+1] <= sva_look_run;
      for (int stage = LOOK + 2; stage <= 8; stage++) sva_run_q[stage] <= sva_run_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (flt_drop && lane_wr_hit_s16) begin
      sva_time_abs_q[sva_drop_key] <= sva_abs - ABS_W'(ASL_TS_W'(age_now_q - lane_wr_ts_s16));
    end
    sva_age_q[LOOK+1] <= sva_look_age;
    for (int stage = LOOK + 2; stage <= 8; stage++) sva_age_q[stage] <= sva_age_q[stage-1];
  end

  a_run_age_range :
  assert property (@(posedge clk) disable iff (!rst_n) sva_look_run |-> sva_look_age < 8192);

  a_run_s8 :
  assert property (@(posedge clk) disable iff (!rst_n) flt_run_s8 == sva_run_q[8]);

  a_run_age_s8 :
  assert property (@(posedge clk) disable iff (!rst_n) sva_run_q[8] |->
      flt_run_age_s8 == (sva_age_q[8] > TS_MAX ? ASL_TS_W'(TS_MAX) : ASL_TS_W'(sva_age_q[8])));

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
  assert property (@(posedge clk) disable iff (!rst_n) flt_marked != '0 |-> ##2 !flt_settled [* 8]);

endmodule

bind asl_flt asl_flt_sva #(
    .ROW_W   (ROW_W),
    .WB_DEPTH(WB_DEPTH),
    .FLIGHT  (FLIGHT),
    .MARK_W  (MARK_W),
    .PIN_W   (PIN_W)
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
    .flt_v_s16        (flt_v_s16),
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
    .flt_st_s5        (flt_st_q[LOOK_RUN]),
    .flt_st_s15       (flt_st_q[LAST]),
    .lane_index_s3    (lane_index_s3),
    .flt_cover_s8     (flt_cover_s8),
    .flt_mark_q       (flt_mark_q),
    .flt_marked       (flt_marked),
    .flt_settled      (flt_settled),
    .flt_run_s8       (flt_run_s8),
    .flt_run_age_s8   (flt_run_age_s8),
    .lane_wr_hit_s16  (lane_wr_hit_s16),
    .lane_wr_ts_s16   (lane_wr_ts_s16),
    .age_now_q        (age_now_q),
    .mark_previous    (u_mark.mark_previous_q),
    .mark_current     (u_mark.mark_current_q),
    .run_previous     (u_mark.mark_run_previous_q),
    .run_current      (u_mark.mark_run_current_q),
    .run_time         (u_mark.mark_time_q),
    .wb_idx           (u_wbuf.wb_idx_q),
    .wb_pin           (u_wbuf.wb_pin_q),
    .wb_expired_q     (u_wbuf.wb_expired_q),
    .wb_push_match    (u_wbuf.wb_push_match),
    .wb_fill          (u_wbuf.wb_fill),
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
    look_v,
    look_idx,
    wb_v_q,
    wb_idx_q,
    wb_ent_q,
    wb_expired_q,
    wb_pin_q,
    wb_push_match,
    wb_fill
);

  `include "asl_defs.vh"

  parameter ROW_W = ASL_FLT_ROW_W;
  parameter DEPTH = 16;
  parameter PIN_W = 4;
  parameter [PIN_W-1:0] PIN_SPAN = 13;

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
  input logic look_v;
  input logic [IDX_W-1:0] look_idx;
  input logic [DEPTH-1:0] wb_v_q;
  input logic [IDX_W-1:0] wb_idx_q[0:DEPTH-1];
  input logic [ASL_ENT_W-1:0] wb_ent_q[0:DEPTH-1];
  input logic [DEPTH-1:0] wb_expired_q;
  input logic [DEPTH*PIN_W-1:0] wb_pin_q;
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
  // index at a full buffer replaces, and it takes the lowest expired slot. A
  // slot is not expired while its pin count runs or the lookup of the cycle
  // has its index.
  logic [DEPTH-1:0] sva_expired;
  logic [DEPTH-1:0] sva_replaced;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      sva_expired[slot] = wb_v_q[slot] && wb_expired_q[slot] && wb_pin_q[slot*PIN_W+:PIN_W] == '0
          && !(look_v && wb_idx_q[slot] == look_idx);
    end
  end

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

  a_drop_no_expired :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_drop |-> push_v && !(push_hit && sva_expired != '0));

  generate
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_pin
      a_pin_span :
      assert property (@(posedge clk) disable iff (!rst_n) wb_pin_q[slot*PIN_W+:PIN_W] <= PIN_SPAN);
    end
  endgenerate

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
    .ROW_W   (ROW_W),
    .DEPTH   (DEPTH),
    .PIN_W   (PIN_W),
    .PIN_SPAN(PIN_SPAN)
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
    .look_v       (look_v),
    .look_idx     (look_idx),
    .wb_v_q       (wb_v_q),
    .wb_idx_q     (wb_idx_q),
    .wb_ent_q     (wb_ent_q),
    .wb_expired_q (wb_expired_q),
    .wb_pin_q     (wb_pin_q),
    .wb_push_match(wb_push_match),
    .wb_fill      (wb_fill)
);
