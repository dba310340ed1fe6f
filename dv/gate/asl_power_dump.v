// ============================================================================
// asl_power_dump.v : switching activity window of the T3 run
// ============================================================================

// The window opens SKIP cycles after the first descriptor and covers the
// rest of the run. Verilator writes the whole run's length as the SAIF
// duration, so the window start is printed for the power script to correct.
// Simulated time is 1 ps a unit and advances 3125 units a clock cycle.
module asl_power_dump (
    clk,
    rst_n,
    desc_valid
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] desc_valid;

  import "DPI-C" function void asl_gate_trace_on();
  import "DPI-C" function void asl_gate_time_step(input int step);

  localparam HIGH_PS = 1563;
  localparam LOW_PS = 1562;

  reg     [8*256-1:0] saif_path;
  reg                 enabled;
  reg                 traffic;
  reg                 opened;
  integer             skip;
  integer             count;

  initial begin
    enabled = $value$plusargs("saif=%s", saif_path);
    if (!$value$plusargs("saif_skip=%d", skip)) skip = 3000;
    if (enabled) asl_gate_trace_on();
    traffic = 1'b0;
    opened  = 1'b0;
    count   = 0;
  end

  // ---------------------------------------------------------------- time
  always @(posedge clk) begin
    if (enabled) asl_gate_time_step(HIGH_PS);
  end

  always @(negedge clk) begin
    if (enabled) asl_gate_time_step(LOW_PS);
  end

  // ---------------------------------------------------------------- window
  always @(posedge clk) begin
    if (enabled && rst_n && !opened) begin
      if (traffic) count = count + 1;
      if (|desc_valid) traffic = 1'b1;
      if (traffic && count == skip) begin
        opened = 1'b1;
        $display("SAIF window opens at %0t", $time);
        $dumpfile(saif_path);
        $dumpvars(0, asl_top);
      end
    end
  end

endmodule

bind asl_top asl_power_dump u_power_dump (
    .clk       (clk),
    .rst_n     (rst_n),
    .desc_valid(desc_valid)
);
