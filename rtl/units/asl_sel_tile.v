// ============================================================================
// asl_sel_tile.v : congestion selector tile, max-merge and min tree
// ============================================================================

module asl_sel_tile (
    clk,
    rst_n,
    sel_start_s8,
    sel_lane_s8,
    dre_metric,
    ctb_row_s9,
    chg_live_s10,
    sel_vld_s14,
    sel_lane_s14,
    sel_found_s14,
    sel_path_s14
);

  `include "asl_defs.vh"

  localparam SEL_LANE_W = $clog2(ASL_LANES);

  input wire clk;
  input wire rst_n;
  input wire sel_start_s8;
  input wire [SEL_LANE_W-1:0] sel_lane_s8;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s9;
  input wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  output reg sel_vld_s14;
  output reg [SEL_LANE_W-1:0] sel_lane_s14;
  output reg sel_found_s14;
  output reg [ASL_UPLINK_W-1:0] sel_path_s14;

  // ---------------------------------------------------------------- widths
  // A key is {not live, metric}, so every dead uplink sorts above every live one.
  localparam SEL_VEC_W = ASL_UPLINKS * ASL_METRIC_W;
  localparam SEL_KEY_W = ASL_METRIC_W + 1;
  localparam SEL_NODES = 2 * ASL_UPLINKS - 1;

  // ---------------------------------------------------------------- stage valids
  reg sel_vld_s9;
  reg sel_vld_s10;
  reg sel_vld_s11;
  reg sel_vld_s12;
  reg sel_vld_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_vld_s9  <= 1'b0;
      sel_vld_s10 <= 1'b0;
      sel_vld_s11 <= 1'b0;
      sel_vld_s12 <= 1'b0;
      sel_vld_s13 <= 1'b0;
      sel_vld_s14 <= 1'b0;
    end else begin
      sel_vld_s9  <= sel_start_s8;
      sel_vld_s10 <= sel_vld_s9;
      sel_vld_s11 <= sel_vld_s10;
      sel_vld_s12 <= sel_vld_s11;
      sel_vld_s13 <= sel_vld_s12;
      sel_vld_s14 <= sel_vld_s13;
    end
  end

  // ---------------------------------------------------------------- lane tags
  reg [SEL_LANE_W-1:0] sel_lane_s9;
  reg [SEL_LANE_W-1:0] sel_lane_s10;
  reg [SEL_LANE_W-1:0] sel_lane_s11;
  reg [SEL_LANE_W-1:0] sel_lane_s12;
  reg [SEL_LANE_W-1:0] sel_lane_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_lane_s9  <= {SEL_LANE_W{1'b0}};
      sel_lane_s10 <= {SEL_LANE_W{1'b0}};
      sel_lane_s11 <= {SEL_LANE_W{1'b0}};
      sel_lane_s12 <= {SEL_LANE_W{1'b0}};
      sel_lane_s13 <= {SEL_LANE_W{1'b0}};
      sel_lane_s14 <= {SEL_LANE_W{1'b0}};
    end else begin
      if (sel_start_s8) sel_lane_s9 <= sel_lane_s8;
      if (sel_vld_s9) sel_lane_s10 <= sel_lane_s9;
      if (sel_vld_s10) sel_lane_s11 <= sel_lane_s10;
      if (sel_vld_s11) sel_lane_s12 <= sel_lane_s11;
      if (sel_vld_s12) sel_lane_s13 <= sel_lane_s12;
      if (sel_vld_s13) sel_lane_s14 <= sel_lane_s13;
    end
  end

  // ---------------------------------------------------------------- s9 max-merge
  wire [SEL_VEC_W-1:0] sel_merge_s9;

  genvar uplink;
  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_merge
      wire [ASL_METRIC_W-1:0] sel_local_s9 = dre_metric[uplink*ASL_METRIC_W+:ASL_METRIC_W];
      wire [ASL_METRIC_W-1:0] sel_remote_s9 = ctb_row_s9[uplink*ASL_METRIC_W+:ASL_METRIC_W];
      assign sel_merge_s9[uplink*ASL_METRIC_W+:ASL_METRIC_W] =
          sel_local_s9 > sel_remote_s9 ? sel_local_s9 : sel_remote_s9;
    end
  endgenerate

  wire sel_gclk_s9;

  asl_cg u_cg_s9 (
      .clk    (clk),
      .en     (sel_vld_s9),
      .test_en(1'b0),
      .gclk   (sel_gclk_s9)
  );

  reg [SEL_VEC_W-1:0] sel_value_s10;

  always @(posedge sel_gclk_s9) begin
    sel_value_s10 <= sel_merge_s9;
  end

  // ---------------------------------------------------------------- s10 mask and min tree
  wire [ASL_UPLINKS-1:0] sel_live_s10 = chg_live_s10[sel_lane_s10*ASL_UPLINKS+:ASL_UPLINKS];
  wire [SEL_KEY_W-1:0] sel_node_s10[0:SEL_NODES-1];

  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_key
      assign sel_node_s10[ASL_UPLINKS-1+uplink] = {
        ~sel_live_s10[uplink], sel_value_s10[uplink*ASL_METRIC_W+:ASL_METRIC_W]
      };
    end

    for (uplink = 0; uplink < ASL_UPLINKS - 1; uplink = uplink + 1) begin : g_min
      wire [SEL_KEY_W-1:0] sel_left_s10 = sel_node_s10[2*uplink+1];
      wire [SEL_KEY_W-1:0] sel_right_s10 = sel_node_s10[2*uplink+2];
      assign sel_node_s10[uplink] = sel_right_s10 < sel_left_s10 ? sel_right_s10 : sel_left_s10;
    end
  endgenerate

  wire [  SEL_KEY_W-1:0] sel_min_s10 = sel_node_s10[0];
  wire [ASL_UPLINKS-1:0] sel_tie_s10;

  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_tie
      assign sel_tie_s10[uplink] = sel_live_s10[uplink]
          && sel_node_s10[ASL_UPLINKS-1+uplink] == sel_min_s10;
    end
  endgenerate

  wire sel_gclk_s10;

  asl_cg u_cg_s10 (
      .clk    (clk),
      .en     (sel_vld_s10),
      .test_en(1'b0),
      .gclk   (sel_gclk_s10)
  );

  reg [ASL_UPLINKS-1:0] sel_tie_s11;

  always @(posedge sel_gclk_s10) begin
    sel_tie_s11 <= sel_tie_s10;
  end

  // ---------------------------------------------------------------- s11 tie pointer
  // The pointer is read and written in this one stage, so a grant in the next
  // cycle already sees the move.
  reg [ASL_UPLINK_W-1:0] sel_ptr_q;
  wire [ASL_UPLINKS-1:0] sel_from_ptr_s11 = {ASL_UPLINKS{1'b1}} << sel_ptr_q;
  wire [ASL_UPLINKS-1:0] sel_upper_s11 = sel_tie_s11 & sel_from_ptr_s11;

  wire sel_upper_found_s11;
  wire [ASL_UPLINK_W-1:0] sel_upper_index_s11;
  wire sel_found_s11;
  wire [ASL_UPLINK_W-1:0] sel_first_index_s11;

  asl_sel_first #(
      .WIDTH  (ASL_UPLINKS),
      .INDEX_W(ASL_UPLINK_W)
  ) u_first_upper (
      .bits (sel_upper_s11),
      .found(sel_upper_found_s11),
      .index(sel_upper_index_s11)
  );

  asl_sel_first #(
      .WIDTH  (ASL_UPLINKS),
      .INDEX_W(ASL_UPLINK_W)
  ) u_first_all (
      .bits (sel_tie_s11),
      .found(sel_found_s11),
      .index(sel_first_index_s11)
  );

  wire [ASL_UPLINK_W-1:0] sel_path_s11 =
      sel_upper_found_s11 ? sel_upper_index_s11 : sel_first_index_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_ptr_q <= {ASL_UPLINK_W{1'b0}};
    else if (sel_vld_s11 && sel_found_s11) sel_ptr_q <= sel_path_s11 + 1'b1;
  end

  // ---------------------------------------------------------------- result delay
  reg sel_found_s12;
  reg sel_found_s13;
  reg [ASL_UPLINK_W-1:0] sel_path_s12;
  reg [ASL_UPLINK_W-1:0] sel_path_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_found_s12 <= 1'b0;
      sel_found_s13 <= 1'b0;
      sel_found_s14 <= 1'b0;
      sel_path_s12  <= {ASL_UPLINK_W{1'b0}};
      sel_path_s13  <= {ASL_UPLINK_W{1'b0}};
      sel_path_s14  <= {ASL_UPLINK_W{1'b0}};
    end else begin
      if (sel_vld_s11) begin
        sel_found_s12 <= sel_found_s11;
        sel_path_s12  <= sel_path_s11;
      end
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
