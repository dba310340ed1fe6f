// ============================================================================
// asl_ctb_decode.v : from-leaf row parity check and decay
// ============================================================================

module asl_ctb_decode (
    ctb_row_data,
    ctb_decay_q,
    ctb_row_metric,
    ctb_row_perr
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam ROW_W = ASL_UPLINKS * ASL_RMT_W;
  localparam STAMPS = 1 << ASL_RMT_STAMP_W;

  input wire [ROW_W-1:0] ctb_row_data;
  input wire [STAMPS*ASL_METRIC_W-1:0] ctb_decay_q;
  output wire [ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_metric;
  output wire ctb_row_perr;

  // ---------------------------------------------------------------- entries
  // The decay of every stamp value comes precomputed from the epoch of the
  // read cycle, so each entry needs only a table look-up and a 3-bit subtract.
  wire [ASL_UPLINKS-1:0] ctb_perr;

  genvar uplink;
  generate
    for (uplink = 0; uplink < ASL_UPLINKS; uplink = uplink + 1) begin : g_entry
      wire [ASL_RMT_W-1:0] ctb_entry = ctb_row_data[uplink*ASL_RMT_W+:ASL_RMT_W];
      wire [ASL_METRIC_W-1:0] ctb_metric = ctb_entry[ASL_RMT_METRIC_LSB+:ASL_METRIC_W];
      wire [ASL_RMT_STAMP_W-1:0] ctb_stamp = ctb_entry[ASL_RMT_STAMP_LSB+:ASL_RMT_STAMP_W];
      wire [ASL_METRIC_W-1:0] ctb_decay = ctb_decay_q[ctb_stamp*ASL_METRIC_W+:ASL_METRIC_W];
      wire [ASL_METRIC_W:0] ctb_left = {1'b0, ctb_metric} - {1'b0, ctb_decay};

      assign ctb_perr[uplink] = ^ctb_entry;
      assign ctb_row_metric[uplink*ASL_METRIC_W+:ASL_METRIC_W] =
          (ctb_perr[uplink] | ctb_left[ASL_METRIC_W]) ?
          {ASL_METRIC_W{1'b0}} : ctb_left[ASL_METRIC_W-1:0];
    end
  endgenerate

  assign ctb_row_perr = |ctb_perr;

endmodule
