// ============================================================================
// asl_rst_pipe.v : registered reset stage for one unit
// ============================================================================

// Kept as its own module so that synthesis does not merge the identical
// stages of all units into one flop.
(* keep_hierarchy *)
module asl_rst_pipe (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // Assertion passes straight through, release takes one more clock edge.
  reg stage_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) stage_q <= 1'b0;
    else stage_q <= 1'b1;
  end

  assign rst_out_n = stage_q;

endmodule
