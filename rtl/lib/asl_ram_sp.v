// ============================================================================
// asl_ram_sp.v : single-port RAM wrapper, no write mask
// ============================================================================

module asl_ram_sp #(
    parameter DEPTH  = 2048,
    parameter WIDTH  = 39,
    parameter ADDR_W = 11
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef ASL_MACROS
  // ---------------------------------------------------------------- macros
  generate
    if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_bad_size
      initial $fatal(1, "asl_ram_sp: no macro for %0dx%0d", DEPTH, WIDTH);
    end
  endgenerate
`else
  // ---------------------------------------------------------------- behavioural model
  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ce) begin
      if (we) mem_q[addr] <= wdata;
      else rdata_q <= mem_q[addr];
    end
  end

  assign rdata = rdata_q;
`endif

endmodule
