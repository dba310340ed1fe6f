// ============================================================================
// asl_walk_formal.sv : remap walk rule over two nested vectors
// ============================================================================

module asl_walk_formal (
    chk_from,
    chk_vec_one,
    chk_vec_two
);

  // Negative controls, both must fail: 1 replaces the walk by the lowest
  // uplink of the vector, 2 lets V2 hold uplinks that V1 does not.
  parameter CONTROL = 0;

  `include "asl_defs.vh"

  input wire [ASL_UPLINK_W-1:0] chk_from;
  input wire [ASL_UPLINKS-1:0] chk_vec_one;
  input wire [ASL_UPLINKS-1:0] chk_vec_two;

  integer i;
  genvar j;

  // ---------------------------------------------------------------- two walks
  wire [ASL_UPLINK_W-1:0] chk_rtl_one;
  wire [ASL_UPLINK_W-1:0] chk_rtl_two;

  asl_lane_walk u_walk_one (
      .walk_from(chk_from),
      .walk_vec (chk_vec_one),
      .walk_path(chk_rtl_one)
  );

  asl_lane_walk u_walk_two (
      .walk_from(chk_from),
      .walk_vec (chk_vec_two),
      .walk_path(chk_rtl_two)
  );

  // ---------------------------------------------------------------- lowest uplink control
  reg [ASL_UPLINK_W-1:0] chk_low_one;
  reg [ASL_UPLINK_W-1:0] chk_low_two;

  always @(*) begin
    chk_low_one = {ASL_UPLINK_W{1'b0}};
    chk_low_two = {ASL_UPLINK_W{1'b0}};
    for (i = ASL_UPLINKS - 1; i >= 0; i = i - 1) begin
      if (chk_vec_one[i]) chk_low_one = i[ASL_UPLINK_W-1:0];
      if (chk_vec_two[i]) chk_low_two = i[ASL_UPLINK_W-1:0];
    end
  end

  wire [ASL_UPLINK_W-1:0] chk_path_one = CONTROL == 1 ? chk_low_one : chk_rtl_one;
  wire [ASL_UPLINK_W-1:0] chk_path_two = CONTROL == 1 ? chk_low_two : chk_rtl_two;

  // ---------------------------------------------------------------- skipped uplinks
  // Bit j is set when j is in V and lies cyclically in [o, path). The
  // distances wrap at 64, so six-bit differences need no modulo.
  wire [ASL_UPLINK_W-1:0] chk_reach_one = chk_path_one - chk_from;
  wire [ASL_UPLINK_W-1:0] chk_reach_two = chk_path_two - chk_from;
  wire [ ASL_UPLINKS-1:0] chk_skip_one;
  wire [ ASL_UPLINKS-1:0] chk_skip_two;

  generate
    for (j = 0; j < ASL_UPLINKS; j = j + 1) begin : g_skip
      localparam [ASL_UPLINK_W-1:0] INDEX = j;
      wire [ASL_UPLINK_W-1:0] chk_dist = INDEX - chk_from;
      assign chk_skip_one[j] = chk_vec_one[j] && chk_dist < chk_reach_one;
      assign chk_skip_two[j] = chk_vec_two[j] && chk_dist < chk_reach_two;
    end
  endgenerate

  // ---------------------------------------------------------------- properties
  wire chk_any_one = chk_vec_one != {ASL_UPLINKS{1'b0}};
  wire chk_any_two = chk_vec_two != {ASL_UPLINKS{1'b0}};

  always @(*) begin
    if (CONTROL != 2) assume ((chk_vec_two & ~chk_vec_one) == {ASL_UPLINKS{1'b0}});

    a_in_vec : assert (!chk_any_one || chk_vec_one[chk_path_one]);
    a_in_vec_two : assert (!chk_any_two || chk_vec_two[chk_path_two]);
    a_first : assert (chk_skip_one == {ASL_UPLINKS{1'b0}});
    a_first_two : assert (chk_skip_two == {ASL_UPLINKS{1'b0}});
    a_subset : assert (!chk_any_one || !chk_vec_two[chk_path_one] || chk_path_two == chk_path_one);
  end

endmodule
