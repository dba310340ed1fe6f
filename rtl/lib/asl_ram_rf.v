// ============================================================================
// asl_ram_rf.v : two-port register file wrapper with bit write mask
// ============================================================================

module asl_ram_rf #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask
);

`ifdef ASL_MACROS
  // ---------------------------------------------------------------- macros
  generate
    if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end else begin : g_bad_size
      initial $fatal(1, "asl_ram_rf: no macro for %0dx%0d", DEPTH, WIDTH);
    end
  endgenerate
`else
  // ---------------------------------------------------------------- behavioural model
  // A read in the cycle of a write to the same word returns the old word.
  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ren) rdata_q <= mem_q[raddr];
    if (wen) mem_q[waddr] <= (mem_q[waddr] & ~wmask) | (wdata & wmask);
  end

  assign rdata = rdata_q;
`endif

endmodule
