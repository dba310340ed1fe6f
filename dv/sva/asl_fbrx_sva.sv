// ============================================================================
// asl_fbrx_sva.sv : bound assertions for the shim ingress
// ============================================================================

module asl_fbrx_sva (
    clk,
    rst_n,
    arr_valid,
    fbrx_fl_valid,
    fbrx_tl_valid,
    fbrx_ev_bad,
    fbrx_ev_arrival
);

  `include "asl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [ASL_LANES-1:0] arr_valid;
  input logic [ASL_LANES-1:0] fbrx_fl_valid;
  input logic [ASL_LANES-1:0] fbrx_tl_valid;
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

endmodule

bind asl_fbrx asl_fbrx_sva u_fbrx_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .arr_valid      (arr_valid),
    .fbrx_fl_valid  (fbrx_fl_valid),
    .fbrx_tl_valid  (fbrx_tl_valid),
    .fbrx_ev_bad    (fbrx_ev_bad),
    .fbrx_ev_arrival(fbrx_ev_arrival)
);
