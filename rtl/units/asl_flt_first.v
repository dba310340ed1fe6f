// ============================================================================
// asl_flt_first.v : lowest set bit of each request vector
// ============================================================================

module asl_flt_first (
    request,
    first
);

  parameter WIDTH = 16;
  parameter COUNT = 1;

  input wire [COUNT*WIDTH-1:0] request;
  output reg [COUNT*WIDTH-1:0] first;

  integer vector;
  integer span;
  integer position;
  reg [WIDTH-1:0] below;

  // The requests below each bit are ORed as a log-depth prefix.
  always @(*) begin
    for (vector = 0; vector < COUNT; vector = vector + 1) begin
      below = {request[vector*WIDTH+:WIDTH-1], 1'b0};
      for (span = 1; span < WIDTH; span = span * 2) begin
        for (position = WIDTH - 1; position >= span; position = position - 1) begin
          below[position] = below[position] | below[position-span];
        end
      end
      first[vector*WIDTH+:WIDTH] = request[vector*WIDTH+:WIDTH] & ~below;
    end
  end

endmodule
