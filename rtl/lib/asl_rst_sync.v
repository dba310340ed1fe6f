// ============================================================================
// asl_rst_sync.v : reset synchronizer wrapper
// ============================================================================

module asl_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // Assertion is asynchronous, release takes two clock edges.
  reg [1:0] sync_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_out_n = sync_q[1];

endmodule
