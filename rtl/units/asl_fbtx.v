// ============================================================================
// asl_fbtx.v : feedback pick port and response shim
// ============================================================================

module asl_fbtx (
    clk,
    rst_n,
    pick_valid,
    pick_ready,
    pick_leaf,
    pick_uplink,
    rsp_valid,
    rsp_shim,
    csr_leaf_id,
    dre_metric
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] pick_valid;
  output wire [ASL_LANES-1:0] pick_ready;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] pick_uplink;
  output wire [ASL_LANES-1:0] rsp_valid;
  output wire [ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;
  input wire [ASL_LEAF_W-1:0] csr_leaf_id;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;

  // ---------------------------------------------------------------- acceptance
  // Every request is taken while out of reset, so ready is the synchronized
  // reset itself. No table pick is made yet, so each response carries the
  // path pair with the feedback valid bit low.
  assign pick_ready = {ASL_LANES{rst_n}};

  // ---------------------------------------------------------------- response pipeline
  reg  [ASL_LANES-1:0] pipe_valid_q  [0:ASL_PICK_LATENCY-1];
  reg  [ASL_LANES*ASL_UPLINK_W-1:0] pipe_uplink_q [0:ASL_PICK_LATENCY-1];
  wire [ASL_LANES-1:0] accept = pick_valid & pick_ready;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < ASL_PICK_LATENCY; stage = stage + 1) begin
        pipe_valid_q[stage] <= {ASL_LANES{1'b0}};
      end
    end else begin
      pipe_valid_q[0] <= accept;
      for (stage = 1; stage < ASL_PICK_LATENCY; stage = stage + 1) begin
        pipe_valid_q[stage] <= pipe_valid_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    pipe_uplink_q[0] <= pick_uplink;
    for (stage = 1; stage < ASL_PICK_LATENCY; stage = stage + 1) begin
      pipe_uplink_q[stage] <= pipe_uplink_q[stage-1];
    end
  end

  // ---------------------------------------------------------------- shim assembly
  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      wire [ASL_UPLINK_W-1:0] path = pipe_uplink_q[ASL_PICK_LATENCY-2][lane*ASL_UPLINK_W+:ASL_UPLINK_W];
      reg  [ASL_SHIM_W-1:0] shim_q;

      always @(posedge clk) begin
        shim_q <= {
          ASL_SHIM_VERSION,
          csr_leaf_id,
          {ASL_METRIC_W{1'b0}},
          {ASL_UPLINK_W{1'b0}},
          1'b0,
          dre_metric[path*ASL_METRIC_W+:ASL_METRIC_W],
          path
        };
      end

      assign rsp_shim[lane*ASL_SHIM_W+:ASL_SHIM_W] = shim_q;
    end
  endgenerate

  assign rsp_valid = pipe_valid_q[ASL_PICK_LATENCY-1];

endmodule
