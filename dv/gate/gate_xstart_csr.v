// ============================================================================
// gate_xstart_csr.v : reset from unknown state, register unit netlist
// ============================================================================

`timescale 1ps / 1ps

module gate_xstart_csr;

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  localparam APB_WAIT_MAX = 16;
  localparam HALF_PERIOD = 1600;
  localparam RESET_CYCLES = 8;
  localparam RUN_CYCLES = 64;
  localparam CONTROL_W = 9;

  // ---------------------------------------------------------------- ports
  reg                       clk;
  reg                       rst_n;
  reg                       psel;
  reg                       penable;
  reg                       pwrite;
  reg  [ASL_APB_ADDR_W-1:0] paddr;
  reg  [              31:0] pwdata;
  reg  [               3:0] pstrb;
  wire                      pready;
  wire [              31:0] prdata;
  wire                      pslverr;
  wire                      irq;
  wire                      csr_flush;
  wire                      csr_win_req;
  wire                      csr_commit_req;
  wire                      csr_weight_wr;
  wire                      csr_shift_change;
  wire                      csr_info_rd;

  // Unit inputs from the rest of the block are held idle.
  asl_csr u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (3'd0),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .irq               (irq),
      .csr_cong_en_lane  (),
      .csr_leaf_id       (),
      .csr_seed0         (),
      .csr_seed1         (),
      .csr_clk_period    (),
      .csr_quantum       (),
      .csr_gap           (),
      .csr_gap_lane      (),
      .csr_admin_down    (),
      .csr_dre_shift     (),
      .csr_dre_thr       (),
      .csr_speed         (),
      .csr_age_period    (),
      .csr_weight        (),
      .csr_weight_wr     (csr_weight_wr),
      .csr_flush         (csr_flush),
      .csr_win_req       (csr_win_req),
      .csr_win_write     (),
      .csr_win_group     (),
      .csr_win_quad      (),
      .csr_win_wdata     (),
      .csr_win_strb      (),
      .chg_win_ack       (1'b0),
      .chg_win_rdata     (32'd0),
      .csr_commit_req    (csr_commit_req),
      .csr_commit_op     (),
      .csr_commit_group  (),
      .chg_commit_busy   (1'b0),
      .chg_grp_valid     ({ASL_GROUPS{1'b0}}),
      .chg_ev_commit     (1'b0),
      .chg_ev_commit_wait(1'b0),
      .age_init_busy     (1'b0),
      .age_window        (1'b0),
      .age_ev_init_done  (1'b0),
      .lane_events       ({ASL_LANES * ASL_LEV_W{1'b0}}),
      .lane_bytes        ({ASL_LANES * ASL_LEN_W{1'b0}}),
      .flt_events        ({ASL_LANES * ASL_FEV_W{1'b0}}),
      .flt_wr_count      ({ASL_LANES * ASL_FLT_WCNT_W{1'b0}}),
      .sel_tile_use      ({ASL_TILES{1'b0}}),
      .sel_rd_en_s9      ({ASL_TILES{1'b0}}),
      .ctb_perr_count    (2'd0),
      .ctb_drop_count    (3'd0),
      .ctb_ev_scrub_ovr  (1'b0),
      .fbrx_ev_bad       ({ASL_LANES{1'b0}}),
      .fbrx_ev_arrival   ({ASL_LANES{1'b0}}),
      .fbtx_ev_pick      ({ASL_LANES{1'b0}}),
      .fbtx_ev_changed   ({ASL_LANES{1'b0}}),
      .fbtx_ev_refresh   ({ASL_LANES{1'b0}}),
      .fbtx_ev_perr      ({ASL_LANES{1'b0}}),
      .ctb_tl_drop_count (3'd0),
      .csr_skew_en       (),
      .csr_adapt_en      (),
      .csr_stamp_shift   (),
      .csr_shift_change  (csr_shift_change),
      .csr_stamp_every   (),
      .csr_skew_window   (),
      .csr_skew_classes  (),
      .csr_skew_age      (),
      .csr_gap_min       (),
      .csr_gap_margin    (),
      .csr_path_class    (),
      .csr_skew_leaf     (),
      .csr_info_rd       (csr_info_rd),
      .gap_info          (32'd0),
      .sel_tile_rsv      (1'b0),
      .skew_ev_sample    (1'b0),
      .skew_ev_skip      (3'd0),
      .skew_ev_result    (1'b0),
      .skew_ev_perr      (1'b0),
      .ctb_ev_lost       (1'b0),
      .fbtx_ev_stamp     ({ASL_LANES{1'b0}}),
      .fbtx_ev_report    ({ASL_LANES{1'b0}}),
      .fbtx_ev_rperr     ({ASL_LANES{1'b0}}),
      .fbrx_rp_valid     ({ASL_LANES{1'b0}}),
      .gap_ev_drop       (3'd0)
  );

  // ---------------------------------------------------------------- clock
  // The cell models have no delays, so the period only orders events.
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // ---------------------------------------------------------------- control checks
  wire [CONTROL_W-1:0] control = {
    pready, pslverr, irq, csr_flush, csr_win_req, csr_commit_req, csr_weight_wr, csr_shift_change, csr_info_rd
  };
  integer cycle;
  integer errors;

  initial begin
    cycle  = 0;
    errors = 0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10)
        $display(
            "ERROR cycle %0d: unknown control pready=%b pslverr=%b irq=%b flush=%b win_req=%b commit_req=%b weight_wr=%b shift_change=%b info_rd=%b",
            cycle,
            pready,
            pslverr,
            irq,
            csr_flush,
            csr_win_req,
            csr_commit_req,
            csr_weight_wr,
            csr_shift_change,
            csr_info_rd
        );
    end else if (!rst_n && control != {CONTROL_W{1'b0}}) begin
      errors = errors + 1;
      if (errors <= 10) $display("ERROR cycle %0d: control %b asserted in reset", cycle, control);
    end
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
  reg [31:0] value;

  initial begin
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = {ASL_APB_ADDR_W{1'b0}};
    pwdata  = 32'd0;
    pstrb   = 4'd0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2) rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    apb_read(ASL_REG_ID, value);
    $display("ID         %h", value);
    apb_read(ASL_REG_STATUS, value);
    $display("STATUS     %h", value);
    apb_read(ASL_REG_IRQ_STATUS, value);
    $display("IRQ_STATUS %h", value);

    if (errors == 0) $display("XSTART PASS after %0d cycles", cycle);
    else $display("XSTART FAIL with %0d errors", errors);
    $finish;
  end

endmodule
