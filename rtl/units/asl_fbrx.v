// ============================================================================
// asl_fbrx.v : fabric shim ingress
// ============================================================================

module asl_fbrx (
    clk,
    rst_n,
    arr_valid,
    arr_shim,
    fbrx_fl_valid,
    fbrx_fl_leaf,
    fbrx_fl_tag,
    fbrx_fl_metric,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
    fbrx_st_valid,
    fbrx_rp_valid,
    fbrx_payload,
    fbrx_ev_bad,
    fbrx_ev_arrival
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] arr_valid;
  input wire [ASL_LANES*ASL_SHIM_W-1:0] arr_shim;
  output wire [ASL_LANES-1:0] fbrx_fl_valid;
  output wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_fl_leaf;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_fl_tag;
  output wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_fl_metric;
  output wire [ASL_LANES-1:0] fbrx_tl_valid;
  output wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  output wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;
  output wire [ASL_LANES-1:0] fbrx_st_valid;
  output wire [ASL_LANES-1:0] fbrx_rp_valid;
  output wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;
  output wire [ASL_LANES-1:0] fbrx_ev_bad;
  output wire [ASL_LANES-1:0] fbrx_ev_arrival;

  // ---------------------------------------------------------------- arrival register
  // The version check and the payload kind are taken on the way in, so
  // every valid to the tables and the skew units leaves a flop directly.
  reg [ASL_LANES-1:0] fbrx_valid_q;
  reg [ASL_LANES-1:0] fbrx_fb_valid_q;
  reg [ASL_LANES-1:0] fbrx_st_valid_q;
  reg [ASL_LANES-1:0] fbrx_rp_valid_q;
  reg [ASL_LANES-1:0] fbrx_bad_q;
  reg [ASL_LANES-1:0] fbrx_version_ok;
  reg [ASL_LANES-1:0] fbrx_kind_pair;
  reg [ASL_LANES-1:0] fbrx_kind_stamp;
  reg [ASL_LANES-1:0] fbrx_kind_report;
  reg [ASL_SHIM_KIND_W-1:0] fbrx_kind;
  integer check_lane;

  always @(*) begin
    for (check_lane = 0; check_lane < ASL_LANES; check_lane = check_lane + 1) begin
      fbrx_version_ok[check_lane] =
          arr_shim[check_lane*ASL_SHIM_W+ASL_SHIM_VER_LSB+:ASL_SHIM_VER_W] == ASL_SHIM_VERSION;
      fbrx_kind = arr_shim[check_lane*ASL_SHIM_W+ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W];
      fbrx_kind_pair[check_lane] = fbrx_kind == ASL_SHIM_KIND_PAIR;
      fbrx_kind_stamp[check_lane] = fbrx_kind == ASL_SHIM_KIND_STAMP;
      fbrx_kind_report[check_lane] = fbrx_kind == ASL_SHIM_KIND_REPORT;
    end
  end

  wire [ASL_LANES-1:0] fbrx_good = arr_valid & fbrx_version_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fbrx_valid_q    <= {ASL_LANES{1'b0}};
      fbrx_fb_valid_q <= {ASL_LANES{1'b0}};
      fbrx_st_valid_q <= {ASL_LANES{1'b0}};
      fbrx_rp_valid_q <= {ASL_LANES{1'b0}};
      fbrx_bad_q      <= {ASL_LANES{1'b0}};
    end else begin
      fbrx_valid_q    <= fbrx_good;
      fbrx_fb_valid_q <= fbrx_good & fbrx_kind_pair;
      fbrx_st_valid_q <= fbrx_good & fbrx_kind_stamp;
      fbrx_rp_valid_q <= fbrx_good & fbrx_kind_report;
      fbrx_bad_q      <= arr_valid & ~fbrx_version_ok;
    end
  end

  assign fbrx_ev_bad     = fbrx_bad_q;
  assign fbrx_ev_arrival = fbrx_valid_q;
  assign fbrx_tl_valid   = fbrx_valid_q;
  assign fbrx_fl_valid   = fbrx_fb_valid_q;
  assign fbrx_st_valid   = fbrx_st_valid_q;
  assign fbrx_rp_valid   = fbrx_rp_valid_q;

  // ---------------------------------------------------------------- field split
  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      reg [    ASL_LEAF_W-1:0] fbrx_leaf_q;
      reg [ASL_SHIM_PAY_W-1:0] fbrx_payload_q;
      reg [  ASL_UPLINK_W-1:0] fbrx_path_tag_q;
      reg [  ASL_METRIC_W-1:0] fbrx_path_metric_q;

      // Idle lanes hold their fields to save power.
      always @(posedge clk) begin
        if (arr_valid[lane]) begin
          fbrx_leaf_q        <= arr_shim[lane*ASL_SHIM_W+ASL_SHIM_LEAF_LSB+:ASL_LEAF_W];
          fbrx_payload_q     <= arr_shim[lane*ASL_SHIM_W+ASL_SHIM_PAY_LSB+:ASL_SHIM_PAY_W];
          fbrx_path_tag_q    <= arr_shim[lane*ASL_SHIM_W+ASL_SHIM_PTAG_LSB+:ASL_UPLINK_W];
          fbrx_path_metric_q <= arr_shim[lane*ASL_SHIM_W+ASL_SHIM_PCONG_LSB+:ASL_METRIC_W];
        end
      end

      // feedback pair, from the payload
      assign fbrx_fl_leaf[lane*ASL_LEAF_W+:ASL_LEAF_W] = fbrx_leaf_q;
      assign fbrx_fl_tag[lane*ASL_UPLINK_W+:ASL_UPLINK_W] =
          fbrx_payload_q[ASL_SHIM_FTAG_LSB-ASL_SHIM_PAY_LSB+:ASL_UPLINK_W];
      assign fbrx_fl_metric[lane*ASL_METRIC_W+:ASL_METRIC_W] =
          fbrx_payload_q[ASL_SHIM_FMET_LSB-ASL_SHIM_PAY_LSB+:ASL_METRIC_W];

      // path pair
      assign fbrx_tl_leaf[lane*ASL_LEAF_W+:ASL_LEAF_W]       = fbrx_leaf_q;
      assign fbrx_tl_tag[lane*ASL_UPLINK_W+:ASL_UPLINK_W]    = fbrx_path_tag_q;
      assign fbrx_tl_metric[lane*ASL_METRIC_W+:ASL_METRIC_W] = fbrx_path_metric_q;

      // stamp or skew report
      assign fbrx_payload[lane*ASL_SHIM_PAY_W+:ASL_SHIM_PAY_W] = fbrx_payload_q;
    end
  endgenerate

endmodule
