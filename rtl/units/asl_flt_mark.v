// ============================================================================
// asl_flt_mark.v : drop marks, runs and run ages of one lane's store
// ============================================================================

module asl_flt_mark (
    clk,
    rst_n,
    clr,
    age_now_q,
    csr_gap,
    drop,
    drop_hit,
    drop_idx,
    drop_tag,
    drop_ts,
    look_v_s5,
    look_idx_s5,
    look_tag_s5,
    marked,
    run_s8,
    run_age_s8
);

  `include "asl_defs.vh"

  parameter IDX_W = ASL_FLT_INDEX_W;
  parameter MARK_W = ASL_FLT_MARK_W;

  localparam MARKS = 1 << MARK_W;
  localparam KEY_W = 8;
  localparam KEYS = 1 << KEY_W;
  localparam FOLDS = 4;
  localparam FOLD_W = FOLDS * KEY_W;
  localparam AGE_W = ASL_FLT_RUN_AGE_W;
  // timestamps of the last cycles, T(c-1) first
  localparam HIST = 5;

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;

  // dropped write of s16
  input wire drop;
  input wire drop_hit;
  input wire [IDX_W-1:0] drop_idx;
  input wire [ASL_FLT_TAG_W-1:0] drop_tag;
  input wire [ASL_TS_W-1:0] drop_ts;

  // entry state of the descriptor at s5
  input wire look_v_s5;
  input wire [IDX_W-1:0] look_idx_s5;
  input wire [ASL_FLT_TAG_W-1:0] look_tag_s5;

  output wire [MARKS-1:0] marked;
  output reg run_s8;
  output reg [ASL_TS_W-1:0] run_age_s8;

  integer k;

  // ---------------------------------------------------------------- run key
  // H0[30:0] from the index and the tag, folded to one byte with a zero
  // above H0[30]. A narrower index leaves its upper H0 bits at zero.
  function [KEY_W-1:0] mark_key;
    input [IDX_W-1:0] idx;
    input [ASL_FLT_TAG_W-1:0] tag;
    reg [FOLD_W-1:0] hash;
    integer part;
    begin
      hash = {FOLD_W{1'b0}};
      hash[IDX_W-1:0] = idx;
      hash[ASL_H0_TAG_LSB+:ASL_FLT_TAG_W] = tag;
      mark_key = {KEY_W{1'b0}};
      for (part = 0; part < FOLDS; part = part + 1) begin
        mark_key = mark_key ^ hash[part*KEY_W+:KEY_W];
      end
    end
  endfunction

  // ---------------------------------------------------------------- timestamps
  reg  [HIST*ASL_TS_W-1:0] mark_hist_q;
  wire [     ASL_TS_W-1:0] mark_now_last = mark_hist_q[0+:ASL_TS_W];
  wire [     ASL_TS_W-1:0] mark_now_look = mark_hist_q[(HIST-1)*ASL_TS_W+:ASL_TS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_hist_q <= {(HIST * ASL_TS_W) {1'b0}};
    else mark_hist_q <= {mark_hist_q[(HIST-1)*ASL_TS_W-1:0], age_now_q};
  end

  // ---------------------------------------------------------------- roll-over
  // The roll-over is decided a cycle ahead, against the roll time that the
  // next cycle holds, so that the vectors load from a flag rather than from
  // the timestamp compare. The timestamp comes from across the block.
  reg                 mark_roll_q;
  reg  [ASL_TS_W-1:0] mark_roll_ts_q;
  wire [ASL_TS_W-1:0] mark_roll_ts_next = mark_roll_q ? mark_now_last : mark_roll_ts_q;
  wire [ASL_TS_W-1:0] mark_age = age_now_q - mark_roll_ts_next;
  wire                mark_roll_next = ~clr & (mark_age > csr_gap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_roll_q <= 1'b0;
    else mark_roll_q <= mark_roll_next;
  end

  // ---------------------------------------------------------------- vectors
  // Every drop sets the mark of its index, and a hit's drop also sets the
  // run bit of its entry's key. Runs roll over and clear with the marks.
  reg  [ MARKS-1:0] mark_current_q;
  reg  [ MARKS-1:0] mark_previous_q;
  reg  [  KEYS-1:0] mark_run_current_q;
  reg  [  KEYS-1:0] mark_run_previous_q;
  wire [MARK_W-1:0] mark_drop_row = drop_idx[ASL_FLT_BANK_W+:MARK_W];
  wire [ KEY_W-1:0] mark_drop_key = mark_key(drop_idx, drop_tag);
  wire [ MARKS-1:0] mark_set = {{(MARKS - 1) {1'b0}}, drop} << mark_drop_row;
  wire [  KEYS-1:0] mark_run_set = {{(KEYS - 1) {1'b0}}, drop & drop_hit} << mark_drop_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_roll_ts_q      <= {ASL_TS_W{1'b0}};
      mark_current_q      <= {MARKS{1'b0}};
      mark_previous_q     <= {MARKS{1'b0}};
      mark_run_current_q  <= {KEYS{1'b0}};
      mark_run_previous_q <= {KEYS{1'b0}};
    end else if (clr) begin
      mark_roll_ts_q      <= age_now_q;
      mark_current_q      <= {MARKS{1'b0}};
      mark_previous_q     <= {MARKS{1'b0}};
      mark_run_current_q  <= {KEYS{1'b0}};
      mark_run_previous_q <= {KEYS{1'b0}};
    end else if (mark_roll_q) begin
      mark_roll_ts_q      <= mark_now_last;
      mark_current_q      <= mark_set;
      mark_previous_q     <= mark_current_q;
      mark_run_current_q  <= mark_run_set;
      mark_run_previous_q <= mark_run_current_q;
    end else begin
      mark_current_q     <= mark_current_q | mark_set;
      mark_run_current_q <= mark_run_current_q | mark_run_set;
    end
  end

  assign marked = mark_current_q | mark_previous_q;

  // ---------------------------------------------------------------- run times
  // Run times have no reset. One is read only while its key is in a run,
  // and the drop that sets a run bit also writes the run time.
  reg [KEYS*ASL_TS_W-1:0] mark_time_q;

  always @(posedge clk) begin
    for (k = 0; k < KEYS; k = k + 1) begin
      if (mark_run_set[k]) mark_time_q[k*ASL_TS_W+:ASL_TS_W] <= drop_ts;
    end
  end

  // ---------------------------------------------------------------- lookup s5
  // The key comes from the entry state registers, and the selects by key go
  // straight into registers. The parts of the age that need no key are taken
  // from the same cycle: now = T(c-1), the roll time R and the descriptor's
  // own T(t) = T(c-5).
  wire [KEY_W-1:0] mark_look_key = mark_key(look_idx_s5, look_tag_s5);

  reg mark_run_s6;
  reg mark_current_s6;
  reg [ASL_TS_W-1:0] mark_time_s6;
  reg [ASL_TS_W-1:0] mark_roll_s6;
  reg [ASL_TS_W-1:0] mark_since_roll_s6;
  reg [ASL_TS_W-1:0] mark_lag_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_run_s6 <= 1'b0;
    end else begin
      mark_run_s6 <= look_v_s5
          & (mark_run_current_q[mark_look_key] | mark_run_previous_q[mark_look_key]);
    end
  end

  always @(posedge clk) begin
    mark_current_s6    <= mark_run_current_q[mark_look_key];
    mark_time_s6       <= mark_time_q[mark_look_key*ASL_TS_W+:ASL_TS_W];
    mark_roll_s6       <= mark_roll_ts_q;
    mark_since_roll_s6 <= mark_now_last - mark_roll_ts_q;
    mark_lag_s6        <= mark_now_last - mark_now_look;
  end

  // ---------------------------------------------------------------- run age s6
  // now - D in 13 bits. For a key in the current vector it is below 4096
  // quanta, so the 12-bit difference is exact. For a key only in the
  // previous vector, now - R and R - D are each below 4096 and are added.
  wire [ASL_TS_W-1:0] mark_before_roll_s6 = mark_roll_s6 - mark_time_s6;
  wire [AGE_W-1:0] mark_span_s6 = {{(AGE_W - ASL_TS_W) {1'b0}}, mark_since_roll_s6}
      + {{(AGE_W - ASL_TS_W) {1'b0}}, mark_before_roll_s6};
  wire [AGE_W-1:0] mark_span_now_s6 = mark_current_s6
      ? {{(AGE_W - ASL_TS_W) {1'b0}}, mark_span_s6[ASL_TS_W-1:0]} : mark_span_s6;

  reg mark_run_s7;
  reg [AGE_W-1:0] mark_span_s7;
  reg [ASL_TS_W-1:0] mark_lag_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_run_s7 <= 1'b0;
    else mark_run_s7 <= mark_run_s6;
  end

  always @(posedge clk) begin
    mark_span_s7 <= mark_span_now_s6;
    mark_lag_s7  <= mark_lag_s6;
  end

  // ---------------------------------------------------------------- run age s7
  // r = (now - D) - (now - T), saturated to the width of a timestamp
  wire [AGE_W-1:0] mark_age_s7 = mark_span_s7 - {{(AGE_W - ASL_TS_W) {1'b0}}, mark_lag_s7};
  wire mark_over_s7 = |mark_age_s7[AGE_W-1:ASL_TS_W];
  wire [ASL_TS_W-1:0] mark_age_sat_s7 = mark_over_s7 ? {ASL_TS_W{1'b1}} : mark_age_s7[ASL_TS_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s8     <= 1'b0;
      run_age_s8 <= {ASL_TS_W{1'b0}};
    end else begin
      run_s8     <= mark_run_s7;
      run_age_s8 <= {ASL_TS_W{mark_run_s7}} & mark_age_sat_s7;
    end
  end

endmodule
