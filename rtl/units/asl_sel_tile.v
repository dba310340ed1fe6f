// ============================================================================
// asl_sel_tile.v : congestion selector tile, max-merge and min tree
// ============================================================================

module asl_sel_tile (
    clk,
    rst_n,
    sel_start_s9,
    sel_lane_s9,
    sel_group_s9,
    sel_local_s10,
    ctb_row_s10,
    chg_live_s10,
    chg_weight_s12,
    sel_vld_s14,
    sel_lane_s14,
    sel_found_s14,
    sel_path_s14
);

  `include "asl_defs.vh"

  localparam SEL_LANE_W = $clog2(ASL_LANES);

  input wire clk;
  input wire rst_n;
  input wire sel_start_s9;
  input wire [SEL_LANE_W-1:0] sel_lane_s9;
  input wire [ASL_GROUP_W-1:0] sel_group_s9;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] sel_local_s10;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s10;
  input wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  input wire [ASL_WEIGHT_VEC_W-1:0] chg_weight_s12;
  output reg sel_vld_s14;
  output reg [SEL_LANE_W-1:0] sel_lane_s14;
  output reg sel_found_s14;
  output reg [ASL_UPLINK_W-1:0] sel_path_s14;

  // ---------------------------------------------------------------- widths
  localparam SEL_VEC_W = ASL_UPLINKS * ASL_METRIC_W;
  localparam SEL_LEVELS = 1 << ASL_METRIC_W;

  // ---------------------------------------------------------------- tie entry fields
  localparam SEL_COUNT_LSB = 0;
  localparam SEL_PTR_LSB = ASL_TIE_COUNT_W;
  localparam [ASL_TIE_COUNT_W-1:0] SEL_COUNT_ONE = 1;

  // ---------------------------------------------------------------- stage valids
  reg sel_vld_s10;
  reg sel_vld_s11;
  reg sel_vld_s12;
  reg sel_vld_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_vld_s10 <= 1'b0;
      sel_vld_s11 <= 1'b0;
      sel_vld_s12 <= 1'b0;
      sel_vld_s13 <= 1'b0;
      sel_vld_s14 <= 1'b0;
    end else begin
      sel_vld_s10 <= sel_start_s9;
      sel_vld_s11 <= sel_vld_s10;
      sel_vld_s12 <= sel_vld_s11;
      sel_vld_s13 <= sel_vld_s12;
      sel_vld_s14 <= sel_vld_s13;
    end
  end

  // ---------------------------------------------------------------- lane tags
  reg [SEL_LANE_W-1:0] sel_lane_s10;
  reg [SEL_LANE_W-1:0] sel_lane_s11;
  reg [SEL_LANE_W-1:0] sel_lane_s12;
  reg [SEL_LANE_W-1:0] sel_lane_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_lane_s10 <= {SEL_LANE_W{1'b0}};
      sel_lane_s11 <= {SEL_LANE_W{1'b0}};
      sel_lane_s12 <= {SEL_LANE_W{1'b0}};
      sel_lane_s13 <= {SEL_LANE_W{1'b0}};
      sel_lane_s14 <= {SEL_LANE_W{1'b0}};
    end else begin
      if (sel_start_s9) sel_lane_s10 <= sel_lane_s9;
      if (sel_vld_s10) sel_lane_s11 <= sel_lane_s10;
      if (sel_vld_s11) sel_lane_s12 <= sel_lane_s11;
      if (sel_vld_s12) sel_lane_s13 <= sel_lane_s12;
      if (sel_vld_s13) sel_lane_s14 <= sel_lane_s13;
    end
  end

  // ---------------------------------------------------------------- group tags
  reg [ASL_GROUP_W-1:0] sel_group_s10;
  reg [ASL_GROUP_W-1:0] sel_group_s11;
  reg [ASL_GROUP_W-1:0] sel_group_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_group_s10 <= {ASL_GROUP_W{1'b0}};
      sel_group_s11 <= {ASL_GROUP_W{1'b0}};
      sel_group_s12 <= {ASL_GROUP_W{1'b0}};
    end else begin
      if (sel_start_s9) sel_group_s10 <= sel_group_s9;
      if (sel_vld_s10) sel_group_s11 <= sel_group_s10;
      if (sel_vld_s11) sel_group_s12 <= sel_group_s11;
    end
  end

  // ---------------------------------------------------------------- s10 max-merge
  wire [SEL_VEC_W-1:0] sel_merge_s10;

  genvar uplink;
  genvar value;
  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_merge
      wire [ASL_METRIC_W-1:0] sel_local = sel_local_s10[uplink*ASL_METRIC_W+:ASL_METRIC_W];
      wire [ASL_METRIC_W-1:0] sel_remote = ctb_row_s10[uplink*ASL_METRIC_W+:ASL_METRIC_W];
      assign sel_merge_s10[uplink*ASL_METRIC_W+:ASL_METRIC_W] =
          sel_local > sel_remote ? sel_local : sel_remote;
    end
  endgenerate

  // ---------------------------------------------------------------- s10 live select
  // The lane tag is kept one-hot so that each tag bit drives one AND-OR
  // column of the live select.
  reg [ASL_LANES-1:0] sel_lane_hot_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_lane_hot_s10 <= {ASL_LANES{1'b0}};
    else if (sel_start_s9) sel_lane_hot_s10 <= {{(ASL_LANES - 1) {1'b0}}, 1'b1} << sel_lane_s9;
  end

  reg [ASL_UPLINKS-1:0] sel_live_s10;
  integer live_lane;

  always @(*) begin
    sel_live_s10 = {ASL_UPLINKS{1'b0}};
    for (live_lane = 0; live_lane < ASL_LANES; live_lane = live_lane + 1) begin
      sel_live_s10 = sel_live_s10 | ({ASL_UPLINKS{sel_lane_hot_s10[live_lane]}}
          & chg_live_s10[live_lane*ASL_UPLINKS+:ASL_UPLINKS]);
    end
  end

  wire sel_gclk_s10;

  asl_cg u_cg_s10 (
      .clk    (clk),
      .en     (sel_vld_s10),
      .test_en(1'b0),
      .gclk   (sel_gclk_s10)
  );

  reg [  SEL_VEC_W-1:0] sel_value_s11;
  reg [ASL_UPLINKS-1:0] sel_live_s11;

  always @(posedge sel_gclk_s10) begin
    sel_value_s11 <= sel_merge_s10;
    sel_live_s11  <= sel_live_s10;
  end

  // ---------------------------------------------------------------- s11 minimum and ties
  // The minimum is found by value rather than by a compare tree. Each live
  // uplink marks its metric in a one-hot column, the columns are OR-reduced
  // over the uplinks, and the lowest marked value is the minimum. This keeps
  // the stage to a wide OR and a short priority pick.
  wire [SEL_LEVELS*ASL_UPLINKS-1:0] sel_mark_s11;
  wire [SEL_LEVELS-1:0] sel_present_s11;
  wire [SEL_LEVELS-1:0] sel_crowded_s11;
  reg [SEL_LEVELS-1:0] sel_min_hot_s11;
  reg sel_lower_s11;
  integer level;

  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_mark
      wire [ASL_METRIC_W-1:0] sel_metric_s11 = sel_value_s11[uplink*ASL_METRIC_W+:ASL_METRIC_W];
      wire [SEL_LEVELS-1:0] sel_metric_hot_s11 = {{(SEL_LEVELS - 1) {1'b0}}, sel_live_s11[uplink]}
          << sel_metric_s11;

      for (value = 0; value < SEL_LEVELS; value = value + 1) begin : g_value
        assign sel_mark_s11[value*ASL_UPLINKS+uplink] = sel_metric_hot_s11[value];
      end
    end
  endgenerate

  // Each column also flags two or more marks, so two or more ties are known
  // without a count behind the tie vector.
  generate
    for (value = 0; value < SEL_LEVELS; value = value + 1) begin : g_column
      asl_sel_many #(
          .WIDTH(ASL_UPLINKS)
      ) u_many (
          .bits(sel_mark_s11[value*ASL_UPLINKS+:ASL_UPLINKS]),
          .any (sel_present_s11[value]),
          .many(sel_crowded_s11[value])
      );
    end
  endgenerate

  always @(*) begin
    sel_lower_s11 = 1'b0;
    for (level = 0; level < SEL_LEVELS; level = level + 1) begin
      sel_min_hot_s11[level] = sel_present_s11[level] & ~sel_lower_s11;
      sel_lower_s11          = sel_lower_s11 | sel_present_s11[level];
    end
  end

  wire [ASL_UPLINKS-1:0] sel_tie_s11;

  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_tie
      wire [SEL_LEVELS-1:0] sel_own_s11;

      for (value = 0; value < SEL_LEVELS; value = value + 1) begin : g_value
        assign sel_own_s11[value] = sel_mark_s11[value*ASL_UPLINKS+uplink];
      end

      assign sel_tie_s11[uplink] = |(sel_own_s11 & sel_min_hot_s11);
    end
  endgenerate

  wire sel_multi_s11 = |(sel_min_hot_s11 & sel_crowded_s11);

  // ---------------------------------------------------------------- s11 tie state read
  // The entry of the group is read from the table, or taken from the decision
  // now in s12 when that decision writes the same group.
  wire [ASL_TIE_W-1:0] sel_read_s11;
  wire sel_write_s12;
  wire [ASL_TIE_W-1:0] sel_next_entry_s12;

  asl_sel_tie u_tie (
      .clk             (clk),
      .rst_n           (rst_n),
      .sel_rd_group_s11(sel_group_s11),
      .sel_rd_entry_s11(sel_read_s11),
      .sel_wr_en_s12   (sel_write_s12),
      .sel_wr_group_s12(sel_group_s12),
      .sel_wr_entry_s12(sel_next_entry_s12)
  );

  wire sel_forward_s11 = sel_write_s12 && sel_group_s11 == sel_group_s12;
  wire [ASL_TIE_W-1:0] sel_entry_s11 = sel_forward_s11 ? sel_next_entry_s12 : sel_read_s11;

  wire sel_gclk_s11;

  asl_cg u_cg_s11 (
      .clk    (clk),
      .en     (sel_vld_s11),
      .test_en(1'b0),
      .gclk   (sel_gclk_s11)
  );

  reg [ASL_UPLINKS-1:0] sel_tie_s12;
  reg sel_multi_s12;
  reg [ASL_TIE_W-1:0] sel_entry_s12;

  always @(posedge sel_gclk_s11) begin
    sel_tie_s12   <= sel_tie_s11;
    sel_multi_s12 <= sel_multi_s11;
    sel_entry_s12 <= sel_entry_s11;
  end

  // ---------------------------------------------------------------- s12 winner
  wire [ASL_UPLINK_W-1:0] sel_ptr_s12 = sel_entry_s12[SEL_PTR_LSB+:ASL_UPLINK_W];
  wire [ASL_TIE_COUNT_W-1:0] sel_count_s12 = sel_entry_s12[SEL_COUNT_LSB+:ASL_TIE_COUNT_W];
  wire [ASL_UPLINKS-1:0] sel_from_ptr_s12 = {ASL_UPLINKS{1'b1}} << sel_ptr_s12;
  wire [ASL_UPLINKS-1:0] sel_upper_s12 = sel_tie_s12 & sel_from_ptr_s12;

  wire sel_upper_found_s12;
  wire [ASL_UPLINK_W-1:0] sel_upper_index_s12;
  wire [ASL_UPLINKS-1:0] sel_upper_hot_s12;
  wire sel_found_s12;
  wire [ASL_UPLINK_W-1:0] sel_first_index_s12;
  wire [ASL_UPLINKS-1:0] sel_first_hot_s12;

  asl_sel_first #(
      .WIDTH  (ASL_UPLINKS),
      .INDEX_W(ASL_UPLINK_W)
  ) u_first_upper (
      .bits (sel_upper_s12),
      .found(sel_upper_found_s12),
      .index(sel_upper_index_s12),
      .hot  (sel_upper_hot_s12)
  );

  asl_sel_first #(
      .WIDTH  (ASL_UPLINKS),
      .INDEX_W(ASL_UPLINK_W)
  ) u_first_all (
      .bits (sel_tie_s12),
      .found(sel_found_s12),
      .index(sel_first_index_s12),
      .hot  (sel_first_hot_s12)
  );

  wire [ASL_UPLINK_W-1:0] sel_path_s12 =
      sel_upper_found_s12 ? sel_upper_index_s12 : sel_first_index_s12;
  wire [ASL_UPLINKS-1:0] sel_path_hot_s12 =
      sel_upper_found_s12 ? sel_upper_hot_s12 : sel_first_hot_s12;

  // ---------------------------------------------------------------- s12 run end
  // The run ends when the new count reaches the winner's weight. A winner at
  // the pointer counts on from the stored count, and its weight is read at
  // the pointer from registers. Any other winner starts a run of one, which
  // ends at once only for weight 1, so the one-hot select needs one flag per
  // uplink and no compare behind it.
  wire [ASL_UPLINKS-1:0] sel_light_s12;

  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_light
      assign sel_light_s12[uplink] = chg_weight_s12[uplink*ASL_WEIGHT_W+:ASL_WEIGHT_W] <= 1;
    end
  endgenerate

  wire [ASL_WEIGHT_W-1:0] sel_ptr_weight_s12 =
      chg_weight_s12[sel_ptr_s12*ASL_WEIGHT_W+:ASL_WEIGHT_W];
  wire sel_at_ptr_s12 = sel_tie_s12[sel_ptr_s12];
  wire [ASL_TIE_COUNT_W-1:0] sel_count_up_s12 = sel_count_s12 + 1'b1;
  wire sel_ptr_full_s12 = sel_count_up_s12 >= sel_ptr_weight_s12;
  wire sel_other_full_s12 = |(sel_path_hot_s12 & sel_light_s12);
  wire sel_run_end_s12 = sel_at_ptr_s12 ? sel_ptr_full_s12 : sel_other_full_s12;

  // ---------------------------------------------------------------- s12 next tie state
  wire [ASL_TIE_COUNT_W-1:0] sel_run_s12 = sel_at_ptr_s12 ? sel_count_up_s12 : SEL_COUNT_ONE;
  wire [ASL_UPLINK_W-1:0] sel_next_ptr_s12 = sel_run_end_s12 ? sel_path_s12 + 1'b1 : sel_path_s12;
  wire [ASL_TIE_COUNT_W-1:0] sel_next_count_s12 =
      sel_run_end_s12 ? {ASL_TIE_COUNT_W{1'b0}} : sel_run_s12;

  assign sel_next_entry_s12 = {sel_next_ptr_s12, sel_next_count_s12};
  assign sel_write_s12 = sel_vld_s12 & sel_multi_s12;

  // ---------------------------------------------------------------- result delay
  reg sel_found_s13;
  reg [ASL_UPLINK_W-1:0] sel_path_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_found_s13 <= 1'b0;
      sel_found_s14 <= 1'b0;
      sel_path_s13  <= {ASL_UPLINK_W{1'b0}};
      sel_path_s14  <= {ASL_UPLINK_W{1'b0}};
    end else begin
      if (sel_vld_s12) begin
        sel_found_s13 <= sel_found_s12;
        sel_path_s13  <= sel_path_s12;
      end
      if (sel_vld_s13) begin
        sel_found_s14 <= sel_found_s13;
        sel_path_s14  <= sel_path_s13;
      end
    end
  end

endmodule
