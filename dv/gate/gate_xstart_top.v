// ============================================================================
// gate_xstart_top.v : reset from unknown state, block netlist
// ============================================================================

`timescale 1ps / 1ps

module gate_xstart_top;

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  localparam APB_WAIT_MAX = 16;
  localparam HALF_PERIOD = 1600;
  localparam RESET_CYCLES = 8;
  localparam QUIET_CYCLES = 3;
  localparam INIT_CYCLES = 2200;
  localparam DESC_CYCLES = 16;
  localparam DRAIN_CYCLES = 40;
  localparam CONTROL_W = 4 * ASL_LANES + 3;

  // ---------------------------------------------------------------- ports
  `include "gate_top_harness.vh"

  // ---------------------------------------------------------------- control checks
  // Sampled mid-cycle, from the first cycle of reset. Outputs must be low in
  // reset and in the three cycles after it, and known in every cycle.
  wire    [CONTROL_W-1:0] control = {dec_valid, pick_ready, rsp_valid, pready, pslverr, irq};
  integer                 cycle;
  integer                 errors;
  integer                 decisions;
  reg                     quiet;

  initial begin
    cycle     = 0;
    errors    = 0;
    decisions = 0;
    quiet     = 1'b1;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10)
        $display(
            "ERROR cycle %0d: unknown control dec_valid=%b pick_ready=%b rsp_valid=%b pready=%b pslverr=%b irq=%b",
            cycle,
            dec_valid,
            pick_ready,
            rsp_valid,
            pready,
            pslverr,
            irq
        );
    end else if (quiet && control != {CONTROL_W{1'b0}}) begin
      errors = errors + 1;
      if (errors <= 10) $display("ERROR cycle %0d: control %b asserted in reset", cycle, control);
    end
    decisions = decisions + dec_valid[0] + dec_valid[1] + dec_valid[2] + dec_valid[3];
  end

  // ---------------------------------------------------------------- APB
  task apb_read;
    input [ASL_APB_ADDR_W-1:0] address;
    output [31:0] data;
    integer wait_cycles;
    begin
      @(posedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= address;
      @(posedge clk);
      penable <= 1'b1;
      @(posedge clk);
      wait_cycles = 0;
      while (pready !== 1'b1 && wait_cycles < APB_WAIT_MAX) begin
        @(posedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (pready !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR read of %h had no PREADY in %0d cycles", address, APB_WAIT_MAX);
      end
      data = prdata;
      if (^prdata === 1'bx) begin
        errors = errors + 1;
        $display("ERROR read of %h returned %h", address, prdata);
      end
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------- stimulus
  integer step;
  integer sent;
  reg [31:0] value;

  initial begin
    rst_n       = 1'b0;
    desc_valid  = {ASL_LANES{1'b0}};
    desc_key    = {ASL_LANES * ASL_KEY_W{1'b0}};
    desc_group  = {ASL_LANES * ASL_GROUP_W{1'b0}};
    desc_leaf   = {ASL_LANES * ASL_LEAF_W{1'b0}};
    desc_len    = {ASL_LANES * ASL_LEN_W{1'b0}};
    uplink_up   = {ASL_UPLINKS{1'b1}};
    tx_valid    = {ASL_LANES{1'b0}};
    tx_uplink   = {ASL_LANES * ASL_UPLINK_W{1'b0}};
    tx_bytes    = {ASL_LANES * ASL_LEN_W{1'b0}};
    arr_valid   = {ASL_LANES{1'b0}};
    arr_shim    = {ASL_LANES * ASL_SHIM_W{1'b0}};
    pick_valid  = {ASL_LANES{1'b0}};
    pick_leaf   = {ASL_LANES * ASL_LEAF_W{1'b0}};
    pick_uplink = {ASL_LANES * ASL_UPLINK_W{1'b0}};
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = {ASL_APB_ADDR_W{1'b0}};
    pwdata      = 32'd0;
    pstrb       = 4'd0;
    pprot       = 3'd0;
    sent        = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2) rst_n = 1'b1;
    repeat (QUIET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2) quiet = 1'b0;

    // init runs from cycle 0
    repeat (INIT_CYCLES) @(posedge clk);
    apb_read(ASL_REG_ID, value);
    $display("ID     %h", value);
    apb_read(ASL_REG_STATUS, value);
    $display("STATUS %h", value);
    if (value[0] !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR init still busy after %0d cycles", INIT_CYCLES);
    end

    // one descriptor a lane a cycle
    for (step = 0; step < DESC_CYCLES; step = step + 1) begin
      @(posedge clk);
      desc_valid <= {ASL_LANES{1'b1}};
      desc_key   <= {ASL_LANES{step[31:0], 96'h5a5a_0000_1234_0000_0000_0001}};
      desc_len   <= {ASL_LANES{14'd64}};
      sent = sent + ASL_LANES;
    end
    @(posedge clk);
    desc_valid <= {ASL_LANES{1'b0}};
    repeat (DRAIN_CYCLES) @(posedge clk);
    apb_read(ASL_REG_IRQ_STATUS, value);
    $display("IRQ_STATUS %h", value);

    if (decisions != sent) begin
      errors = errors + 1;
      $display("ERROR %0d decisions for %0d descriptors", decisions, sent);
    end
    if (errors == 0) $display("XSTART PASS after %0d cycles, %0d decisions", cycle, decisions);
    else $display("XSTART FAIL with %0d errors", errors);
    $finish;
  end

endmodule
