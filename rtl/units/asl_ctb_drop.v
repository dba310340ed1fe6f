// ============================================================================
// asl_ctb_drop.v : dropped queue writes of one cycle, counted
// ============================================================================

module asl_ctb_drop (
    clk,
    rst_n,
    ctb_queue_drop,
    ctb_drop_count
);

  `include "asl_defs.vh"

  parameter QUEUES = ASL_CTB_BANKS * ASL_CTB_COLS;

  input wire clk;
  input wire rst_n;
  input wire [QUEUES*ASL_LANES-1:0] ctb_queue_drop;
  output wire [2:0] ctb_drop_count;

  // ---------------------------------------------------------------- lane drops
  // Each lane lands in one queue, so a lane bit ORed over the queues counts once.
  reg [ASL_LANES-1:0] ctb_lane_drop;
  reg [2:0] ctb_drop_sum;
  reg [2:0] ctb_drop_q;
  integer queue;
  integer drop_lane;

  always @(*) begin
    ctb_lane_drop = {ASL_LANES{1'b0}};
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      ctb_lane_drop = ctb_lane_drop | ctb_queue_drop[queue*ASL_LANES+:ASL_LANES];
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
