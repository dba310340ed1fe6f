// ============================================================================
// asl_pend_formal.sv : pending bit of the skew results against the picks
// ============================================================================

module asl_pend_formal (
    clk,
    pick_valid,
    pick_row,
    skew_en,
    stamp_every,
    stamp_shift,
    res_valid,
    res_row,
    res_value,
    res_shift
);

  `include "asl_defs.vh"
  `include "asl_tl_formal_params.vh"

  localparam HISTORY = ASL_PICK_CLEAR - ASL_PICK_READ;

  input wire clk;
  input wire [ASL_LANES-1:0] pick_valid;
  input wire [ASL_LANES-1:0] pick_row;
  input wire skew_en;
  input wire [ASL_STAMP_EVERY_W-1:0] stamp_every;
  input wire [ASL_STAMP_SHIFT_W-1:0] stamp_shift;
  input wire res_valid;
  input wire res_row;
  input wire [ASL_SKEW_W-1:0] res_value;
  input wire [ASL_STAMP_SHIFT_W-1:0] res_shift;

  // ---------------------------------------------------------------- arrivals and stamps
  // The to-leaf entries take no arrivals, and the requests carry no stamps.
  wire [ASL_LANES-1:0] arr_valid = {ASL_LANES{1'b0}};
  wire [ASL_LANES*ASL_LEAF_W-1:0] tl_leaf = {ASL_LANES * ASL_LEAF_W{1'b0}};
  wire [ASL_LANES*ASL_UPLINK_W-1:0] tl_tag = {ASL_LANES * ASL_UPLINK_W{1'b0}};
  wire [ASL_LANES*ASL_METRIC_W-1:0] arr_metric = {ASL_LANES * ASL_METRIC_W{1'b0}};
  wire [ASL_LANES*ASL_STAMP_W-1:0] pick_stamp = {ASL_LANES * ASL_STAMP_W{1'b0}};

  `include "asl_tl_formal_env.svh"

  // ---------------------------------------------------------------- start state
  // The to-leaf entries start cleared; the two pointer words start with
  // any value, so a stored result may be pending, stale or of bad parity.
  wire [ASL_PW_W-1:0] stored0 = u_tol.g_bank[0].u_ptr_ram.mem_q[0][ASL_PW_W-1:0];
  wire [ASL_PW_W-1:0] stored1 = u_tol.g_bank[0].u_ptr_ram.mem_q[1][ASL_PW_W-1:0];

  always @(*) begin
    if (!rst_n) begin
      m_start_clear : assume ((word00 | word01 | word10 | word11) == 0);
    end
  end

  // ---------------------------------------------------------------- write port
  wire pw_wen = u_tol.tol_pw_wen[0];
  wire pw_row = u_tol.tol_pw_row[0];
  wire [ASL_PW_W-1:0] pw_data = u_tol.tol_pw_wdata;
  wire [ASL_PW_W-1:0] pw_mask = u_tol.tol_pw_wmask;
  wire res_write = pw_wen && pw_mask[ASL_PW_RES_LSB];

  // ---------------------------------------------------------------- reference
  // Per leaf the last result presented and whether it is newer than the
  // leaf's last result write; the rows of the result writes of the last
  // three cycles; and the requests in flight.
  reg [ASL_SKEW_W-1:0] last_value[0:ROWS-1];
  reg [ASL_STAMP_SHIFT_W-1:0] last_shift[0:ROWS-1];
  reg [ROWS-1:0] fresh = {ROWS{1'b0}};
  reg [HISTORY-1:0] rhist_valid = {HISTORY{1'b0}};
  reg rhist_row[0:HISTORY-1];
  reg [ASL_LANES-1:0] acc_h[1:ASL_PICK_LATENCY];
  reg [ASL_LANES-1:0] row_h[1:ASL_PICK_LATENCY];
  reg [ASL_PW_W-1:0] rdptr_h[1:4];
  reg [1:2] pclr_h = 2'b00;
  reg [1:2] prow_h;
  reg [ASL_PW_W-1:0] stored_h[0:ROWS-1][1:1];
  reg [ROWS-1:0] fall_q;
  reg [ASL_SKEW_W-1:0] fall_res_q[0:ROWS-1];
  reg started = 1'b0;
  integer k;
  integer r;

  wire [ASL_PW_W-1:0] stored[0:ROWS-1];
  assign stored[0] = stored0;
  assign stored[1] = stored1;

  always @(posedge clk) begin
    started <= rst_n;
    if (rst_n) begin
      rhist_valid <= {rhist_valid[HISTORY-2:0], res_write};
      if (res_write) fresh[pw_row] <= 1'b0;
      if (res_valid) begin
        fresh[res_row]      <= 1'b1;
        last_value[res_row] <= res_value;
        last_shift[res_row] <= res_shift;
      end
    end
    rhist_row[0] <= pw_row;
    for (k = 1; k < HISTORY; k = k + 1) rhist_row[k] <= rhist_row[k-1];
    acc_h[1] <= rst_n ? pick_valid & pick_ready : {ASL_LANES{1'b0}};
    row_h[1] <= pick_row;
    for (k = 2; k <= ASL_PICK_LATENCY; k = k + 1) begin
      acc_h[k] <= acc_h[k-1];
      row_h[k] <= row_h[k-1];
    end
    rdptr_h[1] <= rd_ptr;
    for (k = 2; k <= 4; k = k + 1) rdptr_h[k] <= rdptr_h[k-1];
    pclr_h <= {rst_n && pend_clr[0], pclr_h[1]};
    prow_h <= {ptr_row[0], prow_h[1]};
    for (r = 0; r < ROWS; r = r + 1) begin
      stored_h[r][1] <= stored[r];
    end
  end

  // ---------------------------------------------------------------- p_pend_only_pick
  // The pending bit is written 0 only by a pick pointer write of its row
  // that carried the report, with no result of the row written in the three
  // cycles before or in the same cycle.
  reg seen;

  always @(*) begin
    seen = 1'b0;
    for (k = 0; k < HISTORY; k = k + 1) seen = seen | (rhist_valid[k] && rhist_row[k] == pw_row);
    if (rst_n && pw_wen && pw_mask[ASL_PW_PEND_BIT] && !pw_data[ASL_PW_PEND_BIT]) begin
      p_pend_only_pick : assert (ptr_wen[0] && pend_clr[0] && pw_row == ptr_row[0] && !seen &&
          !res_write);
    end
  end

  // ---------------------------------------------------------------- p_result_newer
  // A result write stores the latest result presented for its leaf, newer
  // than the leaf's last result write, with the pending bit and even
  // parity; and the pending bit is set only by a result write.
  always @(*) begin
    if (rst_n && res_write) begin
      p_result_newer : assert (fresh[pw_row] &&
          pw_data[ASL_PW_RES_LSB+:ASL_SKEW_W] == last_value[pw_row] &&
          pw_data[ASL_PW_SHIFT_LSB+:ASL_STAMP_SHIFT_W] == last_shift[pw_row] &&
          pw_mask[ASL_PW_PAR_BIT:ASL_PW_PEND_BIT] == {ASL_PW_W - ASL_PW_PEND_BIT{1'b1}} &&
          pw_data[ASL_PW_PEND_BIT] && !(^pw_data[ASL_PW_PAR_BIT:ASL_PW_RES_LSB]));
    end
    if (rst_n && pw_wen && pw_mask[ASL_PW_PEND_BIT] && pw_data[ASL_PW_PEND_BIT]) begin
      p_pend_set_by_result : assert (res_write);
    end
  end

  // ---------------------------------------------------------------- p_pend_clr_carried
  // A pointer write in cycle c = a + 4 asks for the clear only for a group
  // that carried the report: in c + 2 a response of a request of that leaf
  // accepted in a has kind report and carries the result that the read of
  // a + 1 returned with the pending bit set and good parity. And every
  // report response asks for the clear of its leaf.
  reg carried;
  integer i;

  always @(*) begin
    carried = 1'b0;
    for (i = 0; i < ASL_LANES; i = i + 1) begin
      if (rsp_valid[i] && acc_h[ASL_PICK_LATENCY][i] && row_h[ASL_PICK_LATENCY][i] == prow_h[2] &&
          rsp_shim[i*ASL_SHIM_W+ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W] == ASL_SHIM_KIND_REPORT &&
          rsp_shim[i*ASL_SHIM_W+ASL_SHIM_PAY_LSB+:ASL_SHIM_PAY_W] ==
          {1'b0, rdptr_h[4][ASL_PW_RES_LSB+:ASL_SKEW_W]}) begin
        carried = 1'b1;
      end
    end
    if (started && pclr_h[2]) begin
      p_pend_clr_carried : assert (carried && rdptr_h[4][ASL_PW_PEND_BIT] &&
          !(^rdptr_h[4][ASL_PW_PAR_BIT:ASL_PW_RES_LSB]));
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_report
      always @(*) begin
        if (started && rsp_valid[lane] &&
            rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W] == ASL_SHIM_KIND_REPORT) begin
          p_report_clears : assert (acc_h[ASL_PICK_LATENCY][lane] && pclr_h[2] &&
              prow_h[2] == row_h[ASL_PICK_LATENCY][lane]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- p_fall_reported
  // End to end on the stored words: when the pending bit of a leaf's word
  // falls, the word's result was stored unchanged since the read of the
  // group that cleared it, and two cycles later a report response of that
  // leaf carries it.
  reg [ROWS-1:0] fall;
  reg [ROWS-1:0] told;

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      fall[r] = started && stored_h[r][1][ASL_PW_PEND_BIT] && !stored[r][ASL_PW_PEND_BIT];
      told[r] = 1'b0;
      for (i = 0; i < ASL_LANES; i = i + 1) begin
        if (rsp_valid[i] && acc_h[ASL_PICK_LATENCY][i] && row_h[ASL_PICK_LATENCY][i] == r &&
            rsp_shim[i*ASL_SHIM_W+ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W] == ASL_SHIM_KIND_REPORT &&
            rsp_shim[i*ASL_SHIM_W+ASL_SHIM_PAY_LSB+:ASL_SHIM_PAY_W] == {1'b0, fall_res_q[r]}) begin
          told[r] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    fall_q <= fall;
    for (r = 0; r < ROWS; r = r + 1) begin
      fall_res_q[r] <= stored_h[r][1][ASL_PW_RES_LSB+:ASL_SKEW_W];
    end
  end

  generate
    genvar row;
    for (row = 0; row < ROWS; row = row + 1) begin : g_fall
      always @(*) begin
        // A word written in c is seen from c + 1, so a fall seen in c + 1
        // was written in c = a + 4, by the pick pointer write of the row.
        // The result stored in c is the one that the group's read returned
        // in a + 2 (rdptr_h[3] in c + 1), and the group's response comes in
        // c + 2.
        if (fall[row]) begin
          p_fall_unchanged : assert (pclr_h[1] && prow_h[1] == row &&
              rdptr_h[3][ASL_PW_PAR_BIT:ASL_PW_RES_LSB] ==
              stored_h[row][1][ASL_PW_PAR_BIT:ASL_PW_RES_LSB]);
        end
        if (started && fall_q[row]) begin
          p_fall_reported : assert (told[row]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- reach
  always @(*) begin
    if (rst_n) begin
      c_report : cover (|ev_report);
      c_pend_clear : cover (pw_wen && pw_mask[ASL_PW_PEND_BIT] && !pw_data[ASL_PW_PEND_BIT]);
      c_merge : cover (res_write && ptr_wen[0]);
      c_cancel : cover (ptr_wen[0] && pend_clr[0] && !pw_mask[ASL_PW_PEND_BIT]);
      c_fall : cover (|fall);
      c_stamp_and_report : cover (|ev_stamp && |ev_report);
    end
  end

  wire unused_formal = ^{clr_valid, clr_leaf, clr_tag, clr_metric, clr_par, ptr_value, drop_count,
      ev_lost, ev_pick, ev_changed, ev_refresh, ev_perr, ev_rperr, rd_data};

endmodule
