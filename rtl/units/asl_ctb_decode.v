// ============================================================================
// asl_ctb_decode.v : from-leaf row parity check and decay
// ============================================================================

module asl_ctb_decode (
    ctb_row_data,
    ctb_epoch_s10,
    ctb_row_metric,
    ctb_row_perr
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam ROW_W = ASL_UPLINKS * ASL_RMT_W;
  localparam DECAY_W = ASL_RMT_STAMP_W + 1;
  localparam [DECAY_W-1:0] ONE = 1;

  input wire [ROW_W-1:0] ctb_row_data;
  input wire [ASL_RMT_STAMP_W-1:0] ctb_epoch_s10;
  output wire [ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_metric;
  output wire ctb_row_perr;

  // ---------------------------------------------------------------- entries
  // metric + 1 - age, clamped at zero, once the age passes 1
  wire [ASL_UPLINKS-1:0] ctb_perr;

  genvar uplink;
  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_entry
      wire [ASL_RMT_W-1:0] ctb_entry = ctb_row_data[uplink*ASL_RMT_W+:ASL_RMT_W];
      wire [ASL_METRIC_W-1:0] ctb_metric = ctb_entry[ASL_RMT_METRIC_LSB+:ASL_METRIC_W];
      wire [ASL_RMT_STAMP_W-1:0] ctb_stamp = ctb_entry[ASL_RMT_STAMP_LSB+:ASL_RMT_STAMP_W];
      wire [ASL_RMT_STAMP_W-1:0] ctb_age = ctb_epoch_s10 - ctb_stamp;
      wire ctb_fresh = ctb_age[ASL_RMT_STAMP_W-1:1] == {ASL_RMT_STAMP_W - 1{1'b0}};
      wire [DECAY_W-1:0] ctb_left =
          {{DECAY_W - ASL_METRIC_W{1'b0}}, ctb_metric} + ONE - {1'b0, ctb_age};

      assign ctb_perr[uplink] = ^ctb_entry;
      assign ctb_row_metric[uplink*ASL_METRIC_W+:ASL_METRIC_W] =
          ctb_perr[uplink] ? {ASL_METRIC_W{1'b0}} :
          ctb_fresh ? ctb_metric :
          ctb_left[DECAY_W-1] ? {ASL_METRIC_W{1'b0}} : ctb_left[ASL_METRIC_W-1:0];
    end
  endgenerate

  assign ctb_row_perr = |ctb_perr;

endmodule
