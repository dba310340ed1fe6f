// ============================================================================
// asl_sel_first.v : lowest set bit, log-depth tree
// ============================================================================

module asl_sel_first #(
    parameter WIDTH   = 64,
    parameter INDEX_W = 6
) (
    bits,
    found,
    index,
    hot
);

  input wire [WIDTH-1:0] bits;
  output wire found;
  output wire [INDEX_W-1:0] index;
  output wire [WIDTH-1:0] hot;

  // ---------------------------------------------------------------- tree
  // Heap layout: node n has children 2n+1 (lower bits) and 2n+2, leaves start
  // at WIDTH-1. WIDTH must be 2**INDEX_W.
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

  // ---------------------------------------------------------------- one-hot
  // A bit is the first when no lower subtree along its path holds a set bit.
  // Those subtrees are the left siblings of its right-hand ancestors, one for
  // each level, so every bit ORs at most INDEX_W tree nodes, which arrive in
  // order of size.
  genvar leaf;
  genvar level;
  generate
    for (leaf = 0; leaf < WIDTH; leaf = leaf + 1) begin : g_hot
      wire [INDEX_W-1:0] sel_lower;

      for (level = 0; level < INDEX_W; level = level + 1) begin : g_level
        localparam SEL_SUBTREE = leaf >> level;
        localparam SEL_SIBLING = (WIDTH >> level) - 2 + SEL_SUBTREE;

        if (SEL_SUBTREE % 2 == 1) begin : g_right
          assign sel_lower[level] = sel_any[SEL_SIBLING];
        end else begin : g_left
          assign sel_lower[level] = 1'b0;
        end
      end

      assign hot[leaf] = bits[leaf] & ~|sel_lower;
    end
  endgenerate

endmodule
