// ============================================================================
// asl_sel_first.v : lowest set bit, log-depth tree
// ============================================================================

module asl_sel_first #(
    parameter WIDTH   = 64,
    parameter INDEX_W = 6
) (
    bits,
    found,
    index
);

  input wire [WIDTH-1:0] bits;
  output wire found;
  output wire [INDEX_W-1:0] index;

  // ---------------------------------------------------------------- tree
  // Heap layout: node n has children 2n+1 (lower bits) and 2n+2, leaves start
  // at WIDTH-1. WIDTH must be a power of two.
  localparam SEL_NODES = 2 * WIDTH - 1;

  wire sel_any[0:SEL_NODES-1];
  wire [INDEX_W-1:0] sel_index[0:SEL_NODES-1];

  genvar node;
  generate
    for (node = 0; node < WIDTH; node = node + 1) begin : g_leaf
      localparam [INDEX_W-1:0] SEL_LEAF_INDEX = node;
      assign sel_any[WIDTH-1+node]   = bits[node];
      assign sel_index[WIDTH-1+node] = SEL_LEAF_INDEX;
    end

    for (node = 0; node < WIDTH - 1; node = node + 1) begin : g_node
      assign sel_any[node]   = sel_any[2*node+1] | sel_any[2*node+2];
      assign sel_index[node] = sel_any[2*node+1] ? sel_index[2*node+1] : sel_index[2*node+2];
    end
  endgenerate

  assign found = sel_any[0];
  assign index = sel_index[0];

endmodule
