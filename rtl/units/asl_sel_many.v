// ============================================================================
// asl_sel_many.v : one or more and two or more set bits
// ============================================================================

module asl_sel_many #(
    parameter WIDTH = 64
) (
    bits,
    any,
    many
);

  input wire [WIDTH-1:0] bits;
  output wire any;
  output wire many;

  // ---------------------------------------------------------------- tree
  // Heap layout as in asl_sel_first. WIDTH must be a power of two.
  localparam SEL_NODES = 2 * WIDTH - 1;

  wire sel_any [0:SEL_NODES-1];
  wire sel_many[0:SEL_NODES-1];

  genvar node;
  generate
    for (node = 0; node < WIDTH; node = node + 1) begin : g_leaf
      assign sel_any[WIDTH-1+node]  = bits[node];
      assign sel_many[WIDTH-1+node] = 1'b0;
    end

    for (node = 0; node < WIDTH - 1; node = node + 1) begin : g_node
      assign sel_any[node] = sel_any[2*node+1] | sel_any[2*node+2];
      assign sel_many[node] = sel_many[2*node+1] | sel_many[2*node+2]
          | (sel_any[2*node+1] & sel_any[2*node+2]);
    end
  endgenerate

  assign any  = sel_any[0];
  assign many = sel_many[0];

endmodule
