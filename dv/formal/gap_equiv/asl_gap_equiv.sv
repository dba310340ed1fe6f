// ============================================================================
// asl_gap_equiv.sv : adaptive gap unit against its reference revision
// ============================================================================

module asl_gap_equiv (
    clk,
    rst_n,
    fbrx_rp_valid,
    fbrx_tl_leaf,
    fbrx_payload,
    age_win_step,
    age_seed_load,
    csr_adapt_en,
    csr_stamp_shift,
    csr_shift_change,
    csr_skew_age,
    csr_gap,
    csr_gap_min,
    csr_gap_margin,
    csr_skew_leaf,
    csr_info_rd,
    lane_valid_s1,
    lane_leaf_s1
);

  `include "asl_defs.vh"

  localparam ROWS = 1 << (ASL_LEAF_W - 3);
  localparam TABLES = ASL_LANES + 1;
  localparam QUEUE = ASL_GAP_QUEUE;

  genvar lane;
  genvar leaf;
  genvar table_id;
  genvar row;
  genvar slot;

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] fbrx_rp_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;
  input wire age_win_step;
  input wire age_seed_load;
  input wire csr_adapt_en;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire csr_shift_change;
  input wire [ASL_SKEW_AGE_W-1:0] csr_skew_age;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [ASL_TS_W-1:0] csr_gap_min;
  input wire [ASL_TS_W-1:0] csr_gap_margin;
  input wire [ASL_LEAF_W-1:0] csr_skew_leaf;
  input wire csr_info_rd;
  input wire [ASL_LANES-1:0] lane_valid_s1;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] lane_leaf_s1;

  // ---------------------------------------------------------------- reset
  // Reset is held over the first two clock edges and is free after them.
  reg [1:0] start_q = 2'b11;

  always @(posedge clk) start_q <= {start_q[0], 1'b0};

  always @(*) begin
    if (start_q != 2'b00) assume (!rst_n);
  end

  // ---------------------------------------------------------------- outputs
  wire [ASL_LANES-1:0] ref_use_s3;
  wire [ASL_LANES*ASL_TS_W-1:0] ref_value_s3;
  wire [31:0] ref_info;
  wire [2:0] ref_ev_drop;

  wire [ASL_LANES-1:0] new_use_s3;
  wire [ASL_LANES*ASL_TS_W-1:0] new_value_s3;
  wire [31:0] new_info;
  wire [2:0] new_ev_drop;

  // ---------------------------------------------------------------- reference revision
  asl_gap_ref u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .fbrx_rp_valid   (fbrx_rp_valid),
      .fbrx_tl_leaf    (fbrx_tl_leaf),
      .fbrx_payload    (fbrx_payload),
      .age_win_step    (age_win_step),
      .age_seed_load   (age_seed_load),
      .csr_adapt_en    (csr_adapt_en),
      .csr_stamp_shift (csr_stamp_shift),
      .csr_shift_change(csr_shift_change),
      .csr_skew_age    (csr_skew_age),
      .csr_gap         (csr_gap),
      .csr_gap_min     (csr_gap_min),
      .csr_gap_margin  (csr_gap_margin),
      .csr_skew_leaf   (csr_skew_leaf),
      .csr_info_rd     (csr_info_rd),
      .lane_valid_s1   (lane_valid_s1),
      .lane_leaf_s1    (lane_leaf_s1),
      .gap_use_s3      (ref_use_s3),
      .gap_value_s3    (ref_value_s3),
      .gap_info        (ref_info),
      .gap_ev_drop     (ref_ev_drop)
  );

  // ---------------------------------------------------------------- revised unit
  asl_gap u_new (
      .clk             (clk),
      .rst_n           (rst_n),
      .fbrx_rp_valid   (fbrx_rp_valid),
      .fbrx_tl_leaf    (fbrx_tl_leaf),
      .fbrx_payload    (fbrx_payload),
      .age_win_step    (age_win_step),
      .age_seed_load   (age_seed_load),
      .csr_adapt_en    (csr_adapt_en),
      .csr_stamp_shift (csr_stamp_shift),
      .csr_shift_change(csr_shift_change),
      .csr_skew_age    (csr_skew_age),
      .csr_gap         (csr_gap),
      .csr_gap_min     (csr_gap_min),
      .csr_gap_margin  (csr_gap_margin),
      .csr_skew_leaf   (csr_skew_leaf),
      .csr_info_rd     (csr_info_rd),
      .lane_valid_s1   (lane_valid_s1),
      .lane_leaf_s1    (lane_leaf_s1),
      .gap_use_s3      (new_use_s3),
      .gap_value_s3    (new_value_s3),
      .gap_info        (new_info),
      .gap_ev_drop     (new_ev_drop)
  );

  always @(*) begin
    assert (new_use_s3 == ref_use_s3);
    assert (new_value_s3 == ref_value_s3);
    assert (new_info == ref_info);
    assert (new_ev_drop == ref_ev_drop);
  end

  // ---------------------------------------------------------------- storage without reset
  // The tables, their read data and the read stages have no reset. They
  // power up with the same contents in both copies and are compared in
  // every cycle, so the stale report values that the lane reads return are
  // part of the proof.
  wire same_start = start_q == 2'b11;

  generate
    for (table_id = 0; table_id < TABLES; table_id = table_id + 1) begin : g_table
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        always @(*) begin
          if (same_start) begin
            assume (u_new.g_table[table_id].u_ram.mem_q[row]
                == u_ref.g_table[table_id].u_ram.mem_q[row]);
          end
`ifndef GAP_EQUIV_OUTPUTS_ONLY
          assert (u_new.g_table[table_id].u_ram.mem_q[row]
              == u_ref.g_table[table_id].u_ram.mem_q[row]);
