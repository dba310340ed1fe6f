// ============================================================================
// asl_flt_mark.v : drop marks and run times of one lane's store
// ============================================================================

module asl_flt_mark (
    clk,
    rst_n,
    clr,
    age_now_q,
    csr_gap,
    drop,
    drop_hit,
    drop_row,
    drop_ts,
    look_row,
    look_run,
    marked,
    running
);

  `include "asl_defs.vh"

  parameter MARK_W = ASL_FLT_MARK_W;

  localparam MARKS = 1 << MARK_W;

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire drop;
  input wire drop_hit;
  input wire [MARK_W-1:0] drop_row;
  input wire [ASL_TS_W-1:0] drop_ts;
  input wire [MARK_W-1:0] look_row;
  output wire [ASL_TS_W-1:0] look_run;
  output wire [MARKS-1:0] marked;
  output wire [MARKS-1:0] running;

  // ---------------------------------------------------------------- roll-over
  // The roll-over is decided a cycle ahead, against the roll time that the
  // next cycle holds, so that the vectors load from a flag rather than from
  // the timestamp compare. The timestamp comes from across the block.
  reg                 mark_roll_q;
  reg  [ASL_TS_W-1:0] mark_roll_ts_q;
  reg  [ASL_TS_W-1:0] mark_now_last_q;
  wire [ASL_TS_W-1:0] mark_roll_ts_next = mark_roll_q ? mark_now_last_q : mark_roll_ts_q;
  wire [ASL_TS_W-1:0] mark_age = age_now_q - mark_roll_ts_next;
  wire                mark_roll_next = ~clr & (mark_age > csr_gap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_roll_q     <= 1'b0;
      mark_now_last_q <= {ASL_TS_W{1'b0}};
    end else begin
      mark_roll_q     <= mark_roll_next;
      mark_now_last_q <= age_now_q;
    end
  end

  // ---------------------------------------------------------------- vectors
  // Every drop sets a mark, and a hit's drop also sets a run bit. The run
  // vectors roll over and clear with the marks.
  reg  [   MARKS-1:0] mark_current_q;
  reg  [   MARKS-1:0] mark_previous_q;
  reg  [   MARKS-1:0] mark_run_current_q;
  reg  [   MARKS-1:0] mark_run_previous_q;
  wire [   MARKS-1:0] mark_set = {{(MARKS - 1) {1'b0}}, drop} << drop_row;
  wire [   MARKS-1:0] mark_run_set = {{(MARKS - 1) {1'b0}}, drop & drop_hit} << drop_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_roll_ts_q      <= {ASL_TS_W{1'b0}};
      mark_current_q      <= {MARKS{1'b0}};
      mark_previous_q     <= {MARKS{1'b0}};
      mark_run_current_q  <= {MARKS{1'b0}};
      mark_run_previous_q <= {MARKS{1'b0}};
    end else if (clr) begin
      mark_roll_ts_q      <= age_now_q;
      mark_current_q      <= {MARKS{1'b0}};
      mark_previous_q     <= {MARKS{1'b0}};
      mark_run_current_q  <= {MARKS{1'b0}};
      mark_run_previous_q <= {MARKS{1'b0}};
    end else if (mark_roll_q) begin
      mark_roll_ts_q      <= mark_now_last_q;
      mark_current_q      <= mark_set;
      mark_previous_q     <= mark_current_q;
      mark_run_current_q  <= mark_run_set;
      mark_run_previous_q <= mark_run_current_q;
    end else begin
      mark_current_q     <= mark_current_q | mark_set;
      mark_run_current_q <= mark_run_current_q | mark_run_set;
    end
  end

  assign marked  = mark_current_q | mark_previous_q;
  assign running = mark_run_current_q | mark_run_previous_q;

  // ---------------------------------------------------------------- run times
  // Run times have no reset. A run time is read only while its bit is in a
  // run, and the drop that starts a run also writes its run time.
  reg [MARKS*ASL_TS_W-1:0] mark_run_q;

  genvar m;
  generate
    for (m = 0; m < MARKS; m = m + 1) begin : g_run
      always @(posedge clk) begin
        if (mark_run_set[m] & ~running[m]) mark_run_q[m*ASL_TS_W+:ASL_TS_W] <= drop_ts;
      end
    end
  endgenerate

  assign look_run = mark_run_q[look_row*ASL_TS_W+:ASL_TS_W];

endmodule
