// ============================================================================
// asl_lane_walk.v : first standing uplink from the remap start
// ============================================================================

module asl_lane_walk (
    walk_from,
    walk_vec,
    walk_path
);

  `include "asl_defs.vh"

  input wire [ASL_UPLINK_W-1:0] walk_from;
  input wire [ASL_UPLINKS-1:0] walk_vec;
  output reg [ASL_UPLINK_W-1:0] walk_path;

  integer i;

  // ---------------------------------------------------------------- upper part
  wire [ASL_UPLINKS-1:0] walk_upper = walk_vec & ({ASL_UPLINKS{1'b1}} << walk_from);

  // ---------------------------------------------------------------- lowest set bits
  reg [ASL_UPLINK_W-1:0] walk_low_upper;
  reg [ASL_UPLINK_W-1:0] walk_low_all;

  always @(*) begin
    walk_low_upper = {ASL_UPLINK_W{1'b0}};
    walk_low_all   = {ASL_UPLINK_W{1'b0}};
    for (i = ASL_UPLINKS - 1; i >= 0; i = i - 1) begin
      if (walk_upper[i]) walk_low_upper = i[ASL_UPLINK_W-1:0];
      if (walk_vec[i]) walk_low_all = i[ASL_UPLINK_W-1:0];
    end
    walk_path = |walk_upper ? walk_low_upper : walk_low_all;
  end

endmodule