`endif
        end
      end

      always @(*) begin
        if (same_start) begin
          assume (u_new.g_table[table_id].u_ram.rdata_q == u_ref.g_table[table_id].u_ram.rdata_q);
        end
`ifndef GAP_EQUIV_OUTPUTS_ONLY
        assert (u_new.g_table[table_id].u_ram.rdata_q == u_ref.g_table[table_id].u_ram.rdata_q);
`endif
      end
    end

    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      always @(*) begin
        if (same_start) begin
          assume (u_new.g_lane[lane].u_read.gap_row_fresh_s2
              == u_ref.g_lane[lane].u_read.gap_row_fresh_s2);
          assume (u_new.g_lane[lane].u_read.gap_col_s2 == u_ref.g_lane[lane].u_read.gap_col_s2);
          assume (u_new.g_lane[lane].u_read.gap_adapt_s2 == u_ref.g_lane[lane].u_read.gap_adapt_s2);
          assume (u_new.g_lane[lane].u_read.gap_shift_s2 == u_ref.g_lane[lane].u_read.gap_shift_s2);
          assume (u_new.g_lane[lane].u_read.gap_min_s2 == u_ref.g_lane[lane].u_read.gap_min_s2);
          assume (u_new.g_lane[lane].u_read.gap_margin_s2
              == u_ref.g_lane[lane].u_read.gap_margin_s2);
          assume (u_new.g_lane[lane].u_read.gap_value_q == u_ref.g_lane[lane].u_read.gap_value_q);
        end
`ifndef GAP_EQUIV_OUTPUTS_ONLY
        assert (u_new.g_lane[lane].u_read.gap_valid_s2 == u_ref.g_lane[lane].u_read.gap_valid_s2);
        assert (u_new.g_lane[lane].u_read.gap_row_fresh_s2
            == u_ref.g_lane[lane].u_read.gap_row_fresh_s2);
        assert (u_new.g_lane[lane].u_read.gap_col_s2 == u_ref.g_lane[lane].u_read.gap_col_s2);
        assert (u_new.g_lane[lane].u_read.gap_adapt_s2 == u_ref.g_lane[lane].u_read.gap_adapt_s2);
        assert (u_new.g_lane[lane].u_read.gap_shift_s2 == u_ref.g_lane[lane].u_read.gap_shift_s2);
        assert (u_new.g_lane[lane].u_read.gap_min_s2 == u_ref.g_lane[lane].u_read.gap_min_s2);
        assert (u_new.g_lane[lane].u_read.gap_margin_s2 == u_ref.g_lane[lane].u_read.gap_margin_s2);
        assert (u_new.g_lane[lane].u_read.gap_use_q == u_ref.g_lane[lane].u_read.gap_use_q);
        assert (u_new.g_lane[lane].u_read.gap_value_q == u_ref.g_lane[lane].u_read.gap_value_q);
