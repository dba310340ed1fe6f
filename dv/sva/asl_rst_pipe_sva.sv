// ============================================================================
// asl_rst_pipe_sva.sv : bound checker for the unit reset stages
// ============================================================================

module asl_rst_pipe_sva (
    input wire clk,
    input wire rst_in_n,
    input wire rst_out_n
);

  default clocking cb @(posedge clk);
  endclocking

  // $past has no history at the first edge
  reg past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // ---------------------------------------------------------------- stage
  // Every stage takes the synchronizer output, so stages that follow it by
  // exactly one edge all release their units in the same cycle.
  a_assert_through :
  assert property (!rst_in_n |-> !rst_out_n);

  a_hold_one_edge :
  assert property (past_valid && !$past(rst_in_n) |-> !rst_out_n);

  a_release_one_edge :
  assert property (past_valid && rst_in_n && $past(rst_in_n) |-> rst_out_n);

endmodule

bind asl_rst_pipe asl_rst_pipe_sva u_rst_pipe_sva (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);
