// ============================================================================
// asl_tl_formal_env.svh : reset, to-leaf table and fbtx of the proofs
// ============================================================================

  // ---------------------------------------------------------------- reset
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------- clear window
  // The macros start cleared, so cycle 0 stands for the last cycle of the
  // first init's clear window. The window flag is high in it alone, which
  // opens the pick reads from cycle 1 as that init would.
  reg clear_done = 1'b0;
  always @(posedge clk) clear_done <= rst_n;

  wire tl_clr_q = rst_n & ~clear_done;

  // ---------------------------------------------------------------- requests and results
  // Leaf 8r sits in row r of bank 0.
  wire [ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  wire [ASL_LEAF_W-1:0] res_leaf = {6'd0, res_row, 3'd0};

  genvar pick_lane;
  generate
    for (pick_lane = 0; pick_lane < ASL_LANES; pick_lane = pick_lane + 1) begin : g_pick_leaf
      assign pick_leaf[pick_lane*ASL_LEAF_W+:ASL_LEAF_W] = {6'd0, pick_row[pick_lane], 3'd0};
    end
  endgenerate

  // The skew function runs freely beside the pairs: SKEW_EN, STAMP_EVERY
  // (2, 4, 8 or 16) and STAMP_SHIFT change at will, and results of either
  // leaf are presented in any cycle.
  always @(*) begin
    m_every : assume (stamp_every == 5'd2 || stamp_every == 5'd4 || stamp_every == 5'd8 ||
        stamp_every == 5'd16);
  end

  // ---------------------------------------------------------------- design
  // The including harness drives the arrivals (arr_valid, tl_leaf, tl_tag,
  // arr_metric) and the request stamps (pick_stamp).
  wire [BANKS-1:0] rd_en;
  wire [BANKS*ASL_CTB_ROW_W-1:0] rd_row;
  wire [BANKS*TAGS*ASL_TL_W-1:0] rd_data;
  wire [BANKS*ASL_PW_W-1:0] rd_ptr;
  wire [ASL_LANES-1:0] clr_valid;
  wire [ASL_LANES*ASL_LEAF_W-1:0] clr_leaf;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] clr_tag;
  wire [ASL_LANES*ASL_METRIC_W-1:0] clr_metric;
  wire [ASL_LANES-1:0] clr_par;
  wire [BANKS-1:0] ptr_wen;
  wire [BANKS*ASL_CTB_ROW_W-1:0] ptr_row;
  wire [BANKS*ASL_PW_PICK_W-1:0] ptr_value;
  wire [BANKS-1:0] pend_clr;
  wire [2:0] drop_count;
  wire ev_lost;
  wire [ASL_LANES-1:0] pick_ready;
  wire [ASL_LANES-1:0] rsp_valid;
  wire [ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;
  wire [ASL_LANES-1:0] ev_pick;
  wire [ASL_LANES-1:0] ev_changed;
  wire [ASL_LANES-1:0] ev_refresh;
  wire [ASL_LANES-1:0] ev_perr;
  wire [ASL_LANES-1:0] ev_stamp;
  wire [ASL_LANES-1:0] ev_report;
  wire [ASL_LANES-1:0] ev_rperr;

  asl_ctb_tol #(
      .BANKS(BANKS),
      .COLS (COLS),
      .ROWS (ROWS)
  ) u_tol (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctb_clr_q         (1'b0),
      .ctb_clr_row_q     ({ASL_CTB_ROW_W{1'b0}}),
      .fbrx_tl_valid     (arr_valid),
      .fbrx_tl_leaf      (tl_leaf),
      .fbrx_tl_tag       (tl_tag),
      .fbrx_tl_metric    (arr_metric),
      .fbtx_tl_rd_en     (rd_en),
      .fbtx_tl_rd_row    (rd_row),
      .ctb_tl_rd_data    (rd_data),
      .ctb_tl_rd_ptr     (rd_ptr),
      .fbtx_tl_clr_valid (clr_valid),
      .fbtx_tl_clr_leaf  (clr_leaf),
      .fbtx_tl_clr_tag   (clr_tag),
      .fbtx_tl_clr_metric(clr_metric),
      .fbtx_tl_clr_par   (clr_par),
      .fbtx_tl_ptr_wen   (ptr_wen),
      .fbtx_tl_ptr_row   (ptr_row),
      .fbtx_tl_ptr_value (ptr_value),
      .fbtx_tl_pend_clr  (pend_clr),
      .skew_res_valid    (res_valid),
      .skew_res_leaf     (res_leaf),
      .skew_res_value    (res_value),
      .skew_res_shift    (res_shift),
      .ctb_ev_lost       (ev_lost),
      .ctb_tl_drop_count (drop_count)
  );

  asl_fbtx #(
      .BANKS(BANKS),
      .TAGS (TAGS),
      .TAG_W(TAG_W)
  ) u_fbtx (
      .clk               (clk),
      .rst_n             (rst_n),
      .pick_valid        (pick_valid),
      .pick_ready        (pick_ready),
      .pick_leaf         (pick_leaf),
      .pick_uplink       ({ASL_LANES * ASL_UPLINK_W{1'b0}}),
      .pick_stamp        (pick_stamp),
      .rsp_valid         (rsp_valid),
      .rsp_shim          (rsp_shim),
      .csr_leaf_id       ({ASL_LEAF_W{1'b0}}),
      .dre_metric        ({ASL_UPLINKS * ASL_METRIC_W{1'b0}}),
      .csr_skew_en       (skew_en),
      .csr_stamp_every   (stamp_every),
      .csr_stamp_shift   (stamp_shift),
      .ctb_tl_clr_q      (tl_clr_q),
      .fbtx_tl_rd_en     (rd_en),
      .fbtx_tl_rd_row    (rd_row),
      .ctb_tl_rd_data    (rd_data),
      .ctb_tl_rd_ptr     (rd_ptr),
      .fbtx_tl_clr_valid (clr_valid),
      .fbtx_tl_clr_leaf  (clr_leaf),
      .fbtx_tl_clr_tag   (clr_tag),
      .fbtx_tl_clr_metric(clr_metric),
      .fbtx_tl_clr_par   (clr_par),
      .fbtx_tl_ptr_wen   (ptr_wen),
      .fbtx_tl_ptr_row   (ptr_row),
      .fbtx_tl_ptr_value (ptr_value),
      .fbtx_tl_pend_clr  (pend_clr),
      .fbtx_ev_pick      (ev_pick),
      .fbtx_ev_changed   (ev_changed),
      .fbtx_ev_refresh   (ev_refresh),
      .fbtx_ev_perr      (ev_perr),
      .fbtx_ev_stamp     (ev_stamp),
      .fbtx_ev_report    (ev_report),
      .fbtx_ev_rperr     (ev_rperr)
  );

  // ---------------------------------------------------------------- entry words
  // Word rc is row r of column macro c in bank 0.
  wire [WORD_W-1:0] word00 = u_tol.g_bank[0].g_col[0].u_ram.mem_q[0];
  wire [WORD_W-1:0] word01 = u_tol.g_bank[0].g_col[1].u_ram.mem_q[0];
  wire [WORD_W-1:0] word10 = u_tol.g_bank[0].g_col[0].u_ram.mem_q[1];
  wire [WORD_W-1:0] word11 = u_tol.g_bank[0].g_col[1].u_ram.mem_q[1];
