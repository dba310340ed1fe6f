// ============================================================================
// asl_lane_run.v : run age tests of the lane fallback
// ============================================================================

module asl_lane_run (
    clk,
    stage_en,
    fallback_s8,
    run_s8,
    run_age_s8,
    ts_s9,
    low_s9,
    low_g_s9,
    keep_s14,
    hold_s14
);

  `include "asl_defs.vh"

  parameter ADAPT = 1;

  input wire clk;
  input wire [13:8] stage_en;

  // fallback, run flag and run age from the flowlet unit
  input wire fallback_s8;
  input wire run_s8;
  input wire [ASL_TS_W-1:0] run_age_s8;

  // T and the GAP and G window low ends from the lane's delay line
  input wire [ASL_TS_W-1:0] ts_s9;
  input wire [ASL_TS_W-1:0] low_s9;
  input wire [ASL_TS_W-1:0] low_g_s9;

  // fallback start kept within G and held within GAP through its run
  output wire keep_s14;
  output wire hold_s14;

  // ---------------------------------------------------------------- stage s9 registers
  // The run age crosses from the flowlet unit into a register before any
  // logic. It is only read beside a set run flag.
  reg run_armed_s9;
  reg [ASL_TS_W-1:0] run_age_s9;

  always @(posedge clk) begin
    if (stage_en[8]) begin
      run_armed_s9 <= fallback_s8 & run_s8;
      run_age_s9   <= run_age_s8;
    end
  end

  // ---------------------------------------------------------------- stage s9 compares
  // G and GAP are taken back from their window low ends. Neither exceeds
  // 3072, so a run age saturated at 4095 still compares above both.
  wire [ASL_TS_W-1:0] run_gap_s9 = ts_s9 - low_s9;
  wire [ASL_TS_W-1:0] run_own_s9 = ADAPT ? ts_s9 - low_g_s9 : run_gap_s9;

  wire run_keep_s9 = run_armed_s9 & (run_age_s9 <= run_own_s9);
  wire run_hold_s9 = run_armed_s9 & (run_age_s9 <= run_gap_s9);

  // ---------------------------------------------------------------- stages s10 to s14
  wire [1:0] run_bits_s14;

  asl_lane_delay #(
      .WIDTH (2),
      .STAGES(5)
  ) u_delay_bits_s14 (
      .clk     (clk),
      .stage_en(stage_en[13:9]),
      .data_in ({run_keep_s9, run_hold_s9}),
      .data_out(run_bits_s14)
  );

  assign keep_s14 = run_bits_s14[1];
  assign hold_s14 = run_bits_s14[0];

endmodule
