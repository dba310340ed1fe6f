// ============================================================================
// asl_dre_sva.sv : bound assertions for the estimators
// ============================================================================

module asl_dre_sva (
    clk,
    rst_n,
    dre_port_q,
    dre_turn_q,
    dre_cur_q,
    dre_bytes_all,
    dre_metric
);

  `include "asl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [ASL_UPLINK_W-1:0] dre_port_q;
  input logic [ASL_UPLINKS-1:0] dre_turn_q;
  input logic [ASL_DRE_X_W-1:0] dre_cur_q;
  input logic [ASL_UPLINKS*ASL_DRE_X_W-1:0] dre_bytes_all;
  input logic [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;

  localparam [ASL_UPLINKS*ASL_METRIC_W-1:0] FIELD = (1 << ASL_METRIC_W) - 1;

  // ---------------------------------------------------------------- decay port
  a_port_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> dre_port_q == $past(
      dre_port_q
  ) + 1'b1);

  a_turn_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dre_turn_q == {{ASL_UPLINKS - 1{1'b0}}, 1'b1} << dre_port_q);

  // The update of the decaying port relies on this copy.
  a_cur_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      dre_cur_q == dre_bytes_all[dre_port_q*ASL_DRE_X_W+:ASL_DRE_X_W]);

  // ---------------------------------------------------------------- metric vector
  a_metric_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ((dre_metric ^ $past(
      dre_metric
  )) & ~(FIELD << ($past(
      dre_port_q
  ) * ASL_METRIC_W))) == '0);

endmodule

bind asl_dre asl_dre_sva u_dre_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .dre_port_q   (dre_port_q),
    .dre_turn_q   (dre_turn_q),
    .dre_cur_q    (dre_cur_q),
    .dre_bytes_all(dre_bytes_all),
    .dre_metric   (dre_metric)
);
