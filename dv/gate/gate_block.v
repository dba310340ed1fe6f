// ============================================================================
// gate_block.v : block test from model-written stimulus and outputs
// ============================================================================

`timescale 1ps / 1ps

module gate_block;

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  localparam HALF_PERIOD = 1600;
  localparam QUARTER = HALF_PERIOD / 2;
  localparam MAX_ROWS = 16384;
  localparam REPORT_MAX = 30;
  localparam [31:0] META_MAGIC = 32'h6761_7465;
  localparam [31:0] SENTINEL = 32'h0000_00a5;

  // ---------------------------------------------------------------- row layout
  // Same offsets as dv/gate/gate_block_stim.cpp.
  localparam STIM_PPROT = 0;
  localparam STIM_PSTRB = 3;
  localparam STIM_PWDATA = 7;
  localparam STIM_PADDR = 39;
  localparam STIM_PWRITE = 51;
  localparam STIM_PENABLE = 52;
  localparam STIM_PSEL = 53;
  localparam STIM_FLEX = 54;
  localparam STIM_PICK_UPLINK = 55;
  localparam STIM_PICK_LEAF = 79;
  localparam STIM_PICK_VALID = 119;
  localparam STIM_ARR_SHIM = 123;
  localparam STIM_ARR_VALID = 251;
  localparam STIM_TX_BYTES = 255;
  localparam STIM_TX_UPLINK = 311;
  localparam STIM_TX_VALID = 335;
  localparam STIM_UPLINK_UP = 339;
  localparam STIM_DESC_LEN = 403;
  localparam STIM_DESC_LEAF = 459;
  localparam STIM_DESC_GROUP = 499;
  localparam STIM_DESC_KEY = 531;
  localparam STIM_DESC_VALID = 1043;
  localparam STIM_RST_N = 1047;
  localparam STIM_PICK_STAMP = 1048;
  localparam STIM_W = 1088;

  localparam EXP_IRQ = 0;
  localparam EXP_PSLVERR = 1;
  localparam EXP_PRDATA = 2;
  localparam EXP_PREADY = 34;
  localparam EXP_RSP_SHIM = 35;
  localparam EXP_RSP_VALID = 163;
  localparam EXP_PICK_READY = 167;
  localparam EXP_DEC_KIND = 171;
  localparam EXP_DEC_UPLINK = 183;
  localparam EXP_DEC_VALID = 207;
  localparam EXP_DEC_STAMP = 211;
  localparam EXP_W = 247;
  localparam EXP_ROW_W = 496;

  // ---------------------------------------------------------------- ports
  `include "gate_top_harness.vh"

  // ---------------------------------------------------------------- files
  reg     [   STIM_W-1:0] stim          [0:MAX_ROWS];
  reg     [EXP_ROW_W-1:0] expect_row    [0:MAX_ROWS];
  reg     [         31:0] meta          [       0:6];
  reg     [   8*1024-1:0] stim_name;
  reg     [   8*1024-1:0] expect_name;
  reg     [   8*1024-1:0] meta_name;

  integer                 rows;
  integer                 reset_rows;
  integer                 want_decisions;
  integer                 want_responses;
  integer                 want_reads;
  integer                 load_errors;
  integer                 index;

  task load;
    begin
      load_errors = 0;
      if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("expect=%s", expect_name) ||
          !$value$plusargs("meta=%s", meta_name)) begin
        $display("ERROR plusargs +stim=, +expect= and +meta= are required");
        load_errors = load_errors + 1;
      end else begin
        $readmemh(meta_name, meta);
      end
      if (load_errors == 0) begin
        for (index = 0; index < 7; index = index + 1)
          if (^meta[index] === 1'bx) load_errors = load_errors + 1;
        if (load_errors != 0) $display("ERROR meta file missing or short");
        else if (meta[0] !== META_MAGIC || meta[6] !== SENTINEL) begin
          $display("ERROR meta file does not start with the expected words");
          load_errors = load_errors + 1;
        end
      end
      if (load_errors == 0) begin
        rows           = meta[1];
        reset_rows     = meta[2];
        want_decisions = meta[3];
        want_responses = meta[4];
        want_reads     = meta[5];
        if (rows < 1 || rows >= MAX_ROWS) begin
          $display("ERROR %0d rows named in the meta file, at most %0d taken", rows, MAX_ROWS - 1);
          load_errors = load_errors + 1;
        end
      end
      if (load_errors == 0) begin
        $readmemh(stim_name, stim, 0, rows);
        $readmemh(expect_name, expect_row, 0, rows);
        for (index = 0; index < rows; index = index + 1) begin
          if (^stim[index] === 1'bx || ^expect_row[index] === 1'bx) load_errors = load_errors + 1;
        end
        if (stim[rows] !== {(STIM_W / 8) {8'ha5}} || expect_row[rows] !== {(EXP_ROW_W / 8) {8'ha5}})
          load_errors = load_errors + 1;
        if (load_errors != 0)
          $display("ERROR stimulus or expected file short, unknown or without its end row (%0d rows named)",
                   rows);
      end
    end
  endtask

  // ---------------------------------------------------------------- drive
  // A WIN_DATA transfer may complete in any cycle of its access window, and
  // the rest of the window is then driven idle.
  reg     [   STIM_W-1:0] now_stim;
  reg                     apb_held;

  task drive;
    input integer row;
    begin
      now_stim = stim[row];
      if (!now_stim[STIM_PENABLE]) apb_held = 1'b0;
      rst_n       = now_stim[STIM_RST_N];
      desc_valid  = now_stim[STIM_DESC_VALID+:ASL_LANES];
      desc_key    = now_stim[STIM_DESC_KEY+:ASL_LANES*ASL_KEY_W];
      desc_group  = now_stim[STIM_DESC_GROUP+:ASL_LANES*ASL_GROUP_W];
      desc_leaf   = now_stim[STIM_DESC_LEAF+:ASL_LANES*ASL_LEAF_W];
      desc_len    = now_stim[STIM_DESC_LEN+:ASL_LANES*ASL_LEN_W];
      uplink_up   = now_stim[STIM_UPLINK_UP+:ASL_UPLINKS];
      tx_valid    = now_stim[STIM_TX_VALID+:ASL_LANES];
      tx_uplink   = now_stim[STIM_TX_UPLINK+:ASL_LANES*ASL_UPLINK_W];
      tx_bytes    = now_stim[STIM_TX_BYTES+:ASL_LANES*ASL_LEN_W];
      arr_valid   = now_stim[STIM_ARR_VALID+:ASL_LANES];
      arr_shim    = now_stim[STIM_ARR_SHIM+:ASL_LANES*ASL_SHIM_W];
      pick_valid  = now_stim[STIM_PICK_VALID+:ASL_LANES];
      pick_leaf   = now_stim[STIM_PICK_LEAF+:ASL_LANES*ASL_LEAF_W];
      pick_uplink = now_stim[STIM_PICK_UPLINK+:ASL_LANES*ASL_UPLINK_W];
      pick_stamp  = now_stim[STIM_PICK_STAMP+:ASL_LANES*ASL_STAMP_W];
      psel        = now_stim[STIM_PSEL] & ~apb_held;
      penable     = now_stim[STIM_PENABLE] & ~apb_held;
      pwrite      = now_stim[STIM_PWRITE];
      paddr       = now_stim[STIM_PADDR+:ASL_APB_ADDR_W];
      pwdata      = now_stim[STIM_PWDATA+:32];
      pstrb       = now_stim[STIM_PSTRB+:4];
      pprot       = now_stim[STIM_PPROT+:3];
    end
  endtask

  // ---------------------------------------------------------------- compare
  wire    [    EXP_W-1:0] seen = {
    dec_stamp, dec_valid, dec_uplink, dec_kind, pick_ready, rsp_valid, rsp_shim, pready, prdata, pslverr, irq
  };
  reg     [    EXP_W-1:0] want;
  reg     [    EXP_W-1:0] care;
  reg     [    EXP_W-1:0] apb_fields;
  integer                 mismatches;
  integer                 decisions;
  integer                 responses;
  integer                 reads;
  integer                 lane;
  reg                     flex_access;
  reg                     last_flex;

  reg     [    EXP_W-1:0] dec_fields;
  reg     [    EXP_W-1:0] pick_fields;
  reg     [    EXP_W-1:0] rsp_fields;
  reg     [    EXP_W-1:0] ready_field;
  reg     [    EXP_W-1:0] irq_field;

  // field groups for the reports
  initial begin
    apb_fields                                                       = {EXP_W{1'b0}};
    apb_fields[EXP_PSLVERR]                                          = 1'b1;
    apb_fields[EXP_PRDATA+:32]                                       = {32{1'b1}};
    dec_fields                                                       = {EXP_W{1'b0}};
    dec_fields[EXP_DEC_KIND+:ASL_LANES*(ASL_KIND_W+ASL_UPLINK_W+1)] = {ASL_LANES * (ASL_KIND_W + ASL_UPLINK_W + 1) {1'b1}};
    dec_fields[EXP_DEC_STAMP+:ASL_LANES*ASL_STAMP_W]                 = {ASL_LANES * ASL_STAMP_W{1'b1}};
    pick_fields                                                      = {EXP_W{1'b0}};
    pick_fields[EXP_PICK_READY+:ASL_LANES]                           = {ASL_LANES{1'b1}};
    rsp_fields                                                       = {EXP_W{1'b0}};
    rsp_fields[EXP_RSP_SHIM+:ASL_LANES*(ASL_SHIM_W+1)]               = {ASL_LANES * (ASL_SHIM_W + 1) {1'b1}};
    ready_field                                                      = {EXP_W{1'b0}};
    ready_field[EXP_PREADY]                                          = 1'b1;
    irq_field                                                        = {EXP_W{1'b0}};
    irq_field[EXP_IRQ]                                               = 1'b1;
  end

  function integer first_bit;
    input [EXP_W-1:0] field;
    integer bit_index;
    begin
      first_bit = 0;
      for (bit_index = EXP_W - 1; bit_index >= 0; bit_index = bit_index - 1)
        if (field[bit_index]) first_bit = bit_index;
    end
  endfunction

  task report;
    input integer row;
    input [8*16-1:0] what;
    input [EXP_W-1:0] field;
    begin
      mismatches = mismatches + 1;
      if (mismatches <= REPORT_MAX)
        $display(
            "ERROR row %0d cycle %0d %0s: seen %h want %h care %h",
            row,
            row - reset_rows,
            what,
            (seen & field) >> first_bit(field),
            (want & field) >> first_bit(field),
            (care & field) >> first_bit(field)
        );
      else if (mismatches == REPORT_MAX + 1) $display("ERROR further mismatches not printed");
    end
  endtask

  task compare;
    input integer row;
    reg [EXP_W-1:0] general;
    reg [EXP_W-1:0] diff;
    begin
      want        = expect_row[row][0+:EXP_W];
      care        = expect_row[row][EXP_W+:EXP_W];
      flex_access = now_stim[STIM_FLEX] & now_stim[STIM_PENABLE] & ~apb_held;
      last_flex   = flex_access & ~stim[row+1][STIM_PENABLE];

      // Every output under its care bits, except the completion fields of a
      // WIN_DATA transfer, which count only in the cycle PREADY is seen.
      general     = care & ~(now_stim[STIM_FLEX] ? apb_fields : {EXP_W{1'b0}});
      diff        = (seen ^ want) & general;
      if ((diff & dec_fields) !== {EXP_W{1'b0}}) begin
        report(row, "decision", dec_fields);
        for (lane = 0; lane < ASL_LANES; lane = lane + 1)
          if (mismatches <= REPORT_MAX)
            $display(
                "      lane %0d: seen valid %b uplink %0d kind %0d stamp %0d, want valid %b uplink %0d kind %0d stamp %0d",
                lane,
                dec_valid[lane],
                dec_uplink[ASL_UPLINK_W*lane+:ASL_UPLINK_W],
                dec_kind[ASL_KIND_W*lane+:ASL_KIND_W],
                dec_stamp[ASL_STAMP_W*lane+:ASL_STAMP_W],
                want[EXP_DEC_VALID+lane],
                want[EXP_DEC_UPLINK+ASL_UPLINK_W*lane+:ASL_UPLINK_W],
                want[EXP_DEC_KIND+ASL_KIND_W*lane+:ASL_KIND_W],
                want[EXP_DEC_STAMP+ASL_STAMP_W*lane+:ASL_STAMP_W]
            );
      end
      if ((diff & pick_fields) !== {EXP_W{1'b0}}) report(row, "pick_ready", pick_fields);
      if ((diff & rsp_fields) !== {EXP_W{1'b0}}) report(row, "response", rsp_fields);
      if ((diff & (apb_fields | ready_field)) !== {EXP_W{1'b0}})
        report(row, "apb", apb_fields | ready_field);
      if ((diff & irq_field) !== {EXP_W{1'b0}}) report(row, "irq", irq_field);
      if (flex_access && pready === 1'b1) begin
        if (((seen ^ want) & care & apb_fields) !== {EXP_W{1'b0}}) report(row, "win_data", apb_fields);
        apb_held = 1'b1;
      end else if (flex_access && pready !== 1'b0) begin
        report(row, "win_pready", ready_field);
      end else if (last_flex) begin
        report(row, "win_timeout", ready_field);
      end

      for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
        if (care[EXP_DEC_VALID+lane] && want[EXP_DEC_VALID+lane]) decisions = decisions + 1;
        if (care[EXP_RSP_VALID+lane] && want[EXP_RSP_VALID+lane]) responses = responses + 1;
      end
      if (care[EXP_PRDATA+:32] !== 32'd0) reads = reads + 1;
    end
  endtask

  // ---------------------------------------------------------------- run
  // Inputs change a quarter period after the rising edge and outputs are
  // sampled a quarter period before the next one, so pick_ready sees the
  // requests of its own cycle.
  integer row;
  integer stop_after;

  initial begin
    mismatches = 0;
    decisions  = 0;
    responses  = 0;
    reads      = 0;
    apb_held   = 1'b0;
    load;
    if (load_errors != 0) begin
      $display("BLOCK FAIL files not usable");
      $finish;
    end
    $display("gate_block: %0d rows, %0d decisions, %0d responses, %0d reads expected", rows,
             want_decisions, want_responses, want_reads);

    // +stop=N ends a failing run after N mismatches
    if (!$value$plusargs("stop=%d", stop_after)) stop_after = 0;

    @(posedge clk);
    for (row = 0; row < rows && !(stop_after > 0 && mismatches >= stop_after); row = row + 1) begin
      #(QUARTER) drive(row);
      @(negedge clk);
      #(QUARTER) compare(row);
      if (row % 500 == 0) begin
        $display("gate_block: row %0d, %0d mismatches", row, mismatches);
        $fflush;
      end
      @(posedge clk);
    end
    $display("gate_block: %0d of %0d rows run, %0d decisions, %0d responses, %0d reads checked, %0d mismatches",
             row, rows, decisions, responses, reads, mismatches);
    if (row < rows)
      $display("BLOCK FAIL stopped at row %0d after %0d mismatches", row, mismatches);
    else if (decisions != want_decisions || responses != want_responses || reads != want_reads)
      $display("BLOCK FAIL checked counts differ from the meta file (%0d decisions, %0d responses, %0d reads)",
               want_decisions, want_responses, want_reads);
    else if (mismatches != 0)
      $display("BLOCK FAIL %0d mismatches", mismatches);
    else
      $display("BLOCK PASS %0d cycles, %0d decisions, %0d pick responses, %0d reads", rows, decisions,
               responses, reads);
    $finish;
  end

endmodule
