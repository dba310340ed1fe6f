// ============================================================================
// asl_walk_formal.sv : remap path held while the lane is not settled
// ============================================================================

module asl_walk_formal (
    clk,
    chk_settled,
    chk_snap
);

  // Negative controls: 1 walks over the live vector L, 2 also takes the
  // start from L in place of BM. Both must fail.
  parameter CONTROL = 0;

  `include "asl_defs.vh"

  localparam PATHS = 16;
  localparam PATH_W = $clog2(PATHS);
  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * ASL_WEIGHT_MAX + 1);
  localparam VEC_W = PATHS * ASL_WEIGHT_W;
  localparam STAGES = 6;

  input wire clk;
  input wire chk_settled;
  input wire [PATHS-1:0] chk_snap;

  // ---------------------------------------------------------------- descriptor
  // Every cycle carries the same flow: members, slot member, dividend and
  // weights are free constants.
  (* anyconst *) reg [PATHS-1:0] chk_members;
  (* anyconst *) reg [PATH_W-1:0] chk_slot_member;
  (* anyconst *) reg [ASL_DIV_W-1:0] chk_div;
  (* anyconst *) reg [VEC_W-1:0] chk_weight;

  integer m;

  always @(*) begin
    for (m = 0; m < PATHS; m = m + 1)
    assume (chk_weight[m*ASL_WEIGHT_W+:ASL_WEIGHT_W] != {ASL_WEIGHT_W{1'b0}});
    assume (chk_members[chk_slot_member]);
  end

  // ---------------------------------------------------------------- base and standing vectors
  // Both start from any value.
  reg  [PATHS-1:0] chk_base_q;
  reg  [PATHS-1:0] chk_stand_q;
  wire [PATHS-1:0] chk_base = chk_settled ? chk_snap : chk_base_q;
  wire [PATHS-1:0] chk_stand = chk_settled ? chk_snap : chk_stand_q & chk_snap;

  always @(posedge clk) begin
    chk_base_q  <= chk_base;
    chk_stand_q <= chk_stand;
  end

  // ---------------------------------------------------------------- s9 to s14 carry
  reg [PATHS-1:0] chk_bm_q[9:14];
  reg [PATHS-1:0] chk_um_q[9:14];
  reg [PATHS-1:0] chk_live_q[9:14];
  reg chk_settled_q[9:14];
  reg [STAGES:0] chk_primed = {(STAGES + 1) {1'b0}};
  integer s;

  always @(posedge clk) begin
    chk_primed       <= {chk_primed[STAGES-1:0], 1'b1};
    chk_bm_q[9]      <= chk_base & chk_members;
    chk_um_q[9]      <= chk_stand & chk_members;
    chk_live_q[9]    <= chk_snap & chk_members;
    chk_settled_q[9] <= chk_settled;
    for (s = 10; s <= 14; s = s + 1) begin
      chk_bm_q[s]      <= chk_bm_q[s-1];
      chk_um_q[s]      <= chk_um_q[s-1];
      chk_live_q[s]    <= chk_live_q[s-1];
      chk_settled_q[s] <= chk_settled_q[s-1];
    end
  end

  // ---------------------------------------------------------------- remap start
  wire [PATHS-1:0] chk_divide_s10 = CONTROL == 2 ? chk_live_q[10] : chk_bm_q[10];
  wire [PATHS-1:0] chk_divide_s14 = CONTROL == 2 ? chk_live_q[14] : chk_bm_q[14];
  wire [SUM_W-1:0] chg_wsum_s11;
  wire [BLOCKS*BSUM_W-1:0] chg_bsum_s11;
  wire [SUM_W:0] chg_part_s14;
  wire [PATH_W-1:0] chg_path_s14;
  wire chg_found_s14;

  asl_chg_wsum #(
      .PATHS(PATHS)
  ) u_wsum (
      .clk           (clk),
      .chg_live_s10  (chk_divide_s10),
      .chg_weight_s10(chk_weight),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_bsum_s11  (chg_bsum_s11)
  );

  asl_chg_mod #(
      .PATHS(PATHS)
  ) u_mod (
      .clk         (clk),
      .chg_div_s11 (chk_div),
      .chg_wsum_s11(chg_wsum_s11),
      .chg_part_s14(chg_part_s14)
  );

  asl_chg_wsel #(
      .PATHS(PATHS)
  ) u_wsel (
      .clk           (clk),
      .chg_bsum_s11  (chg_bsum_s11),
      .chg_wsum_s11  (chg_wsum_s11),
      .chg_live_s14  (chk_divide_s14),
      .chg_weight_s14(chk_weight),
      .chg_part_s14  (chg_part_s14),
      .chg_path_s14  (chg_path_s14),
      .chg_found_s14 (chg_found_s14)
  );

  // ---------------------------------------------------------------- walk
  wire [PATHS-1:0] chk_um_s14 = chk_um_q[14];
  wire [PATHS-1:0] chk_live_s14 = chk_live_q[14];
  wire [PATH_W-1:0] chk_start_s14 = chg_found_s14 ? chg_path_s14 : chk_slot_member;
  wire [PATHS-1:0] chk_walk_vec_s14 =
      CONTROL != 0 || chk_um_s14 == {PATHS{1'b0}} ? chk_live_s14 : chk_um_s14;
  wire [ASL_UPLINK_W-1:0] chk_walk_path_s14;

  asl_lane_walk u_walk (
      .walk_from({{(ASL_UPLINK_W - PATH_W) {1'b0}}, chk_start_s14}),
      .walk_vec ({{(ASL_UPLINKS - PATHS) {1'b0}}, chk_walk_vec_s14}),
      .walk_path(chk_walk_path_s14)
  );

  // ---------------------------------------------------------------- hash path
  wire chk_hash_s14 = chk_um_s14[chk_slot_member];
  wire chk_found_path_s14 = chk_hash_s14 | (chk_live_s14 != {PATHS{1'b0}});
  wire [PATH_W-1:0] chk_path_s14 = chk_hash_s14 ? chk_slot_member : chk_walk_path_s14[PATH_W-1:0];

  // ---------------------------------------------------------------- previous descriptor
  reg chk_prev_found_q;
  reg chk_prev_hash_q;
  reg [PATH_W-1:0] chk_prev_path_q;

  always @(posedge clk) begin
    chk_prev_found_q <= chk_found_path_s14;
    chk_prev_hash_q  <= chk_hash_s14;
    chk_prev_path_q  <= chk_path_s14;
  end

  // ---------------------------------------------------------------- properties
  // A descriptor of an unsettled cycle whose predecessor's path is still up
  // and whose UM is not empty takes the same path, of the same kind.
  wire chk_held_s14 = chk_primed[STAGES] && chk_prev_found_q && !chk_settled_q[14]
      && chk_live_s14[chk_prev_path_q] && chk_um_s14 != {PATHS{1'b0}};

  always @(*) begin
    a_walk_in_range : assert (!chk_primed[STAGES] || chk_walk_path_s14 < PATHS
                              || chk_walk_vec_s14 == {PATHS{1'b0}});
    a_path_held : assert (!chk_held_s14 || chk_found_path_s14 && chk_path_s14 == chk_prev_path_q
                          && chk_hash_s14 == chk_prev_hash_q);
  end

endmodule
