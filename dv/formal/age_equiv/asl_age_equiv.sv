// ============================================================================
// asl_age_equiv.sv : timebase unit against its reference revision
// ============================================================================

module asl_age_equiv (
    clk,
    rst_n,
    csr_clk_period,
    csr_quantum,
    csr_gap,
    csr_age_period,
    csr_flush,
    csr_stamp_shift,
    csr_skew_window
);

  `include "asl_defs.vh"

  localparam STAGES = ASL_LATENCY;
  localparam EDGE_W = 5;
  localparam [EDGE_W-1:0] EDGE_LAST = STAGES;
  localparam [ASL_SKEW_WINDOW_W-1:0] WIN_CNT_TOP = {ASL_SKEW_WINDOW_W{1'b1}};

  genvar stage;

  input wire clk;
  input wire rst_n;
  input wire [ASL_PERIOD_W-1:0] csr_clk_period;
  input wire [ASL_QUANT_W-1:0] csr_quantum;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [ASL_AGE_PERIOD_W-1:0] csr_age_period;
  input wire csr_flush;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire [ASL_SKEW_WINDOW_W-1:0] csr_skew_window;

  // ---------------------------------------------------------------- reset
  // Reset is held over the first two clock edges and is free after them.
  reg [1:0] start_q = 2'b11;

  always @(posedge clk) start_q <= {start_q[0], 1'b0};

  always @(*) begin
    if (start_q != 2'b00) assume (!rst_n);
  end

  // ---------------------------------------------------------------- register range
  // SKEW_WINDOW holds 1 to 65535 and refuses a write of 0.
  always @(*) begin
    assume (csr_skew_window != {ASL_SKEW_WINDOW_W{1'b0}});
  end

  // ---------------------------------------------------------------- reference outputs
  wire [ASL_TS_W-1:0] ref_now_q;
  wire ref_init_busy;
  wire ref_window;
  wire ref_seed_load;
  wire ref_clr_en;
  wire [ASL_FLT_ROW_W-1:0] ref_clr_row;
  wire [ASL_LANES-1:0] ref_clr_lane;
  wire [ASL_LANES*ASL_FLT_BANKS-1:0] ref_clr_bank;
  wire [ASL_LANES*ASL_FLT_ROW_W-1:0] ref_clr_lane_row;
  wire [ASL_RMT_STAMP_W-1:0] ref_rmt_epoch;
  wire ref_ev_init_done;
  wire [ASL_STAMP_W-1:0] ref_stamp;
  wire [ASL_STAMP_W-1:0] ref_dec_stamp;
  wire ref_win_step;
  wire [ASL_SKEW_WNUM_W-1:0] ref_win_num;
  wire ref_tbl_clear;

  // ---------------------------------------------------------------- revised outputs
  wire [ASL_TS_W-1:0] new_now_q;
  wire new_init_busy;
  wire new_window;
  wire new_seed_load;
  wire new_clr_en;
  wire [ASL_FLT_ROW_W-1:0] new_clr_row;
  wire [ASL_LANES-1:0] new_clr_lane;
  wire [ASL_LANES*ASL_FLT_BANKS-1:0] new_clr_bank;
  wire [ASL_LANES*ASL_FLT_ROW_W-1:0] new_clr_lane_row;
  wire [ASL_RMT_STAMP_W-1:0] new_rmt_epoch;
  wire new_ev_init_done;
  wire [ASL_STAMP_W-1:0] new_stamp;
  wire [ASL_STAMP_W-1:0] new_dec_stamp;
  wire new_win_step;
  wire [ASL_SKEW_WNUM_W-1:0] new_win_num;
  wire new_tbl_clear;

  // ---------------------------------------------------------------- reference revision
  asl_age_ref u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_clk_period  (csr_clk_period),
      .csr_quantum     (csr_quantum),
      .csr_gap         (csr_gap),
      .csr_age_period  (csr_age_period),
      .csr_flush       (csr_flush),
      .csr_stamp_shift (csr_stamp_shift),
      .csr_skew_window (csr_skew_window),
      .age_now_q       (ref_now_q),
      .age_init_busy   (ref_init_busy),
      .age_window      (ref_window),
      .age_seed_load   (ref_seed_load),
      .age_clr_en      (ref_clr_en),
      .age_clr_row     (ref_clr_row),
      .age_clr_lane    (ref_clr_lane),
      .age_clr_bank    (ref_clr_bank),
      .age_clr_lane_row(ref_clr_lane_row),
      .age_rmt_epoch   (ref_rmt_epoch),
      .age_ev_init_done(ref_ev_init_done),
      .age_stamp       (ref_stamp),
      .age_dec_stamp   (ref_dec_stamp),
      .age_win_step    (ref_win_step),
      .age_win_num     (ref_win_num),
      .age_tbl_clear   (ref_tbl_clear)
  );

  // ---------------------------------------------------------------- revised unit
  asl_age u_new (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_clk_period  (csr_clk_period),
      .csr_quantum     (csr_quantum),
      .csr_gap         (csr_gap),
      .csr_age_period  (csr_age_period),
      .csr_flush       (csr_flush),
      .csr_stamp_shift (csr_stamp_shift),
      .csr_skew_window (csr_skew_window),
      .age_now_q       (new_now_q),
      .age_init_busy   (new_init_busy),
      .age_window      (new_window),
      .age_seed_load   (new_seed_load),
      .age_clr_en      (new_clr_en),
      .age_clr_row     (new_clr_row),
      .age_clr_lane    (new_clr_lane),
      .age_clr_bank    (new_clr_bank),
      .age_clr_lane_row(new_clr_lane_row),
      .age_rmt_epoch   (new_rmt_epoch),
      .age_ev_init_done(new_ev_init_done),
      .age_stamp       (new_stamp),
      .age_dec_stamp   (new_dec_stamp),
      .age_win_step    (new_win_step),
      .age_win_num     (new_win_num),
      .age_tbl_clear   (new_tbl_clear)
  );

  // ---------------------------------------------------------------- stamp delay line
  // The decision stamp delay line has no reset. With AGE_EQUIV_SAME_INIT
  // the two copies power up with the same contents and every stage is
  // compared in every cycle. Without it the contents start unrelated, and
  // stage k is compared from the k-th clock edge on, so age_dec_stamp is
  // compared from edge 16.
  reg [EDGE_W-1:0] edges_q = {EDGE_W{1'b0}};

  always @(posedge clk) begin
    if (edges_q != EDGE_LAST) edges_q <= edges_q + 1'b1;
  end

  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
`ifdef AGE_EQUIV_SAME_INIT
      always @(*) begin
        if (start_q == 2'b11) begin
          assume (u_new.age_dec_stamp_q[stage] == u_ref.age_dec_stamp_q[stage]);
        end
      end
`endif
`ifndef AGE_EQUIV_OUTPUTS_ONLY
      always @(*) begin
`ifdef AGE_EQUIV_SAME_INIT
        assert (u_new.age_dec_stamp_q[stage] == u_ref.age_dec_stamp_q[stage]);
`else
        if (edges_q >= stage) begin
          assert (u_new.age_dec_stamp_q[stage] == u_ref.age_dec_stamp_q[stage]);
        end
`endif
      end
`endif
    end
  endgenerate

  // ---------------------------------------------------------------- outputs
  always @(*) begin
    assert (new_now_q == ref_now_q);
    assert (new_init_busy == ref_init_busy);
    assert (new_window == ref_window);
    assert (new_seed_load == ref_seed_load);
    assert (new_clr_en == ref_clr_en);
    assert (new_clr_row == ref_clr_row);
    assert (new_clr_lane == ref_clr_lane);
    assert (new_clr_bank == ref_clr_bank);
    assert (new_clr_lane_row == ref_clr_lane_row);
    assert (new_rmt_epoch == ref_rmt_epoch);
    assert (new_ev_init_done == ref_ev_init_done);
    assert (new_stamp == ref_stamp);
    assert (new_win_step == ref_win_step);
    assert (new_win_num == ref_win_num);
    assert (new_tbl_clear == ref_tbl_clear);
`ifdef AGE_EQUIV_SAME_INIT
    assert (new_dec_stamp == ref_dec_stamp);
`else
    if (edges_q == EDGE_LAST) assert (new_dec_stamp == ref_dec_stamp);
`endif
  end

  // ---------------------------------------------------------------- state
  // The window tick count of the revision is the reference count plus one.
  // The reference count stays below 65535 because it only advances below
  // SKEW_WINDOW - 1, so the revised count never wraps to 0.
`ifndef AGE_EQUIV_OUTPUTS_ONLY
  always @(*) begin
    assert (edges_q <= EDGE_LAST);
    assert (u_ref.age_win_cnt_q != WIN_CNT_TOP);
    assert (u_new.age_win_cnt_q == u_ref.age_win_cnt_q + 1'b1);
    assert (u_new.age_win_num_q == u_ref.age_win_num_q);
    assert (u_new.age_time_q == u_ref.age_time_q);
    assert (u_new.age_quant_q == u_ref.age_quant_q);
    assert (u_new.age_start_q == u_ref.age_start_q);
    assert (u_new.age_step_q == u_ref.age_step_q);
    assert (u_new.age_busy_q == u_ref.age_busy_q);
    assert (u_new.age_done_q == u_ref.age_done_q);
    assert (u_new.age_clr_en_q == u_ref.age_clr_en_q);
    assert (u_new.age_clr_row_q == u_ref.age_clr_row_q);
    assert (u_new.age_clr_lane_q == u_ref.age_clr_lane_q);
    assert (u_new.age_clr_bank_q == u_ref.age_clr_bank_q);
    assert (u_new.age_clr_lane_row_q == u_ref.age_clr_lane_row_q);
    assert (u_new.age_win_q == u_ref.age_win_q);
    assert (u_new.age_win_t0_q == u_ref.age_win_t0_q);
    assert (u_new.age_tick_cnt_q == u_ref.age_tick_cnt_q);
    assert (u_new.age_epoch_q == u_ref.age_epoch_q);
  end
`endif

endmodule
