// ============================================================================
// asl_lane_delay.v : enabled delay line for lane stage data
// ============================================================================

module asl_lane_delay (
    clk,
    stage_en,
    data_in,
    data_out
);

  parameter WIDTH = 1;
  parameter STAGES = 1;

  input wire clk;
  input wire [STAGES-1:0] stage_en;
  input wire [WIDTH-1:0] data_in;
  output wire [WIDTH-1:0] data_out;

  // ---------------------------------------------------------------- stages
  // Data only, so no reset. Each stage loads when the descriptor ahead of it
  // is valid and holds otherwise.
  reg [WIDTH-1:0] stage_q[0:STAGES-1];
  integer stage;

  always @(posedge clk) begin
    if (stage_en[0]) stage_q[0] <= data_in;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      if (stage_en[stage]) stage_q[stage] <= stage_q[stage-1];
    end
  end

  assign data_out = stage_q[STAGES-1];

endmodule
