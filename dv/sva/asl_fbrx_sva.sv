// ============================================================================
// asl_fbrx_sva.sv : bound assertions for the shim ingress
// ============================================================================

module asl_fbrx_sva (
    clk,
    rst_n,
    arr_valid,
    arr_shim,
    fbrx_fl_valid,
    fbrx_tl_valid,
    fbrx_st_valid,
    fbrx_rp_valid,
    fbrx_payload,
    fbrx_ev_bad,
    fbrx_ev_arrival
);

  `include "asl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [ASL_LANES-1:0] arr_valid;
  input logic [ASL_LANES*ASL_SHIM_W-1:0] arr_shim;
  input logic [ASL_LANES-1:0] fbrx_fl_valid;
  input logic [ASL_LANES-1:0] fbrx_tl_valid;
  input logic [ASL_LANES-1:0] fbrx_st_valid;
  input logic [ASL_LANES-1:0] fbrx_rp_valid;
  input logic [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;
  input logic [ASL_LANES-1:0] fbrx_ev_bad;
  input logic [ASL_LANES-1:0] fbrx_ev_arrival;

  // ---------------------------------------------------------------- arrival events
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) (fbrx_ev_bad & fbrx_ev_arrival) == '0);

  a_event_follows_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (fbrx_ev_bad | fbrx_ev_arrival) == $past(
      arr_valid
  ));

  // ---------------------------------------------------------------- table writes
  a_path_write :
  assert property (@(posedge clk) disable iff (!rst_n) fbrx_tl_valid == fbrx_ev_arrival);

  a_feedback_write :
  assert property (@(posedge clk) disable iff (!rst_n) (fbrx_fl_valid & ~fbrx_ev_arrival) == '0);

  // ---------------------------------------------------------------- payload kinds
  // A good arrival has one payload kind, and only good arrivals have one.
  a_kind_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fbrx_st_valid | fbrx_rp_valid) & ~fbrx_ev_arrival) == '0);

  a_kind_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fbrx_fl_valid & fbrx_st_valid) == '0 && (fbrx_fl_valid & fbrx_rp_valid) == '0 &&
      (fbrx_st_valid & fbrx_rp_valid) == '0);

  // The arrivals of the previous cycle, held here so that each lane's
  // fields are compared with plain registers.
  logic [ASL_LANES*ASL_SHIM_W-1:0] shim_q;
  logic [ASL_LANES-1:0] valid_q;
  logic live_q;

  always_ff @(posedge clk) begin
    shim_q  <= arr_shim;
    valid_q <= arr_valid;
    live_q  <= rst_n;
  end

  generate
    for (genvar lane = 0; lane < ASL_LANES; lane++) begin : g_lane
      wire [ASL_SHIM_W-1:0] shim = shim_q[lane*ASL_SHIM_W+:ASL_SHIM_W];
      wire [ASL_SHIM_KIND_W-1:0] kind = shim[ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W];
      wire good = live_q && valid_q[lane] &&
          shim[ASL_SHIM_VER_LSB+:ASL_SHIM_VER_W] == ASL_SHIM_VERSION;

      a_kind_follows_shim :
      assert property (@(posedge clk) disable iff (!rst_n)
          good |-> fbrx_fl_valid[lane] == (kind == ASL_SHIM_KIND_PAIR) &&
          fbrx_st_valid[lane] == (kind == ASL_SHIM_KIND_STAMP) &&
          fbrx_rp_valid[lane] == (kind == ASL_SHIM_KIND_REPORT));

      a_payload_follows_shim :
      assert property (@(posedge clk) disable iff (!rst_n)
          live_q && valid_q[lane] |->
          fbrx_payload[lane*ASL_SHIM_PAY_W+:ASL_SHIM_PAY_W] == shim[ASL_SHIM_PAY_LSB+:ASL_SHIM_PAY_W]);
    end
  endgenerate

endmodule

bind asl_fbrx asl_fbrx_sva u_fbrx_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .arr_valid      (arr_valid),
    .arr_shim       (arr_shim),
    .fbrx_fl_valid  (fbrx_fl_valid),
    .fbrx_tl_valid  (fbrx_tl_valid),
    .fbrx_st_valid  (fbrx_st_valid),
    .fbrx_rp_valid  (fbrx_rp_valid),
    .fbrx_payload   (fbrx_payload),
    .fbrx_ev_bad    (fbrx_ev_bad),
    .fbrx_ev_arrival(fbrx_ev_arrival)
);
