// ============================================================================
// asl_fbtx_sva.sv : bound assertions for the pick port
// ============================================================================

module asl_fbtx_sva #(
    parameter PICK_TABLE = 1
) (
    clk,
    rst_n,
    pick_valid,
    pick_ready,
    pick_leaf,
    rsp_valid,
    rsp_shim,
    fbtx_tl_clr_valid,
    fbtx_tl_clr_leaf,
    fbtx_tl_clr_tag,
    fbtx_ev_pick,
    fbtx_ev_changed,
    fbtx_ev_refresh,
    fbtx_ev_perr
);

  `include "asl_defs.vh"

  localparam BANK_W = 3;

  input logic clk;
  input logic rst_n;
  input logic [ASL_LANES-1:0] pick_valid;
  input logic [ASL_LANES-1:0] pick_ready;
  input logic [ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  input logic [ASL_LANES-1:0] rsp_valid;
  input logic [ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;
  input logic [ASL_LANES-1:0] fbtx_tl_clr_valid;
  input logic [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  input logic [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  input logic [ASL_LANES-1:0] fbtx_ev_pick;
  input logic [ASL_LANES-1:0] fbtx_ev_changed;
  input logic [ASL_LANES-1:0] fbtx_ev_refresh;
  input logic [ASL_LANES-1:0] fbtx_ev_perr;

  wire [ASL_LANES-1:0] accept = pick_valid & pick_ready;

  // ---------------------------------------------------------------- reset
  // Cycles since the release of reset, saturating at the pick latency.
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < ASL_PICK_LATENCY) since_reset <= since_reset + 1;
  end

  always_comb begin
    if (!rst_n) begin
      a_ready_low_in_reset : assert (pick_ready == '0);
    end
  end

  // ---------------------------------------------------------------- request and response
  // A response comes exactly for each request accepted ASL_PICK_LATENCY
  // cycles earlier.
  a_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= ASL_PICK_LATENCY |-> rsp_valid == $past(
      accept, ASL_PICK_LATENCY
  ));

  a_no_early_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset < ASL_PICK_LATENCY |-> rsp_valid == '0);

  // ---------------------------------------------------------------- one leaf a bank
  generate
    for (genvar i = 0; i < ASL_LANES; i++) begin : g_i
      for (genvar j = i + 1; j < ASL_LANES; j++) begin : g_j
        a_clear_one_leaf :
        assert property (@(posedge clk) disable iff (!rst_n)
            fbtx_tl_clr_valid[i] && fbtx_tl_clr_valid[j] &&
            fbtx_tl_clr_leaf[i*ASL_LEAF_W+:BANK_W] == fbtx_tl_clr_leaf[j*ASL_LEAF_W+:BANK_W] |->
            fbtx_tl_clr_leaf[i*ASL_LEAF_W+:ASL_LEAF_W] == fbtx_tl_clr_leaf[j*ASL_LEAF_W+:ASL_LEAF_W]);

        // Picks of one leaf in one cycle take different entries.
        a_clear_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
            fbtx_tl_clr_valid[i] && fbtx_tl_clr_valid[j] &&
            fbtx_tl_clr_leaf[i*ASL_LEAF_W+:ASL_LEAF_W] == fbtx_tl_clr_leaf[j*ASL_LEAF_W+:ASL_LEAF_W] |->
            fbtx_tl_clr_tag[i*ASL_UPLINK_W+:ASL_UPLINK_W] !=
            fbtx_tl_clr_tag[j*ASL_UPLINK_W+:ASL_UPLINK_W]);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- events
  wire [ASL_LANES-1:0] feedback;

  generate
    for (genvar lane = 0; lane < ASL_LANES; lane++) begin : g_lane
      assign feedback[lane] = rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_FBV_BIT];
    end
  endgenerate

  a_events_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fbtx_ev_pick | fbtx_ev_changed | fbtx_ev_refresh | fbtx_ev_perr) & ~rsp_valid) == '0);

  a_kind_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fbtx_ev_changed & fbtx_ev_refresh) == '0);

  a_kind_is_feedback :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rsp_valid & feedback) == (fbtx_ev_changed | fbtx_ev_refresh));

  a_perr_no_feedback :
  assert property (@(posedge clk) disable iff (!rst_n) (fbtx_ev_perr & feedback) == '0);

  generate
    if (PICK_TABLE != 0) begin : g_table
      a_every_response_counted :
      assert property (@(posedge clk) disable iff (!rst_n) fbtx_ev_pick == rsp_valid);

      for (genvar i = 0; i < ASL_LANES; i++) begin : g_i
        for (genvar j = i + 1; j < ASL_LANES; j++) begin : g_j
          a_accept_one_leaf :
          assert property (@(posedge clk) disable iff (!rst_n)
              accept[i] && accept[j] &&
              pick_leaf[i*ASL_LEAF_W+:BANK_W] == pick_leaf[j*ASL_LEAF_W+:BANK_W] |->
              pick_leaf[i*ASL_LEAF_W+:ASL_LEAF_W] == pick_leaf[j*ASL_LEAF_W+:ASL_LEAF_W]);
        end
      end
    end else begin : g_no_table
      a_no_feedback :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rsp_valid & feedback) == '0 && fbtx_ev_pick == '0 && fbtx_tl_clr_valid == '0 &&
          pick_ready == {ASL_LANES{1'b1}});
    end
  endgenerate

endmodule

bind asl_fbtx asl_fbtx_sva #(
    .PICK_TABLE(PICK_TABLE)
) u_fbtx_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pick_valid       (pick_valid),
    .pick_ready       (pick_ready),
    .pick_leaf        (pick_leaf),
    .rsp_valid        (rsp_valid),
    .rsp_shim         (rsp_shim),
    .fbtx_tl_clr_valid(fbtx_tl_clr_valid),
    .fbtx_tl_clr_leaf (fbtx_tl_clr_leaf),
    .fbtx_tl_clr_tag  (fbtx_tl_clr_tag),
    .fbtx_ev_pick     (fbtx_ev_pick),
    .fbtx_ev_changed  (fbtx_ev_changed),
    .fbtx_ev_refresh  (fbtx_ev_refresh),
    .fbtx_ev_perr     (fbtx_ev_perr)
);
