// ============================================================================
// asl_cg.v : clock gate wrapper
// ============================================================================

module asl_cg (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef ASL_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  // ---------------------------------------------------------------- latch model
  reg en_latch;

  always @(*) begin
    if (!clk) en_latch = en | test_en;
  end

  assign gclk = clk & en_latch;
`endif

endmodule
