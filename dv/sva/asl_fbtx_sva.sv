// ============================================================================
// asl_fbtx_sva.sv : bound assertions for the pick port
// ============================================================================

module asl_fbtx_sva #(
    parameter PICK_TABLE = 1
) (
    clk,
    rst_n,
    pick_valid,
    pick_ready,
    pick_leaf,
    pick_stamp,
    rsp_valid,
    rsp_shim,
    ctb_tl_clr_q,
    ctb_tl_rd_ptr,
    fbtx_tl_clr_valid,
    fbtx_tl_clr_leaf,
    fbtx_tl_clr_tag,
    fbtx_tl_ptr_wen,
    fbtx_tl_ptr_row,
    fbtx_tl_pend_clr,
    fbtx_ev_pick,
    fbtx_ev_changed,
    fbtx_ev_refresh,
    fbtx_ev_perr,
    fbtx_ev_stamp,
    fbtx_ev_report,
    fbtx_ev_rperr
);

  `include "asl_defs.vh"

  localparam BANK_W = 3;
  localparam BANKS = ASL_CTB_BANKS;

  // The clear of the init that starts in cycle 0 ends in cycle 135.
  localparam int unsigned FIRST_READ = 8 + ASL_CTB_ROWS;

  input logic clk;
  input logic rst_n;
  input logic [ASL_LANES-1:0] pick_valid;
  input logic [ASL_LANES-1:0] pick_ready;
  input logic [ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  input logic [ASL_LANES*ASL_STAMP_W-1:0] pick_stamp;
  input logic [ASL_LANES-1:0] rsp_valid;
  input logic [ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;
  input logic ctb_tl_clr_q;
  input logic [BANKS*ASL_PW_W-1:0] ctb_tl_rd_ptr;
  input logic [ASL_LANES-1:0] fbtx_tl_clr_valid;
  input logic [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  input logic [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  input logic [BANKS-1:0] fbtx_tl_ptr_wen;
  input logic [BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  input logic [BANKS-1:0] fbtx_tl_pend_clr;
  input logic [ASL_LANES-1:0] fbtx_ev_pick;
  input logic [ASL_LANES-1:0] fbtx_ev_changed;
  input logic [ASL_LANES-1:0] fbtx_ev_refresh;
  input logic [ASL_LANES-1:0] fbtx_ev_perr;
  input logic [ASL_LANES-1:0] fbtx_ev_stamp;
  input logic [ASL_LANES-1:0] fbtx_ev_report;
  input logic [ASL_LANES-1:0] fbtx_ev_rperr;

  wire [ASL_LANES-1:0] accept = pick_valid & pick_ready;

  // ---------------------------------------------------------------- reset
  // Cycles since the release of reset, saturating at the pick latency.
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < ASL_PICK_LATENCY) since_reset <= since_reset + 1;
  end

  always_comb begin
    if (!rst_n) begin
      a_ready_low_in_reset : assert (pick_ready == '0);
    end
  end

  // ---------------------------------------------------------------- read window
  // A read is not valid in an init's clear window (ctb_tl_clr_q) or before
  // cycle FIRST_READ. The cycle number saturates once the responses of those
  // reads are out. Entry k of the history holds the state of k cycles back,
  // and reset fills it with closed cycles.
  int unsigned cycle_number;
  logic closed;
  logic [1:ASL_PICK_LATENCY-1] closed_h;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_number <= 0;
    else if (cycle_number < FIRST_READ + ASL_PICK_LATENCY) cycle_number <= cycle_number + 1;
  end

  assign closed = ctb_tl_clr_q || cycle_number < FIRST_READ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closed_h <= '1;
    else closed_h <= {closed, closed_h[1:ASL_PICK_LATENCY-2]};
  end

  // ---------------------------------------------------------------- history
  // Plain registers of the requests, reads and pointer writes in flight;
  // entry k holds the value of k cycles back.
  logic [ASL_LANES-1:0] acc_h[1:ASL_PICK_LATENCY];
  logic [ASL_LANES*ASL_LEAF_W-1:0] leaf_h[1:ASL_PICK_LATENCY];
  logic [ASL_LANES*ASL_STAMP_W-1:0] stamp_h[1:ASL_PICK_LATENCY];
  logic [BANKS*ASL_PW_W-1:0] pw_h[1:4];
  logic [BANKS-1:0] pclr_h[1:2];
  logic [BANKS*ASL_CTB_ROW_W-1:0] prow_h[1:2];

  always_ff @(posedge clk) begin
    acc_h[1]   <= accept;
    leaf_h[1]  <= pick_leaf;
    stamp_h[1] <= pick_stamp;
    for (int k = 2; k <= ASL_PICK_LATENCY; k++) begin
      acc_h[k]   <= acc_h[k-1];
      leaf_h[k]  <= leaf_h[k-1];
      stamp_h[k] <= stamp_h[k-1];
    end
    pw_h[1] <= ctb_tl_rd_ptr;
    for (int k = 2; k <= 4; k++) pw_h[k] <= pw_h[k-1];
    pclr_h[1] <= fbtx_tl_pend_clr;
    pclr_h[2] <= pclr_h[1];
    prow_h[1] <= fbtx_tl_ptr_row;
    prow_h[2] <= prow_h[1];
  end

  // ---------------------------------------------------------------- request and response
  // A response comes exactly for each request accepted ASL_PICK_LATENCY
  // cycles earlier.
  a_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= ASL_PICK_LATENCY |-> rsp_valid == $past(
      accept, ASL_PICK_LATENCY
  ));

  a_no_early_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset < ASL_PICK_LATENCY |-> rsp_valid == '0);

  // ---------------------------------------------------------------- one leaf a bank
  generate
    for (genvar i = 0; i < ASL_LANES; i++) begin : g_i
      for (genvar j = i + 1; j < ASL_LANES; j++) begin : g_j
        a_clear_one_leaf :
        assert property (@(posedge clk) disable iff (!rst_n)
            fbtx_tl_clr_valid[i] && fbtx_tl_clr_valid[j] &&
            fbtx_tl_clr_leaf[i*ASL_LEAF_W+:BANK_W] == fbtx_tl_clr_leaf[j*ASL_LEAF_W+:BANK_W] |->
            fbtx_tl_clr_leaf[i*ASL_LEAF_W+:ASL_LEAF_W] == fbtx_tl_clr_leaf[j*ASL_LEAF_W+:ASL_LEAF_W]);

        // Picks of one leaf in one cycle take different entries.
        a_clear_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
            fbtx_tl_clr_valid[i] && fbtx_tl_clr_valid[j] &&
            fbtx_tl_clr_leaf[i*ASL_LEAF_W+:ASL_LEAF_W] == fbtx_tl_clr_leaf[j*ASL_LEAF_W+:ASL_LEAF_W] |->
            fbtx_tl_clr_tag[i*ASL_UPLINK_W+:ASL_UPLINK_W] !=
            fbtx_tl_clr_tag[j*ASL_UPLINK_W+:ASL_UPLINK_W]);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- kinds and events
  wire [ASL_LANES-1:0] kind_pair;
  wire [ASL_LANES-1:0] kind_stamp;
  wire [ASL_LANES-1:0] kind_report;

  generate
    for (genvar lane = 0; lane < ASL_LANES; lane++) begin : g_lane
      wire [ASL_SHIM_KIND_W-1:0] kind = rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W];
      wire [ASL_SHIM_PAY_W-1:0] payload = rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_PAY_LSB+:ASL_SHIM_PAY_W];

      assign kind_pair[lane]   = kind == ASL_SHIM_KIND_PAIR;
      assign kind_stamp[lane]  = kind == ASL_SHIM_KIND_STAMP;
      assign kind_report[lane] = kind == ASL_SHIM_KIND_REPORT;

      a_version :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_valid[lane] |-> rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_VER_LSB+:ASL_SHIM_VER_W] ==
          ASL_SHIM_VERSION);

      a_none_payload_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_valid[lane] && kind == ASL_SHIM_KIND_NONE |-> payload == '0);

      a_report_bit19_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_valid[lane] && kind_report[lane] |-> !payload[ASL_SHIM_PAY_W-1]);

      // A stamp returns the request's own pick_stamp.
      a_stamp_payload :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_valid[lane] && kind_stamp[lane] && since_reset >= ASL_PICK_LATENCY |->
          payload == stamp_h[ASL_PICK_LATENCY][lane*ASL_STAMP_W+:ASL_STAMP_W]);
    end
  endgenerate

  a_events_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fbtx_ev_pick | fbtx_ev_changed | fbtx_ev_refresh | fbtx_ev_perr | fbtx_ev_stamp |
        fbtx_ev_report | fbtx_ev_rperr) & ~rsp_valid) == '0);

  a_kind_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fbtx_ev_changed & fbtx_ev_refresh) == '0);

  a_kind_is_feedback :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rsp_valid & kind_pair) == (fbtx_ev_changed | fbtx_ev_refresh));

  a_kind_is_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid & kind_stamp) == fbtx_ev_stamp);

  a_kind_is_report :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid & kind_report) == fbtx_ev_report);

  a_perr_no_feedback :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fbtx_ev_perr & (kind_pair | kind_stamp | kind_report)) == '0);

  a_pend_clr_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) (fbtx_tl_pend_clr & ~fbtx_tl_ptr_wen) == '0);

  // ---------------------------------------------------------------- reads not valid
  // A request read in a closed cycle a + 1 answers with kind none in a + 6,
  // counts nothing but the pick, and writes nothing in a + 4.
  a_closed_read_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_h[ASL_PICK_LATENCY-1] |-> (rsp_valid & (kind_pair | kind_stamp | kind_report)) == '0);

  a_closed_read_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_h[ASL_PICK_LATENCY-1] |-> (fbtx_ev_changed | fbtx_ev_refresh | fbtx_ev_perr |
      fbtx_ev_stamp | fbtx_ev_report | fbtx_ev_rperr) == '0);

  a_closed_read_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_h[ASL_PICK_CLEAR-1] |-> fbtx_tl_clr_valid == '0 && fbtx_tl_ptr_wen == '0 &&
      fbtx_tl_pend_clr == '0);

  // The same before the first valid read, counted from reset alone.
  a_no_pair_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycle_number < FIRST_READ + ASL_PICK_LATENCY - 1 |->
      (rsp_valid & (kind_pair | kind_stamp | kind_report)) == '0 &&
      (fbtx_ev_perr | fbtx_ev_rperr) == '0);

  // ---------------------------------------------------------------- pending clear
  // A pointer write in cycle c = a + 4 clears the pending bit only for a
  // group that carried the report: in c + 2 a response of a request of that
  // leaf accepted in a has kind report, and carries the result that the
  // read of a + 1 returned with the pending bit set and good parity. And a
  // group that carried a report asks for the clear.
  generate
    if (PICK_TABLE != 0) begin : g_pend
      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        wire [ASL_PW_W-1:0] word = pw_h[4][b*ASL_PW_W+:ASL_PW_W];
        wire [ASL_LEAF_W-1:0] leaf = {prow_h[2][b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W], BANK_W'(b)};
        logic carried;

        always_comb begin
          carried = 1'b0;
          for (int i = 0; i < ASL_LANES; i++) begin
            carried |= rsp_valid[i] && kind_report[i] && acc_h[ASL_PICK_LATENCY][i] &&
                leaf_h[ASL_PICK_LATENCY][i*ASL_LEAF_W+:ASL_LEAF_W] == leaf &&
                rsp_shim[i*ASL_SHIM_W+ASL_SHIM_PAY_LSB+:ASL_SKEW_W] ==
                word[ASL_PW_RES_LSB+:ASL_SKEW_W];
          end
        end

        a_pend_clr_carried :
        assert property (@(posedge clk) disable iff (!rst_n)
            since_reset >= ASL_PICK_LATENCY && pclr_h[2][b] |->
            carried && word[ASL_PW_PEND_BIT] && !(^word[ASL_PW_PAR_BIT:ASL_PW_RES_LSB]));
      end

      for (genvar i = 0; i < ASL_LANES; i++) begin : g_report
        a_report_clears :
        assert property (@(posedge clk) disable iff (!rst_n)
            since_reset >= ASL_PICK_LATENCY && rsp_valid[i] && kind_report[i] |->
            pclr_h[2][leaf_h[ASL_PICK_LATENCY][i*ASL_LEAF_W+:BANK_W]] &&
            prow_h[2][leaf_h[ASL_PICK_LATENCY][i*ASL_LEAF_W+:BANK_W]*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] ==
            leaf_h[ASL_PICK_LATENCY][i*ASL_LEAF_W+BANK_W+:ASL_CTB_ROW_W]);
      end
    end
  endgenerate

  generate
    if (PICK_TABLE != 0) begin : g_table
      a_every_response_counted :
      assert property (@(posedge clk) disable iff (!rst_n) fbtx_ev_pick == rsp_valid);

      for (genvar i = 0; i < ASL_LANES; i++) begin : g_i
        for (genvar j = i + 1; j < ASL_LANES; j++) begin : g_j
          a_accept_one_leaf :
          assert property (@(posedge clk) disable iff (!rst_n)
              accept[i] && accept[j] &&
              pick_leaf[i*ASL_LEAF_W+:BANK_W] == pick_leaf[j*ASL_LEAF_W+:BANK_W] |->
              pick_leaf[i*ASL_LEAF_W+:ASL_LEAF_W] == pick_leaf[j*ASL_LEAF_W+:ASL_LEAF_W]);

          // At most one request of a group carries the report.
          a_one_report :
          assert property (@(posedge clk) disable iff (!rst_n)
              since_reset >= ASL_PICK_LATENCY && fbtx_ev_report[i] && fbtx_ev_report[j] |->
              leaf_h[ASL_PICK_LATENCY][i*ASL_LEAF_W+:BANK_W] !=
              leaf_h[ASL_PICK_LATENCY][j*ASL_LEAF_W+:BANK_W]);
        end
      end
    end else begin : g_no_table
      a_no_payload :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rsp_valid & (kind_pair | kind_stamp | kind_report)) == '0 && fbtx_ev_pick == '0 &&
          fbtx_tl_clr_valid == '0 && fbtx_tl_pend_clr == '0 && pick_ready == {ASL_LANES{1'b1}});
    end
  endgenerate

endmodule

bind asl_fbtx asl_fbtx_sva #(
    .PICK_TABLE(PICK_TABLE)
) u_fbtx_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pick_valid       (pick_valid),
    .pick_ready       (pick_ready),
    .pick_leaf        (pick_leaf),
    .pick_stamp       (pick_stamp),
    .rsp_valid        (rsp_valid),
    .rsp_shim         (rsp_shim),
    .ctb_tl_clr_q     (ctb_tl_clr_q),
    .ctb_tl_rd_ptr    (ctb_tl_rd_ptr),
    .fbtx_tl_clr_valid(fbtx_tl_clr_valid),
    .fbtx_tl_clr_leaf (fbtx_tl_clr_leaf),
    .fbtx_tl_clr_tag  (fbtx_tl_clr_tag),
    .fbtx_tl_ptr_wen  (fbtx_tl_ptr_wen),
    .fbtx_tl_ptr_row  (fbtx_tl_ptr_row),
    .fbtx_tl_pend_clr (fbtx_tl_pend_clr),
    .fbtx_ev_pick     (fbtx_ev_pick),
    .fbtx_ev_changed  (fbtx_ev_changed),
    .fbtx_ev_refresh  (fbtx_ev_refresh),
    .fbtx_ev_perr     (fbtx_ev_perr),
    .fbtx_ev_stamp    (fbtx_ev_stamp),
    .fbtx_ev_report   (fbtx_ev_report),
    .fbtx_ev_rperr    (fbtx_ev_rperr)
);
