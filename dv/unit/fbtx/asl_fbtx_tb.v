// ============================================================================
// asl_fbtx_tb.v : to-leaf table and pick port under one testbench
// ============================================================================

module asl_fbtx_tb (
    clk,
    rst_n,
    age_clr_en,
    age_clr_row,
    fbrx_tl_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_tl_metric,
    pick_valid,
    pick_ready,
    pick_leaf,
    pick_uplink,
    pick_stamp,
    rsp_valid,
    rsp_shim,
    csr_leaf_id,
    dre_metric,
    csr_skew_en,
    csr_stamp_every,
    csr_stamp_shift,
    skew_res_valid,
    skew_res_leaf,
    skew_res_value,
    skew_res_shift,
    fbtx_ev_pick,
    fbtx_ev_changed,
    fbtx_ev_refresh,
    fbtx_ev_perr,
    fbtx_ev_stamp,
    fbtx_ev_report,
    fbtx_ev_rperr,
    ctb_tl_drop_count,
    ctb_ev_lost
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire age_clr_en;
  input wire [ASL_FLT_ROW_W-1:0] age_clr_row;
  input wire [ASL_LANES-1:0] fbrx_tl_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] fbrx_tl_metric;
  input wire [ASL_LANES-1:0] pick_valid;
  output wire [ASL_LANES-1:0] pick_ready;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] pick_uplink;
  input wire [ASL_LANES*ASL_STAMP_W-1:0] pick_stamp;
  output wire [ASL_LANES-1:0] rsp_valid;
  output wire [ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;
  input wire [ASL_LEAF_W-1:0] csr_leaf_id;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;
  input wire csr_skew_en;
  input wire [ASL_STAMP_EVERY_W-1:0] csr_stamp_every;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire skew_res_valid;
  input wire [ASL_LEAF_W-1:0] skew_res_leaf;
  input wire [ASL_SKEW_W-1:0] skew_res_value;
  input wire [ASL_STAMP_SHIFT_W-1:0] skew_res_shift;
  output wire [ASL_LANES-1:0] fbtx_ev_pick;
  output wire [ASL_LANES-1:0] fbtx_ev_changed;
  output wire [ASL_LANES-1:0] fbtx_ev_refresh;
  output wire [ASL_LANES-1:0] fbtx_ev_perr;
  output wire [ASL_LANES-1:0] fbtx_ev_stamp;
  output wire [ASL_LANES-1:0] fbtx_ev_report;
  output wire [ASL_LANES-1:0] fbtx_ev_rperr;
  output wire [2:0] ctb_tl_drop_count;
  output wire ctb_ev_lost;

  // ---------------------------------------------------------------- table links
  wire ctb_tl_clr_q;
  wire [ASL_CTB_BANKS-1:0] fbtx_tl_rd_en;
  wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_rd_row;
  wire [ASL_CTB_BANKS*ASL_TL_LEAF_W-1:0] ctb_tl_rd_data;
  wire [ASL_CTB_BANKS*ASL_PW_W-1:0] ctb_tl_rd_ptr;
  wire [ASL_LANES-1:0] fbtx_tl_clr_valid;
  wire [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_tl_clr_metric;
  wire [ASL_LANES-1:0] fbtx_tl_clr_par;
  wire [ASL_CTB_BANKS-1:0] fbtx_tl_ptr_wen;
  wire [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  wire [ASL_CTB_BANKS*ASL_PW_PICK_W-1:0] fbtx_tl_ptr_value;
  wire [ASL_CTB_BANKS-1:0] fbtx_tl_pend_clr;

  // The from-leaf side stays idle.
  wire [ASL_TILES*ASL_UPLINKS*ASL_METRIC_W-1:0] ctb_row_s10;
  wire [1:0] ctb_perr_count;
  wire [2:0] ctb_drop_count;
  wire ctb_ev_scrub_ovr;

  asl_ctb u_ctb (
      .clk               (clk),
      .rst_n             (rst_n),
      .fbrx_fl_valid     ({ASL_LANES{1'b0}}),
      .fbrx_fl_leaf      ({ASL_LANES * ASL_LEAF_W{1'b0}}),
      .fbrx_fl_tag       ({ASL_LANES * ASL_UPLINK_W{1'b0}}),
      .fbrx_fl_metric    ({ASL_LANES * ASL_METRIC_W{1'b0}}),
      .fbrx_tl_valid     (fbrx_tl_valid),
      .fbrx_tl_leaf      (fbrx_tl_leaf),
      .fbrx_tl_tag       (fbrx_tl_tag),
      .fbrx_tl_metric    (fbrx_tl_metric),
      .sel_rd_en_s9      ({ASL_TILES{1'b0}}),
      .sel_rd_leaf_s9    ({ASL_TILES * ASL_LEAF_W{1'b0}}),
      .ctb_row_s10       (ctb_row_s10),
      .age_rmt_epoch     ({ASL_RMT_STAMP_W{1'b0}}),
      .age_clr_en        (age_clr_en),
      .age_clr_row       (age_clr_row),
      .ctb_perr_count    (ctb_perr_count),
      .ctb_drop_count    (ctb_drop_count),
      .ctb_ev_scrub_ovr  (ctb_ev_scrub_ovr),
      .ctb_tl_clr_q      (ctb_tl_clr_q),
      .fbtx_tl_rd_en     (fbtx_tl_rd_en),
      .fbtx_tl_rd_row    (fbtx_tl_rd_row),
      .ctb_tl_rd_data    (ctb_tl_rd_data),
      .ctb_tl_rd_ptr     (ctb_tl_rd_ptr),
      .fbtx_tl_clr_valid (fbtx_tl_clr_valid),
      .fbtx_tl_clr_leaf  (fbtx_tl_clr_leaf),
      .fbtx_tl_clr_tag   (fbtx_tl_clr_tag),
      .fbtx_tl_clr_metric(fbtx_tl_clr_metric),
      .fbtx_tl_clr_par   (fbtx_tl_clr_par),
      .fbtx_tl_ptr_wen   (fbtx_tl_ptr_wen),
      .fbtx_tl_ptr_row   (fbtx_tl_ptr_row),
      .fbtx_tl_ptr_value (fbtx_tl_ptr_value),
      .fbtx_tl_pend_clr  (fbtx_tl_pend_clr),
      .skew_res_valid    (skew_res_valid),
      .skew_res_leaf     (skew_res_leaf),
      .skew_res_value    (skew_res_value),
      .skew_res_shift    (skew_res_shift),
      .ctb_ev_lost       (ctb_ev_lost),
      .ctb_tl_drop_count (ctb_tl_drop_count)
  );

  asl_fbtx u_fbtx (
      .clk               (clk),
      .rst_n             (rst_n),
      .pick_valid        (pick_valid),
      .pick_ready        (pick_ready),
      .pick_leaf         (pick_leaf),
      .pick_uplink       (pick_uplink),
      .pick_stamp        (pick_stamp),
      .rsp_valid         (rsp_valid),
      .rsp_shim          (rsp_shim),
      .csr_leaf_id       (csr_leaf_id),
      .dre_metric        (dre_metric),
      .csr_skew_en       (csr_skew_en),
      .csr_stamp_every   (csr_stamp_every),
      .csr_stamp_shift   (csr_stamp_shift),
      .ctb_tl_clr_q      (ctb_tl_clr_q),
      .fbtx_tl_rd_en     (fbtx_tl_rd_en),
      .fbtx_tl_rd_row    (fbtx_tl_rd_row),
      .ctb_tl_rd_data    (ctb_tl_rd_data),
      .ctb_tl_rd_ptr     (ctb_tl_rd_ptr),
      .fbtx_tl_clr_valid (fbtx_tl_clr_valid),
      .fbtx_tl_clr_leaf  (fbtx_tl_clr_leaf),
      .fbtx_tl_clr_tag   (fbtx_tl_clr_tag),
      .fbtx_tl_clr_metric(fbtx_tl_clr_metric),
      .fbtx_tl_clr_par   (fbtx_tl_clr_par),
      .fbtx_tl_ptr_wen   (fbtx_tl_ptr_wen),
      .fbtx_tl_ptr_row   (fbtx_tl_ptr_row),
      .fbtx_tl_ptr_value (fbtx_tl_ptr_value),
      .fbtx_tl_pend_clr  (fbtx_tl_pend_clr),
      .fbtx_ev_pick      (fbtx_ev_pick),
      .fbtx_ev_changed   (fbtx_ev_changed),
      .fbtx_ev_refresh   (fbtx_ev_refresh),
      .fbtx_ev_perr      (fbtx_ev_perr),
      .fbtx_ev_stamp     (fbtx_ev_stamp),
      .fbtx_ev_report    (fbtx_ev_report),
      .fbtx_ev_rperr     (fbtx_ev_rperr)
  );

  wire unused_from_leaf = ^{ctb_row_s10, ctb_perr_count, ctb_drop_count, ctb_ev_scrub_ovr};

  // ---------------------------------------------------------------- pending bit, end to end
  // The end-to-end properties of dv/formal/pend (p_fall_unchanged and
  // p_fall_reported) on the full table: when the pending bit of a stored
  // pointer word falls in cycle c, the write is the pick pointer write of
  // its row with fbtx_tl_pend_clr, the stored result is the one that the
  // group's read returned in c - 2, and in c + 2 a report response of a
  // request of that leaf accepted in c - 4 carries it.
  localparam BANK_W = 3;

  logic [ASL_LANES-1:0] sva_acc_h[1:ASL_PICK_LATENCY];
  logic [ASL_LANES*ASL_LEAF_W-1:0] sva_leaf_h[1:ASL_PICK_LATENCY];
  logic [ASL_CTB_BANKS*ASL_PW_W-1:0] sva_rdptr_h[1:2];
  int unsigned sva_since_reset;

  always_ff @(posedge clk) begin
    sva_acc_h[1]  <= pick_valid & pick_ready;
    sva_leaf_h[1] <= pick_leaf;
    for (int k = 2; k <= ASL_PICK_LATENCY; k++) begin
      sva_acc_h[k]  <= sva_acc_h[k-1];
      sva_leaf_h[k] <= sva_leaf_h[k-1];
    end
    sva_rdptr_h[1] <= ctb_tl_rd_ptr;
    sva_rdptr_h[2] <= sva_rdptr_h[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_since_reset <= 0;
    else if (sva_since_reset < ASL_PICK_LATENCY) sva_since_reset <= sva_since_reset + 1;
  end

  generate
    for (genvar b = 0; b < ASL_CTB_BANKS; b++) begin : g_fall
      wire [ASL_CTB_ROW_W-1:0] row = u_ctb.u_tol.tol_pw_row[b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
      wire [ASL_PW_W-1:0] data = u_ctb.u_tol.tol_pw_wdata[b*ASL_PW_W+:ASL_PW_W];
      wire [ASL_PW_W-1:0] mask = u_ctb.u_tol.tol_pw_wmask[b*ASL_PW_W+:ASL_PW_W];
      wire [63:0] word = u_ctb.u_tol.g_bank[b].u_ptr_ram.mem_q[row];
      wire fall = rst_n && u_ctb.u_tol.tol_pw_wen[b] && mask[ASL_PW_PEND_BIT] &&
          !data[ASL_PW_PEND_BIT] && word[ASL_PW_PEND_BIT] && !u_ctb.u_tol.ctb_clr_q[b];
      logic [1:2] fall_h;
      logic [ASL_CTB_ROW_W-1:0] row_h[1:2];
      logic [ASL_SKEW_W-1:0] res_h[1:2];
      logic told;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) fall_h <= '0;
        else fall_h <= {fall, fall_h[1]};
      end

      always_ff @(posedge clk) begin
        row_h[1] <= row;
        row_h[2] <= row_h[1];
        res_h[1] <= word[ASL_PW_RES_LSB+:ASL_SKEW_W];
        res_h[2] <= res_h[1];
      end

      always_comb begin
        told = 1'b0;
        for (int i = 0; i < ASL_LANES; i++) begin
          told |= rsp_valid[i] && sva_acc_h[ASL_PICK_LATENCY][i] &&
              sva_leaf_h[ASL_PICK_LATENCY][i*ASL_LEAF_W+:ASL_LEAF_W] == {row_h[2], BANK_W'(b)} &&
              rsp_shim[i*ASL_SHIM_W+ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W] == ASL_SHIM_KIND_REPORT &&
              rsp_shim[i*ASL_SHIM_W+ASL_SHIM_PAY_LSB+:ASL_SHIM_PAY_W] == {1'b0, res_h[2]};
        end
      end

      a_fall_unchanged :
      assert property (@(posedge clk) disable iff (!rst_n)
          fall && sva_since_reset >= 2 |-> u_ctb.u_tol.fbtx_tl_ptr_wen[b] &&
          u_ctb.u_tol.fbtx_tl_pend_clr[b] &&
          row == u_ctb.u_tol.fbtx_tl_ptr_row[b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] &&
          sva_rdptr_h[2][b*ASL_PW_W+ASL_PW_RES_LSB+:ASL_PW_W-ASL_PW_RES_LSB] ==
          word[ASL_PW_PAR_BIT:ASL_PW_RES_LSB]);

      a_fall_reported :
      assert property (@(posedge clk) disable iff (!rst_n)
          fall_h[2] && sva_since_reset >= ASL_PICK_LATENCY |-> told);
    end
  endgenerate

endmodule
