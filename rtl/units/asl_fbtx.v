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
    dre_metric,
    ctb_tl_clr_q,
    fbtx_tl_rd_en,
    fbtx_tl_rd_row,
    ctb_tl_rd_data,
    ctb_tl_rd_ptr,
    fbtx_tl_clr_valid,
    fbtx_tl_clr_leaf,
    fbtx_tl_clr_tag,
    fbtx_tl_clr_metric,
    fbtx_tl_ptr_wen,
    fbtx_tl_ptr_row,
    fbtx_tl_ptr_value,
    fbtx_ev_pick,
    fbtx_ev_changed,
    fbtx_ev_refresh,
    fbtx_ev_perr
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

  // Zero in the builds without congestion tables, which answer every pick
  // with the feedback valid bit low.
  parameter PICK_TABLE = 1;

  // to-leaf table
  input wire ctb_tl_clr_q;
  output wire [ASL_CTB_BANKS-1:0] fbtx_tl_rd_en;
  output wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_rd_row;
  input wire [ASL_CTB_BANKS*ASL_TL_LEAF_W-1:0] ctb_tl_rd_data;
  input wire [ASL_CTB_BANKS*ASL_PTR_W-1:0] ctb_tl_rd_ptr;
  output wire [ASL_LANES-1:0] fbtx_tl_clr_valid;
  output wire [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  output wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_tl_clr_metric;
  output wire [ASL_CTB_BANKS-1:0] fbtx_tl_ptr_wen;
  output wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  output wire [ASL_CTB_BANKS*ASL_PTR_W-1:0] fbtx_tl_ptr_value;

  // events, valid with the response
  output wire [ASL_LANES-1:0] fbtx_ev_pick;
  output wire [ASL_LANES-1:0] fbtx_ev_changed;
  output wire [ASL_LANES-1:0] fbtx_ev_refresh;
  output wire [ASL_LANES-1:0] fbtx_ev_perr;

  // ---------------------------------------------------------------- placeholder
  wire unused_table = ^{ctb_tl_clr_q, ctb_tl_rd_data, ctb_tl_rd_ptr, PICK_TABLE != 0};

  assign fbtx_tl_rd_en      = {ASL_CTB_BANKS{1'b0}};
  assign fbtx_tl_rd_row     = {ASL_CTB_BANKS * ASL_CTB_ROW_W{1'b0}};
  assign fbtx_tl_clr_valid  = {ASL_LANES{1'b0}};
  assign fbtx_tl_clr_leaf   = {ASL_LANES * ASL_LEAF_W{1'b0}};
  assign fbtx_tl_clr_tag    = {ASL_LANES * ASL_UPLINK_W{1'b0}};
  assign fbtx_tl_clr_metric = {ASL_LANES * ASL_METRIC_W{1'b0}};
  assign fbtx_tl_ptr_wen    = {ASL_CTB_BANKS{1'b0}};
  assign fbtx_tl_ptr_row    = {ASL_CTB_BANKS * ASL_CTB_ROW_W{1'b0}};
  assign fbtx_tl_ptr_value  = {ASL_CTB_BANKS * ASL_PTR_W{1'b0}};
  assign fbtx_ev_pick       = rsp_valid;
  assign fbtx_ev_changed    = {ASL_LANES{1'b0}};
  assign fbtx_ev_refresh    = {ASL_LANES{1'b0}};
  assign fbtx_ev_perr       = {ASL_LANES{1'b0}};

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