`endif
      end
    end
  endgenerate

  always @(*) begin
    if (same_start) begin
      assume (u_new.u_info.gap_col_s2 == u_ref.u_info.gap_col_s2);
      assume (u_new.u_info.gap_age_s2 == u_ref.u_info.gap_age_s2);
      assume (u_new.u_info.gap_adapt_s2 == u_ref.u_info.gap_adapt_s2);
      assume (u_new.u_info.gap_shift_s2 == u_ref.u_info.gap_shift_s2);
      assume (u_new.u_info.gap_gap_s2 == u_ref.u_info.gap_gap_s2);
      assume (u_new.u_info.gap_min_s2 == u_ref.u_info.gap_min_s2);
      assume (u_new.u_info.gap_margin_s2 == u_ref.u_info.gap_margin_s2);
    end
`ifndef GAP_EQUIV_OUTPUTS_ONLY
    assert (u_new.u_info.gap_col_s2 == u_ref.u_info.gap_col_s2);
    assert (u_new.u_info.gap_age_s2 == u_ref.u_info.gap_age_s2);
    assert (u_new.u_info.gap_adapt_s2 == u_ref.u_info.gap_adapt_s2);
    assert (u_new.u_info.gap_shift_s2 == u_ref.u_info.gap_shift_s2);
    assert (u_new.u_info.gap_gap_s2 == u_ref.u_info.gap_gap_s2);
    assert (u_new.u_info.gap_min_s2 == u_ref.u_info.gap_min_s2);
    assert (u_new.u_info.gap_margin_s2 == u_ref.u_info.gap_margin_s2);
`endif
  end

  // ---------------------------------------------------------------- state
  // In a cycle that follows a clear the reference is already empty: its
  // queue, age counters and drop register hold 0 and the revision's are
  // read as 0. In every other cycle the two copies hold the same queue,
  // waiting slot for waiting slot, the same counters and the same drops.
`ifndef GAP_EQUIV_OUTPUTS_ONLY
  wire cleared = u_new.gap_clear_q;

  always @(*) begin
    if (cleared) begin
      assert (u_ref.u_queue.ctb_count_q == 3'd0);
      assert (u_ref.u_queue.ctb_first_q == 2'd0);
      assert (u_ref.gap_drop_q == {ASL_LANES{1'b0}});
    end else begin
      assert (u_new.u_queue.gap_count_q == u_ref.u_queue.ctb_count_q);
      assert (u_new.u_queue.gap_first_q == u_ref.u_queue.ctb_first_q);
      assert (u_new.gap_drop_q == u_ref.gap_drop_q);
    end
  end

  generate
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_slot
      wire [1:0] offset = slot[1:0] - u_ref.u_queue.ctb_first_q;
      wire waiting = ~cleared & ({1'b0, offset} < u_ref.u_queue.ctb_count_q);

      always @(*) begin
        if (waiting) begin
          assert (u_new.u_queue.gap_key_q[slot] == u_ref.u_queue.ctb_key_q[slot]);
          assert (u_new.u_queue.gap_value_q[slot] == u_ref.u_queue.ctb_value_q[slot]);
        end
      end
    end

    for (leaf = 0; leaf < ASL_LEAVES; leaf = leaf + 1) begin : g_leaf
      always @(*) begin
        if (cleared) begin
          assert (u_ref.u_age.g_leaf[leaf].gap_count_q == {ASL_SKEW_AGE_W{1'b0}});
        end else begin
          assert (u_new.u_age.g_leaf[leaf].gap_count_q == u_ref.u_age.g_leaf[leaf].gap_count_q);
        end
      end
    end
  endgenerate
`endif

endmodule
