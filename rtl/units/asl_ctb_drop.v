// ============================================================================
// asl_ctb_drop.v : dropped queue writes of one cycle, counted
// ============================================================================

module asl_ctb_drop (
    clk,
    rst_n,
    ctb_bank_drop_q,
    ctb_drop_count
);

  `include "asl_defs.vh"

  parameter BANKS = ASL_CTB_BANKS;

  input wire clk;
  input wire rst_n;
  input wire [BANKS*ASL_LANES-1:0] ctb_bank_drop_q;
  output wire [2:0] ctb_drop_count;

  // ---------------------------------------------------------------- lane drops
  // Each lane lands in one queue, so a lane bit ORed over the banks counts once.
  reg [ASL_LANES-1:0] ctb_lane_drop;
  reg [2:0] ctb_drop_sum;
  reg [2:0] ctb_drop_q;
  integer drop_bank;
  integer drop_lane;

  always @(*) begin
    ctb_lane_drop = {ASL_LANES{1'b0}};
    for (drop_bank = 0; drop_bank < BANKS; drop_bank = drop_bank + 1) begin
      ctb_lane_drop = ctb_lane_drop | ctb_bank_drop_q[drop_bank*ASL_LANES+:ASL_LANES];
    end
    ctb_drop_sum = 3'd0;
    for (drop_lane = 0; drop_lane < ASL_LANES; drop_lane = drop_lane + 1) begin
      ctb_drop_sum = ctb_drop_sum + {2'd0, ctb_lane_drop[drop_lane]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctb_drop_q <= 3'd0;
    else ctb_drop_q <= ctb_drop_sum;
  end

  assign ctb_drop_count = ctb_drop_q;

endmodule
