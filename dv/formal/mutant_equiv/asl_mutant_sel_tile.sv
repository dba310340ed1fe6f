// ============================================================================
// asl_mutant_sel_tile.sv : selector tile against its M56 copy
// ============================================================================

module asl_mutant_sel_tile (
    clk,
    rst_n,
    sel_start_s9,
    sel_lane_s9,
    sel_group_s9,
    sel_local_s10,
    ctb_row_s10,
    chg_live_s10,
    chg_weight_s12
);

  `include "asl_defs.vh"

  localparam LANE_W = $clog2(ASL_LANES);

  genvar group;

  input wire clk;
  input wire rst_n;
  input wire sel_start_s9;
  input wire [LANE_W-1:0] sel_lane_s9;
  input wire [ASL_GROUP_W-1:0] sel_group_s9;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] sel_local_s10;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s10;
  input wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  input wire [ASL_WEIGHT_VEC_W-1:0] chg_weight_s12;

  // ---------------------------------------------------------------- reset
  // Reset is held over the first two clock edges and is free after them.
  // The clock-gate latches have no reset, so the two copies agree on them
  // only once the clock has been low.
  reg [1:0] start_q = 2'b11;

  always @(posedge clk) start_q <= {start_q[0], 1'b0};

  always @(*) begin
    if (start_q != 2'b00) assume (!rst_n);
  end

  // ---------------------------------------------------------------- both copies
  wire gold_vld_s14;
  wire [LANE_W-1:0] gold_lane_s14;
  wire gold_found_s14;
  wire [ASL_UPLINK_W-1:0] gold_path_s14;
  wire mut_vld_s14;
  wire [LANE_W-1:0] mut_lane_s14;
  wire mut_found_s14;
  wire [ASL_UPLINK_W-1:0] mut_path_s14;

  asl_sel_tile u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .sel_start_s9  (sel_start_s9),
      .sel_lane_s9   (sel_lane_s9),
      .sel_group_s9  (sel_group_s9),
      .sel_local_s10 (sel_local_s10),
      .ctb_row_s10   (ctb_row_s10),
      .chg_live_s10  (chg_live_s10),
      .chg_weight_s12(chg_weight_s12),
      .sel_vld_s14   (gold_vld_s14),
      .sel_lane_s14  (gold_lane_s14),
      .sel_found_s14 (gold_found_s14),
      .sel_path_s14  (gold_path_s14)
  );

  asl_sel_tile_mut u_mut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sel_start_s9  (sel_start_s9),
      .sel_lane_s9   (sel_lane_s9),
      .sel_group_s9  (sel_group_s9),
      .sel_local_s10 (sel_local_s10),
      .ctb_row_s10   (ctb_row_s10),
      .chg_live_s10  (chg_live_s10),
      .chg_weight_s12(chg_weight_s12),
      .sel_vld_s14   (mut_vld_s14),
      .sel_lane_s14  (mut_lane_s14),
      .sel_found_s14 (mut_found_s14),
      .sel_path_s14  (mut_path_s14)
  );

  // ---------------------------------------------------------------- outputs
  // asl_sel reads sel_found_s14 only together with sel_vld_s14.
  always @(*) begin
    a_vld : assert (mut_vld_s14 == gold_vld_s14);
    a_lane : assert (mut_lane_s14 == gold_lane_s14);
    a_path : assert (mut_path_s14 == gold_path_s14);
`ifdef MUTANT_EQUIV_NO_GUARD
    a_found : assert (mut_found_s14 == gold_found_s14);
`else
    if (gold_vld_s14) begin
      a_found : assert (mut_found_s14 == gold_found_s14);
    end
`endif
  end

  // ---------------------------------------------------------------- gated stage loads
  // The s11 and s12 stage registers have no reset and load only through their
  // clock gates, so they are compared once a load has taken place after the
  // start, when the latches of both copies agree.
  reg loaded_s11_q = 1'b0;
  reg loaded_s12_q = 1'b0;

  always @(posedge clk) begin
    if (start_q == 2'b00) begin
      loaded_s11_q <= loaded_s11_q | u_gold.u_cg_s10.en_latch;
      loaded_s12_q <= loaded_s12_q | u_gold.u_cg_s11.en_latch;
    end
  end

  always @(*) begin
    if (u_gold.sel_vld_s11) assert (loaded_s11_q);
    if (u_gold.sel_vld_s12) assert (loaded_s12_q);
    if (loaded_s11_q) begin
      assert (u_mut.sel_value_s11 == u_gold.sel_value_s11);
      assert (u_mut.sel_live_s11 == u_gold.sel_live_s11);
    end
    if (loaded_s12_q) begin
      assert (u_mut.sel_tie_s12 == u_gold.sel_tie_s12);
      assert (u_mut.sel_multi_s12 == u_gold.sel_multi_s12);
      assert (u_mut.sel_entry_s12 == u_gold.sel_entry_s12);
    end
  end

  // ---------------------------------------------------------------- state
  always @(*) begin
    assert (u_mut.sel_vld_s10 == u_gold.sel_vld_s10);
    assert (u_mut.sel_vld_s11 == u_gold.sel_vld_s11);
    assert (u_mut.sel_vld_s12 == u_gold.sel_vld_s12);
    assert (u_mut.sel_vld_s13 == u_gold.sel_vld_s13);
    assert (u_mut.sel_lane_s10 == u_gold.sel_lane_s10);
    assert (u_mut.sel_lane_s11 == u_gold.sel_lane_s11);
    assert (u_mut.sel_lane_s12 == u_gold.sel_lane_s12);
    assert (u_mut.sel_lane_s13 == u_gold.sel_lane_s13);
    assert (u_mut.sel_group_s10 == u_gold.sel_group_s10);
    assert (u_mut.sel_group_s11 == u_gold.sel_group_s11);
    assert (u_mut.sel_group_s12 == u_gold.sel_group_s12);
    assert (u_mut.sel_lane_hot_s10 == u_gold.sel_lane_hot_s10);
    assert (u_mut.sel_found_s13 == u_gold.sel_found_s13);
    assert (u_mut.sel_path_s13 == u_gold.sel_path_s13);
    assert (u_mut.u_tie.sel_table == u_gold.u_tie.sel_table);
    if (start_q == 2'b00) begin
      assert (u_mut.u_cg_s10.en_latch == u_gold.u_cg_s10.en_latch);
      assert (u_mut.u_cg_s11.en_latch == u_gold.u_cg_s11.en_latch);
    end
  end

  generate
    for (group = 0; group < ASL_GROUPS; group = group + 1) begin : g_gate
      always @(*) begin
        if (start_q == 2'b00) begin
          assert (u_mut.u_tie.g_entry[group].u_cg.en_latch
                  == u_gold.u_tie.g_entry[group].u_cg.en_latch);
        end
      end
    end
  endgenerate

endmodule
