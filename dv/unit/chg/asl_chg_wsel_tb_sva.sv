// ============================================================================
// asl_chg_wsel_tb_sva.sv : bound checker of the weighted remap chain
// ============================================================================

module asl_chg_wsel_tb_sva (
    clk,
    chg_live_s11,
    chg_weight_s11,
    chg_div_s11,
    chg_wsum_s11,
    chg_bsum_s11,
    chg_part_s14,
    chg_live_s14,
    chg_weight_s14,
    chg_sel_part_s14,
    chg_path_s14,
    chg_found_s14
);

  parameter PATHS = 64;

  `include "asl_defs.vh"

  localparam PATH_W = $clog2(PATHS);
  localparam SUM_W = $clog2(PATHS * ASL_WEIGHT_MAX + 1);
  localparam BLOCK = PATHS >= 8 ? 8 : PATHS;
  localparam BLOCKS = PATHS / BLOCK;
  localparam BSUM_W = $clog2(BLOCK * ASL_WEIGHT_MAX + 1);
  localparam VEC_W = PATHS * ASL_WEIGHT_W;

  input wire clk;
  input wire [PATHS-1:0] chg_live_s11;
  input wire [VEC_W-1:0] chg_weight_s11;
  input wire [ASL_DIV_W-1:0] chg_div_s11;
  input wire [SUM_W-1:0] chg_wsum_s11;
  input wire [BLOCKS*BSUM_W-1:0] chg_bsum_s11;
  input wire [SUM_W:0] chg_part_s14;
  input wire [PATHS-1:0] chg_live_s14;
  input wire [VEC_W-1:0] chg_weight_s14;
  input wire [SUM_W:0] chg_sel_part_s14;
  input wire [PATH_W-1:0] chg_path_s14;
  input wire chg_found_s14;

  // ---------------------------------------------------------------- reference sums
  function automatic integer weight_below(input [PATHS-1:0] live, input [VEC_W-1:0] weight,
                                          input integer first, input integer top);
    integer i;
    begin
      weight_below = 0;
      for (i = first; i < top; i = i + 1)
      if (live[i]) weight_below = weight_below + int'(weight[ASL_WEIGHT_W*i+:ASL_WEIGHT_W]);
    end
  endfunction

  function automatic bit blocks_match(input [PATHS-1:0] live, input [VEC_W-1:0] weight,
                                      input [BLOCKS*BSUM_W-1:0] bsum);
    integer b;
    begin
      blocks_match = 1'b1;
      for (b = 0; b < BLOCKS; b = b + 1)
      if (int'(bsum[b*BSUM_W+:BSUM_W]) != weight_below(live, weight, b * BLOCK, b * BLOCK + BLOCK))
        blocks_match = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------- history
  reg [3:0] primed = 4'd0;
  reg [ASL_DIV_W-1:0] div_q[0:2];
  reg [SUM_W-1:0] wsum_q[0:2];

  always @(posedge clk) begin
    primed    <= {primed[2:0], 1'b1};
    div_q[0]  <= chg_div_s11;
    div_q[1]  <= div_q[0];
    div_q[2]  <= div_q[1];
    wsum_q[0] <= chg_wsum_s11;
    wsum_q[1] <= wsum_q[0];
    wsum_q[2] <= wsum_q[1];
  end

  wire [SUM_W-1:0] mod_wsum_s14 = wsum_q[2];
  wire [ASL_DIV_W-1:0] mod_div_s14 = div_q[2];

  integer sel_total_s14;
  integer sel_k_s14;
  integer sel_base_s14;
  integer sel_weight_s14;

  always @(*) begin
    sel_total_s14 = weight_below(chg_live_s14, chg_weight_s14, 0, PATHS);
    sel_k_s14 = sel_total_s14 == 0 ? 0 : int'(chg_sel_part_s14) % sel_total_s14;
    sel_base_s14 = weight_below(chg_live_s14, chg_weight_s14, 0, int'(chg_path_s14));
    sel_weight_s14 = int'(chg_weight_s14[ASL_WEIGHT_W*chg_path_s14+:ASL_WEIGHT_W]);
  end

  // ---------------------------------------------------------------- total weight
  a_wsum :
  assert property (@(posedge clk) primed[0] |-> int'(chg_wsum_s11) == weight_below(
      chg_live_s11, chg_weight_s11, 0, PATHS
  ));

  a_bsum :
  assert property (@(posedge clk) primed[0] |-> blocks_match(
      chg_live_s11, chg_weight_s11, chg_bsum_s11
  ));

  // ---------------------------------------------------------------- modulo
  a_part_zero :
  assert property (@(posedge clk) primed[3] && mod_wsum_s14 == 0 |-> chg_part_s14 == 0);

  a_part_class :
  assert property (@(posedge clk) primed[3] && mod_wsum_s14 != 0 |->
      int'(chg_part_s14) % int'(mod_wsum_s14) == int'(mod_div_s14) % int'(mod_wsum_s14));

  a_part_below :
  assert property (@(posedge clk) primed[3] && mod_wsum_s14 != 0 |->
      int'(chg_part_s14) < 2 * int'(mod_wsum_s14));

  // ---------------------------------------------------------------- select
  a_found :
  assert property (@(posedge clk) primed[3] |-> chg_found_s14 == (sel_total_s14 != 0));

  a_path_live :
  assert property (@(posedge clk) primed[3] && chg_found_s14 |-> chg_live_s14[chg_path_s14]);

  a_path_share :
  assert property (@(posedge clk) primed[3] && chg_found_s14 |->
      sel_base_s14 <= sel_k_s14 && sel_k_s14 < sel_base_s14 + sel_weight_s14);

endmodule

bind asl_chg_wsel_tb asl_chg_wsel_tb_sva #(
    .PATHS(PATHS)
) u_wsel_tb_sva (
    .clk             (clk),
    .chg_live_s11    (chg_live_s11),
    .chg_weight_s11  (chg_weight_s11),
    .chg_div_s11     (chg_div_s11),
    .chg_wsum_s11    (chg_wsum_s11),
    .chg_bsum_s11    (chg_bsum_s11),
    .chg_part_s14    (chg_part_s14),
    .chg_live_s14    (chg_live_s14),
    .chg_weight_s14  (chg_weight_s14),
    .chg_sel_part_s14(chg_sel_part_s14),
    .chg_path_s14    (chg_path_s14),
    .chg_found_s14   (chg_found_s14)
);
