// ============================================================================
// asl_onehot_mux.v : AND-OR select of one word by a one-hot
// ============================================================================

module asl_onehot_mux #(
    parameter WIDTH = 32,
    parameter WAYS  = 8
) (
    input  wire [      WAYS-1:0] select,
    input  wire [WAYS*WIDTH-1:0] ways,
    output reg  [     WIDTH-1:0] word
);

  // A select with no bit set gives zero, and one with several bits set gives
  // the OR of their ways.
  integer way;

  always @(*) begin
    word = {WIDTH{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      word = word | ({WIDTH{select[way]}} & ways[way*WIDTH+:WIDTH]);
    end
  end

endmodule
