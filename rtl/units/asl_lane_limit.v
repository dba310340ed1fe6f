// ============================================================================
// asl_lane_limit.v : own and other age limits of the lane
// ============================================================================

module asl_lane_limit (
    clk,
    stage_en,
    run_s8,
    run_ts_s8,
    low_s8,
    ts_s9,
    low_g_s9,
    ts_s13,
    low_keep_s14,
    wrap_keep_s14,
    low_held_s14,
    wrap_held_s14
);

  `include "asl_defs.vh"

  parameter ADAPT = 1;

  localparam SUM_W = ASL_TS_W + 1;
  localparam [ASL_TS_W-1:0] CLEAR_MIN = ASL_FLT_CLEAR_MIN;

  input wire clk;
  input wire [13:8] stage_en;

  // run flag and run time of the lookup index, GAP window low end
  input wire run_s8;
  input wire [ASL_TS_W-1:0] run_ts_s8;
  input wire [ASL_TS_W-1:0] low_s8;

  // T and the G window low end from the lane's delay line
  input wire [ASL_TS_W-1:0] ts_s9;
  input wire [ASL_TS_W-1:0] low_g_s9;
  input wire [ASL_TS_W-1:0] ts_s13;

  // windows of the own and the other limit
  output reg [ASL_TS_W-1:0] low_keep_s14;
  output reg wrap_keep_s14;
  output reg [ASL_TS_W-1:0] low_held_s14;
  output reg wrap_held_s14;

  // ---------------------------------------------------------------- stage s9 run age
  // The run time crosses from the flowlet unit into a register before any
  // logic. An index that is not in a run takes a run age of zero, which
  // leaves the limits at G and GAP, and its run time is never used. G and
  // GAP are taken back from their window low ends, so they need not ride
  // from s4.
  reg limit_run_s9;
  reg [ASL_TS_W-1:0] limit_run_ts_s9;
  reg [ASL_TS_W-1:0] limit_low_s9;

  always @(posedge clk) begin
    if (stage_en[8]) begin
      limit_run_s9    <= run_s8;
      limit_run_ts_s9 <= run_ts_s8;
      limit_low_s9    <= low_s8;
    end
  end

  wire [ASL_TS_W-1:0] limit_run_age_s9 = limit_run_s9 ? ts_s9 - limit_run_ts_s9 : {ASL_TS_W{1'b0}};
  wire [ASL_TS_W-1:0] limit_gap_s9 = ts_s9 - limit_low_s9;
  wire [ASL_TS_W-1:0] limit_own_gap_s9 = ADAPT ? ts_s9 - low_g_s9 : limit_gap_s9;

  // ---------------------------------------------------------------- stage s10 sums
  reg  [ASL_TS_W-1:0] limit_run_age_s10;
  reg  [ASL_TS_W-1:0] limit_gap_s10;
  reg  [ASL_TS_W-1:0] limit_own_gap_s10;

  always @(posedge clk) begin
    if (stage_en[9]) begin
      limit_run_age_s10 <= limit_run_age_s9;
      limit_gap_s10     <= limit_gap_s9;
      limit_own_gap_s10 <= limit_own_gap_s9;
    end
  end

  wire [SUM_W-1:0] limit_sum_keep_s10 = {1'b0, limit_run_age_s10} + {1'b0, limit_own_gap_s10};
  wire [SUM_W-1:0] limit_sum_held_s10 = {1'b0, limit_run_age_s10} + {1'b0, limit_gap_s10};
  wire [ASL_TS_W-1:0] limit_clear_age_s10 = limit_gap_s10 > CLEAR_MIN ? limit_gap_s10 : CLEAR_MIN;

  // ---------------------------------------------------------------- stage s11 clear age cap
  reg [SUM_W-1:0] limit_sum_keep_s11;
  reg [SUM_W-1:0] limit_sum_held_s11;
  reg [ASL_TS_W-1:0] limit_clear_age_s11;

  always @(posedge clk) begin
    if (stage_en[10]) begin
      limit_sum_keep_s11  <= limit_sum_keep_s10;
      limit_sum_held_s11  <= limit_sum_held_s10;
      limit_clear_age_s11 <= limit_clear_age_s10;
    end
  end

  wire [ASL_TS_W-1:0] limit_keep_s11 = limit_sum_keep_s11 > {1'b0, limit_clear_age_s11}
      ? limit_clear_age_s11 : limit_sum_keep_s11[ASL_TS_W-1:0];
  wire [ASL_TS_W-1:0] limit_held_s11 = limit_sum_held_s11 > {1'b0, limit_clear_age_s11}
      ? limit_clear_age_s11 : limit_sum_held_s11[ASL_TS_W-1:0];

  // ---------------------------------------------------------------- stages s12 and s13
  reg [ASL_TS_W-1:0] limit_keep_s12;
  reg [ASL_TS_W-1:0] limit_held_s12;
  reg [ASL_TS_W-1:0] limit_keep_s13;
  reg [ASL_TS_W-1:0] limit_held_s13;

  always @(posedge clk) begin
    if (stage_en[11]) begin
      limit_keep_s12 <= limit_keep_s11;
      limit_held_s12 <= limit_held_s11;
    end
    if (stage_en[12]) begin
      limit_keep_s13 <= limit_keep_s12;
      limit_held_s13 <= limit_held_s12;
    end
  end

  // The borrow out of T - limit is the wrap flag.
  wire [ASL_TS_W:0] limit_low_keep_s13 = {1'b0, ts_s13} - {1'b0, limit_keep_s13};
  wire [ASL_TS_W:0] limit_low_held_s13 = {1'b0, ts_s13} - {1'b0, limit_held_s13};

  // ---------------------------------------------------------------- stage s14 windows
  always @(posedge clk) begin
    if (stage_en[13]) begin
      low_keep_s14  <= limit_low_keep_s13[ASL_TS_W-1:0];
      wrap_keep_s14 <= limit_low_keep_s13[ASL_TS_W];
      low_held_s14  <= limit_low_held_s13[ASL_TS_W-1:0];
      wrap_held_s14 <= limit_low_held_s13[ASL_TS_W];
    end
  end

endmodule
